module jg_stt
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type req_t = jg_stt_req_t,
    parameter type rsp_t = jg_stt_rsp_t,
    parameter type mreq_t = jg_mreq_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter type mrdata_t = jg_mrdata_t,
    parameter type mnt_t = jg_mnt_req_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  jg_regs_t     regs_i,
    // lookups and updates from the tag unit
    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  req_t         req_i,
    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output rsp_t         rsp_o,
    // DRAM client
    output logic         mreq_valid_o,
    input  logic         mreq_ready_i,
    output mreq_t        mreq_o,
    output logic         mw_valid_o,
    input  logic         mw_ready_i,
    output mwdata_t      mw_o,
    input  logic         mr_valid_i,
    output logic         mr_ready_o,
    input  mrdata_t      mr_i,
    input  logic         mb_valid_i,
    input  logic         mb_err_i,
    // maintenance
    input  logic         mnt_valid_i,
    output logic         mnt_ready_o,
    input  mnt_t         mnt_i,
    output logic         mnt_done_o,
    // status
    output logic         busy_o,
    output jg_stat_evt_t stat_o,
    output logic         err_valid_o,
    output jg_err_t      err_o
);

  localparam int unsigned Sets = Cfg.SttSets;
  localparam int unsigned Ways = Cfg.SttWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned LineW = GranuleW - 2;
  localparam int unsigned EntryW = 128;
  localparam int unsigned EntriesPerLine = 4;
  localparam int unsigned NumMshr = Cfg.SttMissMax + 2;
  localparam int unsigned MshrW = $clog2(NumMshr);
  localparam int unsigned OrderDepth = 1 << MshrW;
  localparam int unsigned ParkDepth = 16;
  localparam int unsigned ParkW = $clog2(ParkDepth);
  localparam int unsigned RspDepth = 8;
  localparam int unsigned ReqQDepth = 8;
  localparam int unsigned MwDepth = 4;
  localparam int unsigned FillDepth = 2;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned ReqQCountW = $clog2(ReqQDepth + 1);
  localparam int unsigned MwCountW = $clog2(MwDepth + 1);
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);

  typedef logic [LineW-1:0] line_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [MshrW-1:0] mshr_t;

  // entry arrays, one per entry of a line so an update needs no read
  logic          [EntriesPerLine-1:0] data_req;
  logic                               data_we;
  logic          [     SetW+WayW-1:0] data_addr;
  jg_stt_entry_t                      data_wdata[EntriesPerLine];
  jg_stt_entry_t                      data_rdata[EntriesPerLine];

  for (genvar e = 0; e < EntriesPerLine; e++) begin : g_entry
    jg_ram_1rw #(
        .Depth(Sets * Ways),
        .Width(EntryW)
    ) u_data (
        .clk_i(clk_i),
        .req_i(data_req[e]),
        .we_i(data_we),
        .addr_i(data_addr),
        .wdata_i(data_wdata[e]),
        .rdata_o(data_rdata[e])
    );
  end

  // boundary registers: requests and fills come in, and responses and DRAM requests leave,
  // through jg_skid
  logic    in_req_valid;
  logic    in_req_ready;
  req_t    in_req;
  logic    in_mr_valid;
  logic    in_mr_ready;
  mrdata_t in_mr;
  logic    out_rsp_valid;
  logic    out_rsp_ready;
  rsp_t    out_rsp;
  logic    out_mreq_valid;
  logic    out_mreq_ready;
  mreq_t   out_mreq;
  logic    out_mw_valid;
  logic    out_mw_ready;
  mwdata_t out_mw;

  jg_skid #(
      .T(req_t)
  ) u_req_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(req_valid_i),
      .in_ready_o(req_ready_o),
      .in_data_i(req_i),
      .out_valid_o(in_req_valid),
      .out_ready_i(in_req_ready),
      .out_data_o(in_req)
  );

  jg_skid #(
      .T(mrdata_t)
  ) u_mr_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(mr_valid_i),
      .in_ready_o(mr_ready_o),
      .in_data_i(mr_i),
      .out_valid_o(in_mr_valid),
      .out_ready_i(in_mr_ready),
      .out_data_o(in_mr)
  );

  jg_skid #(
      .T(rsp_t)
  ) u_rsp_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(out_rsp_valid),
      .in_ready_o(out_rsp_ready),
      .in_data_i(out_rsp),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o(rsp_o)
  );

  jg_skid #(
      .T(mreq_t)
  ) u_mreq_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(out_mreq_valid),
      .in_ready_o(out_mreq_ready),
      .in_data_i(out_mreq),
      .out_valid_o(mreq_valid_o),
      .out_ready_i(mreq_ready_i),
      .out_data_o(mreq_o)
  );

  jg_skid #(
      .T(mwdata_t)
  ) u_mw_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(out_mw_valid),
      .in_ready_o(out_mw_ready),
      .in_data_i(out_mw),
      .out_valid_o(mw_valid_o),
      .out_ready_i(mw_ready_i),
      .out_data_o(mw_o)
  );

  // queues
  logic                                mq_push;
  mreq_t                               mq_data;
  logic                                mq_push_q;
  mreq_t                               mq_data_q;
  logic     [                     3:0] mq_mask_q;
  logic                                mq_slot;
  logic                                mq_slot_q;
  logic                                mq_push_ready;
  logic     [          ReqQCountW-1:0] mq_count;
  logic                                order_push_ready;
  logic                                order_valid;
  mshr_t                               order_head;
  logic     [$clog2(OrderDepth+1)-1:0] unused_order_count;
  logic                                fill_valid;
  mrdata_t                             fill_head;
  logic                                fill_pop;
  logic     [          FillCountW-1:0] fill_count;
  logic                                mw_push;
  mwdata_t                             mw_data;
  logic                                mw_push_ready;
  logic     [            MwCountW-1:0] mw_count;
  logic                                rsp_push;
  rsp_t                                rsp_data;
  logic                                rsp_push_ready;
  logic     [           RspCountW-1:0] rsp_count;

  // room for the ops of stages 0 to 3
  logic                                mq_room;
  logic                                mw_room;
  logic                                rsp_room;

  // miss tracking
  line_t                               s3_line;
  set_t                                s3_set;
  logic                                mshr_match;
  mshr_t                               mshr_match_idx;
  logic                                mshr_alloc;
  mshr_t                               mshr_alloc_idx;
  logic     [                 MshrW:0] mshr_free;
  logic                                park;
  mshr_t                               park_idx;
  park_t                               park_data;
  logic     [                 ParkW:0] park_free;
  logic                                replay_valid;
  mshr_t                               replay_idx;
  park_t                               replay_data;
  logic                                replay_failed;
  logic                                replay_pop;
  logic                                replay_done;
  logic                                replay_last;
  logic                                replay_none;
  logic                                drop_init;
  logic                                refill_alloc;
  mshr_t                               refill_idx;
  logic                                refill_pending;
  jg_data_t                            bypass_line;
  jg_data_t                            spare_line;
  jg_data_t                            slot_line          [SttSlots];
  logic                                fill_done;
  logic                                fill_failed;
  logic     [                WayW-1:0] fill_way;
  line_t                               install_line;
  line_t                               replay_line;
  logic     [                Ways-1:0] pin_ways;
  logic     [             NumMshr-1:0] mshr_active;
  logic     [               MshrW-1:0] s3_mshr;

  assign s3_set = s3_line[SetW-1:0];

  // pipeline and maintenance
  logic              s0_valid;
  logic              s1_valid;
  logic              s2_valid;
  logic              s3_valid;
  logic              s4_valid;
  logic              s5_valid;
  logic              install_wr;
  logic              fill_retry;
  logic              s4_next_valid;
  out_t              s4_next;
  logic        [1:0] s3_idx;
  logic              rd_issue;
  logic              rsp_release;
  logic              miss;
  logic              install_err;
  logic              pick_scan;
  logic              pick_zero;
  logic              s3_flush;
  logic              s3_scan_done;
  logic              flush_scan;
  logic              drop_scan;
  logic              zero_issue;
  logic              hold_requests;
  logic              scan_busy;
  set_t              scan_set;
  jg_granule_t       zero_granule;
  logic              writes_idle;
  logic              writes_out;
  logic              bresp_valid;
  bresp_t            bresp;
  logic              bresp_pop;
  logic        [3:0] mq_mask;
  logic              give_up;
  logic              lost;
  logic              step_next;

  jg_stt_mshr #(
      .NumMshr(NumMshr),
      .ParkDepth(ParkDepth),
      .LineW(LineW),
      .SetW(SetW),
      .Ways(Ways),
      .park_t(park_t)
  ) u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_line_i(s3_line),
      .match_o(mshr_match),
      .match_idx_o(mshr_match_idx),
      .alloc_i(mshr_alloc),
      .alloc_line_i(s3_line),
      .alloc_idx_o(mshr_alloc_idx),
      .free_count_o(mshr_free),
      .park_i(park),
      .park_idx_i(park_idx),
      .park_data_i(park_data),
      .park_free_o(park_free),
      .replay_valid_o(replay_valid),
      .replay_idx_o(replay_idx),
      .replay_data_o(replay_data),
      .replay_failed_o(replay_failed),
      .replay_line_o(replay_line),
      .replay_pop_i(replay_pop),
      .replay_done_i(replay_done),
      .replay_done_idx_i(s3_mshr),
      .replay_last_o(replay_last),
      .replay_none_o(replay_none),
      .fill_i(fill_done),
      .fill_idx_i(s3_mshr),
      .fill_failed_i(fill_failed),
      .fill_way_i(fill_way),
      .install_idx_i(order_head),
      .install_line_o(install_line),
      .pin_set_i(s3_set),
      .pin_ways_o(pin_ways),
      .active_o(mshr_active)
  );

  // line requests enter the queue a cycle after stage 3, off its path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mq_push_q <= 1'b0;
    end else begin
      mq_push_q <= mq_push;
    end
  end

  always_ff @(posedge clk_i) begin
    mq_data_q <= mq_data;
    mq_mask_q <= mq_mask;
    mq_slot_q <= mq_slot;
  end

  // the MSHR of a line read is queued beside its request, a cycle after stage 3
  logic  order_push_q;
  mshr_t order_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_push_q <= 1'b0;
    end else begin
      order_push_q <= mshr_alloc || fill_retry;
    end
  end

  always_ff @(posedge clk_i) begin
    order_data_q <= fill_retry ? s3_mshr : mshr_alloc_idx;
  end

  // DRAM request queue keeps line reads and writes in program order
  jg_fifo #(
      .T(mreq_t),
      .Depth(ReqQDepth)
  ) u_mq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mq_push_q),
      .push_ready_o(mq_push_ready),
      .push_data_i(mq_data_q),
      .pop_valid_o(out_mreq_valid),
      .pop_ready_i(out_mreq_ready),
      .pop_data_o(out_mreq),
      .count_o(mq_count)
  );

  // fills return in request order, so the MSHR of each is queued beside the reads
  jg_fifo #(
      .T(mshr_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(order_push_q),
      .push_ready_o(order_push_ready),
      .push_data_i(order_data_q),
      .pop_valid_o(order_valid),
      .pop_ready_i(fill_pop),
      .pop_data_o(order_head),
      .count_o(unused_order_count)
  );

  jg_fifo #(
      .T(mrdata_t),
      .Depth(FillDepth)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(in_mr_valid),
      .push_ready_o(in_mr_ready),
      .push_data_i(in_mr),
      .pop_valid_o(fill_valid),
      .pop_ready_i(fill_pop),
      .pop_data_o(fill_head),
      .count_o(fill_count)
  );

  jg_fifo #(
      .T(mwdata_t),
      .Depth(MwDepth)
  ) u_mw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mw_push),
      .push_ready_o(mw_push_ready),
      .push_data_i(mw_data),
      .pop_valid_o(out_mw_valid),
      .pop_ready_i(out_mw_ready),
      .pop_data_o(out_mw),
      .count_o(mw_count)
  );

  jg_fifo #(
      .T(rsp_t),
      .Depth(RspDepth)
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rsp_push),
      .push_ready_o(rsp_push_ready),
      .push_data_i(rsp_data),
      .pop_valid_o(out_rsp_valid),
      .pop_ready_i(out_rsp_ready),
      .pop_data_o(out_rsp),
      .count_o(rsp_count)
  );

  jg_stt_lookup #(
      .Cfg(Cfg),
      .req_t(req_t),
      .mreq_t(mreq_t),
      .mrdata_t(mrdata_t)
  ) u_lookup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .stt_base_i(regs_i.stt_base),
      .req_valid_i(in_req_valid),
      .req_ready_o(in_req_ready),
      .req_i(in_req),
      .mq_room_i(mq_room),
      .mw_room_i(mw_room),
      .rsp_room_i(rsp_room),
      .fill_valid_i(fill_valid),
      .fill_head_i(fill_head),
      .order_valid_i(order_valid),
      .order_head_i(order_head),
      .fill_pop_o(fill_pop),
      .mshr_match_i(mshr_match),
      .mshr_match_idx_i(mshr_match_idx),
      .mshr_alloc_o(mshr_alloc),
      .mshr_alloc_idx_i(mshr_alloc_idx),
      .mshr_free_i(mshr_free),
      .park_o(park),
      .park_idx_o(park_idx),
      .park_data_o(park_data),
      .park_free_i(park_free),
      .replay_valid_i(replay_valid),
      .replay_idx_i(replay_idx),
      .replay_data_i(replay_data),
      .replay_failed_i(replay_failed),
      .replay_last_i(replay_last),
      .replay_none_i(replay_none),
      .replay_line_i(replay_line),
      .replay_pop_o(replay_pop),
      .replay_done_o(replay_done),
      .s3_mshr_o(s3_mshr),
      .fill_done_o(fill_done),
      .fill_failed_o(fill_failed),
      .fill_retry_o(fill_retry),
      .fill_way_o(fill_way),
      .install_line_i(install_line),
      .pin_ways_i(pin_ways),
      .s3_line_o(s3_line),
      .flush_scan_i(flush_scan),
      .drop_scan_i(drop_scan),
      .drop_init_i(drop_init),
      .zero_issue_i(zero_issue),
      .hold_requests_i(hold_requests),
      .scan_busy_i(scan_busy),
      .scan_set_i(scan_set),
      .zero_granule_i(zero_granule),
      .bresp_valid_i(bresp_valid),
      .bresp_i(bresp),
      .bresp_pop_o(bresp_pop),
      .pick_scan_o(pick_scan),
      .pick_zero_o(pick_zero),
      .s3_flush_o(s3_flush),
      .s3_scan_done_o(s3_scan_done),
      .refill_alloc_o(refill_alloc),
      .refill_idx_o(refill_idx),
      .refill_pending_o(refill_pending),
      .s0_valid_o(s0_valid),
      .s1_valid_o(s1_valid),
      .s2_valid_o(s2_valid),
      .s3_valid_o(s3_valid),
      .install_wr_o(install_wr),
      .data_req_o(data_req),
      .data_we_o(data_we),
      .data_addr_o(data_addr),
      .data_wdata_o(data_wdata),
      .mq_push_o(mq_push),
      .mq_data_o(mq_data),
      .mq_mask_o(mq_mask),
      .mq_slot_o(mq_slot),
      .s4_next_valid_o(s4_next_valid),
      .s4_next_o(s4_next),
      .s3_idx_o(s3_idx),
      .bypass_line_o(bypass_line),
      .spare_line_o(spare_line),
      .slot_line_o(slot_line),
      .rd_issue_o(rd_issue),
      .rsp_release_o(rsp_release),
      .miss_o(miss),
      .install_err_o(install_err),
      .give_up_o(give_up),
      .lost_o(lost)
  );

  jg_stt_out #(
      .rsp_t(rsp_t),
      .mwdata_t(mwdata_t),
      .RspDepth(RspDepth),
      .ReqQDepth(ReqQDepth),
      .MwDepth(MwDepth),
      .LineW(LineW)
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s4_next_valid_i(s4_next_valid),
      .s4_next_i(s4_next),
      .s3_idx_i(s3_idx),
      .data_rdata_i(data_rdata),
      .bypass_line_i(bypass_line),
      .spare_line_i(spare_line),
      .slot_line_i(slot_line),
      .s4_valid_o(s4_valid),
      .s5_valid_o(s5_valid),
      .rsp_push_o(rsp_push),
      .rsp_data_o(rsp_data),
      .mw_push_o(mw_push),
      .mw_data_o(mw_data),
      .rd_issue_i(rd_issue),
      .rsp_release_i(rsp_release),
      .rsp_pop_i(out_rsp_valid && out_rsp_ready),
      .mq_write_i(mq_push_q && mq_data_q.we),
      .mq_write_sent_i(mreq_valid_o && mreq_ready_i && mreq_o.we),
      .mw_pop_i(out_mw_valid && out_mw_ready),
      .mb_valid_i(mb_valid_i),
      .mb_err_i(mb_err_i),
      .mq_write_line_i(mq_data_q.addr[LineW+5:6]),
      .mq_write_mask_i(mq_mask_q),
      .mq_write_slot_i(mq_slot_q),
      .mq_count_i(mq_count),
      .mq_room_o(mq_room),
      .mw_room_o(mw_room),
      .rsp_room_o(rsp_room),
      .writes_idle_o(writes_idle),
      .writes_out_o(writes_out),
      .bresp_valid_o(bresp_valid),
      .bresp_o(bresp),
      .bresp_pop_i(bresp_pop)
  );

  jg_stt_maint #(
      .Cfg  (Cfg),
      .mnt_t(mnt_t)
  ) u_maint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready_o),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done_o),
      .step_next_o(step_next),
      .mshr_active_i(mshr_active),
      .mshr_alloc_i(mshr_alloc),
      .mshr_alloc_idx_i(mshr_alloc_idx),
      .pick_scan_i(pick_scan),
      .pick_zero_i(pick_zero),
      .s0_valid_i(s0_valid),
      .s1_valid_i(s1_valid),
      .s2_valid_i(s2_valid),
      .s3_valid_i(s3_valid),
      .s3_flush_i(s3_flush),
      .s3_scan_done_i(s3_scan_done),
      .s3_set_i(s3_set),
      .s4_valid_i(s4_valid),
      .s5_valid_i(s5_valid),
      .fill_valid_i(fill_valid),
      .writes_idle_i(writes_idle),
      .write_err_i(mb_valid_i && mb_err_i),
      .bresp_idle_i(!bresp_valid),
      .refill_alloc_i(refill_alloc),
      .refill_idx_i(refill_idx),
      .refill_pending_i(refill_pending),
      .flush_scan_o(flush_scan),
      .drop_scan_o(drop_scan),
      .drop_init_o(drop_init),
      .zero_issue_o(zero_issue),
      .hold_requests_o(hold_requests),
      .scan_busy_o(scan_busy),
      .scan_set_o(scan_set),
      .zero_granule_o(zero_granule)
  );

  // status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
      stat_o      <= '0;
    end else begin
      err_valid_o     <= install_err || give_up || lost;
      err_o.code      <= lost ? ErrSttLost : give_up ? ErrDramWrite : ErrSttRead;
      err_o.addr      <= (DramAddrW + 1)'({regs_i.stt_base, s3_line, 6'h00});
      stat_o          <= '0;
      stat_o.stt_miss <= miss;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b0;
    end else begin
      busy_o <= in_req_valid || mq_push_q || s0_valid || s1_valid || s2_valid || s3_valid || s4_valid || s5_valid ||
                install_wr || (mshr_active != '0) || out_mreq_valid || mreq_valid_o ||
                out_mw_valid || mw_valid_o || out_rsp_valid || rsp_valid_o || in_mr_valid ||
                fill_valid || writes_out || bresp_valid || step_next || refill_pending;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{fill_count, mw_count, rsp_count, rsp_push_ready, mw_push_ready,
                         mq_push_ready, order_push_ready, regs_i.enable,
                         regs_i.cg_force, regs_i.data_first, regs_i.data_last, regs_i.wm_low,
                         regs_i.wm_crit, regs_i.gen_period, regs_i.sba_low};

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> rsp_push_ready);
  a_mw_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mw_push |-> mw_push_ready);
  a_mq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mq_push_q |-> mq_push_ready);
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push_q |-> order_push_ready);
  a_miss_has_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc |-> mshr_free != '0);
  a_fill_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mr_valid_i |-> mr_i.last);
`endif

endmodule
