module jg_stt_port
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter type op_t = logic,
    parameter int unsigned Ways = 4,
    parameter int unsigned LineW = 25,
    parameter int unsigned SetW = 9,
    parameter int unsigned MshrW = 4,
    localparam int unsigned WayW = $clog2(Ways),
    localparam int unsigned TagW = LineW - SetW,
    localparam int unsigned SlotW = $clog2(SttSlots),
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               s3_valid_i,
    input  op_t                                s3_op_i,
    input  jg_data_t                           fill_data_i,
    // bypass of a fill
    input  logic                               bypass_start_i,
    input  logic                               bypass_write_i,
    input  logic                               s3_bypass_i,
    input  logic                               replay_last_i,
    input  logic                               replay_none_i,
    output logic                               bypass_active_o,
    output logic          [         MshrW-1:0] bypass_mshr_o,
    output logic          [         LineW-1:0] bypass_at_o,
    output logic          [EntriesPerLine-1:0] bypass_written_o,
    output jg_stt_entry_t                      bypass_entry_o,
    output jg_data_t                           bypass_line_o,
    // lines that a flush visit reads again
    input  logic          [          Ways-1:0] incomplete_vec_i,
    input  logic          [          TagW-1:0] incomplete_tag_i,
    input  logic          [               1:0] incomplete_idx_i,
    input  spare_t                             spare_i,
    input  slot_t                              slot_i,
    input  logic                               scan_done_i,
    input  logic                               refill_post_i,
    input  logic                               pick_refill_i,
    output logic          [          Ways-1:0] way_skip_o,
    output logic          [      SttSlots-1:0] slot_skip_o,
    output logic                               refill_need_o,
    output logic                               refill_more_o,
    output logic                               refill_valid_o,
    output jg_granule_t                        refill_granule_o,
    // failed line reads
    input  logic                               mshr_alloc_i,
    input  logic          [         MshrW-1:0] mshr_alloc_idx_i,
    input  logic                               fill_retry_i,
    output logic                               retried_o,
    // install slot and entry arrays
    input  logic                               install_write_i,
    input  logic                               install_pop_i,
    input  logic          [EntriesPerLine-1:0] data_req_i,
    input  logic                               data_we_i,
    input  logic          [     SetW+WayW-1:0] data_addr_i,
    input  jg_data_t                           slot_line_i     [      SttSlots],
    output logic                               install_wr_o,
    output logic                               install_done_o,
    output logic          [EntriesPerLine-1:0] data_req_o,
    output logic                               data_we_o,
    output logic          [     SetW+WayW-1:0] data_addr_o,
    output jg_stt_entry_t                      data_wdata_o    [EntriesPerLine],
    output jg_data_t                           merged_line_o,
    output logic                               fill_pop_o
);

  localparam int unsigned EntryW = 128;

  logic [SetW-1:0] s3_set;
  logic [     1:0] s3_idx;

  assign s3_set = s3_op_i.granule[SetW+1:2];
  assign s3_idx = s3_op_i.granule[1:0];

  // bypass buffer: the fill stays at the queue head until the last replay and its line writes
  // are out
  logic                               bypass_active_q;
  logic                               bypass_last_q;
  logic          [               2:0] bypass_line_q;
  logic          [EntriesPerLine-1:0] bypass_written_q;
  logic          [         MshrW-1:0] bypass_mshr_q;
  logic          [         LineW-1:0] bypass_at_q;
  jg_stt_entry_t                      bypass_entry_q   [EntriesPerLine];
  logic                               bypass_pop;

  assign bypass_pop = bypass_active_q && bypass_last_q && (bypass_line_q == '0);

  // a fill that no request waits for, as for a refill, ends its bypass at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_active_q  <= 1'b0;
      bypass_last_q    <= 1'b0;
      bypass_line_q    <= '0;
      bypass_written_q <= '0;
      bypass_mshr_q    <= '0;
      bypass_at_q      <= '0;
    end else begin
      bypass_line_q <= {bypass_line_q[1:0], bypass_write_i};
      if (bypass_start_i) begin
        bypass_active_q  <= 1'b1;
        bypass_last_q    <= replay_none_i;
        bypass_written_q <= '0;
        bypass_mshr_q    <= s3_op_i.mshr;
        bypass_at_q      <= s3_op_i.granule[GranuleW-1:2];
      end else if (bypass_pop) begin
        bypass_active_q <= 1'b0;
      end
      if (s3_bypass_i && replay_last_i) begin
        bypass_last_q <= 1'b1;
      end
      if (bypass_write_i) begin
        bypass_written_q[s3_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass_write_i) begin
      bypass_entry_q[s3_idx] <= s3_op_i.entry;
    end
  end

  assign bypass_entry_o = bypass_written_q[s3_idx] ? bypass_entry_q[s3_idx] :
                          jg_stt_entry_t'(fill_data_i[EntryW*s3_idx+:EntryW]);

  always_comb begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      bypass_line_o[EntryW*e+:EntryW] = bypass_written_q[e] ? bypass_entry_q[e] :
                                        fill_data_i[EntryW*e+:EntryW];
    end
  end

  assign bypass_active_o  = bypass_active_q;
  assign bypass_mshr_o    = bypass_mshr_q;
  assign bypass_at_o      = bypass_at_q;
  assign bypass_written_o = bypass_written_q;

  // A flush visit reads again every line of its set with updates beside unknown entries, one at
  // a time, a way's line first, then the spare line and the slots. Lines already read in this
  // visit are skipped, so one whose read fails twice does not hold the visit.
  logic                          spare_skip_q;
  logic                          spare_refill;
  logic        [Ways+SttSlots:0] refill_pick;
  logic                          refill_valid_q;
  jg_granule_t                   refill_granule_q;
  jg_granule_t                   incomplete_granule;

  assign spare_refill = spare_i.in_set && spare_i.incomplete && !spare_skip_q;
  assign refill_need_o = (incomplete_vec_i != '0) || spare_refill || slot_i.refill_found;
  assign refill_more_o = ($countones(
      {incomplete_vec_i, spare_refill, slot_i.refill_found}
  ) > 1) || slot_i.refill_more;

  always_comb begin
    refill_pick        = '0;
    incomplete_granule = '0;
    if (slot_i.refill_found) begin
      refill_pick = (Ways + SttSlots + 1)'(1) << (Ways + 1 + int'(slot_i.refill_slot));
      incomplete_granule[GranuleW-1:2] = slot_i.refill_line;
    end
    if (spare_refill) begin
      refill_pick = (Ways + SttSlots + 1)'(1) << Ways;
      incomplete_granule[GranuleW-1:2] = spare_i.line;
      for (int e = EntriesPerLine - 1; e >= 0; e--) begin
        if (spare_i.unknown[e]) begin
          incomplete_granule[1:0] = 2'(e);
        end
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (incomplete_vec_i[w]) begin
        refill_pick = (Ways + SttSlots + 1)'(1) << w;
      end
    end
    if (incomplete_vec_i != '0) begin
      incomplete_granule = {incomplete_tag_i, s3_set, incomplete_idx_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      {slot_skip_o, spare_skip_q, way_skip_o} <= '0;
    end else if (s3_valid_i && (s3_op_i.kind == OpFlush)) begin
      if (scan_done_i) begin
        {slot_skip_o, spare_skip_q, way_skip_o} <= '0;
      end else if (refill_post_i) begin
        {slot_skip_o, spare_skip_q, way_skip_o} <= {slot_skip_o, spare_skip_q, way_skip_o} |
                                                   refill_pick;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_valid_q   <= 1'b0;
      refill_granule_q <= '0;
    end else if (refill_post_i) begin
      refill_valid_q   <= 1'b1;
      refill_granule_q <= incomplete_granule;
    end else if (pick_refill_i) begin
      refill_valid_q <= 1'b0;
    end
  end

  assign refill_valid_o   = refill_valid_q;
  assign refill_granule_o = refill_granule_q;

  // a failed line read is retried once before its requests see the error
  logic [2**MshrW-1:0] retried_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retried_q <= '0;
    end else begin
      if (mshr_alloc_i) begin
        retried_q[mshr_alloc_idx_i] <= 1'b0;
      end
      if (fill_retry_i) begin
        retried_q[s3_op_i.mshr] <= 1'b1;
      end
    end
  end

  assign retried_o = retried_q[s3_op_i.mshr];

  // The entry arrays take the decisions of stage 3 a cycle later from flops. An installed line
  // is written from the fill queue head, which is popped in that cycle. An install that writes
  // no line pops the fill and frees stage 0 a cycle late too, off the path of its decision.
  logic                               install_wr_q;
  logic                               install_pop_q;
  logic                               install_done_q;
  logic          [EntriesPerLine-1:0] data_req_q;
  logic                               data_we_q;
  logic          [     SetW+WayW-1:0] data_addr_q;
  jg_stt_entry_t                      data_entry_q;
  logic          [EntriesPerLine-1:0] merge_held_q;
  logic          [         SlotW-1:0] merge_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_wr_q   <= 1'b0;
      install_pop_q  <= 1'b0;
      install_done_q <= 1'b0;
      data_req_q     <= '0;
      data_we_q      <= 1'b0;
    end else begin
      install_wr_q   <= install_write_i;
      install_pop_q  <= s3_valid_i && (s3_op_i.kind == OpInstall) && install_pop_i;
      install_done_q <= s3_valid_i && (s3_op_i.kind == OpInstall) && !install_write_i;
      data_req_q     <= data_req_i;
      data_we_q      <= data_we_i;
    end
  end

  // The slot entries of an install are written from the slot a cycle later. No stage 3 op runs
  // in that cycle, so the slot is unchanged.
  always_ff @(posedge clk_i) begin
    data_addr_q  <= data_addr_i;
    data_entry_q <= s3_op_i.entry;
    merge_held_q <= slot_i.line_held;
    merge_slot_q <= slot_i.match_slot;
  end

  // an installed line takes the entries that a slot holds for it
  always_comb begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      merged_line_o[EntryW*e+:EntryW] = merge_held_q[e] ?
                                        slot_line_i[merge_slot_q][EntryW*e+:EntryW] :
                                        fill_data_i[EntryW*e+:EntryW];
      data_wdata_o[e] = install_wr_q ? jg_stt_entry_t'(merged_line_o[EntryW*e+:EntryW]) :
                                       data_entry_q;
    end
  end

  assign data_req_o     = data_req_q;
  assign data_we_o      = data_we_q;
  assign data_addr_o    = data_addr_q;
  assign install_wr_o   = install_wr_q;
  assign install_done_o = install_wr_q || install_done_q;
  assign fill_pop_o     = install_wr_q || install_pop_q || bypass_pop;

  logic unused_bits;
  assign unused_bits = ^{s3_op_i.replay, s3_op_i.failed, s3_op_i.id, spare_i, slot_i};

`ifndef SYNTHESIS
  a_bypass_fill_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_pop |-> !install_wr_q);

  cp_bypass_no_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass_start_i && replay_none_i);
`endif

endmodule
