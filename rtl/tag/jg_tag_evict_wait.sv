module jg_tag_evict_wait
  import jg_tag_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      idle_i,
    // the requester waits for an entry or a sub-block
    input  logic      waiting_i,
    // a victim taken for eviction, and its lookup answered, in the cycle before
    input  logic      vic_evict_i,
    input  logic      vic_done_i,
    input  ev_slots_t ev_for_alloc_i,
    input  ev_slots_t ev_alloc_start_i,
    output logic      hold_o
);

  logic waiting_q;
  logic victim_q;
  ev_slots_t slots_q;

  assign hold_o = victim_q || (slots_q != '0);

  // A victim taken while the requester waits is followed to the slot that its lookup starts, so the
  // requester cannot answer between the take and the start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      victim_q  <= 1'b0;
      slots_q   <= '0;
    end else if (idle_i) begin
      waiting_q <= 1'b0;
      victim_q  <= 1'b0;
      slots_q   <= '0;
    end else begin
      waiting_q <= waiting_i;
      if (vic_evict_i && waiting_q) begin
        victim_q <= 1'b1;
      end else if (vic_done_i) begin
        victim_q <= 1'b0;
      end
      slots_q <= (slots_q & ev_for_alloc_i) | ((waiting_i || victim_q) ? ev_alloc_start_i : '0);
    end
  end

endmodule
