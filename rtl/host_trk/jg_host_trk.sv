module jg_host_trk
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type rd_req_t = jg_rd_req_t,
    parameter type rd_rsp_t = jg_rd_rsp_t,
    parameter type wr_req_t = jg_wr_req_t,
    parameter type wr_rsp_t = jg_wr_rsp_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         s_awvalid_i,
    output logic                         s_awready_o,
    input  logic         [  HostIdW-1:0] s_awid_i,
    input  logic         [HostAddrW-1:0] s_awaddr_i,
    input  logic         [          7:0] s_awlen_i,
    input  logic         [          2:0] s_awsize_i,
    input  logic         [          1:0] s_awburst_i,
    input  logic                         s_wvalid_i,
    output logic                         s_wready_o,
    input  logic         [    DataW-1:0] s_wdata_i,
    input  logic         [    StrbW-1:0] s_wstrb_i,
    input  logic                         s_wlast_i,
    output logic                         s_bvalid_o,
    input  logic                         s_bready_i,
    output logic         [  HostIdW-1:0] s_bid_o,
    output logic         [          1:0] s_bresp_o,
    input  logic                         s_arvalid_i,
    output logic                         s_arready_o,
    input  logic         [  HostIdW-1:0] s_arid_i,
    input  logic         [HostAddrW-1:0] s_araddr_i,
    input  logic         [          7:0] s_arlen_i,
    input  logic         [          2:0] s_arsize_i,
    input  logic         [          1:0] s_arburst_i,
    output logic                         s_rvalid_o,
    input  logic                         s_rready_i,
    output logic         [  HostIdW-1:0] s_rid_o,
    output logic         [    DataW-1:0] s_rdata_o,
    output logic         [          1:0] s_rresp_o,
    output logic                         s_rlast_o,
    // control
    input  logic                         enable_i,
    input  logic                         hold_i,
    input  logic                         park_i,
    output logic                         rd_idle_o,
    output logic                         wr_idle_o,
    // granule buffer
    output logic                         rd_req_valid_o,
    input  logic                         rd_req_ready_i,
    output rd_req_t                      rd_req_o,
    input  logic                         rd_rsp_valid_i,
    output logic                         rd_rsp_ready_o,
    input  rd_rsp_t                      rd_rsp_i,
    output logic         [Cfg.RdOutstanding-1:0] rd_head_o,
    output logic                         wr_req_valid_o,
    input  logic                         wr_req_ready_i,
    output wr_req_t                      wr_req_o,
    input  logic                         wr_rsp_valid_i,
    input  wr_rsp_t                      wr_rsp_i,
    output jg_stat_evt_t                 stat_o
);

  localparam int unsigned LineAddrW = GranuleW + LineIdxW;
  localparam int unsigned WrIdxW = $clog2(Cfg.WrOutstanding);
  localparam logic [2:0] LineSize = 3'd6;

  typedef struct packed {
    logic [HostIdW-1:0]   id;
    logic [LineAddrW-1:0] line;
    logic [7:0]           len;
    logic                 fake;
  } addr_t;

  // burst type and byte offset do not matter for single-line requests
  logic unused_fields;
  assign unused_fields = ^{s_awaddr_i[5:0], s_awburst_i, s_araddr_i[5:0], s_arburst_i};

  // ready only after reset has been released
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // address stages
  localparam int unsigned RdOpenW = $clog2(Cfg.RdOutstanding + 1);
  localparam int unsigned WrOpenW = $clog2(Cfg.WrOutstanding + 1);

  logic                rd_room;
  logic                wr_room;
  logic                rd_open_room;
  logic                wr_open_room;
  logic                r_answer;
  logic                b_answer;
  logic  [RdOpenW-1:0] rd_open_q;
  logic  [WrOpenW-1:0] wr_open_q;
  logic                ar_fire;
  logic                aw_fire;
  logic                ar_valid_q;
  logic                aw_valid_q;
  addr_t               ar_q;
  addr_t               aw_q;

  assign s_arready_o  = run_q && !hold_i && rd_room && rd_open_room;
  assign s_awready_o  = run_q && !hold_i && wr_room && wr_open_room;
  assign ar_fire      = s_arvalid_i && s_arready_o;
  assign aw_fire      = s_awvalid_i && s_awready_o;

  // requests accepted and not yet answered
  // An entry is freed when its answer enters the R or B output stage, not at the handshake, so
  // the entry counts alone would let a few more requests in than the host may have outstanding.
  assign r_answer     = s_rvalid_o && s_rready_i && s_rlast_o;
  assign b_answer     = s_bvalid_o && s_bready_i;
  assign rd_open_room = rd_open_q < RdOpenW'(Cfg.RdOutstanding);
  assign wr_open_room = wr_open_q < WrOpenW'(Cfg.WrOutstanding);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      rd_open_q <= rd_open_q + RdOpenW'(ar_fire) - RdOpenW'(r_answer);
      wr_open_q <= wr_open_q + WrOpenW'(aw_fire) - WrOpenW'(b_answer);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
    end else begin
      ar_valid_q <= ar_fire;
      aw_valid_q <= aw_fire;
    end
  end

  // a request that is malformed or arrives while disabled never reaches the buffer
  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      ar_q.id   <= s_arid_i;
      ar_q.line <= s_araddr_i[HostAddrW-1:6];
      ar_q.len  <= s_arlen_i;
      ar_q.fake <= (s_arlen_i != 8'd0) || (s_arsize_i != LineSize) || !enable_i;
    end
    if (aw_fire) begin
      aw_q.id   <= s_awid_i;
      aw_q.line <= s_awaddr_i[HostAddrW-1:6];
      aw_q.len  <= s_awlen_i;
      aw_q.fake <= (s_awlen_i != 8'd0) || (s_awsize_i != LineSize) || !enable_i;
    end
  end

  // hazards between the two queues
  logic                         ar_wait;
  logic [           WrIdxW-1:0] ar_wait_idx;
  logic [           WrIdxW-1:0] aw_slot;
  logic [           WrIdxW-1:0] wr_issue_idx;
  logic                         wr_issue_blocked;
  logic [Cfg.WrOutstanding-1:0] wr_clear;
  logic [Cfg.WrOutstanding-1:0] wr_cleared;
  logic                         rd_quiet;
  logic                         wr_idle;

  jg_host_trk_rd #(
      .Cfg(Cfg),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_rd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(ar_valid_q),
      .alloc_id_i(ar_q.id),
      .alloc_line_i(ar_q.line),
      .alloc_len_i(ar_q.len),
      .alloc_fake_i(ar_q.fake),
      .alloc_wait_i(ar_wait),
      .alloc_wait_idx_i(ar_wait_idx),
      .room_o(rd_room),
      .aw_valid_i(aw_valid_q && !aw_q.fake),
      .aw_line_i(aw_q.line),
      .aw_slot_i(aw_slot),
      .wr_issue_idx_i(wr_issue_idx),
      .wr_issue_blocked_o(wr_issue_blocked),
      .wr_clear_i(wr_clear),
      .wr_cleared_i(wr_cleared),
      .park_i(park_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o(rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready_o),
      .rd_rsp_i(rd_rsp_i),
      .rd_head_o(rd_head_o),
      .s_rvalid_o(s_rvalid_o),
      .s_rready_i(s_rready_i),
      .s_rid_o(s_rid_o),
      .s_rdata_o(s_rdata_o),
      .s_rresp_o(s_rresp_o),
      .s_rlast_o(s_rlast_o),
      .quiet_o(rd_quiet)
  );

  jg_host_trk_wr #(
      .Cfg(Cfg),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_wr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .run_i(run_q),
      .alloc_valid_i(aw_valid_q),
      .alloc_id_i(aw_q.id),
      .alloc_line_i(aw_q.line),
      .alloc_len_i(aw_q.len),
      .alloc_fake_i(aw_q.fake),
      .alloc_slot_o(aw_slot),
      .room_o(wr_room),
      .ar_fire_i(ar_fire),
      .ar_fire_line_i(s_araddr_i[HostAddrW-1:6]),
      .ar_valid_i(ar_valid_q && !ar_q.fake),
      .ar_wait_o(ar_wait),
      .ar_wait_idx_o(ar_wait_idx),
      .issue_idx_o(wr_issue_idx),
      .issue_blocked_i(wr_issue_blocked),
      .clear_o(wr_clear),
      .cleared_o(wr_cleared),
      .s_wvalid_i(s_wvalid_i),
      .s_wready_o(s_wready_o),
      .s_wdata_i(s_wdata_i),
      .s_wstrb_i(s_wstrb_i),
      .s_wlast_i(s_wlast_i),
      .s_bvalid_o(s_bvalid_o),
      .s_bready_i(s_bready_i),
      .s_bid_o(s_bid_o),
      .s_bresp_o(s_bresp_o),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o(wr_req_o),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i(wr_rsp_i),
      .idle_o(wr_idle)
  );

  // idle status for the drain, registered at the unit boundary
  // A request taken in this cycle already counts, so the registered flags are never late.
  // Reads parked behind a write count as idle, because that write is unanswered and keeps the
  // write flag low.
  logic rd_idle_q;
  logic wr_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idle_q <= 1'b1;
      wr_idle_q <= 1'b1;
    end else begin
      rd_idle_q <= rd_quiet && !ar_fire;
      wr_idle_q <= wr_idle && !aw_fire;
    end
  end

  assign rd_idle_o = rd_idle_q;
  assign wr_idle_o = wr_idle_q;

  // accepted requests, counted one cycle after the handshake
  always_comb begin
    stat_o         = '0;
    stat_o.host_rd = ar_valid_q;
    stat_o.host_wr = aw_valid_q;
  end

`ifndef SYNTHESIS
  // the reset level itself is the condition here
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !s_arready_o && !s_awready_o && !s_wready_o
    && !s_rvalid_o && !s_bvalid_o && !rd_req_valid_o && !wr_req_valid_o);
  /* verilator lint_on SYNCASYNCNET */
  a_ar_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    s_arvalid_i && !s_arready_o |=> s_arvalid_i);
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !s_arready_o && !s_awready_o);
  a_rd_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rd_open_q) + 32'(ar_fire) - 32'(r_answer) <= Cfg.RdOutstanding);
  a_wr_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wr_open_q) + 32'(aw_fire) - 32'(b_answer) <= Cfg.WrOutstanding);
  a_r_answer_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_answer |-> rd_open_q != '0);
  a_b_answer_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_answer |-> wr_open_q != '0);
  a_rd_entries_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(u_rd.used_q) + 32'(ar_valid_q) <= 32'(rd_open_q));
  a_wr_entries_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(u_wr.used_q) + 32'(aw_valid_q) <= 32'(wr_open_q));
`endif

endmodule
