module jg_gen
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type evt_t = jg_gen_evt_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               cg_force_i,
    input  logic        [15:0] gen_period_i,
    input  logic        [ 1:0] evt_valid_i,
    input  evt_t               evt_i       [2],
    input  logic               lookup_i,
    output logic               vic_valid_o,
    input  logic               vic_ready_i,
    output jg_tag_idx_t        vic_idx_o,
    input  logic               vic_need_i,
    output logic               clk_en_o
);

  localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays;
  localparam int unsigned IdxW = $clog2(NumTags);
  localparam int unsigned SweepCycles = 32;
  localparam int unsigned SweepWidth = (NumTags > SweepCycles) ? NumTags / SweepCycles : 1;
  localparam int unsigned SweepSteps = NumTags / SweepWidth;
  localparam int unsigned SweepPtrW = (SweepSteps > 1) ? $clog2(SweepSteps) : 1;
  // wide enough for a whole pass in 32 cycles, so an idle scanner parks quickly
  localparam int unsigned PassWidth = (NumTags > SweepCycles) ? NumTags / SweepCycles : 1;
  localparam int unsigned WantWidth = (Cfg.ScanWidth > PassWidth) ? Cfg.ScanWidth : PassWidth;
  localparam int unsigned ScanWidth = (WantWidth < NumTags) ? WantWidth : NumTags;
  localparam int unsigned ScanSteps = NumTags / ScanWidth;
  localparam int unsigned ScanPtrW = (ScanSteps > 1) ? $clog2(ScanSteps) : 1;
  localparam int unsigned EvtLowW = (IdxW > 6) ? 6 : IdxW;
  localparam int unsigned EvtLowN = 2 ** EvtLowW;
  localparam int unsigned EvtHighN = NumTags / EvtLowN;
  localparam int unsigned EvtHighW = (EvtHighN > 1) ? $clog2(EvtHighN) : 1;
  localparam int unsigned ScanLaneW = (ScanWidth > 1) ? $clog2(ScanWidth) : 1;
  localparam int unsigned PoolSize = Cfg.VictimPool;
  localparam int unsigned PoolIdxW = (PoolSize > 1) ? $clog2(PoolSize) : 1;
  localparam logic [1:0] TopLevel = 2'd3;

  // per-tag state
  logic [NumTags-1:0] valid_q;
  logic [NumTags-1:0] refd_q;
  logic [NumTags-1:0] dirty_q;
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] pooled_q;
  logic [NumTags-1:0] offered_q;
  logic [1:0] level_q[NumTags];

  // victim pool, offered from flops
  logic [PoolSize-1:0] slot_valid_q;
  logic [PoolSize-1:0] slot_valid_d;
  logic [PoolSize-1:0] slot_leave;
  jg_tag_idx_t slot_idx_q[PoolSize];
  jg_tag_idx_t slot_idx_d[PoolSize];
  logic [PoolIdxW-1:0] free_slot;
  logic [PoolIdxW:0] free_count;
  logic pool_full;
  logic pool_room;
  logic offer_valid_q;
  logic [PoolIdxW-1:0] offer_slot_q;
  jg_tag_idx_t offer_idx_q;
  logic offer_next_valid;
  logic [PoolIdxW-1:0] offer_next_slot;
  logic offer_taken;

  // sweep and scan control, on the gated clock
  logic gen_clk;
  logic engine_en;
  logic clk_en_q;
  logic sweep_active_q;
  logic [SweepPtrW-1:0] sweep_ptr_q;
  logic [1:0] scan_level_q;
  logic seen_any_q;
  logic [1:0] seen_min_q;
  logic scan_idle_q;
  logic scanning;
  logic pass_empty;

  // lookup counting, on the free clock
  logic [16:0] lookup_count_q;
  logic [16:0] period;
  logic sweep_pending_q;
  logic sweep_start;
  logic sweep_done;
  logic period_hit;

  // scan window, loaded one cycle ahead of the pick
  logic win_valid_q;
  logic [ScanPtrW-1:0] win_ptr_q;
  logic [ScanPtrW-1:0] next_ptr;
  logic [ScanPtrW-1:0] load_ptr;
  logic win_load;
  logic [ScanWidth-1:0] win_elig_q;
  logic [ScanWidth-1:0] win_dirty_q;
  logic [1:0] win_level_q[ScanWidth];
  logic [ScanWidth-1:0] load_elig;
  logic [ScanWidth-1:0] load_dirty;
  logic [1:0] load_level[ScanWidth];
  logic [ScanWidth-1:0] load_mask;
  logic [ScanWidth-1:0] lane_leave;

  // pick from the window
  logic [ScanWidth-1:0] cand_mask;
  logic [ScanWidth-1:0] clean_mask;
  logic [ScanWidth-1:0] pick_mask;
  logic [3:0] level_any;
  logic [1:0] window_min;
  logic elig_any;
  logic cand_any;
  logic cand_multi;
  logic [ScanLaneW-1:0] pick_lane;
  logic [ScanWidth-1:0] pick_onehot;
  logic pick;
  logic advance;
  logic scan_wrap;
  logic scan_stuck;
  logic wake_scan;

  // picked candidate, pushed into the pool one cycle later
  logic cand_valid_q;
  jg_tag_idx_t cand_idx_q;
  logic cand_leaving;
  logic cand_leaving_now;
  logic scan_push;
  logic [1:0] evt_leave;
  logic [1:0] evt_leave_q;
  jg_tag_idx_t evt_idx_q[2];

  // event decode
  logic [NumTags-1:0] ev_alloc;
  logic [NumTags-1:0] ev_hit;
  logic [NumTags-1:0] ev_drop;
  logic [NumTags-1:0] ev_busy_set;
  logic [NumTags-1:0] ev_busy_clr;
  logic [NumTags-1:0] ev_dirty_set;
  logic [NumTags-1:0] ev_dirty_clr;
  logic [NumTags-1:0] ev_leave;
  logic [NumTags-1:0] sweep_sel;

  function automatic logic [ScanPtrW-1:0] window_of(jg_tag_idx_t idx);
    return ScanPtrW'(idx[IdxW-1:0] >> ScanLaneW);
  endfunction

  function automatic logic [EvtHighW-1:0] evt_high_of(jg_tag_idx_t idx);
    return EvtHighW'(idx[IdxW-1:0] >> EvtLowW);
  endfunction

  function automatic logic [ScanLaneW-1:0] lane_of(jg_tag_idx_t idx);
    return ScanLaneW'(idx[IdxW-1:0] & IdxW'(ScanWidth - 1));
  endfunction

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      evt_leave[c] = evt_valid_i[c] &&
          (evt_i[c].hit || evt_i[c].drop || evt_i[c].busy_set || evt_i[c].alloc);
    end
  end

  // Each event index is decoded in two halves, and a tag's select is the AND of one line of
  // each, so the input-to-register path holds two short decodes instead of one wide one.
  logic [ EvtLowN-1:0] evt_low_sel [2];
  logic [EvtHighN-1:0] evt_high_sel[2];

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      evt_low_sel[c] = '0;
      evt_high_sel[c] = '0;
      evt_low_sel[c][evt_i[c].idx[EvtLowW-1:0]] = 1'b1;
      evt_high_sel[c][evt_high_of(evt_i[c].idx)] = evt_valid_i[c];
    end
  end

  always_comb begin
    for (int i = 0; i < NumTags; i++) begin
      ev_alloc[i]     = 1'b0;
      ev_hit[i]       = 1'b0;
      ev_drop[i]      = 1'b0;
      ev_busy_set[i]  = 1'b0;
      ev_busy_clr[i]  = 1'b0;
      ev_dirty_set[i] = 1'b0;
      ev_dirty_clr[i] = 1'b0;
      for (int c = 0; c < 2; c++) begin
        if (evt_high_sel[c][i/EvtLowN] && evt_low_sel[c][i%EvtLowN]) begin
          ev_alloc[i] |= evt_i[c].alloc;
          ev_hit[i] |= evt_i[c].hit;
          ev_drop[i] |= evt_i[c].drop;
          ev_busy_set[i] |= evt_i[c].busy_set;
          ev_busy_clr[i] |= evt_i[c].busy_clr;
          ev_dirty_set[i] |= evt_i[c].dirty_set;
          ev_dirty_clr[i] |= evt_i[c].dirty_clr;
        end
      end
    end
    ev_leave = ev_hit | ev_drop | ev_busy_set | ev_alloc;
  end

  always_comb begin
    sweep_sel = '0;
    for (int i = 0; i < NumTags; i++) begin
      sweep_sel[i] = sweep_active_q && (SweepPtrW'(i / SweepWidth) == sweep_ptr_q);
    end
  end

  // sweep period in lookups
  assign period = (gen_period_i == '0) ? 17'h10000 : {1'b0, gen_period_i};
  assign period_hit = lookup_i && (lookup_count_q + 17'd1 >= period);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_count_q  <= '0;
      sweep_pending_q <= 1'b0;
    end else begin
      if (period_hit) begin
        lookup_count_q <= '0;
      end else if (lookup_i) begin
        lookup_count_q <= lookup_count_q + 17'd1;
      end
      if (period_hit || scan_stuck) begin
        sweep_pending_q <= 1'b1;
      end else if (sweep_start) begin
        sweep_pending_q <= 1'b0;
      end
    end
  end

  // per-tag state update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      refd_q <= '0;
      dirty_q <= '0;
      busy_q <= '0;
      pooled_q <= '0;
      offered_q <= '0;
      for (int i = 0; i < NumTags; i++) begin
        level_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumTags; i++) begin
        if (sweep_sel[i] && valid_q[i]) begin
          if (refd_q[i]) begin
            if (level_q[i] != TopLevel) begin
              level_q[i] <= level_q[i] + 2'd1;
            end
          end else if (level_q[i] != 2'd0) begin
            level_q[i] <= level_q[i] - 2'd1;
          end
          refd_q[i] <= 1'b0;
        end
        if (ev_alloc[i]) begin
          valid_q[i] <= 1'b1;
          level_q[i] <= 2'd1;
          refd_q[i]  <= 1'b1;
          dirty_q[i] <= 1'b0;
        end
        if (ev_hit[i]) begin
          refd_q[i] <= 1'b1;
        end
        if (ev_drop[i]) begin
          valid_q[i] <= 1'b0;
          refd_q[i]  <= 1'b0;
          dirty_q[i] <= 1'b0;
        end
        if (ev_busy_set[i]) begin
          busy_q[i] <= 1'b1;
        end else if (ev_busy_clr[i]) begin
          busy_q[i] <= 1'b0;
        end
        if (ev_dirty_set[i]) begin
          dirty_q[i] <= 1'b1;
        end else if (ev_dirty_clr[i]) begin
          dirty_q[i] <= 1'b0;
        end
        if (ev_leave[i]) begin
          pooled_q[i] <= 1'b0;
        end else if (scan_push && (cand_idx_q[IdxW-1:0] == IdxW'(i))) begin
          pooled_q[i] <= 1'b1;
        end else if (offer_taken && (offer_idx_q[IdxW-1:0] == IdxW'(i))) begin
          pooled_q[i] <= 1'b0;
        end

        // a tag handed out once is not offered again until its state changes or a sweep passes
        if (ev_leave[i] || sweep_sel[i]) begin
          offered_q[i] <= 1'b0;
        end else if (offer_taken && (offer_idx_q[IdxW-1:0] == IdxW'(i))) begin
          offered_q[i] <= 1'b1;
        end
      end
    end
  end

  // window load: the next window while the current one finishes, else the current one again
  assign next_ptr = (win_ptr_q == ScanPtrW'(ScanSteps - 1)) ? '0 : win_ptr_q + 1'b1;
  assign load_ptr = win_valid_q ? next_ptr : win_ptr_q;

  // lanes that leave in this cycle, or are being picked or pushed, load as not eligible
  always_comb begin
    load_mask  = '0;
    lane_leave = '0;
    for (int c = 0; c < 2; c++) begin
      if (evt_leave[c]) begin
        if (window_of(evt_i[c].idx) == load_ptr) begin
          load_mask[lane_of(evt_i[c].idx)] = 1'b1;
        end
        if (window_of(evt_i[c].idx) == win_ptr_q) begin
          lane_leave[lane_of(evt_i[c].idx)] = 1'b1;
        end
      end
    end
    // A picked window is valid, so it loads again only where it is the one window of the store.
    // Testing that instead of the pointers keeps the pick off the load path.
    if (pick && (ScanSteps == 1)) begin
      load_mask[pick_lane] = 1'b1;
    end
    if (cand_valid_q && (window_of(cand_idx_q) == load_ptr)) begin
      load_mask[lane_of(cand_idx_q)] = 1'b1;
    end
  end

  always_comb begin
    for (int lane = 0; lane < ScanWidth; lane++) begin
      load_elig[lane]  = 1'b0;
      load_dirty[lane] = 1'b0;
      load_level[lane] = '0;
      for (int w = 0; w < ScanSteps; w++) begin
        if (load_ptr == ScanPtrW'(w)) begin
          load_elig[lane] = valid_q[w*ScanWidth+lane] && !busy_q[w*ScanWidth+lane] &&
              !refd_q[w*ScanWidth+lane] && !pooled_q[w*ScanWidth+lane] &&
              !offered_q[w*ScanWidth+lane];
          load_dirty[lane] = dirty_q[w*ScanWidth+lane];
          load_level[lane] = level_q[w*ScanWidth+lane];
        end
      end
    end
  end

  // candidates at the target level, and the levels of every eligible lane
  always_comb begin
    level_any = '0;
    for (int lane = 0; lane < ScanWidth; lane++) begin
      cand_mask[lane]  = win_valid_q && win_elig_q[lane] && (win_level_q[lane] == scan_level_q);
      clean_mask[lane] = cand_mask[lane] && !win_dirty_q[lane];
      if (win_valid_q && win_elig_q[lane]) begin
        level_any[win_level_q[lane]] = 1'b1;
      end
    end
  end

  assign window_min = level_any[0] ? 2'd0 : level_any[1] ? 2'd1 : level_any[2] ? 2'd2 : TopLevel;
  assign elig_any   = (level_any != '0);
  assign cand_any   = (cand_mask != '0);

  // clean candidates first, because a dirty victim costs a DRAM write
  assign pick_mask  = (clean_mask != '0) ? clean_mask : cand_mask;

  always_comb begin
    pick_lane = '0;
    for (int lane = ScanWidth - 1; lane >= 0; lane--) begin
      if (pick_mask[lane]) begin
        pick_lane = ScanLaneW'(lane);
      end
    end
  end

  // the same lane as a one-hot mask, so clearing it needs no decode
  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int lane = 0; lane < ScanWidth; lane++) begin
      pick_onehot[lane] = pick_mask[lane] && !lower;
      lower = lower || pick_mask[lane];
    end
  end

  // more than one candidate, by a pairwise tree
  always_comb begin
    logic [ScanWidth-1:0] any_lvl;
    logic [ScanWidth-1:0] multi_lvl;
    any_lvl   = cand_mask;
    multi_lvl = '0;
    for (int span = 1; span < ScanWidth; span = span * 2) begin
      for (int lane = 0; lane + span < ScanWidth; lane += 2 * span) begin
        multi_lvl[lane] = multi_lvl[lane] || multi_lvl[lane+span] ||
            (any_lvl[lane] && any_lvl[lane+span]);
        any_lvl[lane] = any_lvl[lane] || any_lvl[lane+span];
      end
    end
    cand_multi = multi_lvl[0];
  end

  assign free_count = (PoolIdxW + 1)'($countones(~slot_valid_q));
  assign pool_full = (slot_valid_q == '1);
  assign pool_room = (free_count > (PoolIdxW + 1)'(cand_valid_q));
  assign scanning = !sweep_active_q && !pool_full && !scan_idle_q;
  assign pick = scanning && pool_room && cand_any;

  // a window is left once it holds at most the candidate taken now
  assign advance = scanning && win_valid_q && (!cand_any || (pick && !cand_multi));
  assign win_load = scanning && (!win_valid_q || advance);
  assign scan_wrap = (win_ptr_q == ScanPtrW'(ScanSteps - 1));
  assign pass_empty = advance && scan_wrap && !seen_any_q && !elig_any;

  // a pass that saw no eligible tag parks the scanner, and a wanted victim then needs a sweep
  assign scan_stuck = vic_need_i && !sweep_active_q && !pool_full &&
      ((engine_en && pass_empty) || scan_idle_q);

  assign wake_scan = (evt_valid_i[0] && evt_i[0].busy_clr) || (evt_valid_i[1] && evt_i[1].busy_clr);

  assign sweep_start = engine_en && sweep_pending_q && !sweep_active_q;
  assign sweep_done = sweep_active_q && (sweep_ptr_q == SweepPtrW'(SweepSteps - 1));

  assign engine_en = cg_force_i || sweep_pending_q || sweep_active_q || cand_valid_q ||
      (!pool_full && !scan_idle_q);

  jg_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i(engine_en),
      .test_en_i(1'b0),
      .clk_o(gen_clk)
  );

  // sweep pointer, window pointer and pass level
  always_ff @(posedge gen_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
      sweep_ptr_q    <= '0;
      win_ptr_q      <= '0;
      scan_level_q   <= '0;
      seen_any_q     <= 1'b0;
      seen_min_q     <= TopLevel;
    end else begin
      if (sweep_start) begin
        sweep_active_q <= 1'b1;
        sweep_ptr_q    <= '0;
      end else if (sweep_done) begin
        sweep_active_q <= 1'b0;
      end else if (sweep_active_q) begin
        sweep_ptr_q <= sweep_ptr_q + 1'b1;
      end

      if (sweep_done) begin
        win_ptr_q    <= '0;
        scan_level_q <= '0;
        seen_any_q   <= 1'b0;
        seen_min_q   <= TopLevel;
      end else begin
        if (win_load) begin
          win_ptr_q <= load_ptr;
        end
        if (advance) begin
          if (scan_wrap) begin
            seen_any_q   <= 1'b0;
            seen_min_q   <= TopLevel;
            scan_level_q <= (elig_any && (window_min < seen_min_q)) ? window_min : seen_min_q;
          end else if (elig_any) begin
            seen_any_q <= 1'b1;
            if (window_min < seen_min_q) begin
              seen_min_q <= window_min;
            end
          end
        end
      end
    end
  end

  // the window is dropped whenever the scanner stops, because the gated clock misses events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
    end else if (!scanning || sweep_done) begin
      win_valid_q <= 1'b0;
    end else if (win_load) begin
      win_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge gen_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      win_elig_q <= '0;
    end else if (win_load) begin
      win_elig_q <= load_elig & ~load_mask;
    end else begin
      for (int lane = 0; lane < ScanWidth; lane++) begin
        if (lane_leave[lane] || (pick && pick_onehot[lane])) begin
          win_elig_q[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge gen_clk) begin
    if (win_load) begin
      win_dirty_q <= load_dirty;
      win_level_q <= load_level;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_idle_q <= 1'b0;
    end else if (sweep_done || wake_scan) begin
      scan_idle_q <= 1'b0;
    end else if (engine_en && pass_empty) begin
      scan_idle_q <= 1'b1;
    end
  end

  // the picked tag is checked against the events of the pick cycle and of its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      evt_leave_q  <= '0;
    end else begin
      cand_valid_q <= pick;
      evt_leave_q  <= evt_leave;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      cand_idx_q <= TagIdxW'({win_ptr_q, pick_lane});
    end
    evt_idx_q[0] <= evt_i[0].idx;
    evt_idx_q[1] <= evt_i[1].idx;
  end

  // The push decision sees the events of the pick cycle only, which keeps the event inputs off
  // the wide pool flag decode. A tag whose event arrives in the push cycle itself is pushed, but
  // its pool flag is cleared by the event and its slot is not set.
  always_comb begin
    cand_leaving = 1'b0;
    cand_leaving_now = 1'b0;
    for (int c = 0; c < 2; c++) begin
      if (evt_leave[c] && (evt_i[c].idx == cand_idx_q)) begin
        cand_leaving_now = 1'b1;
      end
      if (evt_leave_q[c] && (evt_idx_q[c] == cand_idx_q)) begin
        cand_leaving = 1'b1;
      end
    end
  end

  assign scan_push = cand_valid_q && !cand_leaving && !pool_full;

  // pool slots: a slot leaves when its tag changes, and the offer for the next cycle is the first
  // slot still live then
  always_comb begin
    for (int s = 0; s < PoolSize; s++) begin
      slot_leave[s] = 1'b0;
      for (int c = 0; c < 2; c++) begin
        if (evt_leave[c] && (evt_i[c].idx == slot_idx_q[s])) begin
          slot_leave[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    free_slot = '0;
    for (int s = PoolSize - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        free_slot = PoolIdxW'(s);
      end
    end
  end

  assign offer_taken = offer_valid_q && vic_ready_i;

  always_comb begin
    for (int s = 0; s < PoolSize; s++) begin
      slot_valid_d[s] = slot_valid_q[s] && !slot_leave[s] &&
          !(offer_taken && (offer_slot_q == PoolIdxW'(s)));
      slot_idx_d[s] = slot_idx_q[s];
      if (scan_push && (free_slot == PoolIdxW'(s))) begin
        slot_valid_d[s] = !cand_leaving_now;
        slot_idx_d[s]   = cand_idx_q;
      end
    end
    offer_next_valid = (slot_valid_d != '0);
    offer_next_slot  = '0;
    for (int s = PoolSize - 1; s >= 0; s--) begin
      if (slot_valid_d[s]) begin
        offer_next_slot = PoolIdxW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
      clk_en_q      <= 1'b0;
    end else begin
      slot_valid_q  <= slot_valid_d;
      offer_valid_q <= offer_next_valid;
      offer_slot_q  <= offer_next_slot;
      clk_en_q      <= engine_en;
    end
  end

  // pool slot contents are data only
  always_ff @(posedge clk_i) begin
    if (scan_push) begin
      slot_idx_q[free_slot] <= cand_idx_q;
    end
    offer_idx_q <= slot_idx_d[offer_next_slot];
  end

  assign vic_valid_o = offer_valid_q;
  assign vic_idx_o   = offer_idx_q;
  assign clk_en_o    = clk_en_q;

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> $onehot(
      pick_onehot
  ) && pick_onehot[pick_lane]);
  // test plan cover points
  cp_sweep_on_empty_scan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scan_stuck && !sweep_pending_q);

  cp_victim_pool_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (evt_valid_i[0] && evt_i[0].hit && pooled_q[evt_i[0].idx[IdxW-1:0]]) ||
    (evt_valid_i[1] && evt_i[1].hit && pooled_q[evt_i[1].idx[IdxW-1:0]]));

  a_offer_valid_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vic_valid_o |-> valid_q[vic_idx_o[IdxW-1:0]] && !busy_q[vic_idx_o[IdxW-1:0]]);

  a_offer_pooled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vic_valid_o |-> pooled_q[vic_idx_o[IdxW-1:0]]);

  a_pool_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      slot_valid_q
  ) == $countones(
      pooled_q
  ));

  a_push_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_push |-> !pooled_q[cand_idx_q[IdxW-1:0]] && !slot_valid_q[free_slot]);

  a_sweep_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_start |=> sweep_active_q [* SweepSteps] ##1 !sweep_active_q);

  a_gated_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !engine_en |-> !pick && !sweep_active_q);
`endif

endmodule
