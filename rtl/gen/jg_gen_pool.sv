module jg_gen_pool
  import jg_pkg::*;
#(
    parameter type evt_t = jg_gen_evt_t,
    parameter int unsigned PoolSize = 16,
    localparam int unsigned PoolIdxW = (PoolSize > 1) ? $clog2(PoolSize) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // events from the tag unit
    input  evt_t              evt_i             [2],
    input  logic        [1:0] evt_leave_i,
    // candidate from the scanner
    input  logic              cand_valid_i,
    input  jg_tag_idx_t       cand_idx_i,
    input  logic              cand_leaving_now_i,
    input  logic              scan_push_i,
    output logic              pool_full_o,
    output logic              pool_room_o,
    // offer to the tag unit
    output logic              offer_valid_o,
    input  logic              vic_ready_i,
    output jg_tag_idx_t       offer_idx_o,
    output logic              offer_taken_o
);

  // victim pool, offered from flops
  logic [PoolSize-1:0] slot_valid_q;
  logic [PoolSize-1:0] slot_valid_d;
  logic [PoolSize-1:0] slot_leave;
  jg_tag_idx_t slot_idx_q[PoolSize];
  jg_tag_idx_t slot_idx_d[PoolSize];
  logic [PoolIdxW-1:0] free_slot;
  logic [PoolIdxW:0] free_count;
  logic pool_full;
  logic offer_valid_q;
  logic [PoolIdxW-1:0] offer_slot_q;
  jg_tag_idx_t offer_idx_q;
  logic offer_next_valid;
  logic [PoolIdxW-1:0] offer_next_slot;
  logic offer_taken;

  assign free_count  = (PoolIdxW + 1)'($countones(~slot_valid_q));
  assign pool_full   = (slot_valid_q == '1);
  assign pool_room_o = (free_count > (PoolIdxW + 1)'(cand_valid_i));

  // pool slots: a slot leaves when its tag changes, and the offer for the next cycle is the first
  // slot still live then
  always_comb begin
    for (int s = 0; s < PoolSize; s++) begin
      slot_leave[s] = 1'b0;
      for (int c = 0; c < 2; c++) begin
        if (evt_leave_i[c] && (evt_i[c].idx == slot_idx_q[s])) begin
          slot_leave[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    free_slot = '0;
    for (int s = PoolSize - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        free_slot = PoolIdxW'(s);
      end
    end
  end

  assign offer_taken = offer_valid_q && vic_ready_i;

  always_comb begin
    for (int s = 0; s < PoolSize; s++) begin
      slot_valid_d[s] = slot_valid_q[s] && !slot_leave[s] &&
          !(offer_taken && (offer_slot_q == PoolIdxW'(s)));
      slot_idx_d[s] = slot_idx_q[s];
      if (scan_push_i && (free_slot == PoolIdxW'(s))) begin
        slot_valid_d[s] = !cand_leaving_now_i;
        slot_idx_d[s]   = cand_idx_i;
      end
    end
    offer_next_valid = (slot_valid_d != '0);
    offer_next_slot  = '0;
    for (int s = PoolSize - 1; s >= 0; s--) begin
      if (slot_valid_d[s]) begin
        offer_next_slot = PoolIdxW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
    end else begin
      slot_valid_q  <= slot_valid_d;
      offer_valid_q <= offer_next_valid;
      offer_slot_q  <= offer_next_slot;
    end
  end

  // pool slot contents are data only
  always_ff @(posedge clk_i) begin
    if (scan_push_i) begin
      slot_idx_q[free_slot] <= cand_idx_i;
    end
    offer_idx_q <= slot_idx_d[offer_next_slot];
  end

  assign pool_full_o   = pool_full;
  assign offer_valid_o = offer_valid_q;
  assign offer_idx_o   = offer_idx_q;
  assign offer_taken_o = offer_taken;

endmodule
