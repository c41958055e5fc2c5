module jg_stt_spare
  import jg_pkg::*;
#(
    parameter int unsigned LineW = 25,
    parameter int unsigned SetW = 9,
    parameter int unsigned MshrW = 3,
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // stage 3 lookup
    input  logic          [         LineW-1:0] line_i,
    input  logic          [               1:0] idx_i,
    output logic                               valid_o,
    output logic                               hit_o,
    output logic                               in_set_o,
    output logic          [         LineW-1:0] line_o,
    output jg_stt_entry_t                      entry_o,
    output logic          [EntriesPerLine-1:0] dirty_o,
    output logic          [EntriesPerLine-1:0] lost_o,
    output logic          [EntriesPerLine-1:0] unknown_o,
    output logic                               writing_o,
    output logic          [               1:0] fails_o,
    output logic                               writable_o,
    output logic                               incomplete_o,
    output logic                               free_o,
    output logic                               retry_o,
    output logic                               waits_o,
    // next state from stage 3
    input  logic                               valid_d_i,
    input  logic          [EntriesPerLine-1:0] dirty_d_i,
    input  logic          [EntriesPerLine-1:0] lost_d_i,
    input  logic                               writing_d_i,
    input  logic          [               1:0] fails_d_i,
    input  logic                               take_i,
    input  logic          [         MshrW-1:0] mshr_i,
    input  logic                               replay_i,
    input  logic                               replay_last_i,
    input  logic          [EntriesPerLine-1:0] fill_mask_i,
    input  jg_data_t                           fill_data_i,
    input  logic                               write_i,
    input  jg_stt_entry_t                      entry_i,
    output jg_data_t                           line_data_o
);

  localparam int unsigned EntryW = 128;
  // consecutive failed writes of a line before its entries are poisoned
  localparam int unsigned WriteTries = 3;

  // A spare line in flops serves as a fifth way for a set whose four ways DRAM refuses to write.
  // It takes the same fields as a way, and is pinned while the MSHR that installed it replays.
  logic                               valid_q;
  logic          [         LineW-1:0] line_q;
  jg_stt_entry_t                      entry_q   [EntriesPerLine];
  logic          [EntriesPerLine-1:0] dirty_q;
  logic          [EntriesPerLine-1:0] lost_q;
  logic                               writing_q;
  logic          [               1:0] fails_q;
  logic                               pinned_q;
  logic          [         MshrW-1:0] mshr_q;

  assign valid_o      = valid_q;
  assign hit_o        = valid_q && (line_q == line_i);
  assign in_set_o     = valid_q && (line_q[SetW-1:0] == line_i[SetW-1:0]);
  assign line_o       = line_q;
  assign entry_o      = entry_q[idx_i];
  assign dirty_o      = dirty_q;
  assign lost_o       = lost_q;
  assign writing_o    = writing_q;
  assign fails_o      = fails_q;
  assign unknown_o    = lost_q & ~dirty_q;
  assign writable_o   = valid_q && (dirty_q != '0) && !writing_q && (unknown_o == '0);
  assign incomplete_o = valid_q && (dirty_q != '0) && !writing_q && (unknown_o != '0);
  assign waits_o      = valid_q && (pinned_q || writing_q);
  assign free_o       = !valid_q || (!waits_o && (dirty_q == '0));
  assign retry_o      = !waits_o && writable_o && (fails_q < 2'(WriteTries - 1));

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
    end else begin
      valid_q   <= valid_d_i;
      dirty_q   <= dirty_d_i;
      lost_q    <= lost_d_i;
      writing_q <= writing_d_i;
      fails_q   <= fails_d_i;
      if (take_i) begin
        line_q   <= line_i;
        pinned_q <= 1'b1;
        mshr_q   <= mshr_i;
      end else if (replay_i && (mshr_i == mshr_q) && replay_last_i) begin
        pinned_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < EntriesPerLine; e++) begin
      if (fill_mask_i[e]) begin
        entry_q[e] <= jg_stt_entry_t'(fill_data_i[EntryW*e+:EntryW]);
      end
    end
    if (write_i) begin
      entry_q[idx_i] <= entry_i;
    end
  end

`ifndef SYNTHESIS
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> free_o);
  a_write_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> hit_o);
`endif

endmodule
