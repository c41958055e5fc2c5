module jg_host_trk_props
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type rd_req_t = jg_rd_req_t,
    parameter type rd_rsp_t = jg_rd_rsp_t,
    parameter type wr_req_t = jg_wr_req_t,
    parameter type wr_rsp_t = jg_wr_rsp_t,
    parameter int unsigned SeqW = 4,
    parameter int unsigned RdBound = 32,
    parameter int unsigned WrBound = 32
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    s_awvalid_i,
    input logic                    s_awready_o,
    input logic    [  HostIdW-1:0] s_awid_i,
    input logic    [HostAddrW-1:0] s_awaddr_i,
    input logic                    s_bvalid_o,
    input logic                    s_bready_i,
    input logic    [  HostIdW-1:0] s_bid_o,
    input logic                    s_arvalid_i,
    input logic                    s_arready_o,
    input logic    [  HostIdW-1:0] s_arid_i,
    input logic    [HostAddrW-1:0] s_araddr_i,
    input logic                    s_rvalid_o,
    input logic                    s_rready_i,
    input logic    [  HostIdW-1:0] s_rid_o,
    input logic    [    DataW-1:0] s_rdata_o,
    input logic                    s_rlast_o,
    input logic                    rd_req_valid_o,
    input logic                    rd_req_ready_i,
    input rd_req_t                 rd_req_o,
    input logic                    rd_rsp_valid_i,
    input rd_rsp_t                 rd_rsp_i,
    input logic                    wr_req_valid_o,
    input logic                    wr_req_ready_i,
    input wr_req_t                 wr_req_o,
    input logic                    wr_rsp_valid_i,
    input wr_rsp_t                 wr_rsp_i
);

  // Requests are tracked by their order of acceptance. Reads are told apart by their line, so the
  // environment keeps at most one read of a line outstanding, and the buffer returns the line
  // address as read data. The AW ID carries the AW order for the B check.
  localparam int unsigned Window = 2 ** SeqW;
  localparam int unsigned LineAddrW = GranuleW + LineIdxW;
  localparam int unsigned AgeW = $clog2(((RdBound > WrBound) ? RdBound : WrBound) + 2);
  localparam int unsigned RdSlots = Cfg.RdOutstanding;
  localparam int unsigned WrSlots = Cfg.WrOutstanding;
  localparam int unsigned RdSlotIdxW = $clog2(RdSlots);
  localparam int unsigned WrSlotIdxW = $clog2(WrSlots);

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [LineAddrW-1:0] line_t;

  function automatic logic older(seq_t first, seq_t mark);
    return seq_t'(mark - first - 1'b1) < seq_t'(Window / 2);
  endfunction

  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic b_fire;
  logic rd_req_fire;
  logic wr_req_fire;

  assign ar_fire = s_arvalid_i && s_arready_o;
  assign aw_fire = s_awvalid_i && s_awready_o;
  assign r_fire = s_rvalid_o && s_rready_i;
  assign b_fire = s_bvalid_o && s_bready_i;
  assign rd_req_fire = rd_req_valid_o && rd_req_ready_i;
  assign wr_req_fire = wr_req_valid_o && wr_req_ready_i;

  // shadow of accepted reads
  seq_t                ar_seq_q;
  logic  [ Window-1:0] ar_out_q;
  logic  [ Window-1:0] ar_issued_q;
  logic  [ Window-1:0] ar_answered_q;
  logic  [HostIdW-1:0] ar_id_q       [ Window];
  line_t               ar_line_q     [ Window];
  seq_t                ar_mark_q     [ Window];
  logic  [   AgeW-1:0] ar_age_q      [ Window];
  seq_t                slot_seq_q    [RdSlots];

  // shadow of accepted writes, which reach the buffer and B in AW order
  seq_t                aw_seq_q;
  seq_t                aw_issue_q;
  seq_t                aw_head_q;
  logic  [ Window-1:0] aw_out_q;
  logic  [ Window-1:0] aw_answered_q;
  line_t               aw_line_q     [ Window];
  seq_t                aw_mark_q     [ Window];
  logic  [   AgeW-1:0] aw_age_q      [ Window];
  seq_t                wslot_seq_q   [WrSlots];

  line_t               ar_line;
  line_t               aw_line;
  line_t               rd_line;
  line_t               wr_line;
  line_t               r_line;

  assign ar_line = s_araddr_i[HostAddrW-1:6];
  assign aw_line = s_awaddr_i[HostAddrW-1:6];
  assign rd_line = {rd_req_o.granule, rd_req_o.line};
  assign wr_line = {wr_req_o.granule, wr_req_o.line};
  assign r_line  = s_rdata_o[LineAddrW-1:0];

  // the read that a buffer request or an R beat belongs to
  logic [Window-1:0] rd_match;
  logic [Window-1:0] r_match;
  seq_t              rd_seq;
  seq_t              r_seq;

  always_comb begin
    rd_seq = '0;
    r_seq  = '0;
    for (int i = 0; i < Window; i++) begin
      rd_match[i] = ar_out_q[i] && !ar_issued_q[i] && (ar_line_q[i] == rd_line);
      r_match[i]  = ar_out_q[i] && (ar_line_q[i] == r_line);
      if (rd_match[i]) rd_seq = seq_t'(i);
      if (r_match[i]) r_seq = seq_t'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_seq_q      <= '0;
      ar_out_q      <= '0;
      ar_issued_q   <= '0;
      ar_answered_q <= '0;
      aw_seq_q      <= '0;
      aw_issue_q    <= '0;
      aw_head_q     <= '0;
      aw_out_q      <= '0;
      aw_answered_q <= '0;
      for (int i = 0; i < Window; i++) begin
        ar_id_q[i]   <= '0;
        ar_line_q[i] <= '0;
        ar_mark_q[i] <= '0;
        ar_age_q[i]  <= '0;
        aw_line_q[i] <= '0;
        aw_mark_q[i] <= '0;
        aw_age_q[i]  <= '0;
      end
      for (int i = 0; i < RdSlots; i++) begin
        slot_seq_q[i] <= '0;
      end
      for (int i = 0; i < WrSlots; i++) begin
        wslot_seq_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Window; i++) begin
        if (ar_out_q[i] && (ar_age_q[i] <= AgeW'(RdBound))) begin
          ar_age_q[i] <= ar_age_q[i] + 1'b1;
        end
        if (aw_out_q[i] && (aw_age_q[i] <= AgeW'(WrBound))) begin
          aw_age_q[i] <= aw_age_q[i] + 1'b1;
        end
      end

      // an AR and an AW in one cycle: the read is the older
      if (ar_fire) begin
        ar_seq_q                <= ar_seq_q + 1'b1;
        ar_out_q[ar_seq_q]      <= 1'b1;
        ar_issued_q[ar_seq_q]   <= 1'b0;
        ar_answered_q[ar_seq_q] <= 1'b0;
        ar_id_q[ar_seq_q]       <= s_arid_i;
        ar_line_q[ar_seq_q]     <= ar_line;
        ar_mark_q[ar_seq_q]     <= aw_seq_q;
        ar_age_q[ar_seq_q]      <= '0;
      end
      if (aw_fire) begin
        aw_seq_q                <= aw_seq_q + 1'b1;
        aw_out_q[aw_seq_q]      <= 1'b1;
        aw_answered_q[aw_seq_q] <= 1'b0;
        aw_line_q[aw_seq_q]     <= aw_line;
        aw_mark_q[aw_seq_q]     <= ar_seq_q + seq_t'(ar_fire);
        aw_age_q[aw_seq_q]      <= '0;
      end

      if (rd_req_fire) begin
        ar_issued_q[rd_seq] <= 1'b1;
        slot_seq_q[RdSlotIdxW'(rd_req_o.slot)] <= rd_seq;
      end
      if (rd_rsp_valid_i) begin
        ar_answered_q[slot_seq_q[RdSlotIdxW'(rd_rsp_i.slot)]] <= 1'b1;
      end
      if (r_fire && s_rlast_o) begin
        ar_out_q[r_seq] <= 1'b0;
      end

      if (wr_req_fire) begin
        aw_issue_q                              <= aw_issue_q + 1'b1;
        wslot_seq_q[WrSlotIdxW'(wr_req_o.slot)] <= aw_issue_q;
      end
      if (wr_rsp_valid_i) begin
        aw_answered_q[wslot_seq_q[WrSlotIdxW'(wr_rsp_i.slot)]] <= 1'b1;
      end
      if (b_fire) begin
        aw_head_q           <= aw_head_q + 1'b1;
        aw_out_q[aw_head_q] <= 1'b0;
      end
    end
  end

  // checks over the shadow
  logic read_lines_unique;
  logic rd_known;
  logic raw_clear;
  logic war_clear;
  logic wr_in_order;
  logic r_known;
  logic r_in_id_order;
  logic b_in_order;
  logic rd_in_time;
  logic wr_in_time;

  always_comb begin
    read_lines_unique = 1'b1;
    raw_clear         = 1'b1;
    war_clear         = 1'b1;
    r_in_id_order     = 1'b1;
    rd_in_time        = 1'b1;
    wr_in_time        = 1'b1;
    for (int i = 0; i < Window; i++) begin
      if (ar_out_q[i] && (ar_line_q[i] == ar_line)) read_lines_unique = 1'b0;
      if (aw_out_q[i] && !aw_answered_q[i] && (aw_line_q[i] == rd_line) && older(
              seq_t'(i), ar_mark_q[rd_seq]
          )) begin
        raw_clear = 1'b0;
      end
      if (ar_out_q[i] && !ar_answered_q[i] && (ar_line_q[i] == wr_line) && older(
              seq_t'(i), aw_mark_q[aw_issue_q]
          )) begin
        war_clear = 1'b0;
      end
      if (ar_out_q[i] && (ar_id_q[i] == s_rid_o) && older(seq_t'(i), r_seq)) begin
        r_in_id_order = 1'b0;
      end
      if (ar_out_q[i] && (32'(ar_age_q[i]) >= RdBound)) rd_in_time = 1'b0;
      if (aw_out_q[i] && (32'(aw_age_q[i]) >= WrBound)) wr_in_time = 1'b0;
    end
  end

  assign rd_known = rd_match != '0;
  assign wr_in_order = aw_out_q[aw_issue_q] && (aw_line_q[aw_issue_q] == wr_line);
  assign r_known = (r_match != '0) && (ar_id_q[r_seq] == s_rid_o);
  assign b_in_order = aw_out_q[aw_head_q] && (s_bid_o[SeqW-1:0] == aw_head_q);

`ifdef FORMAL
  m_read_lines_unique :
  assume property (@(posedge clk_i) !rst_ni || !s_arvalid_i || read_lines_unique);
  m_aw_id_is_order :
  assume property (@(posedge clk_i) !rst_ni || !s_awvalid_i || (s_awid_i == HostIdW'(aw_seq_q)));

  // The progress task proves the two time bounds alone, because the order checks make every
  // cycle of depth far harder for the solver.
`ifndef FORMAL_PROGRESS
  a_rd_known :
  assert property (@(posedge clk_i) !rst_ni || !rd_req_valid_o || rd_known);
  a_raw_clear :
  assert property (@(posedge clk_i) !rst_ni || !rd_req_valid_o || raw_clear);
  a_war_clear :
  assert property (@(posedge clk_i) !rst_ni || !wr_req_valid_o || war_clear);
  a_wr_in_order :
  assert property (@(posedge clk_i) !rst_ni || !wr_req_valid_o || wr_in_order);
  a_r_known :
  assert property (@(posedge clk_i) !rst_ni || !s_rvalid_o || r_known);
  a_r_in_id_order :
  assert property (@(posedge clk_i) !rst_ni || !s_rvalid_o || r_in_id_order);
  a_b_in_order :
  assert property (@(posedge clk_i) !rst_ni || !s_bvalid_o || b_in_order);
`endif
  a_rd_in_time :
  assert property (@(posedge clk_i) !rst_ni || rd_in_time);
  a_wr_in_time :
  assert property (@(posedge clk_i) !rst_ni || wr_in_time);
`else
  a_read_lines_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_arvalid_i |-> read_lines_unique);
  a_aw_id_is_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_awvalid_i |-> s_awid_i == HostIdW'(aw_seq_q));

  a_rd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> rd_known);
  a_raw_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> raw_clear);
  a_war_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_valid_o |-> war_clear);
  a_wr_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_valid_o |-> wr_in_order);
  a_r_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_rvalid_o |-> r_known);
  a_r_in_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_rvalid_o |-> r_in_id_order);
  a_b_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_bvalid_o |-> b_in_order);
  property p_rd_in_time;
    line_t line;
    @(posedge clk_i) disable iff (!rst_ni) (ar_fire,
    line = ar_line
    ) |-> ##[1:RdBound] r_fire && s_rlast_o && (r_line == line);
  endproperty

  property p_wr_in_time;
    seq_t seq;
    @(posedge clk_i) disable iff (!rst_ni) (aw_fire,
    seq = aw_seq_q
    ) |-> ##[1:WrBound] b_fire && (s_bid_o[SeqW-1:0] == seq);
  endproperty

  a_rd_in_time :
  assert property (p_rd_in_time);
  a_wr_in_time :
  assert property (p_wr_in_time);
`endif

endmodule
