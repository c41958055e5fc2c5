module jg_stt_slots
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter int unsigned LineW = 25,
    parameter int unsigned SetW = 9,
    localparam int unsigned SlotW = $clog2(SttSlots),
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // stage 0: room for an update of the line served by bypass
    input  logic          [         LineW-1:0] bypass_line_i,
    output logic                               bypass_room_o,
    output logic                               pending_o,
    // stage 3 lookup of the line and flush visit of its set
    input  logic          [         LineW-1:0] line_i,
    input  logic          [               1:0] idx_i,
    input  logic          [      SttSlots-1:0] refill_skip_i,
    input  logic          [      SttSlots-1:0] flush_sent_i,
    output slot_t                              look_o,
    // stage 3 actions
    input  slot_act_t                          act_i,
    input  jg_stt_entry_t                      keep_entry_i,
    input  jg_data_t                           fill_data_i,
    input  logic                               bresp_err_i,
    input  logic          [EntriesPerLine-1:0] bresp_mask_i,
    output jg_data_t                           slot_line_o  [SttSlots]
);

  localparam int unsigned EntryW = 128;
  localparam int unsigned PendW = 5;

  typedef logic [LineW-1:0] line_t;

  // A slot keeps the updates of one line served by bypass until a write of the line succeeds.
  // Held entries are newer than DRAM and answer every read. Poisoned ones were refused. A line
  // write carries all four entries, so a slot is written only once every entry is known, the
  // others taken from a fill of the line.
  logic          [         LineW-1:0] line_q          [SttSlots];
  logic          [EntriesPerLine-1:0] held_q          [SttSlots];
  logic          [EntriesPerLine-1:0] poison_q        [SttSlots];
  logic          [         PendW-1:0] pend_q          [SttSlots];
  logic          [EntriesPerLine-1:0] known_q         [SttSlots];
  jg_stt_entry_t                      entry_q         [SttSlots] [EntriesPerLine];
  logic          [      SttSlots-1:0] used;
  logic          [      SttSlots-1:0] match_vec;
  logic          [      SttSlots-1:0] bypass_vec;
  logic          [      SttSlots-1:0] flush_vec;
  logic          [      SttSlots-1:0] refill_vec;
  logic          [         SlotW-1:0] refill_slot;
  logic                               match;
  logic          [         SlotW-1:0] match_slot;
  logic                               free_found;
  logic          [         SlotW-1:0] free_slot;
  logic          [         SlotW-1:0] keep_slot;
  logic                               held;
  logic                               held_poison;
  jg_stt_entry_t                      held_entry;
  logic                               room;
  logic          [EntriesPerLine-1:0] line_held;
  logic          [EntriesPerLine-1:0] line_poison;
  logic                               line_incomplete;
  logic                               flush_found;
  logic          [         SlotW-1:0] flush_slot;
  logic          [         LineW-1:0] flush_line;
  logic          [EntriesPerLine-1:0] flush_mask;
  logic          [EntriesPerLine-1:0] flush_poison;
  logic                               flush_more;
  logic                               refill_found;
  logic          [         LineW-1:0] refill_line;
  logic                               refill_more;
  logic                               give_up;
  logic                               complete_q;
  logic          [         SlotW-1:0] complete_slot_q;

  always_comb begin
    match_slot  = '0;
    free_slot   = '0;
    free_found  = 1'b0;
    flush_slot  = '0;
    refill_slot = '0;
    for (int s = SttSlots - 1; s >= 0; s--) begin
      used[s] = (held_q[s] != '0) || (pend_q[s] != '0);
      match_vec[s] = used[s] && (line_q[s] == line_i);
      bypass_vec[s] = used[s] && (line_q[s] == bypass_line_i);
      flush_vec[s]  = (held_q[s] != '0) && (pend_q[s] == '0) && (known_q[s] == '1) &&
                      (line_q[s][SetW-1:0] == line_i[SetW-1:0]) && !flush_sent_i[s];
      refill_vec[s] = (held_q[s] != '0) && (pend_q[s] == '0) && (known_q[s] != '1) &&
                      (line_q[s][SetW-1:0] == line_i[SetW-1:0]) && !refill_skip_i[s];
      if (match_vec[s]) begin
        match_slot = SlotW'(s);
      end
      if (!used[s]) begin
        free_slot  = SlotW'(s);
        free_found = 1'b1;
      end
      if (flush_vec[s]) begin
        flush_slot = SlotW'(s);
      end
      if (refill_vec[s]) begin
        refill_slot = SlotW'(s);
      end
    end
    match = (match_vec != '0);
  end

  // an update waits for a slot only while a write in flight may still free one
  always_comb begin
    pending_o = 1'b0;
    for (int s = 0; s < SttSlots; s++) begin
      pending_o = pending_o || (pend_q[s] != '0);
    end
  end

  assign bypass_room_o   = (bypass_vec != '0) || (used != '1);

  assign held            = match && held_q[match_slot][idx_i];
  assign held_poison     = poison_q[match_slot][idx_i];
  assign held_entry      = entry_q[match_slot][idx_i];
  assign room            = match || free_found;
  assign keep_slot       = match ? match_slot : free_slot;

  assign line_held       = match ? held_q[match_slot] : '0;
  assign line_poison     = poison_q[match_slot] & line_held;
  assign line_incomplete = match && (held_q[match_slot] != '0) && (known_q[match_slot] != '1);
  assign refill_found    = (refill_vec != '0);
  assign refill_line     = line_q[refill_slot];
  assign refill_more     = ($countones(refill_vec) > 1);

  assign flush_found     = (flush_vec != '0);
  assign flush_line      = line_q[flush_slot];
  assign flush_mask      = held_q[flush_slot];
  assign flush_poison    = poison_q[flush_slot];
  assign flush_more      = ($countones(flush_vec) > 1);

  always_comb begin
    for (int s = 0; s < SttSlots; s++) begin
      for (int e = 0; e < EntriesPerLine; e++) begin
        slot_line_o[s][EntryW*e+:EntryW] = entry_q[s][e];
      end
    end
  end

  assign give_up = act_i.bresp && match && bresp_err_i &&
                     ((bresp_mask_i & held_q[match_slot] & ~poison_q[match_slot]) != '0);

  assign look_o = '{
          held: held,
          held_poison: held_poison,
          held_entry: held_entry,
          room: room,
          match_slot: match_slot,
          line_held: line_held,
          line_poison: line_poison,
          line_incomplete: line_incomplete,
          flush_found: flush_found,
          flush_slot: flush_slot,
          flush_line: flush_line,
          flush_mask: flush_mask,
          flush_poison: flush_poison,
          flush_more: flush_more,
          refill_found: refill_found,
          refill_slot: refill_slot,
          refill_line: refill_line,
          refill_more: refill_more,
          give_up: give_up
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SttSlots; s++) begin
        line_q[s]   <= '0;
        held_q[s]   <= '0;
        poison_q[s] <= '0;
        pend_q[s]   <= '0;
        known_q[s]  <= '0;
      end
      complete_q <= 1'b0;
    end else begin
      // A good fill of the line completes the slot a cycle later, in the empty slot after its
      // install, which keeps the install decision off the enables of the entry flops. A new slot
      // knows only its own entry.
      complete_q <= act_i.complete && match;
      if (complete_q) begin
        known_q[complete_slot_q] <= '1;
      end
      if (act_i.keep && room) begin
        known_q[keep_slot]         <= (act_i.keep_write ? '1 : match ? known_q[match_slot] : '0) |
                                      (EntriesPerLine'(1) << idx_i);
        line_q[keep_slot] <= line_i;
        held_q[keep_slot][idx_i] <= 1'b1;
        poison_q[keep_slot][idx_i] <= act_i.keep_poison;
        pend_q[keep_slot] <= pend_q[keep_slot] + PendW'(act_i.keep_write);
      end
      if (act_i.clear && match) begin
        held_q[match_slot]   <= held_q[match_slot] & ~act_i.clear_mask;
        poison_q[match_slot] <= poison_q[match_slot] & ~act_i.clear_mask;
      end
      if (act_i.flush_write) begin
        pend_q[flush_slot] <= pend_q[flush_slot] + 1'b1;
      end
      // B responses come in order, and once the last write is answered only refused entries stay
      if (act_i.bresp && match) begin
        pend_q[match_slot] <= pend_q[match_slot] - 1'b1;
        if (bresp_err_i) begin
          poison_q[match_slot] <= poison_q[match_slot] | (bresp_mask_i & held_q[match_slot]);
        end else if (pend_q[match_slot] == PendW'(1)) begin
          held_q[match_slot]   <= held_q[match_slot] & poison_q[match_slot] & ~bresp_mask_i;
          poison_q[match_slot] <= poison_q[match_slot] & ~bresp_mask_i;
        end else begin
          poison_q[match_slot] <= poison_q[match_slot] & ~bresp_mask_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    complete_slot_q <= match_slot;
    for (int e = 0; e < EntriesPerLine; e++) begin
      if (complete_q && !held_q[complete_slot_q][e]) begin
        entry_q[complete_slot_q][e] <= jg_stt_entry_t'(fill_data_i[EntryW*e+:EntryW]);
      end
      if (act_i.keep && room && act_i.keep_write && !(match && held_q[match_slot][e])) begin
        entry_q[keep_slot][e] <= jg_stt_entry_t'(fill_data_i[EntryW*e+:EntryW]);
      end
    end
    if (act_i.keep && room) begin
      entry_q[keep_slot][idx_i] <= keep_entry_i;
    end
  end

`ifndef SYNTHESIS
  a_one_slot_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match_vec));
  a_bresp_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_i.bresp |-> match && (pend_q[match_slot] != '0));
  a_flush_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_i.flush_write |-> flush_found);
  a_held_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    match |-> (held_q[match_slot] & ~known_q[match_slot]) == '0);

  cp_slot_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) act_i.keep && room && !match);
  cp_slot_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) give_up);
  cp_slot_completed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    complete_q && (known_q[complete_slot_q] != '1));
`endif

endmodule
