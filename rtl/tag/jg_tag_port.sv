module jg_tag_port #(
    parameter int unsigned N = 2,
    parameter type T = logic,
    parameter bit Registered = 1'b1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  T             data_i [N],
    output logic [N-1:0] gnt_o,
    output logic         valid_o,
    input  logic         ready_i,
    output T             data_o
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned PadN = 2 ** IdxW;

  logic arb_valid;
  logic arb_ready;
  logic [IdxW-1:0] arb_idx;
  T data_pad[PadN];

  jg_tag_arb #(
      .N(N)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .ready_i(arb_ready),
      .valid_o(arb_valid),
      .gnt_o  (gnt_o),
      .idx_o  (arb_idx)
  );

  // unused codes of the winner index read zero
  for (genvar i = 0; i < PadN; i++) begin : g_pad
    if (i < N) begin : g_req
      assign data_pad[i] = data_i[i];
    end else begin : g_none
      assign data_pad[i] = T'('0);
    end
  end

  if (Registered) begin : g_skid
    jg_skid #(
        .T(T)
    ) u_skid (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(arb_valid),
        .in_ready_o(arb_ready),
        .in_data_i(data_pad[arb_idx]),
        .out_valid_o(valid_o),
        .out_ready_i(ready_i),
        .out_data_o(data_o)
    );
  end else begin : g_direct
    assign arb_ready = ready_i;
    assign valid_o   = arb_valid;
    assign data_o    = data_pad[arb_idx];
  end

endmodule
