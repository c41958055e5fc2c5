module jg_stt_spare
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter int unsigned LineW = 25,
    parameter int unsigned SetW = 9,
    parameter int unsigned MshrW = 3,
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // stage 3 lookup
    input  logic          [LineW-1:0] line_i,
    input  logic          [      1:0] idx_i,
    output spare_t                    look_o,
    // next state from stage 3
    input  spare_next_t               next_i,
    input  logic                      pin_i,
    input  logic          [MshrW-1:0] mshr_i,
    input  logic                      replay_i,
    input  logic                      replay_last_i,
    input  jg_data_t                  fill_data_i,
    input  jg_stt_entry_t             entry_i,
    output jg_data_t                  line_data_o
);

  localparam int unsigned EntryW = 128;
  // consecutive failed writes of a line before its entries are poisoned
  localparam int unsigned WriteTries = 3;

  // A spare line in flops serves as a fifth way for a set whose four ways DRAM refuses to write.
  // It takes the same fields as a way, and is pinned while the MSHR that installed it replays.
  logic                               valid_q;
  logic          [         LineW-1:0] line_q;
  jg_stt_entry_t                      entry_q     [EntriesPerLine];
  logic          [EntriesPerLine-1:0] dirty_q;
  logic          [EntriesPerLine-1:0] lost_q;
  logic                               writing_q;
  logic          [               1:0] fails_q;
  logic                               pinned_q;
  logic          [         MshrW-1:0] mshr_q;
  logic          [EntriesPerLine-1:0] fill_mask_q;

  logic          [EntriesPerLine-1:0] unknown;
  logic                               writable;
  logic                               waits;

  assign unknown = lost_q & ~dirty_q;
  assign writable = valid_q && (dirty_q != '0) && !writing_q && (unknown == '0);
  assign waits = valid_q && (pinned_q || writing_q);

  assign look_o = '{
          valid: valid_q,
          hit: valid_q && (line_q == line_i),
          in_set: valid_q && (line_q[SetW-1:0] == line_i[SetW-1:0]),
          line: line_q,
          entry: entry_q[idx_i],
          dirty: dirty_q,
          lost: lost_q,
          unknown: unknown,
          writing: writing_q,
          fails: fails_q,
          writable: writable,
          incomplete: valid_q && (dirty_q != '0) && !writing_q && (unknown != '0),
          free: !valid_q || (!waits && (dirty_q == '0)),
          retry: !waits && writable && (fails_q < 2'(WriteTries - 1)),
          waits: waits
      };

  always_comb begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      line_data_o[EntryW*e+:EntryW] = entry_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      line_q    <= '0;
      dirty_q   <= '0;
      lost_q    <= '0;
      writing_q <= 1'b0;
      fails_q   <= '0;
      pinned_q  <= 1'b0;
      mshr_q    <= '0;
      fill_mask_q <= '0;
    end else begin
      fill_mask_q <= next_i.fill_mask;
      valid_q   <= next_i.valid;
      dirty_q   <= next_i.dirty;
      lost_q    <= next_i.lost;
      writing_q <= next_i.writing;
      fails_q   <= next_i.fails;
      if (next_i.take) begin
        line_q   <= line_i;
        pinned_q <= pin_i;
        mshr_q   <= mshr_i;
      end else if (replay_i && (mshr_i == mshr_q) && replay_last_i) begin
        pinned_q <= 1'b0;
      end
    end
  end

  // A fill is written a cycle after its install, from the fill queue head and the slots, which
  // keeps the install decision off the enables of the entry flops. No stage 3 op runs in that
  // cycle.
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      if (fill_mask_q[e]) begin
        entry_q[e] <= jg_stt_entry_t'(fill_data_i[EntryW*e+:EntryW]);
      end
    end
    if (next_i.write) begin
      entry_q[idx_i] <= entry_i;
    end
  end

`ifndef SYNTHESIS
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_i.take |-> look_o.free);
  a_write_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_i.write |-> look_o.hit);
`endif

endmodule
