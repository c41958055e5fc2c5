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

  // victim pool
  logic [PoolSize-1:0] slot_valid_q;
  logic [PoolSize-1:0] slot_live;
  jg_tag_idx_t slot_idx_q[PoolSize];
  logic [PoolIdxW-1:0] offer_slot;
  logic [PoolIdxW-1:0] free_slot;
  logic pool_full;
  logic offer_taken;

  // sweep and scan control, on the gated clock
  logic gen_clk;
  logic engine_en;
  logic sweep_active_q;
  logic [SweepPtrW-1:0] sweep_ptr_q;
  logic [ScanPtrW-1:0] scan_ptr_q;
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

  // scan window
  typedef struct packed {
    logic       valid;
    logic       busy;
    logic       refd;
    logic       pooled;
    logic       offered;
    logic       dirty;
    logic [1:0] level;
  } scan_state_t;

  scan_state_t window[ScanWidth];
  logic cand_leaving;
  logic [ScanWidth-1:0] elig_mask;
  logic [ScanWidth-1:0] cand_mask;
  logic [1:0] window_min;
  logic elig_any;
  logic [ScanWidth-1:0] clean_mask;
  logic [ScanLaneW-1:0] cand_lane;
  logic cand_any;
  logic scan_push;
  jg_tag_idx_t cand_idx;
  logic scan_wrap;
  logic scan_stuck;
  logic wake_scan;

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

  always_comb begin
    ev_alloc     = '0;
    ev_hit       = '0;
    ev_drop      = '0;
    ev_busy_set  = '0;
    ev_busy_clr  = '0;
    ev_dirty_set = '0;
    ev_dirty_clr = '0;
    for (int c = 0; c < 2; c++) begin
      if (evt_valid_i[c]) begin
        ev_alloc[evt_i[c].idx[IdxW-1:0]] |= evt_i[c].alloc;
        ev_hit[evt_i[c].idx[IdxW-1:0]] |= evt_i[c].hit;
        ev_drop[evt_i[c].idx[IdxW-1:0]] |= evt_i[c].drop;
        ev_busy_set[evt_i[c].idx[IdxW-1:0]] |= evt_i[c].busy_set;
        ev_busy_clr[evt_i[c].idx[IdxW-1:0]] |= evt_i[c].busy_clr;
        ev_dirty_set[evt_i[c].idx[IdxW-1:0]] |= evt_i[c].dirty_set;
        ev_dirty_clr[evt_i[c].idx[IdxW-1:0]] |= evt_i[c].dirty_clr;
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
        end else if (scan_push && (cand_idx[IdxW-1:0] == IdxW'(i))) begin
          pooled_q[i] <= 1'b1;
        end else if (offer_taken && (slot_idx_q[offer_slot][IdxW-1:0] == IdxW'(i))) begin
          pooled_q[i] <= 1'b0;
        end

        // a tag handed out once is not offered again until its state changes or a sweep passes
        if (ev_leave[i] || sweep_sel[i]) begin
          offered_q[i] <= 1'b0;
        end else if (offer_taken && (slot_idx_q[offer_slot][IdxW-1:0] == IdxW'(i))) begin
          offered_q[i] <= 1'b1;
        end
      end
    end
  end

  // the scan window, read with one mux per lane across the windows
  always_comb begin
    for (int lane = 0; lane < ScanWidth; lane++) begin
      window[lane] = '0;
      for (int w = 0; w < ScanSteps; w++) begin
        if (scan_ptr_q == ScanPtrW'(w)) begin
          window[lane].valid   = valid_q[w*ScanWidth+lane];
          window[lane].busy    = busy_q[w*ScanWidth+lane];
          window[lane].refd    = refd_q[w*ScanWidth+lane];
          window[lane].pooled  = pooled_q[w*ScanWidth+lane];
          window[lane].offered = offered_q[w*ScanWidth+lane];
          window[lane].dirty   = dirty_q[w*ScanWidth+lane];
          window[lane].level   = level_q[w*ScanWidth+lane];
        end
      end
    end
  end

  // candidates in the window, and the lowest pool among all eligible entries
  always_comb begin
    elig_mask  = '0;
    cand_mask  = '0;
    clean_mask = '0;
    window_min = TopLevel;
    for (int lane = 0; lane < ScanWidth; lane++) begin
      elig_mask[lane] = window[lane].valid && !window[lane].busy && !window[lane].refd &&
          !window[lane].pooled && !window[lane].offered;
      cand_mask[lane] = elig_mask[lane] && (window[lane].level == scan_level_q);
      clean_mask[lane] = cand_mask[lane] && !window[lane].dirty;
      if (elig_mask[lane] && (window[lane].level < window_min)) begin
        window_min = window[lane].level;
      end
    end
  end

  // a candidate whose tag changes in this cycle is not pushed
  always_comb begin
    cand_leaving = 1'b0;
    for (int c = 0; c < 2; c++) begin
      if (evt_valid_i[c] && (evt_i[c].idx == cand_idx) &&
          (evt_i[c].hit || evt_i[c].drop || evt_i[c].busy_set || evt_i[c].alloc)) begin
        cand_leaving = 1'b1;
      end
    end
  end

  // clean candidates first, because a dirty victim costs a DRAM write
  always_comb begin
    cand_lane = '0;
    for (int lane = ScanWidth - 1; lane >= 0; lane--) begin
      if (cand_mask[lane] && (clean_mask == '0 || clean_mask[lane])) begin
        cand_lane = ScanLaneW'(lane);
      end
    end
  end

  assign elig_any = (elig_mask != '0);
  assign cand_any = (cand_mask != '0);
  assign cand_idx = TagIdxW'(int'(scan_ptr_q) * ScanWidth + int'(cand_lane));
  assign scanning = !sweep_active_q && !pool_full && !scan_idle_q;
  assign scan_push = engine_en && scanning && cand_any && !cand_leaving;
  assign scan_wrap = (scan_ptr_q == ScanPtrW'(ScanSteps - 1));
  assign pass_empty = scan_wrap && !seen_any_q && !elig_any;

  // a pass that saw no eligible tag parks the scanner, and a wanted victim then needs a sweep
  assign scan_stuck = vic_need_i && !sweep_active_q && !pool_full &&
      ((engine_en && scanning && pass_empty) || scan_idle_q);

  assign wake_scan = (evt_valid_i[0] && evt_i[0].busy_clr) || (evt_valid_i[1] && evt_i[1].busy_clr);

  assign sweep_start = engine_en && sweep_pending_q && !sweep_active_q;
  assign sweep_done = sweep_active_q && (sweep_ptr_q == SweepPtrW'(SweepSteps - 1));

  assign engine_en = cg_force_i || sweep_pending_q || sweep_active_q || (!pool_full && !scan_idle_q);
  assign clk_en_o = engine_en;

  jg_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i(engine_en),
      .test_en_i(1'b0),
      .clk_o(gen_clk)
  );

  // sweep and scan pointers
  always_ff @(posedge gen_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
      sweep_ptr_q    <= '0;
      scan_ptr_q     <= '0;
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
        scan_ptr_q   <= '0;
        scan_level_q <= '0;
        seen_any_q   <= 1'b0;
        seen_min_q   <= TopLevel;
      end else if (scanning && (!cand_any || ($countones(cand_mask) == 1))) begin
        // a window is left once it holds at most the candidate taken now
        if (scan_wrap) begin
          scan_ptr_q   <= '0;
          seen_any_q   <= 1'b0;
          seen_min_q   <= TopLevel;
          scan_level_q <= (elig_any && (window_min < seen_min_q)) ? window_min : seen_min_q;
        end else begin
          scan_ptr_q <= scan_ptr_q + 1'b1;
          if (elig_any) begin
            seen_any_q <= 1'b1;
            if (window_min < seen_min_q) begin
              seen_min_q <= window_min;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_idle_q <= 1'b0;
    end else if (sweep_done || wake_scan) begin
      scan_idle_q <= 1'b0;
    end else if (engine_en && scanning && pass_empty) begin
      scan_idle_q <= 1'b1;
    end
  end

  // victim pool slots, hiding a slot whose tag changes in this very cycle
  always_comb begin
    for (int s = 0; s < PoolSize; s++) begin
      slot_live[s] = slot_valid_q[s];
      for (int c = 0; c < 2; c++) begin
        if (evt_valid_i[c] && (evt_i[c].idx == slot_idx_q[s]) &&
            (evt_i[c].hit || evt_i[c].drop || evt_i[c].busy_set || evt_i[c].alloc)) begin
          slot_live[s] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    offer_slot = '0;
    free_slot  = '0;
    for (int s = PoolSize - 1; s >= 0; s--) begin
      if (slot_live[s]) begin
        offer_slot = PoolIdxW'(s);
      end
      if (!slot_valid_q[s]) begin
        free_slot = PoolIdxW'(s);
      end
    end
  end

  assign pool_full   = (slot_valid_q == '1);
  assign vic_valid_o = (slot_live != '0);
  assign vic_idx_o   = slot_idx_q[offer_slot];
  assign offer_taken = vic_valid_o && vic_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int s = 0; s < PoolSize; s++) begin
        if (slot_valid_q[s] && !slot_live[s]) begin
          slot_valid_q[s] <= 1'b0;
        end else if (offer_taken && (PoolIdxW'(s) == offer_slot)) begin
          slot_valid_q[s] <= 1'b0;
        end else if (scan_push && (PoolIdxW'(s) == free_slot)) begin
          slot_valid_q[s] <= 1'b1;
        end
      end
    end
  end

  // pool slot contents are data only
  always_ff @(posedge clk_i) begin
    if (scan_push) begin
      slot_idx_q[free_slot] <= cand_idx;
    end
  end

`ifndef SYNTHESIS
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
    scan_push |-> !pooled_q[cand_idx[IdxW-1:0]] && !slot_valid_q[free_slot]);

  a_sweep_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_start |=> sweep_active_q [* SweepSteps] ##1 !sweep_active_q);

  a_gated_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clk_en_o |-> !scan_push && !sweep_active_q);
`endif

endmodule
