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
  localparam int unsigned PoolSize = Cfg.VictimPool;
  // Sweeps and pool refills run only this many cycles past the last lookup, victim taken or
  // vic_need_i, so the engine clock stops soon after the last host response. Events restart
  // nothing, because an owner update (the busy clear of a decoded hit) can trail the response.
  localparam int unsigned AwakeCycles = 16;
  localparam int unsigned AwakeW = $clog2(AwakeCycles + 1);

  // clock gating
  logic gen_clk;
  logic engine_en;
  logic clk_en_q;

  // requests of the tag unit
  logic [AwakeW-1:0] awake_count_q;
  logic awake;
  logic request;

  // sweep
  logic sweep_pending;
  logic sweep_active;
  logic sweep_run;
  logic [SweepPtrW-1:0] sweep_ptr;
  logic sweep_done;
  logic sweep_useful;
  logic scan_stuck;

  // window load
  logic [ScanPtrW-1:0] load_ptr;
  logic [ScanWidth-1:0] load_elig;
  logic [ScanWidth-1:0] load_dirty;
  logic [1:0] load_level[ScanWidth];

  // candidate and pool
  logic scan_idle;
  logic cand_valid;
  jg_tag_idx_t cand_idx;
  logic cand_leaving_now;
  logic scan_push;
  logic pool_full;
  logic pool_room;
  logic offer_valid;
  jg_tag_idx_t offer_idx;
  logic offer_taken;

  logic [1:0] evt_leave;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      evt_leave[c] = evt_valid_i[c] &&
          (evt_i[c].hit || evt_i[c].drop || evt_i[c].busy_set || evt_i[c].alloc);
    end
  end

  assign request = lookup_i || vic_need_i || offer_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_count_q <= '0;
    end else if (request) begin
      awake_count_q <= AwakeW'(AwakeCycles);
    end else if (awake_count_q != '0) begin
      awake_count_q <= awake_count_q - 1'b1;
    end
  end

  assign awake = (awake_count_q != '0);

  jg_gen_state #(
      .evt_t(evt_t),
      .NumTags(NumTags),
      .SweepWidth(SweepWidth),
      .ScanWidth(ScanWidth)
  ) u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .evt_valid_i(evt_valid_i),
      .evt_i(evt_i),
      .sweep_active_i(sweep_run),
      .sweep_ptr_i(sweep_ptr),
      .scan_push_i(scan_push),
      .cand_idx_i(cand_idx),
      .offer_taken_i(offer_taken),
      .offer_idx_i(offer_idx),
      .load_ptr_i(load_ptr),
      .load_elig_o(load_elig),
      .load_dirty_o(load_dirty),
      .load_level_o(load_level),
      .sweep_useful_o(sweep_useful)
  );

  jg_gen_sweep #(
      .NumTags(NumTags),
      .SweepWidth(SweepWidth)
  ) u_sweep (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gen_clk_i(gen_clk),
      .awake_i(awake),
      .gen_period_i(gen_period_i),
      .lookup_i(lookup_i),
      .scan_stuck_i(scan_stuck),
      .sweep_pending_o(sweep_pending),
      .sweep_active_o(sweep_active),
      .sweep_run_o(sweep_run),
      .sweep_ptr_o(sweep_ptr),
      .sweep_done_o(sweep_done)
  );

  jg_gen_scan #(
      .evt_t(evt_t),
      .NumTags(NumTags),
      .ScanWidth(ScanWidth)
  ) u_scan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gen_clk_i(gen_clk),
      .engine_en_i(engine_en),
      .awake_i(awake),
      .evt_valid_i(evt_valid_i),
      .evt_i(evt_i),
      .evt_leave_i(evt_leave),
      .sweep_active_i(sweep_active),
      .sweep_done_i(sweep_done),
      .sweep_useful_i(sweep_useful),
      .vic_need_i(vic_need_i),
      .scan_stuck_o(scan_stuck),
      .load_ptr_o(load_ptr),
      .load_elig_i(load_elig),
      .load_dirty_i(load_dirty),
      .load_level_i(load_level),
      .pool_full_i(pool_full),
      .pool_room_i(pool_room),
      .scan_idle_o(scan_idle),
      .cand_valid_o(cand_valid),
      .cand_idx_o(cand_idx),
      .cand_leaving_now_o(cand_leaving_now),
      .scan_push_o(scan_push)
  );

  jg_gen_pool #(
      .evt_t(evt_t),
      .PoolSize(PoolSize)
  ) u_pool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .evt_i(evt_i),
      .evt_leave_i(evt_leave),
      .cand_valid_i(cand_valid),
      .cand_idx_i(cand_idx),
      .cand_leaving_now_i(cand_leaving_now),
      .scan_push_i(scan_push),
      .pool_full_o(pool_full),
      .pool_room_o(pool_room),
      .offer_valid_o(offer_valid),
      .vic_ready_i(vic_ready_i),
      .offer_idx_o(offer_idx),
      .offer_taken_o(offer_taken)
  );

  assign engine_en = cg_force_i || cand_valid ||
      (awake && (sweep_pending || sweep_active || (!pool_full && !scan_idle)));

  jg_clk_gate u_clk_gate (
      .clk_i(clk_i),
      .en_i(engine_en),
      .test_en_i(1'b0),
      .clk_o(gen_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= engine_en;
    end
  end

  assign vic_valid_o = offer_valid;
  assign vic_idx_o   = offer_idx;
  assign clk_en_o    = clk_en_q;

`ifndef SYNTHESIS
  a_offer_valid_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vic_valid_o |-> u_state.valid_q[vic_idx_o[IdxW-1:0]] && !u_state.busy_q[vic_idx_o[IdxW-1:0]]);

  a_offer_pooled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vic_valid_o |-> u_state.pooled_q[vic_idx_o[IdxW-1:0]]);

  a_pool_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      u_pool.slot_valid_q
  ) == $countones(
      u_state.pooled_q
  ));

  a_gated_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !engine_en |-> !sweep_run);

  a_push_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_push |-> !u_state.pooled_q[cand_idx[IdxW-1:0]] && !u_pool.slot_valid_q[u_pool.free_slot]);
`endif

endmodule
