module jg_gbuf_pick
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned Lines = LinesPerGranule,
    localparam int unsigned CountW = GbufIdxW + 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // entry state
    input  logic         [Entries-1:0]            valid_i,
    input  logic         [Entries-1:0]            dirty_i,
    input  logic         [Entries-1:0]            poison_i,
    input  logic         [Entries-1:0][Lines-1:0] line_valid_i,
    input  logic         [Entries-1:0]            wb_want_i,
    input  logic         [Entries-1:0]            flight_i,
    input  logic         [Entries-1:0]            forced_i,
    input  logic         [Entries-1:0]            fill_busy_i,
    input  logic         [Entries-1:0]            pinned_i,
    input  logic         [ CountW-1:0]            dirty_count_i,
    // uses of entries
    input  logic                                  rd_touch_i,
    input  jg_gbuf_idx_t                          rd_entry_i,
    input  logic         [Entries-1:0]            rd_hit_i,
    input  logic                                  rd_starved_i,
    input  logic                                  wr_touch_i,
    input  jg_gbuf_idx_t                          wr_entry_i,
    input  logic         [Entries-1:0]            held_i,
    input  logic                                  held_alloc_req_i,
    input  logic                                  held_alloc_i,
    input  logic         [        1:0]            new_dirty_i,
    input  logic                                  claim_wait_i,
    input  logic                                  cm_valid_i,
    input  jg_gbuf_idx_t                          cm_entry_i,
    input  logic                                  drop_wait_i,
    input  logic         [Entries-1:0]            zero_hold_i,
    input  logic                                  wb_idle_i,
    // choices
    output logic                                  victim_found_o,
    output jg_gbuf_idx_t                          victim_idx_o,
    output logic         [Entries-1:0]            victim_vec_o,
    output logic                                  wb_select_o,
    output jg_gbuf_idx_t                          wb_entry_o,
    output logic         [Entries-1:0]            wb_fill_need_o,
    output logic                                  want_o,
    output jg_gbuf_idx_t                          want_entry_o,
    output logic                                  rd_hold_o
);

  typedef logic [Entries-1:0] entry_vec_t;

  function automatic jg_gbuf_idx_t first_index(entry_vec_t vec);
    jg_gbuf_idx_t idx;
    idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = jg_gbuf_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [CountW-1:0] count_ones(entry_vec_t vec);
    logic [CountW-1:0] count;
    count = '0;
    for (int i = 0; i < Entries; i++) begin
      count = count + CountW'(vec[i]);
    end
    return count;
  endfunction

  entry_vec_t                victim_base;
  entry_vec_t                victim_free;
  entry_vec_t                victim_clean;
  entry_vec_t                victim_oldest;
  entry_vec_t                lines_ready;
  entry_vec_t                wb_cand;
  entry_vec_t                wb_oldest;
  entry_vec_t                trig_cand;
  entry_vec_t                trig_oldest;
  logic         [CountW-1:0] queued_count;
  logic         [CountW+1:0] future_dirty;
  logic                      trig_lookahead;
  logic                      trig_demand;
  logic                      trig_victim;
  logic                      trigger;
  logic                      trig_pend_q;
  jg_gbuf_idx_t              trig_idx_q;
  logic                      rd_trig_q;
  entry_vec_t                rd_wait_q;

  // victims: free entries first, then the least recently used clean one
  assign victim_base = ~dirty_i & ~pinned_i & ~rd_hit_i & ~held_i;
  assign victim_free = victim_base & ~valid_i;
  assign victim_clean = victim_base & valid_i;
  assign victim_found_o = (victim_base != '0);
  assign victim_idx_o = (victim_free != '0) ? first_index(victim_free) : first_index(victim_oldest);

  // the same choice as a one-hot vector for the entry state, which then needs no index decode
  always_comb begin
    victim_vec_o = victim_oldest;
    if (victim_free != '0) begin
      victim_vec_o = '0;
      for (int e = Entries - 1; e >= 0; e--) begin
        if (victim_free[e]) begin
          victim_vec_o    = '0;
          victim_vec_o[e] = 1'b1;
        end
      end
    end
  end

  jg_gbuf_lru #(
      .Entries(Entries),
      .Queries(3)
  ) u_lru (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .touch_a_i(rd_touch_i),
      .touch_a_idx_i(rd_entry_i),
      .touch_b_i(wr_touch_i || held_alloc_i),
      .touch_b_idx_i(held_alloc_i ? victim_idx_o : wr_entry_i),
      .set_i({trig_cand, wb_cand, victim_clean}),
      .oldest_o({trig_oldest, wb_oldest, victim_oldest})
  );

  // write-back selection
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      lines_ready[e] = (&line_valid_i[e]) || poison_i[e];
    end
  end

  // The entry that UnitZero waits for is not selected, because the step samples its use a cycle
  // before the drop and a job started in between would leave after the drop.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      wb_cand[e] = wb_want_i[e] && dirty_i[e] && !flight_i[e] && lines_ready[e] &&
                   !zero_hold_i[e] && !(cm_valid_i && cm_entry_i == jg_gbuf_idx_t'(e));
      wb_fill_need_o[e] = wb_want_i[e] && dirty_i[e] && !lines_ready[e] && !fill_busy_i[e];
    end
  end

  assign wb_select_o = wb_idle_i && (wb_cand != '0) && !drop_wait_i;
  assign wb_entry_o = first_index(wb_oldest);

  // write-back triggers: look-ahead over the held and next write, demand, starved allocation
  assign queued_count = count_ones(wb_want_i & dirty_i & ~flight_i);
  assign trig_cand = dirty_i & ~wb_want_i & ~flight_i;
  assign future_dirty = (CountW + 2)'(dirty_count_i) + (CountW + 2)'(new_dirty_i);
  assign trig_lookahead = future_dirty > (CountW + 2)'(Cfg.DirtyMax) + (CountW + 2)'(queued_count);
  assign trig_demand = claim_wait_i && (queued_count == '0);
  assign trig_victim = (rd_starved_i || (held_alloc_req_i && !victim_found_o)) &&
                       (queued_count == '0) && (flight_i == '0);
  assign trigger = (trig_cand != '0) && (trig_lookahead || trig_demand || trig_victim) &&
                   !drop_wait_i && !trig_pend_q;

  // the trigger takes effect a cycle later, and no new one is decided in that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_pend_q <= 1'b0;
      trig_idx_q  <= '0;
    end else begin
      trig_pend_q <= trigger;
      trig_idx_q  <= first_index(trig_oldest);
    end
  end

  assign want_o       = trig_pend_q;
  assign want_entry_o = trig_idx_q;

  // A read that started a write-back for want of a victim stays in the lookup until that
  // write-back is stored, even when another entry frees first, because no other host response
  // waits for it and the encoders would run on after the read's answer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_trig_q <= 1'b0;
      rd_wait_q <= '0;
    end else begin
      rd_trig_q <= trigger && trig_victim && rd_starved_i;
      rd_wait_q <= (rd_wait_q & forced_i) | (rd_trig_q ? (entry_vec_t'(1) << trig_idx_q) : '0);
    end
  end

  assign rd_hold_o = rd_trig_q || ((rd_wait_q & forced_i) != '0);

`ifndef SYNTHESIS
  a_victim_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    victim_found_o |-> victim_vec_o == (entry_vec_t'(1) << victim_idx_o));
`endif

endmodule
