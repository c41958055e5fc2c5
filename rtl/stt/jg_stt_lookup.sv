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
  localparam int unsigned EntryW = 128;
  // consecutive failed writes of a line before its entries are poisoned
  localparam int unsigned WriteTries = 3;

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

  function automatic logic [DramAddrW-1:0] line_addr(logic [4:0] base, line_t line);
    return {base, line, 6'h00};
  endfunction

  // stage 0 picks one op, and stages 1 to 3 read the tag row
  op_t s0_op;
  logic s3_valid_q;
  op_t s3_op_q;
  row_t s3_row;
  logic tag_we;
  set_t tag_waddr;
  row_t tag_wdata;
  logic fwd1_used;
  logic fwd2_used;
  logic bypass_active_q;
  mshr_t bypass_mshr_q;
  line_t bypass_at_q;
  logic bypass_write_ahead;
  logic slot_bypass_room;
  logic slot_pending;
  logic refill_valid_q;
  logic pick_refill;
  logic install_write;
  logic install_wr_q;
  logic install_done_q;
  jg_granule_t refill_granule_q;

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
      .install_done_i(install_wr_q || install_done_q),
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

  line_t s3_line;
  set_t  s3_set;
  tag_t  s3_tag;

  assign s3_line = s3_op_q.granule[GranuleW-1:2];
  assign s3_set  = s3_line[SetW-1:0];
  assign s3_tag  = s3_line[LineW-1:SetW];

  // stage 3: hit and victim in the ways of the set
  logic        [          Ways-1:0] hit_vec;
  logic                             hit;
  logic        [          WayW-1:0] hit_way;
  logic        [EntriesPerLine-1:0] hit_dirty;
  logic        [EntriesPerLine-1:0] hit_lost;
  logic                             hit_writing;
  logic        [               1:0] hit_fails;
  logic        [               1:0] s3_idx;
  logic        [EntriesPerLine-1:0] hit_unknown;
  logic                             entry_unknown;
  logic        [          Ways-1:0] dirty_vec;
  logic        [          WayW-1:0] dirty_way;
  logic                             dirty_more;
  logic        [          Ways-1:0] writing_vec;
  logic        [          WayW-1:0] install_way;
  logic                             install_found;
  logic        [          WayW-1:0] clean_way;
  logic                             clean_found;
  logic                             install_stuck;
  logic        [          Ways-1:0] incomplete_vec;
  tag_t                             incomplete_tag;
  logic        [               1:0] incomplete_idx;
  jg_granule_t                      incomplete_granule;

  assign s3_idx = s3_op_q.granule[1:0];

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

  // refused-line slots, and the fatal state once an update finds no slot
  logic          [  EntriesPerLine-1:0] bresp_mask;
  logic                                 slot_held;
  logic                                 slot_held_poison;
  jg_stt_entry_t                        slot_held_entry;
  logic                                 slot_room;
  logic                                 slot_flush_found;
  logic          [$clog2(SttSlots)-1:0] slot_flush_slot;
  line_t                                slot_flush_line;
  logic          [  EntriesPerLine-1:0] slot_flush_mask;
  logic          [  EntriesPerLine-1:0] slot_flush_poison;
  logic                                 slot_flush_more;
  logic                                 slot_keep;
  logic                                 slot_keep_write;
  logic                                 slot_keep_poison;
  logic                                 slot_release;
  logic          [  EntriesPerLine-1:0] slot_release_mask;
  logic                                 slot_flush_write;
  logic                                 slot_bresp;
  logic                                 slot_give_up;
  logic                                 slot_more;
  logic                                 fatal_q;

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
      .held_o(slot_held),
      .held_poison_o(slot_held_poison),
      .held_entry_o(slot_held_entry),
      .room_o(slot_room),
      .flush_found_o(slot_flush_found),
      .flush_slot_o(slot_flush_slot),
      .flush_line_o(slot_flush_line),
      .flush_mask_o(slot_flush_mask),
      .flush_poison_o(slot_flush_poison),
      .flush_more_o(slot_flush_more),
      .keep_i(slot_keep),
      .keep_write_i(slot_keep_write),
      .keep_poison_i(slot_keep_poison),
      .keep_entry_i(s3_op_q.entry),
      .release_i(slot_release),
      .release_mask_i(slot_release_mask),
      .flush_write_i(slot_flush_write),
      .bresp_i(slot_bresp),
      .bresp_err_i(s3_op_q.failed),
      .bresp_mask_i(bresp_mask),
      .give_up_o(slot_give_up),
      .slot_line_o(slot_line_o)
  );

  // stage 3 actions
  logic          [EntriesPerLine-1:0] install_mask;
  logic          [EntriesPerLine-1:0] data_req_d;
  logic                               data_we_d;
  logic          [     SetW+WayW-1:0] data_addr_d;
  logic          [EntriesPerLine-1:0] data_req_q;
  logic                               data_we_q;
  logic          [     SetW+WayW-1:0] data_addr_q;
  jg_stt_entry_t                      data_entry_q;
  logic                               install_pop;
  logic          [      2**MshrW-1:0] retried_q;
  logic                               s3_bypass;
  logic                               bypass_start;
  logic                               bypass_write;
  logic                               bypass_last_q;
  logic          [               2:0] bypass_line_q;
  logic                               bypass_pop;
  logic          [EntriesPerLine-1:0] bypass_written_q;
  jg_stt_entry_t                      bypass_entry_q   [EntriesPerLine];
  jg_stt_entry_t                      bypass_entry;
  jg_stt_entry_t                      read_entry;
  logic                               install_pop_q;
  logic                               refill_post;
  logic                               spare_take;
  logic                               spare_write;
  logic          [EntriesPerLine-1:0] spare_fill_mask;
  logic                               spare_valid_d;
  logic          [EntriesPerLine-1:0] spare_dirty_d;
  logic          [EntriesPerLine-1:0] spare_lost_d;
  logic                               spare_writing_d;
  logic          [               1:0] spare_fails_d;
  logic                               spare_more;
  logic                               spare_valid_q;
  logic                               spare_hit;
  logic                               spare_in_set;
  line_t                              spare_line_q;
  jg_stt_entry_t                      spare_entry;
  logic          [EntriesPerLine-1:0] spare_dirty_q;
  logic          [EntriesPerLine-1:0] spare_lost_q;
  logic          [EntriesPerLine-1:0] spare_unknown;
  logic                               spare_writing_q;
  logic          [               1:0] spare_fails_q;
  logic                               spare_writable;
  logic                               spare_incomplete;
  logic                               spare_free;
  logic                               spare_retry;
  logic                               spare_waits;

  jg_stt_spare #(
      .LineW(LineW),
      .SetW (SetW),
      .MshrW(MshrW)
  ) u_spare (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_i(s3_line),
      .idx_i(s3_idx),
      .valid_o(spare_valid_q),
      .hit_o(spare_hit),
      .in_set_o(spare_in_set),
      .line_o(spare_line_q),
      .entry_o(spare_entry),
      .dirty_o(spare_dirty_q),
      .lost_o(spare_lost_q),
      .unknown_o(spare_unknown),
      .writing_o(spare_writing_q),
      .fails_o(spare_fails_q),
      .writable_o(spare_writable),
      .incomplete_o(spare_incomplete),
      .free_o(spare_free),
      .retry_o(spare_retry),
      .waits_o(spare_waits),
      .valid_d_i(spare_valid_d),
      .dirty_d_i(spare_dirty_d),
      .lost_d_i(spare_lost_d),
      .writing_d_i(spare_writing_d),
      .fails_d_i(spare_fails_d),
      .take_i(spare_take),
      .mshr_i(s3_op_q.mshr),
      .replay_i(s3_valid_q && s3_op_q.replay),
      .replay_last_i(replay_last_i),
      .fill_mask_i(spare_fill_mask),
      .fill_data_i(fill_head_i.data),
      .write_i(spare_write),
      .entry_i(s3_op_q.entry),
      .line_data_o(spare_line_o)
  );

  // a way's line with updates beside unknown entries comes before the spare line's
  always_comb begin
    incomplete_granule = '0;
    if (spare_in_set && spare_incomplete) begin
      incomplete_granule[GranuleW-1:2] = spare_line_q;
      for (int e = EntriesPerLine - 1; e >= 0; e--) begin
        if (spare_unknown[e]) begin
          incomplete_granule[1:0] = 2'(e);
        end
      end
    end
    if (incomplete_vec != '0) begin
      incomplete_granule = {incomplete_tag, s3_set, incomplete_idx};
    end
  end

  assign spare_more = spare_in_set && ((spare_writing_q && (spare_dirty_q != '0)) ||
                                       (spare_writable && (dirty_vec != '0)));

  assign bresp_mask = s3_op_q.entry[EntriesPerLine-1:0];
  assign slot_more = slot_flush_more ||
                     (slot_flush_found && ((dirty_vec != '0) || (spare_in_set && spare_writable)));

  // only a FORMAT sends UnitZero, and it ends the fatal state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else if (lost_o) begin
      fatal_q <= 1'b1;
    end else if (s3_valid_q && (s3_op_q.kind == OpZero)) begin
      fatal_q <= 1'b0;
    end
  end
  assign s3_bypass = s3_valid_q && s3_op_q.replay && bypass_active_q &&
                     (s3_op_q.mshr == bypass_mshr_q);
  // The entry a read would take from flops is chosen from the compares alone, off the path of
  // the stage 3 decisions. Way reads ignore it.
  assign read_entry = slot_held ? slot_held_entry : spare_hit ? spare_entry : bypass_entry;
  assign bypass_entry = bypass_written_q[s3_idx] ? bypass_entry_q[s3_idx] :
                        jg_stt_entry_t'(fill_head_i.data[EntryW*s3_idx+:EntryW]);

  always_comb begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      bypass_line_o[EntryW*e+:EntryW] = bypass_written_q[e] ? bypass_entry_q[e] :
                                        fill_head_i.data[EntryW*e+:EntryW];
    end
  end

  always_comb begin
    tag_we = 1'b0;
    tag_waddr = s3_set;
    tag_wdata = s3_row;
    data_req_d = '0;
    data_we_d = 1'b0;
    data_addr_d = {s3_set, hit_way};
    mq_push_o = 1'b0;
    mq_data_o = '0;
    mq_mask_o = '0;
    mq_slot_o = 1'b0;
    slot_keep = 1'b0;
    slot_keep_write = 1'b0;
    slot_keep_poison = 1'b0;
    slot_release = 1'b0;
    slot_release_mask = EntriesPerLine'(1) << s3_idx;
    slot_flush_write = 1'b0;
    slot_bresp = 1'b0;
    lost_o = 1'b0;
    mshr_alloc_o = 1'b0;
    park_o = 1'b0;
    park_idx_o = mshr_match_idx_i;
    park_data_o = '{
        write: (s3_op_q.kind == OpWrite),
        id: s3_op_q.id,
        idx: s3_idx,
        entry: s3_op_q.entry
    };
    replay_done_o = 1'b0;
    fill_done_o = 1'b0;
    fill_failed_o = 1'b0;
    fill_way_o = install_way;
    install_write = 1'b0;
    install_mask = '1;
    install_pop = 1'b0;
    install_err_o = 1'b0;
    give_up_o = 1'b0;
    fill_retry_o = 1'b0;
    rsp_release_o = 1'b0;
    miss_o = 1'b0;
    s3_scan_done_o = 1'b0;
    s4_next_valid_o = 1'b0;
    s4_next_o = '{
        kind: OutNone,
        id: s3_op_q.id,
        granule: s3_op_q.granule,
        err: 1'b0,
        poison: '0,
        bypass: 1'b0,
        spare: 1'b0,
        refused: 1'b0,
        slot: slot_flush_slot,
        entry: read_entry
    };
    bypass_start = 1'b0;
    bypass_write = 1'b0;
    spare_take = 1'b0;
    spare_write = 1'b0;
    spare_fill_mask = '0;
    spare_valid_d = spare_valid_q;
    spare_dirty_d = spare_dirty_q;
    spare_lost_d = spare_lost_q;
    spare_writing_d = spare_writing_q;
    spare_fails_d = spare_fails_q;
    refill_alloc_o = 1'b0;
    refill_idx_o = mshr_alloc_idx_i;
    refill_post = 1'b0;

    if (s3_valid_q) begin
      case (s3_op_q.kind)
        OpRead, OpWrite: begin
          if (s3_op_q.replay) begin
            replay_done_o = 1'b1;
          end
          if (s3_bypass) begin
            // Each update goes to DRAM in a write of the whole line, fill and updates merged, and
            // stays in a slot until a write succeeds. After a failed fill it is kept poisoned.
            s4_next_o.bypass = 1'b1;
            if (s3_op_q.kind == OpRead) begin
              s4_next_valid_o = 1'b1;
              s4_next_o.kind  = OutRsp;
              s4_next_o.err   = s3_op_q.failed && !bypass_written_q[s3_idx];
            end else begin
              slot_keep = 1'b1;
              lost_o    = !slot_room;
              if (s3_op_q.failed) begin
                slot_keep_poison = 1'b1;
              end else begin
                slot_keep_write = 1'b1;
                mq_slot_o       = slot_room;
                bypass_write    = 1'b1;
                s4_next_valid_o = 1'b1;
                s4_next_o.kind  = OutLine;
                mq_push_o       = 1'b1;
                mq_data_o.we    = 1'b1;
                mq_data_o.addr  = line_addr(stt_base_i, s3_line);
                mq_mask_o       = bypass_written_q | (EntriesPerLine'(1) << s3_idx);
              end
            end
          end else if (!s3_op_q.replay && mshr_match_i) begin
            park_o        = 1'b1;
            rsp_release_o = (s3_op_q.kind == OpRead);
          end else if (spare_hit && (s3_op_q.replay || !spare_unknown[s3_idx])) begin
            if (s3_op_q.kind == OpRead) begin
              s4_next_valid_o  = 1'b1;
              s4_next_o.kind   = OutRsp;
              s4_next_o.bypass = 1'b1;
              s4_next_o.err    = spare_unknown[s3_idx];
              s4_next_o.poison = spare_lost_q & spare_dirty_q;
            end else begin
              spare_write           = 1'b1;
              slot_release          = 1'b1;
              spare_dirty_d[s3_idx] = 1'b1;
              spare_lost_d[s3_idx]  = s3_op_q.replay && s3_op_q.failed;
            end
          end else if (hit && (s3_op_q.replay || !entry_unknown)) begin
            // replays of a line whose fill failed twice find unknown entries: reads get an error
            // and writes stay here as poisoned updates
            if (s3_op_q.kind == OpRead) begin
              s4_next_valid_o = 1'b1;
              s4_next_o.kind  = OutRsp;
              if (entry_unknown) begin
                s4_next_o.err = 1'b1;
              end else begin
                data_req_d[s3_idx] = 1'b1;
                s4_next_o.poison   = hit_lost & hit_dirty;
              end
            end else begin
              data_req_d[s3_idx] = 1'b1;
              data_we_d = 1'b1;
              slot_release = 1'b1;
              tag_we = 1'b1;
              tag_wdata[hit_way].dirty[s3_idx] = 1'b1;
              tag_wdata[hit_way].lost[s3_idx] = s3_op_q.replay && s3_op_q.failed;
            end
          end else begin
            miss_o         = 1'b1;
            mshr_alloc_o   = 1'b1;
            park_o         = 1'b1;
            park_idx_o     = mshr_alloc_idx_i;
            rsp_release_o  = (s3_op_q.kind == OpRead);
            mq_push_o      = 1'b1;
            mq_data_o.we   = 1'b0;
            mq_data_o.addr = line_addr(stt_base_i, s3_line);
          end
        end

        OpInstall: begin
          if (fill_head_i.err && !retried_q[s3_op_q.mshr]) begin
            fill_retry_o   = 1'b1;
            install_pop    = 1'b1;
            mq_push_o      = 1'b1;
            mq_data_o.we   = 1'b0;
            mq_data_o.addr = line_addr(stt_base_i, s3_line);
          end else if (hit) begin
            // the line is here with unknown entries, and the fill completes them
            fill_done_o = 1'b1;
            fill_way_o  = hit_way;
            if (fill_head_i.err) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
              install_pop   = 1'b1;
            end else begin
              install_write = 1'b1;
              install_mask = hit_unknown;
              tag_we = 1'b1;
              tag_wdata[hit_way].lost = hit_lost & hit_dirty;
            end
          end else if (spare_hit) begin
            fill_done_o = 1'b1;
            install_pop = 1'b1;
            if (fill_head_i.err) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
            end else begin
              spare_fill_mask = spare_unknown;
              spare_lost_d    = spare_lost_q & spare_dirty_q;
            end
          end else if (install_found) begin
            // a line read that failed twice is installed with every entry unknown
            fill_done_o            = 1'b1;
            tag_we                 = 1'b1;
            tag_wdata[install_way] = '{valid: 1'b1, tag: s3_tag, default: '0};
            if (fill_head_i.err) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
              install_pop = 1'b1;
              tag_wdata[install_way].lost = '1;
            end else begin
              install_write = 1'b1;
            end
          end else if (install_stuck && spare_free) begin
            fill_done_o     = 1'b1;
            install_pop     = 1'b1;
            spare_take      = 1'b1;
            spare_valid_d   = 1'b1;
            spare_dirty_d   = '0;
            spare_lost_d    = '0;
            spare_writing_d = 1'b0;
            spare_fails_d   = '0;
            if (fill_head_i.err) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
              spare_lost_d  = '1;
            end else begin
              spare_fill_mask = '1;
            end
          end else if (install_stuck && spare_retry) begin
            spare_writing_d  = 1'b1;
            spare_dirty_d    = '0;
            mq_push_o        = 1'b1;
            mq_data_o.we     = 1'b1;
            mq_data_o.addr   = line_addr(stt_base_i, spare_line_q);
            mq_mask_o        = spare_dirty_q;
            s4_next_valid_o  = 1'b1;
            s4_next_o.kind   = OutLine;
            s4_next_o.spare  = 1'b1;
            s4_next_o.poison = spare_lost_q & spare_dirty_q;
          end else if (install_stuck && !spare_waits) begin
            // a line read that failed twice is served too: reads fail and updates stay poisoned
            fill_done_o  = 1'b1;
            bypass_start = 1'b1;
            if (fill_head_i.err) begin
              fill_failed_o = 1'b1;
              install_err_o = 1'b1;
            end
          end else if (clean_found) begin
            data_req_d                   = '1;
            data_addr_d                  = {s3_set, clean_way};
            tag_we                       = 1'b1;
            tag_wdata[clean_way].dirty   = '0;
            tag_wdata[clean_way].writing = 1'b1;
            mq_push_o                    = 1'b1;
            mq_data_o.we                 = 1'b1;
            mq_data_o.addr               = line_addr(stt_base_i, {s3_row[clean_way].tag, s3_set});
            mq_mask_o                    = s3_row[clean_way].dirty;
            s4_next_valid_o              = 1'b1;
            s4_next_o.kind               = OutLine;
            s4_next_o.poison             = s3_row[clean_way].lost & s3_row[clean_way].dirty;
          end
        end

        OpFlush: begin
          // a line with updates beside unknown entries is read again, and the next pass writes it
          refill_post    = ((incomplete_vec != '0) || (spare_in_set && spare_incomplete)) &&
                           !refill_valid_q;
          s3_scan_done_o = !dirty_more && !spare_more && !slot_more &&
                           !(((incomplete_vec != '0) || (spare_in_set && spare_incomplete)) &&
                             refill_valid_q);
          if ((dirty_vec == '0) && spare_in_set && spare_writable) begin
            spare_writing_d  = 1'b1;
            spare_dirty_d    = '0;
            mq_push_o        = 1'b1;
            mq_data_o.we     = 1'b1;
            mq_data_o.addr   = line_addr(stt_base_i, spare_line_q);
            mq_mask_o        = spare_dirty_q;
            s4_next_valid_o  = 1'b1;
            s4_next_o.kind   = OutLine;
            s4_next_o.spare  = 1'b1;
            s4_next_o.poison = spare_lost_q & spare_dirty_q;
          end
          if ((dirty_vec == '0) && !(spare_in_set && spare_writable) && slot_flush_found) begin
            slot_flush_write  = 1'b1;
            mq_slot_o         = 1'b1;
            mq_push_o         = 1'b1;
            mq_data_o.we      = 1'b1;
            mq_data_o.addr    = line_addr(stt_base_i, slot_flush_line);
            mq_mask_o         = slot_flush_mask;
            s4_next_valid_o   = 1'b1;
            s4_next_o.kind    = OutLine;
            s4_next_o.refused = 1'b1;
            s4_next_o.poison  = slot_flush_poison;
          end
          if (dirty_vec != '0) begin
            data_req_d = '1;
            data_addr_d = {s3_set, dirty_way};
            tag_we = 1'b1;
            tag_wdata[dirty_way].dirty = '0;
            tag_wdata[dirty_way].writing = 1'b1;
            mq_push_o = 1'b1;
            mq_data_o.we = 1'b1;
            mq_data_o.addr = line_addr(stt_base_i, {s3_row[dirty_way].tag, s3_set});
            mq_mask_o = s3_row[dirty_way].dirty;
            s4_next_valid_o = 1'b1;
            s4_next_o.kind = OutLine;
            s4_next_o.poison = s3_row[dirty_way].lost & s3_row[dirty_way].dirty;
          end
        end

        // lines with updates that DRAM has not taken stay, except in the pass after reset
        OpDrop: begin
          tag_we = 1'b1;
          for (int w = 0; w < Ways; w++) begin
            if (s3_op_q.failed || !s3_row[w].valid ||
                ((s3_row[w].dirty == '0) && !s3_row[w].writing)) begin
              tag_wdata[w] = '0;
            end
          end
          if (s3_op_q.failed || ((spare_dirty_q == '0) && !spare_writing_q)) begin
            spare_valid_d = 1'b0;
          end
        end

        OpRefill: begin
          if (mshr_match_i) begin
            refill_alloc_o = 1'b1;
            refill_idx_o   = mshr_match_idx_i;
          end else if ((hit && entry_unknown) || (spare_hit && spare_unknown[s3_idx])) begin
            refill_alloc_o = 1'b1;
            mshr_alloc_o   = 1'b1;
            mq_push_o      = 1'b1;
            mq_data_o.we   = 1'b0;
            mq_data_o.addr = line_addr(stt_base_i, s3_line);
          end
        end

        OpZero: begin
          if (hit) begin
            tag_we             = 1'b1;
            tag_wdata[hit_way] = '0;
          end
          if (spare_hit) begin
            spare_valid_d = 1'b0;
          end
          slot_release      = 1'b1;
          slot_release_mask = '1;
          mq_push_o         = 1'b1;
          mq_data_o.we      = 1'b1;
          mq_data_o.addr    = line_addr(stt_base_i, s3_line);
          s4_next_valid_o   = 1'b1;
          s4_next_o.kind    = OutZero;
        end

        // A failed write marks its entries dirty again. The third failure in a row poisons them,
        // so later reads fail instead of returning the older entry that DRAM still holds. Only
        // newly poisoned entries are reported.
        OpBresp: begin
          // the id of a B response tells whether it answers a slot write
          if (s3_op_q.id[0]) begin
            slot_bresp = 1'b1;
            give_up_o  = slot_give_up;
          end else if (hit && hit_writing) begin
            tag_we = 1'b1;
            tag_wdata[hit_way].writing = 1'b0;
            tag_wdata[hit_way].fails = '0;
            if (s3_op_q.failed) begin
              tag_wdata[hit_way].dirty = hit_dirty | bresp_mask;
              if (hit_fails >= 2'(WriteTries - 1)) begin
                tag_wdata[hit_way].fails = 2'(WriteTries - 1);
                tag_wdata[hit_way].lost  = hit_lost | bresp_mask;
                give_up_o                = (bresp_mask & ~hit_lost) != '0;
              end else begin
                tag_wdata[hit_way].fails = hit_fails + 1'b1;
              end
            end
          end else if (spare_hit && spare_writing_q) begin
            spare_writing_d = 1'b0;
            spare_fails_d   = '0;
            if (s3_op_q.failed) begin
              spare_dirty_d = spare_dirty_q | bresp_mask;
              if (spare_fails_q >= 2'(WriteTries - 1)) begin
                spare_fails_d = 2'(WriteTries - 1);
                spare_lost_d  = spare_lost_q | bresp_mask;
                give_up_o     = (bresp_mask & ~spare_lost_q) != '0;
              end else begin
                spare_fails_d = spare_fails_q + 1'b1;
              end
            end
          end else if (s3_op_q.failed && (bresp_mask != '0)) begin
            // a bypass write that found no slot, in the fatal state
            give_up_o = 1'b1;
          end
        end

        default: ;
      endcase
    end

    // a slot holds the newest copy of its entries, and the fatal state fails every read
    if (s3_valid_q && (s3_op_q.kind == OpRead) && (s4_next_o.kind == OutRsp) && slot_held) begin
      s4_next_o.bypass = 1'b1;
      s4_next_o.err    = 1'b0;
      s4_next_o.poison = EntriesPerLine'(slot_held_poison) << s3_idx;
    end
    if (fatal_q && (s4_next_o.kind == OutRsp)) begin
      s4_next_o.err = 1'b1;
    end

    if (install_write) begin
      data_req_d  = install_mask;
      data_we_d   = 1'b1;
      data_addr_d = {s3_set, fill_way_o};
    end
  end

  // The entry arrays take the decisions of stage 3 a cycle later from flops. An installed line
  // is written from the fill queue head, which is popped in that cycle.
  assign data_req_o  = data_req_q;
  assign data_we_o   = data_we_q;
  assign data_addr_o = data_addr_q;

  always_comb begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      data_wdata_o[e] = install_wr_q ? jg_stt_entry_t'(fill_head_i.data[EntryW*e+:EntryW]) :
                                       data_entry_q;
    end
  end

  // An install that writes no line pops the fill and frees stage 0 a cycle late, off the path
  // of its decision.
  assign fill_pop_o = install_wr_q || install_pop_q || bypass_pop;

  // bypass: the fill stays at the queue head until the last replay and its line writes are out
  assign bypass_pop = bypass_active_q && bypass_last_q && (bypass_line_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_active_q  <= 1'b0;
      bypass_last_q    <= 1'b0;
      bypass_line_q    <= '0;
      bypass_written_q <= '0;
      bypass_mshr_q    <= '0;
      bypass_at_q      <= '0;
      refill_valid_q   <= 1'b0;
      refill_granule_q <= '0;
    end else begin
      bypass_line_q <= {bypass_line_q[1:0], bypass_write};
      if (bypass_start) begin
        bypass_active_q  <= 1'b1;
        bypass_last_q    <= 1'b0;
        bypass_written_q <= '0;
        bypass_mshr_q    <= s3_op_q.mshr;
        bypass_at_q      <= s3_line;
      end else if (bypass_pop) begin
        bypass_active_q <= 1'b0;
      end
      if (s3_bypass && replay_last_i) begin
        bypass_last_q <= 1'b1;
      end
      if (bypass_write) begin
        bypass_written_q[s3_idx] <= 1'b1;
      end
      if (refill_post) begin
        refill_valid_q   <= 1'b1;
        refill_granule_q <= incomplete_granule;
      end else if (pick_refill) begin
        refill_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass_write) begin
      bypass_entry_q[s3_idx] <= s3_op_q.entry;
    end
  end

  assign refill_pending_o = refill_valid_q;

  // a failed line read is retried once before its requests see the error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retried_q <= '0;
    end else begin
      if (mshr_alloc_o) begin
        retried_q[mshr_alloc_idx_i] <= 1'b0;
      end
      if (fill_retry_o) begin
        retried_q[s3_op_q.mshr] <= 1'b1;
      end
    end
  end

  // install slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_wr_q   <= 1'b0;
      install_pop_q  <= 1'b0;
      install_done_q <= 1'b0;
      data_req_q     <= '0;
      data_we_q      <= 1'b0;
    end else begin
      install_wr_q   <= install_write;
      install_pop_q  <= s3_valid_q && (s3_op_q.kind == OpInstall) && install_pop;
      install_done_q <= s3_valid_q && (s3_op_q.kind == OpInstall) && !install_write;
      data_req_q   <= data_req_d;
      data_we_q    <= data_we_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_addr_q  <= data_addr_d;
    data_entry_q <= s3_op_q.entry;
  end

  assign s3_valid_o = s3_valid_q;
  assign s3_line_o = s3_line;
  assign s3_idx_o = s3_idx;
  assign s3_mshr_o = s3_op_q.mshr;
  assign s3_flush_o = s3_valid_q && (s3_op_q.kind == OpFlush);
  assign install_wr_o = install_wr_q;

  logic unused_bits;
  assign unused_bits = ^{fill_head_i.last};

`ifndef SYNTHESIS
  a_replay_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && s3_op_q.replay && !s3_bypass && (s3_op_q.kind inside {OpRead, OpWrite}) |->
    hit || spare_hit);
  a_spare_not_in_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q && spare_hit |-> !hit);
  a_bypass_fill_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_active_q |-> fill_valid_i);
  a_bypass_not_cached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_bypass |-> !hit && !spare_hit);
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
  cover property (@(posedge clk_i) disable iff (!rst_ni) spare_take);
  cp_spare_written_in_place :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && install_stuck && spare_retry && !spare_hit &&
    !hit && !install_found);
  cp_spare_write_error_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpBresp) && s3_op_q.failed && spare_hit && spare_writing_q);
  cp_install_bypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_start);
  cp_bypass_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_bypass && (s3_op_q.kind == OpRead));
  cp_bypass_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_write);
  cp_install_stuck_fill_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && fill_retry_o && !hit && !spare_hit &&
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
