module jg_gen_state
  import jg_pkg::*;
#(
    parameter type evt_t = jg_gen_evt_t,
    parameter int unsigned NumTags = 2048,
    parameter int unsigned SweepWidth = 64,
    parameter int unsigned ScanWidth = 64,
    localparam int unsigned IdxW = $clog2(NumTags),
    localparam int unsigned SweepSteps = NumTags / SweepWidth,
    localparam int unsigned SweepPtrW = (SweepSteps > 1) ? $clog2(SweepSteps) : 1,
    localparam int unsigned ScanSteps = NumTags / ScanWidth,
    localparam int unsigned ScanPtrW = (ScanSteps > 1) ? $clog2(ScanSteps) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // events from the tag unit
    input  logic        [          1:0] evt_valid_i,
    input  evt_t                        evt_i         [        2],
    // sweep
    input  logic                        sweep_active_i,
    input  logic        [SweepPtrW-1:0] sweep_ptr_i,
    // pool entry and hand-out
    input  logic                        scan_push_i,
    input  jg_tag_idx_t                 cand_idx_i,
    input  logic                        offer_taken_i,
    input  jg_tag_idx_t                 offer_idx_i,
    // window load
    input  logic        [ ScanPtrW-1:0] load_ptr_i,
    output logic        [ScanWidth-1:0] load_elig_o,
    output logic        [ScanWidth-1:0] load_dirty_o,
    output logic        [          1:0] load_level_o  [ScanWidth],
    output logic                        sweep_useful_o
);

  localparam int unsigned EvtLowW = (IdxW > 6) ? 6 : IdxW;
  localparam int unsigned EvtLowN = 2 ** EvtLowW;
  localparam int unsigned EvtHighN = NumTags / EvtLowN;
  localparam int unsigned EvtHighW = (EvtHighN > 1) ? $clog2(EvtHighN) : 1;
  localparam logic [1:0] TopLevel = 2'd3;

  logic [NumTags-1:0] valid_q;
  logic [NumTags-1:0] refd_q;
  logic [NumTags-1:0] dirty_q;
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] pooled_q;
  logic [NumTags-1:0] offered_q;
  logic [1:0] level_q[NumTags];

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

  function automatic logic [EvtHighW-1:0] evt_high_of(jg_tag_idx_t idx);
    return EvtHighW'(idx[IdxW-1:0] >> EvtLowW);
  endfunction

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
      sweep_sel[i] = sweep_active_i && (SweepPtrW'(i / SweepWidth) == sweep_ptr_i);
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
        end else if (scan_push_i && (cand_idx_i[IdxW-1:0] == IdxW'(i))) begin
          pooled_q[i] <= 1'b1;
        end else if (offer_taken_i && (offer_idx_i[IdxW-1:0] == IdxW'(i))) begin
          pooled_q[i] <= 1'b0;
        end

        // a tag handed out once is not offered again until its state changes or a sweep passes
        if (ev_leave[i] || sweep_sel[i]) begin
          offered_q[i] <= 1'b0;
        end else if (offer_taken_i && (offer_idx_i[IdxW-1:0] == IdxW'(i))) begin
          offered_q[i] <= 1'b1;
        end
      end
    end
  end

  // a sweep can make a victim only of an idle tag that is referenced or was handed out
  assign sweep_useful_o = |(valid_q & ~busy_q & ~pooled_q & (refd_q | offered_q));

  // eligibility, dirty flag and level of the window being loaded
  always_comb begin
    for (int lane = 0; lane < ScanWidth; lane++) begin
      load_elig_o[lane]  = 1'b0;
      load_dirty_o[lane] = 1'b0;
      load_level_o[lane] = '0;
      for (int w = 0; w < ScanSteps; w++) begin
        if (load_ptr_i == ScanPtrW'(w)) begin
          load_elig_o[lane] = valid_q[w*ScanWidth+lane] && !busy_q[w*ScanWidth+lane] &&
              !refd_q[w*ScanWidth+lane] && !pooled_q[w*ScanWidth+lane] &&
              !offered_q[w*ScanWidth+lane];
          load_dirty_o[lane] = dirty_q[w*ScanWidth+lane];
          load_level_o[lane] = level_q[w*ScanWidth+lane];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // test plan cover points
  cp_victim_pool_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (evt_valid_i[0] && evt_i[0].hit && pooled_q[evt_i[0].idx[IdxW-1:0]]) ||
    (evt_valid_i[1] && evt_i[1].hit && pooled_q[evt_i[1].idx[IdxW-1:0]]));
`endif

endmodule
