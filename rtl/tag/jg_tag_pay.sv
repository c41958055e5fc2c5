module jg_tag_pay
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter  int unsigned NumTags = 2048,
    parameter  int unsigned N       = 12,
    localparam int unsigned SrcW    = $clog2(N)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic        [   N-1:0] req_i,
    input  pay_req_t               req_data_i[N],
    output logic        [   N-1:0] gnt_o,
    // payload read of a tag hit, issued by the decision stage ahead of every requester
    input  logic                   hit_read_i,
    input  jg_tag_idx_t            hit_idx_i,
    input  logic        [SrcW-1:0] hit_src_i,
    output logic        [   N-1:0] rvalid_o,
    output jg_tag_pay_t            rdata_o
);

  localparam int unsigned PayW = $bits(jg_tag_pay_t);
  localparam int unsigned IdxW = $clog2(NumTags);
  localparam int unsigned PadN = 2 ** SrcW;

  logic arb_valid;
  logic [SrcW-1:0] arb_idx;
  pay_req_t req_pad[PadN];

  // the RAM is driven from a request register
  logic req_valid_q;
  logic req_we_q;
  logic [IdxW-1:0] req_addr_q;
  logic [PayW-1:0] req_wdata_q;
  logic [SrcW-1:0] req_src_q;
  logic [1:0] rd_d;
  logic [SrcW-1:0] src_d[2];
  logic [PayW-1:0] ram_rdata;

  jg_tag_arb #(
      .N(N)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .ready_i(!hit_read_i),
      .valid_o(arb_valid),
      .gnt_o  (gnt_o),
      .idx_o  (arb_idx)
  );

  for (genvar i = 0; i < PadN; i++) begin : g_pad
    if (i < N) begin : g_req
      assign req_pad[i] = req_data_i[i];
    end else begin : g_none
      assign req_pad[i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_we_q    <= 1'b0;
    end else begin
      req_valid_q <= hit_read_i || arb_valid;
      req_we_q    <= !hit_read_i && req_pad[arb_idx].we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit_read_i) begin
      req_addr_q <= hit_idx_i[IdxW-1:0];
      req_src_q  <= hit_src_i;
    end else begin
      req_addr_q  <= req_pad[arb_idx].idx[IdxW-1:0];
      req_wdata_q <= req_pad[arb_idx].data;
      req_src_q   <= arb_idx;
    end
  end

  jg_ram_1rw #(
      .Depth(NumTags),
      .Width(PayW)
  ) u_ram (
      .clk_i(clk_i),
      .req_i(req_valid_q),
      .we_i(req_we_q),
      .addr_i(req_addr_q),
      .wdata_i(req_wdata_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_d <= '0;
    end else begin
      rd_d <= {rd_d[0], req_valid_q && !req_we_q};
    end
  end

  always_ff @(posedge clk_i) begin
    src_d[0] <= req_src_q;
    src_d[1] <= src_d[0];
  end

  always_comb begin
    rvalid_o = '0;
    for (int i = 0; i < N; i++) begin
      rvalid_o[i] = rd_d[1] && (src_d[1] == SrcW'(i));
    end
  end

  assign rdata_o = jg_tag_pay_t'(ram_rdata);

`ifndef SYNTHESIS
  a_src_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_q |-> int'(req_src_q) < N);
`endif

endmodule
