module jg_gen_scan
  import jg_pkg::*;
#(
    parameter type evt_t = jg_gen_evt_t,
    parameter int unsigned NumTags = 2048,
    parameter int unsigned ScanWidth = 64,
    localparam int unsigned IdxW = $clog2(NumTags),
    localparam int unsigned ScanSteps = NumTags / ScanWidth,
    localparam int unsigned ScanPtrW = (ScanSteps > 1) ? $clog2(ScanSteps) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        gen_clk_i,
    input  logic                        engine_en_i,
    input  logic                        awake_i,
    // events from the tag unit
    input  logic        [          1:0] evt_valid_i,
    input  evt_t                        evt_i             [        2],
    input  logic        [          1:0] evt_leave_i,
    // sweep
    input  logic                        sweep_active_i,
    input  logic                        sweep_done_i,
    input  logic                        sweep_useful_i,
    input  logic                        vic_need_i,
    output logic                        scan_stuck_o,
    // window load from the per-tag state
    output logic        [ ScanPtrW-1:0] load_ptr_o,
    input  logic        [ScanWidth-1:0] load_elig_i,
    input  logic        [ScanWidth-1:0] load_dirty_i,
    input  logic        [          1:0] load_level_i      [ScanWidth],
    // candidate for the pool
    input  logic                        pool_full_i,
    input  logic                        pool_room_i,
    output logic                        scan_idle_o,
    output logic                        cand_valid_o,
    output jg_tag_idx_t                 cand_idx_o,
    output logic                        cand_leaving_now_o,
    output logic                        scan_push_o
);

  localparam int unsigned ScanLaneW = (ScanWidth > 1) ? $clog2(ScanWidth) : 1;
  localparam logic [1:0] TopLevel = 2'd3;

  // pass level and parking
  logic [1:0] scan_level_q;
  logic seen_any_q;
  logic [1:0] seen_min_q;
  logic scan_idle_q;
  logic scanning;
  logic pass_empty;

  // scan window, loaded one cycle ahead of the pick
  logic win_valid_q;
  logic [ScanPtrW-1:0] win_ptr_q;
  logic [ScanPtrW-1:0] next_ptr;
  logic [ScanPtrW-1:0] load_ptr;
  logic win_load;
  logic [ScanWidth-1:0] win_elig_q;
  logic [ScanWidth-1:0] win_dirty_q;
  logic [1:0] win_level_q[ScanWidth];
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
  logic after_sweep_q;
  logic futile_q;
  logic futile_pass;
  logic tag_renewed;

  // picked candidate, pushed into the pool one cycle later
  logic cand_valid_q;
  jg_tag_idx_t cand_idx_q;
  logic cand_leaving;
  logic cand_leaving_now;
  logic scan_push;
  logic [1:0] evt_leave_q;
  jg_tag_idx_t evt_idx_q[2];

  function automatic logic [ScanPtrW-1:0] window_of(jg_tag_idx_t idx);
    return ScanPtrW'(idx[IdxW-1:0] >> ScanLaneW);
  endfunction

  function automatic logic [ScanLaneW-1:0] lane_of(jg_tag_idx_t idx);
    return ScanLaneW'(idx[IdxW-1:0] & IdxW'(ScanWidth - 1));
  endfunction

  // window load: the next window while the current one finishes, else the current one again
  assign next_ptr   = (win_ptr_q == ScanPtrW'(ScanSteps - 1)) ? '0 : win_ptr_q + 1'b1;
  assign load_ptr   = win_valid_q ? next_ptr : win_ptr_q;
  assign load_ptr_o = load_ptr;

  // lanes that leave in this cycle, or are being picked or pushed, load as not eligible
  always_comb begin
    load_mask  = '0;
    lane_leave = '0;
    for (int c = 0; c < 2; c++) begin
      if (evt_leave_i[c]) begin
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

  assign scanning = awake_i && !sweep_active_i && !pool_full_i && !scan_idle_q;
  assign pick = scanning && pool_room_i && cand_any;

  // a window is left once it holds at most the candidate taken now
  assign advance = scanning && win_valid_q && (!cand_any || (pick && !cand_multi));
  assign win_load = scanning && (!win_valid_q || advance);
  assign scan_wrap = (win_ptr_q == ScanPtrW'(ScanSteps - 1));
  assign pass_empty = advance && scan_wrap && !seen_any_q && !elig_any;

  // A pass that saw no eligible tag parks the scanner, and a wanted victim then needs a sweep,
  // but only while some idle tag is referenced or handed out, which the sweep clears. When the
  // first pass after a sweep is empty as well, no further sweep starts, from that pass on, until
  // an alloc, hit or busy clear comes. Otherwise an empty or wholly busy cache with the free
  // sub-blocks below SBA_LOW would sweep for ever with the engine clock on.
  assign futile_pass = engine_en_i && pass_empty && after_sweep_q;
  assign scan_stuck = vic_need_i && sweep_useful_i && !sweep_active_i && !pool_full_i &&
      !futile_q && ((engine_en_i && pass_empty && !after_sweep_q) || scan_idle_q);

  always_comb begin
    tag_renewed = 1'b0;
    for (int c = 0; c < 2; c++) begin
      if (evt_valid_i[c] && (evt_i[c].alloc || evt_i[c].hit || evt_i[c].busy_clr)) begin
        tag_renewed = 1'b1;
      end
    end
  end

  // a pass that sees such an event may have scanned its tag before it, so it proves nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_sweep_q <= 1'b0;
      futile_q      <= 1'b0;
    end else begin
      if (sweep_done_i) begin
        after_sweep_q <= 1'b1;
      end else if (tag_renewed || (engine_en_i && advance && scan_wrap)) begin
        after_sweep_q <= 1'b0;
      end
      if (tag_renewed) begin
        futile_q <= 1'b0;
      end else if (futile_pass) begin
        futile_q <= 1'b1;
      end
    end
  end

  assign wake_scan = (evt_valid_i[0] && evt_i[0].busy_clr) || (evt_valid_i[1] && evt_i[1].busy_clr);

  // window pointer and pass level
  always_ff @(posedge gen_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_ptr_q    <= '0;
      scan_level_q <= '0;
      seen_any_q   <= 1'b0;
      seen_min_q   <= TopLevel;
    end else begin
      if (sweep_done_i) begin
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
    end else if (!scanning || sweep_done_i) begin
      win_valid_q <= 1'b0;
    end else if (win_load) begin
      win_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge gen_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_elig_q <= '0;
    end else if (win_load) begin
      win_elig_q <= load_elig_i & ~load_mask;
    end else begin
      for (int lane = 0; lane < ScanWidth; lane++) begin
        if (lane_leave[lane] || (pick && pick_onehot[lane])) begin
          win_elig_q[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge gen_clk_i) begin
    if (win_load) begin
      win_dirty_q <= load_dirty_i;
      win_level_q <= load_level_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_idle_q <= 1'b0;
    end else if (sweep_done_i || wake_scan) begin
      scan_idle_q <= 1'b0;
    end else if (engine_en_i && pass_empty) begin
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
      evt_leave_q  <= evt_leave_i;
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
      if (evt_leave_i[c] && (evt_i[c].idx == cand_idx_q)) begin
        cand_leaving_now = 1'b1;
      end
      if (evt_leave_q[c] && (evt_idx_q[c] == cand_idx_q)) begin
        cand_leaving = 1'b1;
      end
    end
  end

  assign scan_push          = cand_valid_q && !cand_leaving && !pool_full_i;

  assign scan_stuck_o       = scan_stuck;
  assign scan_idle_o        = scan_idle_q;
  assign cand_valid_o       = cand_valid_q;
  assign cand_idx_o         = cand_idx_q;
  assign cand_leaving_now_o = cand_leaving_now;
  assign scan_push_o        = scan_push;

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> $onehot(
      pick_onehot
  ) && pick_onehot[pick_lane]);

  a_gated_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !engine_en_i |-> !pick && !win_load);
`endif

endmodule
