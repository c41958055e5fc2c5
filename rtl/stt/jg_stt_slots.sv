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
    // stage 3 lookup
    input  logic          [         LineW-1:0] line_i,
    input  logic          [               1:0] idx_i,
    output logic                               held_o,
    output logic                               held_poison_o,
    output jg_stt_entry_t                      held_entry_o,
    output logic                               room_o,
    // stage 3 flush visit of the set of line_i
    output logic                               flush_found_o,
    output logic          [         SlotW-1:0] flush_slot_o,
    output logic          [         LineW-1:0] flush_line_o,
    output logic          [EntriesPerLine-1:0] flush_mask_o,
    output logic          [EntriesPerLine-1:0] flush_poison_o,
    output logic                               flush_more_o,
    // stage 3 actions
    input  logic                               keep_i,
    input  logic                               keep_write_i,
    input  logic                               keep_poison_i,
    input  jg_stt_entry_t                      keep_entry_i,
    input  logic                               release_i,
    input  logic          [EntriesPerLine-1:0] release_mask_i,
    input  logic                               flush_write_i,
    input  logic                               bresp_i,
    input  logic                               bresp_err_i,
    input  logic          [EntriesPerLine-1:0] bresp_mask_i,
    output logic                               give_up_o,
    output jg_data_t                           slot_line_o   [SttSlots]
);

  localparam int unsigned EntryW = 128;
  localparam int unsigned PendW = 5;

  typedef logic [LineW-1:0] line_t;

  // A slot keeps the updates of one line served by bypass until a write of the line succeeds.
  // Held entries are newer than DRAM and answer every read. Poisoned ones were refused.
  logic          [         LineW-1:0] line_q     [SttSlots];
  logic          [EntriesPerLine-1:0] held_q     [SttSlots];
  logic          [EntriesPerLine-1:0] poison_q   [SttSlots];
  logic          [         PendW-1:0] pend_q     [SttSlots];
  jg_stt_entry_t                      entry_q    [SttSlots] [EntriesPerLine];
  logic          [      SttSlots-1:0] used;
  logic          [      SttSlots-1:0] match_vec;
  logic          [      SttSlots-1:0] bypass_vec;
  logic          [      SttSlots-1:0] flush_vec;
  logic                               match;
  logic          [         SlotW-1:0] match_slot;
  logic                               free_found;
  logic          [         SlotW-1:0] free_slot;
  logic          [         SlotW-1:0] keep_slot;

  always_comb begin
    match_slot = '0;
    free_slot = '0;
    free_found = 1'b0;
    flush_slot_o = '0;
    for (int s = SttSlots - 1; s >= 0; s--) begin
      used[s] = (held_q[s] != '0) || (pend_q[s] != '0);
      match_vec[s] = used[s] && (line_q[s] == line_i);
      bypass_vec[s] = used[s] && (line_q[s] == bypass_line_i);
      flush_vec[s]  = (held_q[s] != '0) && (pend_q[s] == '0) &&
                      (line_q[s][SetW-1:0] == line_i[SetW-1:0]);
      if (match_vec[s]) begin
        match_slot = SlotW'(s);
      end
      if (!used[s]) begin
        free_slot  = SlotW'(s);
        free_found = 1'b1;
      end
      if (flush_vec[s]) begin
        flush_slot_o = SlotW'(s);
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

  assign bypass_room_o  = (bypass_vec != '0) || (used != '1);

  assign held_o         = match && held_q[match_slot][idx_i];
  assign held_poison_o  = poison_q[match_slot][idx_i];
  assign held_entry_o   = entry_q[match_slot][idx_i];
  assign room_o         = match || free_found;
  assign keep_slot      = match ? match_slot : free_slot;

  assign flush_found_o  = (flush_vec != '0);
  assign flush_line_o   = line_q[flush_slot_o];
  assign flush_mask_o   = held_q[flush_slot_o];
  assign flush_poison_o = poison_q[flush_slot_o];
  assign flush_more_o   = ($countones(flush_vec) > 1);

  always_comb begin
    for (int s = 0; s < SttSlots; s++) begin
      for (int e = 0; e < EntriesPerLine; e++) begin
        slot_line_o[s][EntryW*e+:EntryW] = entry_q[s][e];
      end
    end
  end

  assign give_up_o = bresp_i && match && bresp_err_i &&
                     ((bresp_mask_i & held_q[match_slot] & ~poison_q[match_slot]) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SttSlots; s++) begin
        line_q[s]   <= '0;
        held_q[s]   <= '0;
        poison_q[s] <= '0;
        pend_q[s]   <= '0;
      end
    end else begin
      if (keep_i && room_o) begin
        line_q[keep_slot]          <= line_i;
        held_q[keep_slot][idx_i]   <= 1'b1;
        poison_q[keep_slot][idx_i] <= keep_poison_i;
        pend_q[keep_slot]          <= pend_q[keep_slot] + PendW'(keep_write_i);
      end
      if (release_i && match) begin
        held_q[match_slot]   <= held_q[match_slot] & ~release_mask_i;
        poison_q[match_slot] <= poison_q[match_slot] & ~release_mask_i;
      end
      if (flush_write_i) begin
        pend_q[flush_slot_o] <= pend_q[flush_slot_o] + 1'b1;
      end
      // B responses come in order, and once the last write is answered only refused entries stay
      if (bresp_i && match) begin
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
    if (keep_i && room_o) begin
      entry_q[keep_slot][idx_i] <= keep_entry_i;
    end
  end

`ifndef SYNTHESIS
  a_one_slot_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match_vec));
  a_bresp_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bresp_i |-> match && (pend_q[match_slot] != '0));
  a_flush_write_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_write_i |-> flush_found_o);

  cp_slot_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) keep_i && room_o && !match);
  cp_slot_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) give_up_o);
`endif

endmodule
