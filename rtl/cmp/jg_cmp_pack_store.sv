module jg_cmp_pack_store
  import jg_cmp_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             open_i,
    input  logic                                             wslot_i,
    input  logic                                             piece_valid_i,
    input  logic             [          PieceBytes-1:0][7:0] piece_i,
    input  logic             [$clog2(PieceBytes+1)-1:0]      piece_len_i,
    input  logic                                             raw_write_i,
    input  logic             [   jg_pkg::ObufWordW-1:0]      copy_i,
    input  jg_pkg::jg_data_t                                 raw_line_i,
    input  logic                                             flush_i,
    input  logic                                             finish_i,
    input  logic                                             keep_i,
    input  jg_pkg::jg_len_t                                  len_i,
    output logic                                             any_free_o,
    output logic                                             free_slot_o,
    output logic             [               Slots-1:0]      handed_o,
    output logic             [                  PosW:0]      total_o,
    input  logic                                             rd_valid_i,
    input  logic             [   jg_pkg::ObufWordW-1:0]      rd_word_i,
    output jg_pkg::jg_data_t                                 rd_data_o,
    output jg_pkg::jg_len_t                                  rd_len_o,
    input  logic                                             release_i
);

  localparam int unsigned LineW = jg_pkg::DataW;
  localparam int unsigned WordIdxW = jg_pkg::ObufWordW;
  localparam int unsigned ObufDepth = Slots * jg_pkg::LinesPerGranule;
  localparam int unsigned FillW = $clog2(jg_pkg::LineBytes);
  localparam int unsigned PieceCountW = $clog2(PieceBytes + 1);
  localparam int unsigned TotalW = PosW + 1;

  // output buffer slots: one being written, the others handed to the tag unit in order
  logic [Slots-1:0]                   used_q;
  logic [Slots-1:0]                   handed_q;
  logic                               head_q;
  logic [Slots-1:0][jg_pkg::LenW-1:0] length_q;
  logic                               free_slot;
  logic                               any_free;

  assign any_free  = (used_q != '1);
  assign free_slot = used_q[0];

  // staging line
  logic [  WordIdxW-1:0]      word_q;
  logic [     FillW-1:0]      fill_q;
  logic [StageBytes-1:0][7:0] stage_q;
  logic [    TotalW-1:0]      total_q;
  logic [StageBytes-1:0][7:0] stage_n;
  logic [       FillW:0]      fill_sum;
  logic                       line_full;

  assign fill_sum  = (FillW + 1)'(fill_q) + (FillW + 1)'(piece_len_i);
  assign line_full = piece_valid_i && fill_sum[FillW];

  always_comb begin
    stage_n = stage_q;
    for (int i = 0; i < PieceBytes; i++) begin
      if (PieceCountW'(i) < piece_len_i) begin
        stage_n[int'(fill_q)+i] = piece_i[i];
      end
    end
  end

  // buffer writes
  logic                         obuf_we;
  logic [$clog2(ObufDepth)-1:0] obuf_waddr;
  logic [            LineW-1:0] obuf_wdata;

  // the raw copy wins over a last piece of the same granule, which it overwrites anyway
  logic                         flush_write;

  assign flush_write = flush_i && (fill_q != '0);

  always_comb begin
    obuf_we    = 1'b0;
    obuf_waddr = {wslot_i, word_q};
    obuf_wdata = stage_n[jg_pkg::LineBytes-1:0];
    if (raw_write_i) begin
      obuf_we    = 1'b1;
      obuf_waddr = {wslot_i, copy_i};
      obuf_wdata = raw_line_i;
    end else if (line_full) begin
      obuf_we = 1'b1;
    end else if (flush_write) begin
      obuf_we    = 1'b1;
      obuf_wdata = stage_q[jg_pkg::LineBytes-1:0];
    end
  end

  jg_ram_1r1w #(
      .Depth(ObufDepth),
      .Width(LineW)
  ) u_obuf (
      .clk_i  (clk_i),
      .re_i   (rd_valid_i),
      .raddr_i({head_q, rd_word_i}),
      .rdata_o(rd_data_o),
      .we_i   (obuf_we),
      .waddr_i(obuf_waddr),
      .wdata_i(obuf_wdata)
  );

  assign rd_len_o = length_q[head_q];

  // staging bytes and the block length, cleared when a granule opens
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      fill_q  <= '0;
      stage_q <= '0;
      total_q <= '0;
    end else if (open_i) begin
      word_q  <= '0;
      fill_q  <= '0;
      stage_q <= '0;
      total_q <= '0;
    end else if (piece_valid_i) begin
      fill_q  <= fill_sum[FillW-1:0];
      total_q <= total_q + TotalW'(piece_len_i);
      if (fill_sum[FillW]) begin
        stage_q <= {{jg_pkg::LineBytes{8'h00}}, stage_n[StageBytes-1:jg_pkg::LineBytes]};
        word_q  <= word_q + 1'b1;
      end else begin
        stage_q <= stage_n;
      end
    end
  end

  // output buffer ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      handed_q <= '0;
      head_q   <= 1'b0;
      length_q <= '0;
    end else begin
      if (open_i) begin
        used_q[free_slot] <= 1'b1;
      end
      if (finish_i) begin
        if (keep_i) begin
          handed_q[wslot_i] <= 1'b1;
          length_q[wslot_i] <= len_i;
          if (handed_q == '0) begin
            head_q <= wslot_i;
          end
        end else begin
          used_q[wslot_i] <= 1'b0;
        end
      end
      if (release_i) begin
        used_q[head_q]   <= 1'b0;
        handed_q[head_q] <= 1'b0;
        head_q           <= !head_q;
      end
    end
  end

  assign any_free_o  = any_free;
  assign free_slot_o = free_slot;
  assign handed_o    = handed_q;
  assign total_o     = total_q;

`ifndef SYNTHESIS
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> handed_q[head_q]);
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> handed_q[head_q]);
`endif

endmodule
