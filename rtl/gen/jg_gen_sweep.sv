module jg_gen_sweep #(
    parameter int unsigned NumTags = 2048,
    parameter int unsigned SweepWidth = 64,
    localparam int unsigned SweepSteps = NumTags / SweepWidth,
    localparam int unsigned SweepPtrW = (SweepSteps > 1) ? $clog2(SweepSteps) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 gen_clk_i,
    input  logic                 awake_i,
    input  logic [         15:0] gen_period_i,
    input  logic                 lookup_i,
    input  logic                 scan_stuck_i,
    output logic                 sweep_pending_o,
    output logic                 sweep_active_o,
    output logic                 sweep_run_o,
    output logic [SweepPtrW-1:0] sweep_ptr_o,
    output logic                 sweep_done_o
);

  // lookup counting, on the free clock
  logic [16:0] lookup_count_q;
  logic [16:0] period;
  logic sweep_pending_q;
  logic sweep_start;
  logic sweep_run;
  logic sweep_done;
  logic period_hit;

  // sweep pointer, on the gated clock
  logic sweep_active_q;
  logic [SweepPtrW-1:0] sweep_ptr_q;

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
      // An empty scan seen in the cycle that the pending sweep starts asks for that same sweep,
      // so it must not leave a second one pending.
      if (period_hit || (scan_stuck_i && !sweep_pending_q)) begin
        sweep_pending_q <= 1'b1;
      end else if (sweep_start) begin
        sweep_pending_q <= 1'b0;
      end
    end
  end

  // a sweep holds its place while the tag unit is quiet
  assign sweep_start = awake_i && sweep_pending_q && !sweep_active_q;
  assign sweep_run   = awake_i && sweep_active_q;
  assign sweep_done  = sweep_run && (sweep_ptr_q == SweepPtrW'(SweepSteps - 1));

  always_ff @(posedge gen_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b0;
      sweep_ptr_q    <= '0;
    end else begin
      if (sweep_start) begin
        sweep_active_q <= 1'b1;
        sweep_ptr_q    <= '0;
      end else if (sweep_done) begin
        sweep_active_q <= 1'b0;
      end else if (sweep_run) begin
        sweep_ptr_q <= sweep_ptr_q + 1'b1;
      end
    end
  end

  assign sweep_pending_o = sweep_pending_q;
  assign sweep_active_o  = sweep_active_q;
  assign sweep_run_o     = sweep_run;
  assign sweep_ptr_o     = sweep_ptr_q;
  assign sweep_done_o    = sweep_done;

`ifndef SYNTHESIS
  // test plan cover points
  cp_sweep_on_empty_scan :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scan_stuck_i && !sweep_pending_q);

  a_sweep_begin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_start |=> sweep_active_q && (sweep_ptr_q == '0));
  a_sweep_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_run && !sweep_done |=> sweep_active_q && (sweep_ptr_q == $past(sweep_ptr_q) + 1'b1));
  a_sweep_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_active_q && !sweep_run |=> sweep_active_q && $stable(sweep_ptr_q));
  a_sweep_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_done |=> !sweep_active_q);
`endif

endmodule
