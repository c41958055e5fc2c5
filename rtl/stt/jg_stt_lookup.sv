module jg_stt_lookup
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type req_t = jg_stt_req_t,
    parameter type mreq_t = jg_mreq_t,
    parameter type mrdata_t = jg_mrdata_t,
    localparam int unsigned SetW = $clog2(Cfg.SttSets),
    localparam int unsigned WayW = $clog2(Cfg.SttWays),
    localparam int unsigned LineW = GranuleW - 2,
    localparam int unsigned NumMshr = Cfg.SttMissMax + 2,
    localparam int unsigned MshrW = $clog2(NumMshr),
    localparam int unsigned ParkW = $clog2(16),
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic          [               4:0] stt_base_i,
    input  logic                               req_valid_i,
    output logic                               req_ready_o,
    input  req_t                               req_i,
    // room in the queues for the ops of stages 0 to 3
    input  logic                               mq_room_i,
    input  logic                               mw_room_i,
    input  logic                               rsp_room_i,
    // line fills
    input  logic                               fill_valid_i,
    input  mrdata_t                            fill_head_i,
    input  logic                               order_valid_i,
    input  logic          [         MshrW-1:0] order_head_i,
    output logic                               fill_pop_o,
    // miss table
    input  logic                               mshr_match_i,
    input  logic          [         MshrW-1:0] mshr_match_idx_i,
    output logic                               mshr_alloc_o,
    input  logic          [         MshrW-1:0] mshr_alloc_idx_i,
    input  logic          [           MshrW:0] mshr_free_i,
    output logic                               park_o,
    output logic          [         MshrW-1:0] park_idx_o,
    output park_t                              park_data_o,
    input  logic          [           ParkW:0] park_free_i,
    input  logic                               replay_valid_i,
    input  logic          [         MshrW-1:0] replay_idx_i,
    input  park_t                              replay_data_i,
    input  logic                               replay_failed_i,
    input  logic                               replay_last_i,
    input  logic                               replay_none_i,
    input  logic          [         LineW-1:0] replay_line_i,
    output logic                               replay_pop_o,
    output logic                               replay_done_o,
    output logic          [         MshrW-1:0] s3_mshr_o,
    output logic                               fill_done_o,
    output logic                               fill_failed_o,
    output logic                               fill_retry_o,
    output logic          [          WayW-1:0] fill_way_o,
    input  logic          [         LineW-1:0] install_line_i,
    input  logic          [   Cfg.SttWays-1:0] pin_ways_i,
    output logic          [         LineW-1:0] s3_line_o,
    // maintenance
    input  logic                               flush_scan_i,
    input  logic                               drop_scan_i,
    input  logic                               drop_init_i,
    input  logic                               zero_issue_i,
    input  logic                               hold_requests_i,
    input  logic                               scan_busy_i,
    input  logic          [          SetW-1:0] scan_set_i,
    input  jg_granule_t                        zero_granule_i,
    // B responses of line writes
    input  logic                               bresp_valid_i,
    input  bresp_t                             bresp_i,
    output logic                               bresp_pop_o,
    output logic                               pick_scan_o,
    output logic                               pick_zero_o,
    output logic                               s3_flush_o,
    output logic                               s3_scan_done_o,
    output logic                               refill_alloc_o,
    output logic          [         MshrW-1:0] refill_idx_o,
    output logic                               refill_pending_o,
    // pipeline state
    output logic                               s0_valid_o,
    output logic                               s1_valid_o,
    output logic                               s2_valid_o,
    output logic                               s3_valid_o,
    output logic                               install_wr_o,
    // entry arrays
    output logic          [EntriesPerLine-1:0] data_req_o,
    output logic                               data_we_o,
    output logic          [     SetW+WayW-1:0] data_addr_o,
    output jg_stt_entry_t                      data_wdata_o    [EntriesPerLine],
    // DRAM line requests
    output logic                               mq_push_o,
    output mreq_t                              mq_data_o,
    output logic          [EntriesPerLine-1:0] mq_mask_o,
    output logic                               mq_slot_o,
    // stage 4
    output logic                               s4_next_valid_o,
    output out_t                               s4_next_o,
    output logic          [               1:0] s3_idx_o,
    output jg_data_t                           bypass_line_o,
    output jg_data_t                           spare_line_o,
    output jg_data_t                           slot_line_o     [      SttSlots],
    // credits and events
    output logic                               rd_issue_o,
    output logic                               rsp_release_o,
    output logic                               miss_o,
    output logic                               install_err_o,
    output logic                               give_up_o,
    output logic                               lost_o
);

  localparam int unsigned Sets = Cfg.SttSets;
  localparam int unsigned Ways = Cfg.SttWays;
  localparam int unsigned TagW = LineW - SetW;

  typedef logic [LineW-1:0] line_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [MshrW-1:0] mshr_t;

  // An entry with its lost bit set differs from DRAM in a way that cannot be repaired. If it is
  // dirty it holds an update that DRAM never took and reads as poisoned, else it is unknown.
  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    logic [EntriesPerLine-1:0] dirty;
    logic [EntriesPerLine-1:0] lost;
    logic                      writing;
    logic [1:0]                fails;
  } way_t;

  typedef way_t [Ways-1:0] row_t;

  typedef struct packed {
    op_kind_e             kind;
    logic                 replay;
    logic                 failed;
    mshr_t                mshr;
    logic [SttReqIdW-1:0] id;
    jg_granule_t          granule;
    jg_stt_entry_t        entry;
  } op_t;

  op_t         s0_op;
  logic        pick_refill;
  logic        s3_valid_q;
  op_t         s3_op_q;
  row_t        s3_row;
  line_t       s3_line;
  tag_t        s3_tag;
  logic  [1:0] s3_idx;
  logic        fwd1_used;
  logic        fwd2_used;
  logic        tag_we;
  set_t        tag_waddr;
  row_t        tag_wdata;

  assign s3_line = s3_op_q.granule[GranuleW-1:2];
  assign s3_tag  = s3_line[LineW-1:SetW];
  assign s3_idx  = s3_op_q.granule[1:0];

  // ways of the set
  logic          [          Ways-1:0] hit_vec;
  logic                               hit;
  logic          [          WayW-1:0] hit_way;
  logic          [EntriesPerLine-1:0] hit_dirty;
  logic          [EntriesPerLine-1:0] hit_lost;
  logic                               hit_writing;
  logic          [               1:0] hit_fails;
  logic          [EntriesPerLine-1:0] hit_unknown;
  logic                               entry_unknown;
  logic          [          Ways-1:0] dirty_vec;
  logic          [          WayW-1:0] dirty_way;
  logic                               dirty_more;
  logic          [          Ways-1:0] writing_vec;
  logic          [          Ways-1:0] incomplete_vec;
  tag_t                               incomplete_tag;
  logic          [               1:0] incomplete_idx;
  logic          [          WayW-1:0] install_way;
  logic                               install_found;
  logic          [          WayW-1:0] clean_way;
  logic                               clean_found;
  logic                               install_stuck;
  logic          [          Ways-1:0] way_skip;
  logic          [          Ways-1:0] way_sent;

  // spare line and refused-line slots
  spare_t                             spare;
  spare_next_t                        spare_next;
  logic                               slot_bypass_room;
  logic                               slot_pending;
  slot_t                              slot;
  slot_act_t                          slot_act;
  logic          [      SttSlots-1:0] slot_skip;
  logic          [      SttSlots-1:0] slot_sent;
  jg_data_t                           merged_line;

  // bypass, refill and install state
  logic                               bypass_active_q;
  mshr_t                              bypass_mshr_q;
  line_t                              bypass_at_q;
  logic          [EntriesPerLine-1:0] bypass_written;
  jg_stt_entry_t                      bypass_entry;
  logic                               bypass_write_ahead;
  logic                               bypass_start;
  logic                               bypass_write;
  logic                               s3_bypass;
  logic                               refill_need;
  logic                               refill_more;
  logic                               refill_post;
  logic                               refill_valid_q;
  jg_granule_t                        refill_granule_q;
  logic                               retried;
  logic                               install_write;
  logic                               install_pop;
  logic                               install_wr_q;
  logic                               install_done;
  logic          [EntriesPerLine-1:0] data_req_d;
  logic                               data_we_d;
  logic          [     SetW+WayW-1:0] data_addr_d;

  jg_stt_pick #(
      .op_t (op_t),
      .req_t(req_t),
      .LineW(LineW),
      .SetW (SetW),
      .MshrW(MshrW)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i(req_i),
      .mq_room_i(mq_room_i),
      .mw_room_i(mw_room_i),
      .rsp_room_i(rsp_room_i),
      .fill_valid_i(fill_valid_i),
      .order_valid_i(order_valid_i),
      .order_head_i(order_head_i),
      .install_line_i(install_line_i),
      .mshr_free_i(mshr_free_i),
      .park_free_i(park_free_i),
      .replay_valid_i(replay_valid_i),
      .replay_idx_i(replay_idx_i),
      .replay_data_i(replay_data_i),
      .replay_failed_i(replay_failed_i),
      .replay_line_i(replay_line_i),
      .replay_pop_o(replay_pop_o),
      .refill_valid_i(refill_valid_q),
      .refill_granule_i(refill_granule_q),
      .flush_scan_i(flush_scan_i),
      .drop_scan_i(drop_scan_i),
      .drop_init_i(drop_init_i),
      .zero_issue_i(zero_issue_i),
      .hold_requests_i(hold_requests_i),
      .scan_busy_i(scan_busy_i),
      .scan_set_i(scan_set_i),
      .zero_granule_i(zero_granule_i),
      .bresp_valid_i(bresp_valid_i),
      .bresp_i(bresp_i),
      .bresp_pop_o(bresp_pop_o),
      .bypass_active_i(bypass_active_q),
      .bypass_mshr_i(bypass_mshr_q),
      .bypass_write_ahead_i(bypass_write_ahead),
      .slot_bypass_room_i(slot_bypass_room),
      .slot_pending_i(slot_pending),
      .install_done_i(install_done),
      .s0_valid_o(s0_valid_o),
      .s0_op_o(s0_op),
      .pick_scan_o(pick_scan_o),
      .pick_zero_o(pick_zero_o),
      .pick_refill_o(pick_refill),
      .rd_issue_o(rd_issue_o)
  );

  jg_stt_tags #(
      .op_t (op_t),
      .row_t(row_t),
      .Sets (Sets)
  ) u_stages (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s0_valid_i(s0_valid_o),
      .s0_op_i(s0_op),
      .s1_valid_o(s1_valid_o),
      .s2_valid_o(s2_valid_o),
      .s3_valid_o(s3_valid_q),
      .s3_op_o(s3_op_q),
      .write_ahead_o(bypass_write_ahead),
      .s3_row_o(s3_row),
      .tag_we_i(tag_we),
      .tag_waddr_i(tag_waddr),
      .tag_wdata_i(tag_wdata),
      .fwd1_used_o(fwd1_used),
      .fwd2_used_o(fwd2_used)
  );

  jg_stt_ways #(
      .row_t(row_t),
      .Ways (Ways),
      .TagW (TagW)
  ) u_ways (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .row_i(s3_row),
      .tag_i(s3_tag),
      .idx_i(s3_idx),
      .pin_ways_i(pin_ways_i),
      .refill_skip_i(way_skip),
      .flush_sent_i(way_sent),
      .advance_i(s3_valid_q && (s3_op_q.kind == OpInstall)),
      .hit_o(hit),
      .hit_vec_o(hit_vec),
      .hit_way_o(hit_way),
      .hit_dirty_o(hit_dirty),
      .hit_lost_o(hit_lost),
      .hit_writing_o(hit_writing),
      .hit_fails_o(hit_fails),
      .hit_unknown_o(hit_unknown),
      .entry_unknown_o(entry_unknown),
      .dirty_vec_o(dirty_vec),
      .dirty_way_o(dirty_way),
      .dirty_more_o(dirty_more),
      .writing_vec_o(writing_vec),
      .incomplete_vec_o(incomplete_vec),
      .incomplete_tag_o(incomplete_tag),
      .incomplete_idx_o(incomplete_idx),
      .install_way_o(install_way),
      .install_found_o(install_found),
      .clean_way_o(clean_way),
      .clean_found_o(clean_found),
      .install_stuck_o(install_stuck)
  );

  jg_stt_slots #(
      .LineW(LineW),
      .SetW (SetW)
  ) u_slots (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bypass_line_i(bypass_at_q),
      .bypass_room_o(slot_bypass_room),
      .pending_o(slot_pending),
      .line_i(s3_line),
      .idx_i(s3_idx),
      .refill_skip_i(slot_skip),
      .flush_sent_i(slot_sent),
      .look_o(slot),
      .act_i(slot_act),
      .keep_entry_i(s3_op_q.entry),
      .fill_data_i(fill_head_i.data),
      .bresp_err_i(s3_op_q.failed),
      .bresp_mask_i(s3_op_q.entry[EntriesPerLine-1:0]),
      .slot_line_o(slot_line_o)
  );

  jg_stt_spare #(
      .LineW(LineW),
      .SetW (SetW),
      .MshrW(MshrW)
  ) u_spare (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_i(s3_line),
      .idx_i(s3_idx),
      .look_o(spare),
      .next_i(spare_next),
      .pin_i(!replay_none_i),
      .mshr_i(s3_op_q.mshr),
      .replay_i(s3_valid_q && s3_op_q.replay),
      .replay_last_i(replay_last_i),
      .fill_data_i(merged_line),
      .entry_i(s3_op_q.entry),
      .line_data_o(spare_line_o)
  );

  jg_stt_decide #(
      .op_t  (op_t),
      .row_t (row_t),
      .mreq_t(mreq_t),
      .Ways  (Ways),
      .LineW (LineW),
      .SetW  (SetW),
      .MshrW (MshrW)
  ) u_decide (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .stt_base_i(stt_base_i),
      .s3_valid_i(s3_valid_q),
      .s3_op_i(s3_op_q),
      .s3_row_i(s3_row),
      .hit_i(hit),
      .hit_way_i(hit_way),
      .hit_dirty_i(hit_dirty),
      .hit_lost_i(hit_lost),
      .hit_writing_i(hit_writing),
      .hit_fails_i(hit_fails),
      .hit_unknown_i(hit_unknown),
      .entry_unknown_i(entry_unknown),
      .dirty_vec_i(dirty_vec),
      .dirty_way_i(dirty_way),
      .dirty_more_i(dirty_more),
      .install_way_i(install_way),
      .install_found_i(install_found),
      .clean_way_i(clean_way),
      .clean_found_i(clean_found),
      .install_stuck_i(install_stuck),
      .flush_sent_ways_o(way_sent),
      .flush_sent_slots_o(slot_sent),
      .spare_i(spare),
      .spare_next_o(spare_next),
      .slot_i(slot),
      .slot_act_o(slot_act),
      .mshr_match_i(mshr_match_i),
      .mshr_match_idx_i(mshr_match_idx_i),
      .mshr_alloc_idx_i(mshr_alloc_idx_i),
      .mshr_alloc_o(mshr_alloc_o),
      .park_o(park_o),
      .park_idx_o(park_idx_o),
      .park_data_o(park_data_o),
      .replay_done_o(replay_done_o),
      .fill_err_i(fill_head_i.err),
      .retried_i(retried),
      .fill_done_o(fill_done_o),
      .fill_failed_o(fill_failed_o),
      .fill_retry_o(fill_retry_o),
      .fill_way_o(fill_way_o),
      .bypass_active_i(bypass_active_q),
      .bypass_mshr_i(bypass_mshr_q),
      .bypass_written_i(bypass_written),
      .bypass_entry_i(bypass_entry),
      .bypass_start_o(bypass_start),
      .bypass_write_o(bypass_write),
      .s3_bypass_o(s3_bypass),
      .refill_valid_i(refill_valid_q),
      .refill_need_i(refill_need),
      .refill_more_i(refill_more),
      .refill_post_o(refill_post),
      .refill_alloc_o(refill_alloc_o),
      .refill_idx_o(refill_idx_o),
      .tag_we_o(tag_we),
      .tag_waddr_o(tag_waddr),
      .tag_wdata_o(tag_wdata),
      .data_req_o(data_req_d),
      .data_we_o(data_we_d),
      .data_addr_o(data_addr_d),
      .install_write_o(install_write),
      .install_pop_o(install_pop),
      .mq_push_o(mq_push_o),
      .mq_data_o(mq_data_o),
      .mq_mask_o(mq_mask_o),
      .mq_slot_o(mq_slot_o),
      .s4_next_valid_o(s4_next_valid_o),
      .s4_next_o(s4_next_o),
      .s3_scan_done_o(s3_scan_done_o),
      .rsp_release_o(rsp_release_o),
      .miss_o(miss_o),
      .install_err_o(install_err_o),
      .give_up_o(give_up_o),
      .lost_o(lost_o)
  );

  jg_stt_port #(
      .op_t (op_t),
      .Ways (Ways),
      .LineW(LineW),
      .SetW (SetW),
      .MshrW(MshrW)
  ) u_port (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s3_valid_i(s3_valid_q),
      .s3_op_i(s3_op_q),
      .fill_data_i(fill_head_i.data),
      .bypass_start_i(bypass_start),
      .bypass_write_i(bypass_write),
      .s3_bypass_i(s3_bypass),
      .replay_last_i(replay_last_i),
      .replay_none_i(replay_none_i),
      .bypass_active_o(bypass_active_q),
      .bypass_mshr_o(bypass_mshr_q),
      .bypass_at_o(bypass_at_q),
      .bypass_written_o(bypass_written),
      .bypass_entry_o(bypass_entry),
      .bypass_line_o(bypass_line_o),
      .incomplete_vec_i(incomplete_vec),
      .incomplete_tag_i(incomplete_tag),
      .incomplete_idx_i(incomplete_idx),
      .spare_i(spare),
      .slot_i(slot),
      .scan_done_i(s3_scan_done_o),
      .refill_post_i(refill_post),
      .pick_refill_i(pick_refill),
      .way_skip_o(way_skip),
      .slot_skip_o(slot_skip),
      .refill_need_o(refill_need),
      .refill_more_o(refill_more),
      .refill_valid_o(refill_valid_q),
      .refill_granule_o(refill_granule_q),
      .mshr_alloc_i(mshr_alloc_o),
      .mshr_alloc_idx_i(mshr_alloc_idx_i),
      .fill_retry_i(fill_retry_o),
      .retried_o(retried),
      .install_write_i(install_write),
      .install_pop_i(install_pop),
      .data_req_i(data_req_d),
      .data_we_i(data_we_d),
      .data_addr_i(data_addr_d),
      .slot_line_i(slot_line_o),
      .install_wr_o(install_wr_q),
      .install_done_o(install_done),
      .data_req_o(data_req_o),
      .data_we_o(data_we_o),
      .data_addr_o(data_addr_o),
      .data_wdata_o(data_wdata_o),
      .merged_line_o(merged_line),
      .fill_pop_o(fill_pop_o)
  );

  assign s3_valid_o       = s3_valid_q;
  assign s3_line_o        = s3_line;
  assign s3_idx_o         = s3_idx;
  assign s3_mshr_o        = s3_op_q.mshr;
  assign s3_flush_o       = s3_valid_q && (s3_op_q.kind == OpFlush);
  assign install_wr_o     = install_wr_q;
  assign refill_pending_o = refill_valid_q;

  logic unused_bits;
  assign unused_bits = ^{fill_head_i.last};

`ifndef SYNTHESIS
  a_replay_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && s3_op_q.replay && !s3_bypass && (s3_op_q.kind inside {OpRead, OpWrite}) |->
    hit || spare.hit);
  a_spare_not_in_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q && spare.hit |-> !hit);
  a_bypass_fill_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_active_q |-> fill_valid_i);
  a_bypass_not_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_bypass |-> !hit && !spare.hit);
  a_slot_not_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (hit || spare.hit) |-> slot.line_held == '0);
  a_one_way_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> $onehot0(hit_vec));
  a_install_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_wr_q |-> !s3_valid_q);
  a_write_in_flight_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && install_found |-> !s3_row[install_way].writing);

  // cover points
  cp_forward_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q && fwd1_used);
  cp_forward_second :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q && fwd2_used && !fwd1_used);
  cp_install_present :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && hit && install_write);
  cp_victim_written_in_place :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && !hit && !install_found && clean_found);
  cp_install_waits_for_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && !hit && !install_found && (writing_vec != '0));
  cp_write_error_line_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpBresp) && s3_op_q.failed && hit && hit_writing);
  cp_write_give_up :
  cover property (@(posedge clk_i) disable iff (!rst_ni) give_up_o);
  cp_drop_keeps_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpDrop) && !s3_op_q.failed && (tag_wdata != '0));
  cp_install_spare :
  cover property (@(posedge clk_i) disable iff (!rst_ni) spare_next.take);
  cp_spare_written_in_place :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && install_stuck && spare.retry && !spare.hit &&
    !hit && !install_found);
  cp_spare_write_error_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpBresp) && s3_op_q.failed && spare.hit && spare.writing);
  cp_install_bypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_start);
  cp_bypass_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_bypass && (s3_op_q.kind == OpRead));
  cp_bypass_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_write);
  cp_install_stuck_fill_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && fill_retry_o && !hit && !spare.hit &&
    install_stuck);
  cp_bypass_failed_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_start && fill_head_i.err);
  cp_flush_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refill_post);
  cp_refill_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpRefill) && mshr_alloc_o);
  cp_fill_give_up_write_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpWrite) && s3_op_q.replay && s3_op_q.failed);

  a_zero_no_miss_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpZero) |-> !mshr_match_i);
`endif

endmodule
