module jg_host_trk_props
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type rd_req_t = jg_rd_req_t,
    parameter type rd_rsp_t = jg_rd_rsp_t,
    parameter type wr_req_t = jg_wr_req_t,
    parameter type wr_rsp_t = jg_wr_rsp_t,
    parameter int unsigned LineW = 2,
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

  // Reads are told apart by their line, so the environment keeps at most one read of a line
  // outstanding, and the buffer returns the line address as read data. Writes are kept in a ring
  // in AW order, which is also the order of the buffer requests and of B.
  localparam int unsigned Lines = 2 ** LineW;
  localparam int unsigned LineAddrW = GranuleW + LineIdxW;
  localparam int unsigned AgeW = $clog2(((RdBound > WrBound) ? RdBound : WrBound) + 2);
  localparam int unsigned RdSlots = Cfg.RdOutstanding;
  localparam int unsigned WrSlots = Cfg.WrOutstanding;
  localparam int unsigned RdSlotIdxW = $clog2(RdSlots);
  localparam int unsigned RingW = $clog2(WrSlots);

  typedef logic [LineW-1:0] line_t;
  typedef logic [RingW-1:0] ring_t;

  function automatic ring_t ring_next(ring_t index);
    return (index == RingW'(WrSlots - 1)) ? '0 : index + 1'b1;
  endfunction

  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic r_done;
  logic b_fire;
  logic rd_req_fire;
  logic wr_req_fire;

  assign ar_fire     = s_arvalid_i && s_arready_o;
  assign aw_fire     = s_awvalid_i && s_awready_o;
  assign r_fire      = s_rvalid_o && s_rready_i;
  assign r_done      = r_fire && s_rlast_o;
  assign b_fire      = s_bvalid_o && s_bready_i;
  assign rd_req_fire = rd_req_valid_o && rd_req_ready_i;
  assign wr_req_fire = wr_req_valid_o && wr_req_ready_i;

  // request lines, and whether they fit the lines tracked here
  line_t ar_line;
  line_t aw_line;
  line_t rd_line;
  line_t wr_line;
  line_t r_line;
  logic  rd_line_fits;
  logic  wr_line_fits;
  logic  r_data_fits;

  assign ar_line      = s_araddr_i[6+:LineW];
  assign aw_line      = s_awaddr_i[6+:LineW];
  assign rd_line      = rd_req_o.line[LineW-1:0];
  assign wr_line      = wr_req_o.line[LineW-1:0];
  assign r_line       = s_rdata_o[LineW-1:0];
  assign rd_line_fits = {rd_req_o.granule, rd_req_o.line} == LineAddrW'(rd_line);
  assign wr_line_fits = {wr_req_o.granule, wr_req_o.line} == LineAddrW'(wr_line);
  assign r_data_fits  = s_rdata_o == DataW'(r_line);

  // shadow of accepted reads, one per line
  logic  [  Lines-1:0] rd_out_q;
  logic  [  Lines-1:0] rd_issued_q;
  logic  [  Lines-1:0] rd_answered_q;
  logic  [HostIdW-1:0] rd_id_q       [  Lines];
  logic  [  Lines-1:0] rd_before_q   [  Lines];
  logic  [WrSlots-1:0] rd_after_wr_q [  Lines];
  logic  [   AgeW-1:0] rd_age_q      [  Lines];
  line_t               slot_line_q   [RdSlots];

  // shadow of accepted writes in AW order
  ring_t               wr_head_q;
  ring_t               wr_issue_q;
  ring_t               wr_tail_q;
  logic  [WrSlots-1:0] wr_out_q;
  logic  [WrSlots-1:0] wr_answered_q;
  line_t               wr_line_q     [WrSlots];
  logic  [HostIdW-1:0] wr_id_q       [WrSlots];
  logic  [  Lines-1:0] wr_after_rd_q [WrSlots];
  logic  [   AgeW-1:0] wr_age_q      [WrSlots];
  ring_t               slot_ring_q   [WrSlots];

  // reads and writes that leave in this cycle
  // An AR and an AW in one cycle: the read is the older.
  logic  [  Lines-1:0] rd_leave;
  logic  [WrSlots-1:0] wr_leave;
  logic  [  Lines-1:0] rd_kept;
  logic  [WrSlots-1:0] wr_kept;

  always_comb begin
    rd_leave = '0;
    wr_leave = '0;
    if (r_done) rd_leave[r_line] = 1'b1;
    if (b_fire) wr_leave[wr_head_q] = 1'b1;
  end

  assign rd_kept = rd_out_q & ~rd_leave;
  assign wr_kept = wr_out_q & ~wr_leave;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q      <= '0;
      rd_issued_q   <= '0;
      rd_answered_q <= '0;
      wr_head_q     <= '0;
      wr_issue_q    <= '0;
      wr_tail_q     <= '0;
      wr_out_q      <= '0;
      wr_answered_q <= '0;
      for (int i = 0; i < Lines; i++) begin
        rd_id_q[i]       <= '0;
        rd_before_q[i]   <= '0;
        rd_after_wr_q[i] <= '0;
        rd_age_q[i]      <= '0;
      end
      for (int i = 0; i < RdSlots; i++) begin
        slot_line_q[i] <= '0;
      end
      for (int i = 0; i < WrSlots; i++) begin
        wr_line_q[i]     <= '0;
        wr_id_q[i]       <= '0;
        wr_after_rd_q[i] <= '0;
        wr_age_q[i]      <= '0;
        slot_ring_q[i]   <= '0;
      end
    end else begin
      // ages
      for (int i = 0; i < Lines; i++) begin
        if (rd_out_q[i] && (32'(rd_age_q[i]) <= RdBound)) rd_age_q[i] <= rd_age_q[i] + 1'b1;
      end
      for (int i = 0; i < WrSlots; i++) begin
        if (wr_out_q[i] && (32'(wr_age_q[i]) <= WrBound)) wr_age_q[i] <= wr_age_q[i] + 1'b1;
      end

      // retire, and forget the order against what retires
      rd_out_q <= rd_kept;
      wr_out_q <= wr_kept;
      for (int i = 0; i < Lines; i++) begin
        rd_before_q[i]   <= rd_before_q[i] & ~rd_leave;
        rd_after_wr_q[i] <= rd_after_wr_q[i] & ~wr_leave;
      end
      for (int i = 0; i < WrSlots; i++) begin
        wr_after_rd_q[i] <= wr_after_rd_q[i] & ~rd_leave;
      end
      if (b_fire) wr_head_q <= ring_next(wr_head_q);

      // accept
      if (ar_fire) begin
        rd_out_q[ar_line]      <= 1'b1;
        rd_issued_q[ar_line]   <= 1'b0;
        rd_answered_q[ar_line] <= 1'b0;
        rd_id_q[ar_line]       <= s_arid_i;
        rd_before_q[ar_line]   <= rd_kept;
        rd_after_wr_q[ar_line] <= wr_kept;
        rd_age_q[ar_line]      <= '0;
      end
      if (aw_fire) begin
        wr_tail_q                <= ring_next(wr_tail_q);
        wr_out_q[wr_tail_q]      <= 1'b1;
        wr_answered_q[wr_tail_q] <= 1'b0;
        wr_line_q[wr_tail_q]     <= aw_line;
        wr_id_q[wr_tail_q]       <= s_awid_i;
        wr_after_rd_q[wr_tail_q] <= rd_kept | (ar_fire ? Lines'(1) << ar_line : '0);
        wr_age_q[wr_tail_q]      <= '0;
      end

      // buffer requests and answers
      if (rd_req_fire) begin
        rd_issued_q[rd_line]                    <= 1'b1;
        slot_line_q[RdSlotIdxW'(rd_req_o.slot)] <= rd_line;
      end
      if (rd_rsp_valid_i) begin
        rd_answered_q[slot_line_q[RdSlotIdxW'(rd_rsp_i.slot)]] <= 1'b1;
      end
      if (wr_req_fire) begin
        wr_issue_q                         <= ring_next(wr_issue_q);
        slot_ring_q[RingW'(wr_req_o.slot)] <= wr_issue_q;
      end
      if (wr_rsp_valid_i) begin
        wr_answered_q[slot_ring_q[RingW'(wr_rsp_i.slot)]] <= 1'b1;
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
    raw_clear     = 1'b1;
    r_in_id_order = 1'b1;
    rd_in_time    = 1'b1;
    wr_in_time    = 1'b1;
    for (int i = 0; i < WrSlots; i++) begin
      if (rd_after_wr_q[rd_line][i] && wr_out_q[i] && !wr_answered_q[i]
          && (wr_line_q[i] == rd_line)) begin
        raw_clear = 1'b0;
      end
      if (wr_out_q[i] && (32'(wr_age_q[i]) >= WrBound)) wr_in_time = 1'b0;
    end
    for (int i = 0; i < Lines; i++) begin
      if (rd_before_q[r_line][i] && rd_out_q[i] && (rd_id_q[i] == s_rid_o)) r_in_id_order = 1'b0;
      if (rd_out_q[i] && (32'(rd_age_q[i]) >= RdBound)) rd_in_time = 1'b0;
    end
  end

  assign read_lines_unique = !rd_out_q[ar_line];
  assign rd_known = rd_line_fits && rd_out_q[rd_line] && !rd_issued_q[rd_line];
  assign war_clear = !(wr_after_rd_q[wr_issue_q][wr_line] && rd_out_q[wr_line]
      && !rd_answered_q[wr_line]);
  assign wr_in_order = wr_line_fits && wr_out_q[wr_issue_q] && (wr_line_q[wr_issue_q] == wr_line);
  assign r_known = r_data_fits && rd_out_q[r_line] && (rd_id_q[r_line] == s_rid_o);
  assign b_in_order = wr_out_q[wr_head_q] && (s_bid_o == wr_id_q[wr_head_q]);

`ifdef COVER
  // reachability of the cases that the order checks look for
  logic raw_waited;
  logic war_waited;
  logic same_id_pending;
  logic other_id_overtaken;

  always_comb begin
    raw_waited         = 1'b0;
    same_id_pending    = 1'b0;
    other_id_overtaken = 1'b0;
    for (int i = 0; i < WrSlots; i++) begin
      if (rd_after_wr_q[rd_line][i] && wr_out_q[i] && (wr_line_q[i] == rd_line)) begin
        raw_waited = 1'b1;
      end
    end
    for (int i = 0; i < Lines; i++) begin
      if (rd_out_q[i] && (line_t'(i) != r_line) && (rd_id_q[i] == s_rid_o)) begin
        same_id_pending = 1'b1;
      end
      if (rd_before_q[r_line][i] && rd_out_q[i] && (rd_id_q[i] != s_rid_o)) begin
        other_id_overtaken = 1'b1;
      end
    end
  end

  assign war_waited = wr_after_rd_q[wr_issue_q][wr_line] && rd_out_q[wr_line];

  c_read_behind_write :
  cover property (@(posedge clk_i) rst_ni && rd_req_fire && raw_waited);
  c_write_behind_read :
  cover property (@(posedge clk_i) rst_ni && wr_req_fire && war_waited);
  c_r_same_id_pending :
  cover property (@(posedge clk_i) rst_ni && r_done && same_id_pending);
  c_r_overtakes :
  cover property (@(posedge clk_i) rst_ni && r_done && other_id_overtaken);
  c_b_behind_b :
  cover property (@(posedge clk_i) rst_ni && b_fire && (wr_out_q == '1));
`endif

`ifdef FORMAL
  m_read_lines_unique :
  assume property (@(posedge clk_i) !rst_ni || !s_arvalid_i || read_lines_unique);

  // The progress task takes the order checks as proved by the order task.
`ifdef FORMAL_PROGRESS
  m_rd_known :
  assume property (@(posedge clk_i) !rst_ni || !rd_req_valid_o || rd_known);
  m_raw_clear :
  assume property (@(posedge clk_i) !rst_ni || !rd_req_valid_o || raw_clear);
  m_war_clear :
  assume property (@(posedge clk_i) !rst_ni || !wr_req_valid_o || war_clear);
  m_wr_in_order :
  assume property (@(posedge clk_i) !rst_ni || !wr_req_valid_o || wr_in_order);
  m_r_known :
  assume property (@(posedge clk_i) !rst_ni || !s_rvalid_o || r_known);
  m_r_in_id_order :
  assume property (@(posedge clk_i) !rst_ni || !s_rvalid_o || r_in_id_order);
  m_b_in_order :
  assume property (@(posedge clk_i) !rst_ni || !s_bvalid_o || b_in_order);
`else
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
`ifndef FORMAL_ORDER
  a_rd_in_time :
  assert property (@(posedge clk_i) !rst_ni || rd_in_time);
  a_wr_in_time :
  assert property (@(posedge clk_i) !rst_ni || wr_in_time);
`endif
`else
  a_read_lines_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_arvalid_i |-> read_lines_unique);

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
    ) |-> ##[1:RdBound] r_done && (r_line == line);
  endproperty

  property p_wr_in_time;
    logic [HostIdW-1:0] id;
    @(posedge clk_i) disable iff (!rst_ni) (aw_fire,
    id = s_awid_i
    ) |-> ##[1:WrBound] b_fire && (s_bid_o == id);
  endproperty

  a_rd_in_time :
  assert property (p_rd_in_time);
  a_wr_in_time :
  assert property (p_wr_in_time);
`endif

endmodule
