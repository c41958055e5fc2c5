module jg_stt_ways
  import jg_pkg::*;
#(
    parameter type row_t = logic,
    parameter int unsigned Ways = 4,
    parameter int unsigned TagW = 16,
    localparam int unsigned WayW = $clog2(Ways),
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  row_t                      row_i,
    input  logic [          TagW-1:0] tag_i,
    input  logic [               1:0] idx_i,
    input  logic [          Ways-1:0] pin_ways_i,
    input  logic [          Ways-1:0] refill_skip_i,
    input  logic [          Ways-1:0] flush_sent_i,
    input  logic                      advance_i,
    // the way of the line
    output logic                      hit_o,
    output logic [          Ways-1:0] hit_vec_o,
    output logic [          WayW-1:0] hit_way_o,
    output logic [EntriesPerLine-1:0] hit_dirty_o,
    output logic [EntriesPerLine-1:0] hit_lost_o,
    output logic                      hit_writing_o,
    output logic [               1:0] hit_fails_o,
    output logic [EntriesPerLine-1:0] hit_unknown_o,
    output logic                      entry_unknown_o,
    // ways to write for a flush, leaving out those that the visit has written
    output logic [          Ways-1:0] dirty_vec_o,
    output logic [          WayW-1:0] dirty_way_o,
    output logic                      dirty_more_o,
    output logic [          Ways-1:0] writing_vec_o,
    // lines with updates beside unknown entries not yet read again in this visit, and the first
    // unknown entry of the first one
    output logic [          Ways-1:0] incomplete_vec_o,
    output logic [          TagW-1:0] incomplete_tag_o,
    output logic [               1:0] incomplete_idx_o,
    // victim for an install
    output logic [          WayW-1:0] install_way_o,
    output logic                      install_found_o,
    output logic [          WayW-1:0] clean_way_o,
    output logic                      clean_found_o,
    output logic                      install_stuck_o
);

  // consecutive failed writes of a line before its entries are poisoned
  localparam int unsigned WriteTries = 3;

  logic [Ways-1:0] writable;
  logic [Ways-1:0] wait_vec;
  logic [WayW-1:0] victim_ptr_q;

  // A line with unknown entries and updates is written only once a fill has completed it. A flush
  // visit writes each way at most once, because a refused write makes its way dirty again.
  always_comb begin
    hit_vec_o   = '0;
    hit_way_o   = '0;
    dirty_vec_o = '0;
    wait_vec    = '0;
    dirty_way_o = '0;
    for (int w = 0; w < Ways; w++) begin
      writable[w] = row_i[w].valid && (row_i[w].dirty != '0) && !row_i[w].writing &&
                    ((row_i[w].lost & ~row_i[w].dirty) == '0);
      writing_vec_o[w] = row_i[w].valid && row_i[w].writing;
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      hit_vec_o[w]   = row_i[w].valid && (row_i[w].tag == tag_i);
      dirty_vec_o[w] = writable[w] && !flush_sent_i[w];
      wait_vec[w]    = row_i[w].valid && (row_i[w].dirty != '0) && row_i[w].writing &&
                       !flush_sent_i[w];
      if (hit_vec_o[w]) begin
        hit_way_o = WayW'(w);
      end
      if (dirty_vec_o[w]) begin
        dirty_way_o = WayW'(w);
      end
    end
    hit_o           = |hit_vec_o;
    hit_dirty_o     = row_i[hit_way_o].dirty;
    hit_lost_o      = row_i[hit_way_o].lost;
    hit_writing_o   = row_i[hit_way_o].writing;
    hit_fails_o     = row_i[hit_way_o].fails;
    hit_unknown_o   = hit_lost_o & ~hit_dirty_o;
    entry_unknown_o = hit_unknown_o[idx_i];
    dirty_more_o    = ((dirty_vec_o & ~(Ways'(1) << dirty_way_o)) != '0) || (wait_vec != '0);
  end

  always_comb begin
    incomplete_tag_o = '0;
    incomplete_idx_o = '0;
    for (int w = 0; w < Ways; w++) begin
      incomplete_vec_o[w] = row_i[w].valid && !row_i[w].writing && (row_i[w].dirty != '0) &&
                            ((row_i[w].lost & ~row_i[w].dirty) != '0) && !refill_skip_i[w];
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (incomplete_vec_o[w]) begin
        incomplete_tag_o = row_i[w].tag;
        for (int e = EntriesPerLine - 1; e >= 0; e--) begin
          if (row_i[w].lost[e] && !row_i[w].dirty[e]) begin
            incomplete_idx_o = 2'(e);
          end
        end
      end
    end
  end

  // Victim: a free way first, else a clean way in round-robin order. A dirty way is written
  // back in place and the install retried, so its data stays here until the B response. Ways
  // with requests still to replay or a write in flight are never taken.
  always_comb begin
    logic [Ways-1:0] install_cand;
    logic [Ways-1:0] retry_vec;
    logic [Ways-1:0] free_cand;
    logic [Ways-1:0] clean_cand;
    logic            install_waits;
    for (int w = 0; w < Ways; w++) begin
      install_cand[w] = !pin_ways_i[w] && !row_i[w].writing;
      retry_vec[w]    = install_cand[w] && writable[w] && (row_i[w].fails < 2'(WriteTries - 1));
      free_cand[w]    = install_cand[w] && !row_i[w].valid;
      clean_cand[w]   = install_cand[w] && row_i[w].valid && (row_i[w].dirty == '0);
    end
    install_way_o = '0;
    clean_way_o   = '0;
    if (free_cand != '0) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (free_cand[w]) begin
          install_way_o = WayW'(w);
        end
      end
    end else begin
      for (int k = Ways - 1; k >= 0; k--) begin
        if (clean_cand[victim_ptr_q+WayW'(k)]) begin
          install_way_o = victim_ptr_q + WayW'(k);
        end
      end
    end
    install_found_o = (free_cand != '0) || (clean_cand != '0);
    for (int k = Ways - 1; k >= 0; k--) begin
      if (retry_vec[victim_ptr_q+WayW'(k)]) begin
        clean_way_o = victim_ptr_q + WayW'(k);
      end
    end
    // one write-back at a time per set, so a waiting install does not clean every way
    clean_found_o = retry_vec != '0;
    install_waits = pin_ways_i != '0;
    if (writing_vec_o != '0) begin
      clean_found_o = 1'b0;
      install_waits = 1'b1;
    end
    // Every way holds updates that DRAM refused or that wait for unknown entries, and nothing
    // will free one soon. The fill then serves its requests without taking a way.
    install_stuck_o = !install_found_o && !clean_found_o && !install_waits;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (advance_i) begin
      victim_ptr_q <= victim_ptr_q + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_victim_not_writing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_found_o |-> !row_i[install_way_o].writing);
`endif

endmodule
