module jg_gbuf_write
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type wr_req_t = jg_wr_req_t,
    parameter type wr_rsp_t = jg_wr_rsp_t,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned Lines = LinesPerGranule,
    localparam int unsigned CountW = GbufIdxW + 1,
    localparam int unsigned LineAddrW = GbufIdxW + LineIdxW
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    wr_req_valid_i,
    output logic                                    wr_req_ready_o,
    input  wr_req_t                                 wr_req_i,
    output logic                                    wr_rsp_valid_o,
    output wr_rsp_t                                 wr_rsp_o,
    input  logic                                    rsp_hold_i,
    // claims
    output logic                                    claim_valid_o,
    input  logic                                    claim_ready_i,
    input  logic                                    claim_stop_i,
    output logic                                    wr_held_o,
    output logic                                    claim_fire_o,
    output logic                                    claim_return_o,
    output logic                                    claim_own_o,
    // entry state
    input  logic         [  Entries-1:0]            valid_i,
    input  jg_granule_t  [  Entries-1:0]            granule_i,
    input  logic         [  Entries-1:0][Lines-1:0] line_valid_i,
    input  logic         [  Entries-1:0]            show_i,
    input  logic         [  Entries-1:0][Lines-1:0] written_i,
    input  logic         [  Entries-1:0]            dirty_i,
    input  logic         [  Entries-1:0]            poison_i,
    input  logic         [  Entries-1:0]            presenting_i,
    input  logic         [  Entries-1:0]            fill_busy_i,
    input  logic         [  Entries-1:0]            drop_i,
    input  logic         [   CountW-1:0]            dirty_count_i,
    input  logic                                    block_i,
    input  logic                                    fill_err_i,
    input  jg_gbuf_idx_t                            fr_entry_i,
    // allocation
    input  logic                                    victim_found_i,
    input  jg_gbuf_idx_t                            victim_idx_i,
    input  logic         [  Entries-1:0]            alloc_vec_i,
    input  jg_granule_t                             rd_granule_i,
    output logic                                    alloc_req_o,
    output logic                                    alloc_o,
    output logic                                    alloc_fill_o,
    output jg_granule_t                             held_granule_o,
    output logic                                    held_unbound_o,
    output logic         [  Entries-1:0]            held_mask_o,
    // commit stage and its data RAM port
    output logic                                    cm_valid_o,
    output jg_gbuf_idx_t                            cm_entry_o,
    output logic         [  Entries-1:0]            cm_vec_o,
    output logic                                    cm_store_o,
    output jg_line_idx_t                            cm_line_o,
    output logic                                    cm_uniform_o,
    output logic         [          7:0]            cm_value_o,
    output logic         [         39:0]            cm_tail_o,
    output logic                                    ram_req_o,
    output logic                                    ram_we_o,
    output logic         [LineAddrW-1:0]            ram_addr_o,
    output jg_data_t                                ram_wdata_o,
    input  logic                                    ram_gnt_i,
    input  logic                                    ram_rvalid_i,
    input  jg_data_t                                ram_rdata_i,
    // events
    output logic                                    direct_o,
    output logic                                    done_o,
    output logic                                    hit_o,
    output jg_gbuf_idx_t                            wr_idx_o,
    output logic                                    consume_o,
    output jg_gbuf_idx_t                            held_entry_o,
    output logic         [  Entries-1:0]            fill_set_o,
    output logic         [          1:0]            new_dirty_o,
    output logic                                    busy_o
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

  // the entries that hold a granule after this cycle's drops and allocation, of which the
  // held write's own allocation always matches
  function automatic entry_vec_t next_hits(entry_vec_t hits, jg_granule_t granule);
    logic match;
    match = alloc_o || (rd_granule_i == granule);
    return (hits & ~drop_i & ~alloc_vec_i) | (match ? alloc_vec_i : '0);
  endfunction

  function automatic entry_vec_t onehot(jg_gbuf_idx_t idx);
    entry_vec_t vec;
    vec      = '0;
    vec[idx] = 1'b1;
    return vec;
  endfunction

  // write lookup
  logic         wr_in_valid;
  logic         wr_in_ready;
  wr_req_t      wr_in;
  logic         wq_valid_q;
  wr_req_t      wq;
  entry_vec_t   wr_hit_vec;
  entry_vec_t   wr_line_vec;
  logic         wq_full;
  logic         wq_same_held;
  logic         wq_owned;
  logic         wq_direct;
  logic         wq_to_held;
  logic         wq_new_dirty;
  logic         wq_err;

  // held write
  logic         held_valid_q;
  wr_req_t      held_q;
  logic         held_bound_q;
  jg_gbuf_idx_t held_entry_q;
  entry_vec_t   held_bound_vec_q;
  logic         held_err_q;
  logic         held_full;
  entry_vec_t   held_hit_q;
  jg_granule_t  held_next;
  entry_vec_t   held_line_vec;
  entry_vec_t   held_sel;
  logic         held_hit;
  logic         held_has;
  logic         held_line_ok;
  logic         held_poison;
  logic         held_dirty;
  logic         held_active;
  logic         held_to_cm;
  logic         held_wants_claim;
  logic         held_wants_fill;
  logic         held_new_dirty;
  logic         held_unbind;
  logic         held_err;

  // commit stage
  logic         cm_free;
  logic         rsp_waiting;

  // claims
  logic         claim_req_q;
  logic         claim_own_q;
  logic         claim_release;
  logic         stopped_q;
  logic         stopped_next;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      wr_hit_vec[e]    = valid_i[e] && (granule_i[e] == wq.granule);
      // A line that a fill has stored counts only once its block is accepted, so a partial
      // write never merges with bytes that the decoder may still refuse. A line that the commit
      // stage stores in this cycle counts already, because the write behind it loads only then.
      wr_line_vec[e]   = (line_valid_i[e][wq.line] && (show_i[e] || written_i[e][wq.line])) ||
                         (cm_store_o && cm_vec_o[e] && cm_line_o == wq.line);
      held_line_vec[e] = (line_valid_i[e][held_q.line] &&
                          (show_i[e] || written_i[e][held_q.line])) ||
                         (cm_store_o && cm_vec_o[e] && cm_line_o == held_q.line);
    end
  end

  // write lookup, behind a skid buffer that keeps the lookup off the ready port
  jg_skid #(
      .T(wr_req_t)
  ) u_wr_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(wr_req_valid_i),
      .in_ready_o(wr_req_ready_o),
      .in_data_i(wr_req_i),
      .out_valid_o(wr_in_valid),
      .out_ready_i(wr_in_ready),
      .out_data_o(wr_in)
  );

  assign wr_in_ready = !wq_valid_q || done_o;
  assign hit_o = |wr_hit_vec;
  assign wr_idx_o = first_index(wr_hit_vec);
  assign wq_full = &wq.strb;
  assign wq_same_held = held_valid_q && (held_q.granule == wq.granule);
  assign wq_owned = ((wr_hit_vec & dirty_i & ~presenting_i) != '0);
  assign wq_direct = wq_owned && (wq_full || ((wr_hit_vec & (wr_line_vec | poison_i)) != '0));
  assign direct_o = wq_valid_q && !block_i && !wq_same_held && wq_direct && cm_free && !held_to_cm;
  assign wq_to_held = wq_valid_q && !block_i && !wq_same_held && !wq_direct && !held_valid_q;
  assign done_o = direct_o || wq_to_held;
  assign wq_new_dirty = wq_valid_q && !wq_same_held && ((wr_hit_vec & dirty_i) == '0);
  assign wq_err = !wq_full && ((wr_hit_vec & wr_line_vec) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= 1'b0;
    end else if (wr_in_ready) begin
      wq_valid_q <= wr_in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_in_ready && wr_in_valid) begin
      wq <= wr_in;
    end
  end

  // held write: allocation, fill, room under DIRTY_MAX and the claim
  assign held_full = &held_q.strb;
  assign held_hit = |held_hit_q;
  assign held_has = held_bound_q || held_hit;
  assign held_entry_o = held_bound_q ? held_entry_q : first_index(held_hit_q);
  assign held_sel = held_bound_q ? held_bound_vec_q : held_hit_q;
  assign held_line_ok = held_full || ((held_sel & held_line_vec) != '0);
  assign held_poison = ((held_sel & poison_i) != '0);
  assign held_dirty = ((held_sel & dirty_i) != '0);
  assign held_active = held_valid_q && !block_i;
  assign held_mask_o = held_valid_q ? (held_hit_q | held_bound_vec_q) : '0;
  assign held_granule_o = held_q.granule;
  assign held_unbound_o = held_valid_q && !held_has;

  assign alloc_req_o = held_active && !held_err_q && !held_has;
  assign alloc_o = alloc_req_o && victim_found_i;
  assign alloc_fill_o = !held_full;

  always_comb begin
    held_to_cm       = 1'b0;
    consume_o        = 1'b0;
    held_wants_fill  = 1'b0;
    held_wants_claim = 1'b0;
    held_err         = held_err_q || (held_has && !held_line_ok && held_poison);
    if (held_active && cm_free && held_err) begin
      held_to_cm = 1'b1;
    end
    if (held_active && !held_err_q && held_has && held_line_ok) begin
      if (held_dirty) begin
        held_to_cm = cm_free && ((held_sel & presenting_i) == '0);
      end else if (claim_own_q) begin
        consume_o  = cm_free && (dirty_count_i < CountW'(Cfg.DirtyMax));
        held_to_cm = consume_o;
      end else begin
        held_wants_claim = (dirty_count_i < CountW'(Cfg.DirtyMax));
      end
    end
    if (held_active && !held_err_q && held_has && !held_line_ok && !held_poison &&
        ((held_sel & fill_busy_i) == '0)) begin
      held_wants_fill = 1'b1;
    end
  end

  assign held_new_dirty = held_valid_q && !(held_has && held_dirty);
  assign fill_set_o     = held_wants_fill ? held_sel : '0;
  assign held_unbind    = held_bound_q && drop_i[held_entry_q];
  assign new_dirty_o    = 2'(held_new_dirty) + 2'(wq_new_dirty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q     <= 1'b0;
      held_bound_q     <= 1'b0;
      held_entry_q     <= '0;
      held_bound_vec_q <= '0;
      held_err_q       <= 1'b0;
    end else begin
      if (held_to_cm) begin
        held_valid_q     <= 1'b0;
        held_bound_q     <= 1'b0;
        held_bound_vec_q <= '0;
        held_err_q       <= 1'b0;
      end else if (held_valid_q) begin
        if (alloc_o) begin
          held_bound_q     <= 1'b1;
          held_entry_q     <= victim_idx_i;
          held_bound_vec_q <= alloc_vec_i;
        end else if (held_active && held_hit && !held_bound_q) begin
          held_bound_q     <= 1'b1;
          held_entry_q     <= held_entry_o;
          held_bound_vec_q <= held_hit_q;
        end
        // a held write whose line is now valid no longer waits on the fill, so it is kept
        if (fill_err_i && held_has && held_entry_o == fr_entry_i && !held_line_ok) begin
          held_err_q <= 1'b1;
        end else if (held_unbind) begin
          held_bound_q     <= 1'b0;
          held_bound_vec_q <= '0;
        end
      end
      if (wq_to_held) begin
        held_valid_q     <= 1'b1;
        held_bound_q     <= 1'b0;
        held_bound_vec_q <= '0;
        held_err_q       <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_to_held) begin
      held_q <= wq;
    end
  end

  // The held write's CAM match is kept in a register and updated from the allocations and
  // drops of the cycle, which keeps the granule compare off the allocation path.
  assign held_next = wq_to_held ? wq.granule : held_q.granule;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_hit_q <= '0;
    end else begin
      held_hit_q <= next_hits(wq_to_held ? wr_hit_vec : held_hit_q, held_next);
    end
  end

  // commit stage: host line writes and read-modify-write
  jg_gbuf_commit #(
      .Cfg(Cfg),
      .wr_rsp_t(wr_rsp_t)
  ) u_commit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(held_to_cm || direct_o),
      .load_slot_i(held_to_cm ? held_q.slot : wq.slot),
      .load_entry_i(held_to_cm ? held_entry_o : wr_idx_o),
      .load_line_i(held_to_cm ? held_q.line : wq.line),
      .load_strb_i(held_to_cm ? held_q.strb : wq.strb),
      .load_data_i(held_to_cm ? held_q.data : wq.data),
      .load_err_i(held_to_cm ? held_err : wq_err),
      .free_o(cm_free),
      .valid_o(cm_valid_o),
      .entry_o(cm_entry_o),
      .entry_vec_o(cm_vec_o),
      .ram_req_o(ram_req_o),
      .ram_we_o(ram_we_o),
      .ram_addr_o(ram_addr_o),
      .ram_wdata_o(ram_wdata_o),
      .ram_gnt_i(ram_gnt_i),
      .ram_rvalid_i(ram_rvalid_i),
      .ram_rdata_i(ram_rdata_i),
      .store_o(cm_store_o),
      .store_line_o(cm_line_o),
      .store_uniform_o(cm_uniform_o),
      .store_value_o(cm_value_o),
      .store_tail_o(cm_tail_o),
      .rsp_hold_i(rsp_hold_i),
      .rsp_waiting_o(rsp_waiting),
      .wr_rsp_valid_o(wr_rsp_valid_o),
      .wr_rsp_o(wr_rsp_o)
  );

  // claims: the request stays up until taken, and a claim left over is released
  assign claim_valid_o = claim_req_q;
  assign claim_fire_o = claim_req_q && claim_ready_i;
  assign claim_release = claim_own_q && !held_valid_q;
  assign claim_return_o = claim_release;
  assign claim_own_o = claim_own_q;
  assign busy_o = wr_in_valid || wq_valid_q || held_valid_q || claim_req_q || claim_own_q ||
                  cm_valid_o || rsp_waiting || wr_rsp_valid_o;

  // While the command sequence holds the host, a refused claim request is withdrawn and no new
  // one is made until the hold ends, and only then is the write shown as held. A claim that is
  // granted is always kept, so the drain of INVALIDATE and FORMAT can end on wr_held_o without
  // racing a grant.
  assign stopped_next = claim_stop_i && (stopped_q || (claim_req_q && !claim_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_req_q <= 1'b0;
      claim_own_q <= 1'b0;
      stopped_q   <= 1'b0;
      wr_held_o   <= 1'b0;
    end else begin
      if (claim_fire_o || stopped_next) begin
        claim_req_q <= 1'b0;
      end else if (held_wants_claim && !claim_own_q) begin
        claim_req_q <= 1'b1;
      end
      if (claim_fire_o) begin
        claim_own_q <= 1'b1;
      end else if (consume_o || claim_release) begin
        claim_own_q <= 1'b0;
      end
      stopped_q <= stopped_next;
      wr_held_o <= stopped_next && held_valid_q && !held_to_cm;
    end
  end

`ifndef SYNTHESIS
  a_claim_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_valid_o && !claim_ready_i |=> claim_valid_o || stopped_q);
  a_claim_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_fire_o |=> claim_own_q);
  a_held_no_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_held_o |-> !claim_valid_o);
  a_stopped_no_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stopped_q |-> !claim_valid_o);
  // a held write that needs a claim asks for it until granted, unless the hold stops it
  a_held_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_wants_claim && !stopped_next |=> claim_valid_o || claim_own_q);

  a_held_bound_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_bound_vec_q == (held_bound_q ? onehot(
      held_entry_q
  ) : '0));

  for (genvar e = 0; e < Entries; e++) begin : g_held_hit
    a_held_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_hit_q[e] == (valid_i[e] && granule_i[e] == held_q.granule));
  end
`endif

endmodule
