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
    // stage 4
    output logic                               s4_next_valid_o,
    output out_t                               s4_next_o,
    output logic          [               1:0] s3_idx_o,
    output jg_data_t                           bypass_line_o,
    output jg_data_t                           spare_line_o,
    // credits and events
    output logic                               rd_issue_o,
    output logic                               rsp_release_o,
    output logic                               miss_o,
    output logic                               install_err_o,
    output logic                               give_up_o
);

  localparam int unsigned Sets = Cfg.SttSets;
  localparam int unsigned Ways = Cfg.SttWays;
  localparam int unsigned TagW = LineW - SetW;
  localparam int unsigned EntryW = 128;
  // ops in stages 0 to 3 that may still take a resource each
  localparam int unsigned InFlight = 4;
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

  typedef enum logic [3:0] {
    OpRead,
    OpWrite,
    OpInstall,
    OpFlush,
    OpDrop,
    OpZero,
    OpBresp,
    OpRefill
  } op_kind_e;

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

  // pipeline registers
  op_t  s0_op;
  logic s1_valid_q;
  op_t  s1_op_q;
  logic s2_valid_q;
  op_t  s2_op_q;
  logic s3_valid_q;
  op_t  s3_op_q;

  // tag array, read in stage 1 and written in stage 3
  row_t tag_rdata;
  logic tag_we;
  set_t tag_waddr;
  row_t tag_wdata;
  logic fwd1_valid_q;
  set_t fwd1_set_q;
  row_t fwd1_row_q;
  logic fwd2_valid_q;
  row_t fwd2_row_q;

  jg_ram_1r1w #(
      .Depth(Sets),
      .Width($bits(row_t))
  ) u_tags (
      .clk_i(clk_i),
      .re_i(s1_valid_q && !((s1_op_q.kind == OpDrop) && s1_op_q.failed)),
      .raddr_i(s1_op_q.granule[SetW+1:2]),
      .rdata_o(tag_rdata),
      .we_i(tag_we),
      .waddr_i(tag_waddr),
      .wdata_i(tag_wdata)
  );

  line_t s3_line;
  set_t  s3_set;
  tag_t  s3_tag;

  assign s3_line = s3_op_q.granule[GranuleW-1:2];
  assign s3_set  = s3_line[SetW-1:0];
  assign s3_tag  = s3_line[LineW-1:SetW];

  // stage 0: pick one op, and leave the slot after an install empty for its data write
  logic bubble_q;
  logic install_busy_q;
  logic pick_bresp;
  logic pick_install;
  logic pick_replay;
  logic pick_req;
  logic pick_refill;
  logic req_is_read;

  // bypass of a fill that finds no way, and the flush's line read for unknown entries
  logic          bypass_active_q;
  mshr_t         bypass_mshr_q;
  logic          bypass_replay;
  logic          bypass_write_ahead;
  logic          refill_valid_q;
  jg_granule_t   refill_granule_q;

  assign req_is_read = (req_i.op == SttRead);

  always_comb begin
    pick_bresp   = 1'b0;
    pick_install = 1'b0;
    pick_replay  = 1'b0;
    pick_scan_o  = 1'b0;
    pick_zero_o  = 1'b0;
    pick_req     = 1'b0;
    pick_refill  = 1'b0;
    if (!bubble_q) begin
      if (bresp_valid_i) begin
        pick_bresp = 1'b1;
      end else if (fill_valid_i && order_valid_i && !install_busy_q && !bypass_active_q &&
                   mq_room_i && mw_room_i) begin
        pick_install = 1'b1;
      end else if (replay_valid_i && (replay_data_i.write || rsp_room_i) &&
                   (!bypass_replay || !replay_data_i.write ||
                    (mq_room_i && mw_room_i && !bypass_write_ahead))) begin
        pick_replay = 1'b1;
      end else if (refill_valid_q && mq_room_i && (mshr_free_i >= (MshrW + 1)'(InFlight))) begin
        pick_refill = 1'b1;
      end else if (flush_scan_i && !scan_busy_i && mq_room_i && mw_room_i) begin
        pick_scan_o = 1'b1;
      end else if (drop_scan_i) begin
        pick_scan_o = 1'b1;
      end else if (zero_issue_i && mq_room_i && mw_room_i) begin
        pick_zero_o = 1'b1;
      end else if (!hold_requests_i && mq_room_i &&
                   (mshr_free_i >= (MshrW + 1)'(InFlight)) &&
                   (park_free_i >= (ParkW + 1)'(InFlight + 1)) &&
                   (rsp_room_i || !req_is_read)) begin
        pick_req = 1'b1;
      end
    end
  end

  assign req_ready_o = pick_req;
  assign replay_pop_o = pick_replay;
  assign bresp_pop_o = pick_bresp;
  assign s0_valid_o    = pick_bresp || pick_install || pick_replay || pick_refill || pick_scan_o ||
                         pick_zero_o || (pick_req && req_valid_i);
  assign bypass_replay = bypass_active_q && (replay_idx_i == bypass_mshr_q);

  // one bypass line write at a time in stages 1 to 3, so the line write count holds
  assign bypass_write_ahead = (s1_valid_q && s1_op_q.replay && (s1_op_q.kind == OpWrite)) ||
                              (s2_valid_q && s2_op_q.replay && (s2_op_q.kind == OpWrite)) ||
                              (s3_valid_q && s3_op_q.replay && (s3_op_q.kind == OpWrite));

  always_comb begin
    s0_op         = '0;
    s0_op.kind    = req_is_read ? OpRead : OpWrite;
    s0_op.id      = req_i.id;
    s0_op.granule = req_i.granule;
    s0_op.entry   = req_i.entry;
    if (pick_bresp) begin
      s0_op.kind    = OpBresp;
      s0_op.failed  = bresp_i.err;
      s0_op.granule = {bresp_i.line, 2'b00};
      s0_op.entry   = jg_stt_entry_t'(bresp_i.mask);
    end else if (pick_install) begin
      s0_op.kind    = OpInstall;
      s0_op.mshr    = order_head_i;
      s0_op.granule = {install_line_i, 2'b00};
    end else if (pick_replay) begin
      s0_op.kind    = replay_data_i.write ? OpWrite : OpRead;
      s0_op.replay  = 1'b1;
      s0_op.failed  = replay_failed_i;
      s0_op.mshr    = replay_idx_i;
      s0_op.id      = replay_data_i.id;
      s0_op.granule = {replay_line_i, replay_data_i.idx};
      s0_op.entry   = replay_data_i.entry;
    end else if (pick_refill) begin
      s0_op.kind    = OpRefill;
      s0_op.granule = refill_granule_q;
    end else if (pick_scan_o) begin
      s0_op.kind    = drop_scan_i ? OpDrop : OpFlush;
      s0_op.failed  = drop_scan_i && drop_init_i;
      s0_op.granule = jg_granule_t'({scan_set_i, 2'b00});
    end else if (pick_zero_o) begin
      s0_op.kind    = OpZero;
      s0_op.granule = zero_granule_i;
    end
  end

  // stages 1 to 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_o;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_op_q <= s0_op;
    s2_op_q <= s1_op_q;
    s3_op_q <= s2_op_q;
  end

  // stage 3: tag compare with the two writes the RAM read could not see
  row_t                      s3_row;
  logic [          Ways-1:0] hit_vec;
  logic                      hit;
  logic [          WayW-1:0] hit_way;
  logic [EntriesPerLine-1:0] hit_dirty;
  logic [EntriesPerLine-1:0] hit_lost;
  logic                      hit_writing;
  logic [               1:0] hit_fails;
  logic [          Ways-1:0] writable;
  logic [               1:0] s3_idx;
  logic [EntriesPerLine-1:0] hit_unknown;
  logic                      entry_unknown;
  logic [          Ways-1:0] dirty_vec;
  logic [          Ways-1:0] wait_vec;
  logic [          WayW-1:0] dirty_way;
  logic                      dirty_more;
  logic [          Ways-1:0] install_cand;
  logic [          WayW-1:0] install_way;
  logic                      install_found;
  logic [          WayW-1:0] clean_way;
  logic                      clean_found;
  logic [          WayW-1:0] victim_ptr_q;
  logic [          Ways-1:0] retry_vec;
  logic                      install_waits;
  logic                      install_stuck;
  logic [          Ways-1:0] incomplete_vec;
  jg_granule_t               incomplete_granule;

  assign s3_idx = s3_op_q.granule[1:0];

  // the set compares of the forwarding are made in stage 2 against the writers they will meet
  logic fwd1_same_q;
  logic fwd2_same_q;
  set_t s2_set;

  assign s2_set = s2_op_q.granule[SetW+1:2];

  always_ff @(posedge clk_i) begin
    fwd1_same_q <= (s2_set == s3_set);
    fwd2_same_q <= (s2_set == fwd1_set_q);
  end

  always_comb begin
    s3_row = tag_rdata;
    if (fwd2_valid_q && fwd2_same_q) begin
      s3_row = fwd2_row_q;
    end
    if (fwd1_valid_q && fwd1_same_q) begin
      s3_row = fwd1_row_q;
    end
  end

  always_comb begin
    hit_vec   = '0;
    hit_way   = '0;
    dirty_vec = '0;
    wait_vec  = '0;
    dirty_way = '0;
    // a line with unknown entries and updates is written only once a fill has completed it
    for (int w = 0; w < Ways; w++) begin
      writable[w] = s3_row[w].valid && (s3_row[w].dirty != '0) && !s3_row[w].writing &&
                    ((s3_row[w].lost & ~s3_row[w].dirty) == '0);
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      hit_vec[w]   = s3_row[w].valid && (s3_row[w].tag == s3_tag);
      dirty_vec[w] = writable[w];
      wait_vec[w]  = s3_row[w].valid && (s3_row[w].dirty != '0) && s3_row[w].writing;
      if (hit_vec[w]) begin
        hit_way = WayW'(w);
      end
      if (dirty_vec[w]) begin
        dirty_way = WayW'(w);
      end
    end
    hit           = |hit_vec;
    hit_dirty     = s3_row[hit_way].dirty;
    hit_lost      = s3_row[hit_way].lost;
    hit_writing   = s3_row[hit_way].writing;
    hit_fails     = s3_row[hit_way].fails;
    hit_unknown   = hit_lost & ~hit_dirty;
    entry_unknown = hit_unknown[s3_idx];
    dirty_more    = ((dirty_vec & ~(Ways'(1) << dirty_way)) != '0) || (wait_vec != '0);
  end

  // A spare line in flops serves as a fifth way for a set whose four ways DRAM refuses to write.
  // It takes the same fields as a way, and is pinned while the MSHR that installed it replays.
  logic                               spare_valid_q;
  line_t                              spare_line_q;
  jg_stt_entry_t                      spare_entry_q    [EntriesPerLine];
  logic          [EntriesPerLine-1:0] spare_dirty_q;
  logic          [EntriesPerLine-1:0] spare_lost_q;
  logic                               spare_writing_q;
  logic          [               1:0] spare_fails_q;
  logic                               spare_pinned_q;
  mshr_t                              spare_mshr_q;
  logic                               spare_hit;
  logic                               spare_in_set;
  logic          [EntriesPerLine-1:0] spare_unknown;
  logic                               spare_writable;
  logic                               spare_incomplete;
  logic                               spare_free;
  logic                               spare_retry;
  logic                               spare_waits;

  assign spare_hit        = spare_valid_q && (spare_line_q == s3_line);
  assign spare_in_set     = spare_valid_q && (spare_line_q[SetW-1:0] == s3_set);
  assign spare_unknown    = spare_lost_q & ~spare_dirty_q;
  assign spare_writable   = spare_valid_q && (spare_dirty_q != '0) && !spare_writing_q &&
                            (spare_unknown == '0);
  assign spare_incomplete = spare_valid_q && (spare_dirty_q != '0) && !spare_writing_q &&
                            (spare_unknown != '0);
  assign spare_waits      = spare_valid_q && (spare_pinned_q || spare_writing_q);
  assign spare_free       = !spare_valid_q || (!spare_waits && (spare_dirty_q == '0));
  assign spare_retry      = !spare_waits && spare_writable &&
                            (spare_fails_q < 2'(WriteTries - 1));

  always_comb begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      spare_line_o[EntryW*e+:EntryW] = spare_entry_q[e];
    end
  end

  // lines that hold updates beside unknown entries, and the first unknown entry of the first one
  always_comb begin
    incomplete_granule = '0;
    for (int w = 0; w < Ways; w++) begin
      incomplete_vec[w] = s3_row[w].valid && !s3_row[w].writing && (s3_row[w].dirty != '0) &&
                          ((s3_row[w].lost & ~s3_row[w].dirty) != '0);
    end
    if (spare_in_set && spare_incomplete) begin
      incomplete_granule[GranuleW-1:2] = spare_line_q;
      for (int e = EntriesPerLine - 1; e >= 0; e--) begin
        if (spare_unknown[e]) begin
          incomplete_granule[1:0] = 2'(e);
        end
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (incomplete_vec[w]) begin
        incomplete_granule[GranuleW-1:2] = {s3_row[w].tag, s3_set};
        for (int e = EntriesPerLine - 1; e >= 0; e--) begin
          if (s3_row[w].lost[e] && !s3_row[w].dirty[e]) begin
            incomplete_granule[1:0] = 2'(e);
          end
        end
      end
    end
  end

  // Victim: a free way first, else a clean way in round-robin order. A dirty way is written
  // back in place and the install retried, so its data stays here until the B response. Ways
  // with requests still to replay or a write in flight are never taken.
  always_comb begin
    logic [Ways-1:0] free_cand;
    logic [Ways-1:0] clean_cand;
    install_cand = '0;
    free_cand    = '0;
    clean_cand   = '0;
    for (int w = 0; w < Ways; w++) begin
      install_cand[w] = !pin_ways_i[w] && !s3_row[w].writing;
      retry_vec[w]    = install_cand[w] && writable[w] && (s3_row[w].fails < 2'(WriteTries - 1));
      free_cand[w]    = install_cand[w] && !s3_row[w].valid;
      clean_cand[w]   = install_cand[w] && s3_row[w].valid && (s3_row[w].dirty == '0);
    end
    install_way = '0;
    clean_way   = '0;
    if (free_cand != '0) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (free_cand[w]) begin
          install_way = WayW'(w);
        end
      end
    end else begin
      for (int k = Ways - 1; k >= 0; k--) begin
        if (clean_cand[victim_ptr_q+WayW'(k)]) begin
          install_way = victim_ptr_q + WayW'(k);
        end
      end
    end
    install_found = (free_cand != '0) || (clean_cand != '0);
    for (int k = Ways - 1; k >= 0; k--) begin
      if (retry_vec[victim_ptr_q+WayW'(k)]) begin
        clean_way = victim_ptr_q + WayW'(k);
      end
    end
    // one write-back at a time per set, so a waiting install does not clean every way
    clean_found   = retry_vec != '0;
    install_waits = pin_ways_i != '0;
    for (int w = 0; w < Ways; w++) begin
      if (s3_row[w].valid && s3_row[w].writing) begin
        clean_found   = 1'b0;
        install_waits = 1'b1;
      end
    end
    // Every way holds updates that DRAM refused or that wait for unknown entries, and nothing
    // will free one soon. The fill then serves its requests without taking a way.
    install_stuck = !install_found && !clean_found && !install_waits;
  end

  // stage 3 actions
  logic                               install_write;
  logic          [EntriesPerLine-1:0] install_mask;
  logic          [EntriesPerLine-1:0] data_req_d;
  logic                               data_we_d;
  logic          [     SetW+WayW-1:0] data_addr_d;
  logic          [EntriesPerLine-1:0] data_req_q;
  logic                               data_we_q;
  logic          [     SetW+WayW-1:0] data_addr_q;
  jg_stt_entry_t                      data_entry_q;
  logic                               install_wr_q;
  logic                               install_pop;
  logic          [      2**MshrW-1:0] retried_q;
  logic          [EntriesPerLine-1:0] bresp_mask;
  logic                               s3_bypass;
  logic                               bypass_start;
  logic                               bypass_write;
  logic                               bypass_last_q;
  logic          [               2:0] bypass_line_q;
  logic                               bypass_pop;
  logic          [EntriesPerLine-1:0] bypass_written_q;
  jg_stt_entry_t                      bypass_entry_q   [EntriesPerLine];
  jg_stt_entry_t                      bypass_entry;
  logic                               refill_post;
  logic                               spare_take;
  logic                               spare_write;
  logic          [EntriesPerLine-1:0] spare_fill_mask;
  logic                               spare_valid_d;
  logic          [EntriesPerLine-1:0] spare_dirty_d;
  logic          [EntriesPerLine-1:0] spare_lost_d;
  logic                               spare_writing_d;
  logic          [               1:0] spare_fails_d;
  logic                               spare_refusing;
  logic                               spare_more;

  assign spare_refusing = spare_valid_q && !spare_free && !spare_retry && !spare_waits;
  assign spare_more = spare_in_set && ((spare_writing_q && (spare_dirty_q != '0)) ||
                                       (spare_writable && (dirty_vec != '0)));

  assign bresp_mask = s3_op_q.entry[EntriesPerLine-1:0];
  assign s3_bypass = s3_valid_q && s3_op_q.replay && bypass_active_q &&
                     (s3_op_q.mshr == bypass_mshr_q);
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
        entry: bypass_entry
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
            // each update goes to DRAM in a write of the whole line, fill and updates merged
            s4_next_valid_o  = 1'b1;
            s4_next_o.bypass = 1'b1;
            if (s3_op_q.kind == OpRead) begin
              s4_next_o.kind = OutRsp;
            end else begin
              bypass_write    = 1'b1;
              s4_next_o.kind  = OutLine;
              mq_push_o       = 1'b1;
              mq_data_o.we    = 1'b1;
              mq_data_o.addr  = line_addr(stt_base_i, s3_line);
              mq_mask_o       = bypass_written_q | (EntriesPerLine'(1) << s3_idx);
            end
          end else if (!s3_op_q.replay && mshr_match_i) begin
            park_o        = 1'b1;
            rsp_release_o = (s3_op_q.kind == OpRead);
          end else if (spare_hit && (s3_op_q.replay || !spare_unknown[s3_idx])) begin
            if (s3_op_q.kind == OpRead) begin
              s4_next_valid_o  = 1'b1;
              s4_next_o.kind   = OutRsp;
              s4_next_o.bypass = 1'b1;
              s4_next_o.entry  = spare_entry_q[s3_idx];
              s4_next_o.err    = spare_unknown[s3_idx];
              s4_next_o.poison = spare_lost_q & spare_dirty_q;
            end else begin
              spare_write                 = 1'b1;
              spare_dirty_d[s3_idx]       = 1'b1;
              spare_lost_d[s3_idx]        = s3_op_q.replay && s3_op_q.failed;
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
          if (fill_head_i.err && (!retried_q[s3_op_q.mshr] ||
                                  (!hit && !spare_hit && install_stuck && spare_refusing))) begin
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
            fill_done_o  = 1'b1;
            bypass_start = 1'b1;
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
          s3_scan_done_o = !dirty_more && !spare_more &&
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
          mq_push_o       = 1'b1;
          mq_data_o.we    = 1'b1;
          mq_data_o.addr  = line_addr(stt_base_i, s3_line);
          s4_next_valid_o = 1'b1;
          s4_next_o.kind  = OutZero;
        end

        // A failed write marks its entries dirty again. The third failure in a row poisons them,
        // so later reads fail instead of returning the older entry that DRAM still holds. Only
        // newly poisoned entries are reported.
        OpBresp: begin
          if (hit && hit_writing) begin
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
            // a line written from a bypass has no way to keep it, so its updates are lost
            give_up_o = 1'b1;
          end
        end

        default: ;
      endcase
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

  assign fill_pop_o = install_wr_q || (s3_valid_q && (s3_op_q.kind == OpInstall) && install_pop) ||
                      bypass_pop;

  // bypass: the fill stays at the queue head until the last replay and its line writes are out
  assign bypass_pop = bypass_active_q && bypass_last_q && (bypass_line_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_active_q  <= 1'b0;
      bypass_last_q    <= 1'b0;
      bypass_line_q    <= '0;
      bypass_written_q <= '0;
      bypass_mshr_q    <= '0;
      refill_valid_q   <= 1'b0;
      refill_granule_q <= '0;
      spare_valid_q    <= 1'b0;
      spare_line_q     <= '0;
      spare_dirty_q    <= '0;
      spare_lost_q     <= '0;
      spare_writing_q  <= 1'b0;
      spare_fails_q    <= '0;
      spare_pinned_q   <= 1'b0;
      spare_mshr_q     <= '0;
    end else begin
      spare_valid_q   <= spare_valid_d;
      spare_dirty_q   <= spare_dirty_d;
      spare_lost_q    <= spare_lost_d;
      spare_writing_q <= spare_writing_d;
      spare_fails_q   <= spare_fails_d;
      if (spare_take) begin
        spare_line_q   <= s3_line;
        spare_pinned_q <= 1'b1;
        spare_mshr_q   <= s3_op_q.mshr;
      end else if (s3_valid_q && s3_op_q.replay && (s3_op_q.mshr == spare_mshr_q) && replay_last_i) begin
        spare_pinned_q <= 1'b0;
      end
      bypass_line_q <= {bypass_line_q[1:0], bypass_write};
      if (bypass_start) begin
        bypass_active_q  <= 1'b1;
        bypass_last_q    <= 1'b0;
        bypass_written_q <= '0;
        bypass_mshr_q    <= s3_op_q.mshr;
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
    for (int e = 0; e < EntriesPerLine; e++) begin
      if (spare_fill_mask[e]) begin
        spare_entry_q[e] <= jg_stt_entry_t'(fill_head_i.data[EntryW*e+:EntryW]);
      end
    end
    if (spare_write) begin
      spare_entry_q[s3_idx] <= s3_op_q.entry;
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

  // install slot and tag write forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_wr_q   <= 1'b0;
      data_req_q     <= '0;
      data_we_q      <= 1'b0;
      install_busy_q <= 1'b0;
      bubble_q       <= 1'b0;
      victim_ptr_q   <= '0;
      fwd1_valid_q   <= 1'b0;
      fwd2_valid_q   <= 1'b0;
    end else begin
      install_wr_q <= install_write;
      data_req_q   <= data_req_d;
      data_we_q    <= data_we_d;
      bubble_q     <= pick_install;
      if (pick_install) begin
        install_busy_q <= 1'b1;
      end else if (install_wr_q || (s3_valid_q && (s3_op_q.kind == OpInstall) && !install_write)) begin
        install_busy_q <= 1'b0;
      end
      if (s3_valid_q && (s3_op_q.kind == OpInstall)) begin
        victim_ptr_q <= victim_ptr_q + 1'b1;
      end
      fwd1_valid_q <= tag_we;
      fwd2_valid_q <= fwd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_addr_q  <= data_addr_d;
    data_entry_q <= s3_op_q.entry;
    fwd1_set_q   <= tag_waddr;
    fwd1_row_q   <= tag_wdata;
    fwd2_row_q   <= fwd1_row_q;
  end

  assign rd_issue_o = (pick_req && req_valid_i && req_is_read) || (pick_replay && !replay_data_i.write);
  assign s1_valid_o = s1_valid_q;
  assign s2_valid_o = s2_valid_q;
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
    s3_valid_q && s3_op_q.replay && !s3_bypass |-> hit || spare_hit);
  a_spare_not_in_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q && spare_hit |-> !hit);
  a_bypass_fill_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bypass_active_q |-> fill_valid_i && !fill_head_i.err);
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
  logic [Ways-1:0] writing_vec;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      writing_vec[w] = s3_row[w].valid && s3_row[w].writing;
    end
  end

  cp_forward_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q && fwd1_valid_q && fwd1_same_q);
  cp_forward_second :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && fwd2_valid_q && fwd2_same_q && !(fwd1_valid_q && fwd1_same_q));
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
  // the index is taken outside the property, which the coverage build cannot compile otherwise
  logic fill_retried;
  assign fill_retried = retried_q[s3_op_q.mshr];

  cp_install_stuck_fill_retry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_op_q.kind == OpInstall) && fill_retry_o && fill_retried);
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
