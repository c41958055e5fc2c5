module jg_sec_count
  import jg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  jg_sector_t             wm_low_i,
    input  jg_sector_t             wm_crit_i,
    // format
    input  logic                   drop_set_i,
    input  logic       [SectorW:0] region_size_i,
    // sector events
    input  logic                   ret_push_i,
    input  logic                   offer_take_i,
    // claims
    input  logic                   claim_hold_i,
    input  logic                   claim_valid_i,
    output logic                   claim_ready_o,
    output logic                   claim_grant_o,
    input  logic                   claim_rel_gbuf_i,
    input  logic                   claim_rel_tag_i,
    output logic                   demand_o,
    // status
    output logic       [SectorW:0] free_count_o,
    output logic       [SectorW:0] claimed_o,
    output logic       [SectorW:0] available_o,
    output logic                   low_o,
    output logic                   crit_o,
    output logic                   changing_o
);

  localparam int unsigned ClaimShift = $clog2(ClaimSectors);
  localparam int unsigned ClaimW = SectorW + 1 - ClaimShift;
  localparam int unsigned ClaimLowW = 8;
  localparam int unsigned ClaimHighW = ClaimW - ClaimLowW;

  typedef logic [SectorW:0] count_t;
  typedef logic signed [SectorW+1:0] scount_t;

  count_t                       free_count_q;
  scount_t                      free_delta_q;
  logic        [ ClaimLowW-1:0] claims_low_q;
  logic        [ClaimHighW-1:0] claims_high_q;
  logic        [ClaimHighW-1:0] claims_up_q;
  logic        [ClaimHighW-1:0] claims_down_q;
  logic signed [           1:0] claim_delta_q;
  logic signed [ ClaimLowW+1:0] claims_low_sum;
  logic                         claims_carry;
  logic                         claims_borrow;
  count_t                       claimed;
  scount_t                      available_q;
  scount_t                      available_next;
  count_t                       available_out_q;
  count_t                       crit_level_q;
  logic        [           1:0] claim_lock_q;
  logic                         claim_lock_set;
  logic                         claim_ok;
  logic                         claim_ready_q;
  logic                         claim_grant;
  logic                         demand_q;
  logic                         refused_q;

  // claim count in claims. The low part takes the change, and its carry or borrow steps the high
  // part to one of two registers that hold it plus and minus one, so no carry runs the whole width
  assign claims_low_sum = $signed({2'b00, claims_low_q}) + (ClaimLowW + 2)'(claim_delta_q);
  assign claims_borrow = claims_low_sum[ClaimLowW+1];
  assign claims_carry = !claims_borrow && claims_low_sum[ClaimLowW];

  assign claimed = {claims_high_q, claims_low_q, ClaimShift'(0)};

  // free count and claims, each updated from a registered increment
  // a grant or an allocation is seen in available_q three cycles later, and the ready is
  // registered from the available count, so no claim is granted in the three cycles after one.
  // crit_level_q is the lowest available count that takes a claim, WM_CRIT + 1 but at least 4
  assign claim_ok = (available_q >= scount_t'({1'b0, crit_level_q}));
  assign claim_grant = claim_valid_i && claim_ready_q;
  assign claim_lock_set = claim_grant || offer_take_i;
  assign claim_ready_o = claim_ready_q;
  assign claim_grant_o = claim_grant;
  assign demand_o = demand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q  <= '0;
      free_delta_q  <= '0;
      claims_low_q  <= '0;
      claims_high_q <= '0;
      claims_up_q   <= ClaimHighW'(1);
      claims_down_q <= '1;
      claim_delta_q <= '0;
      available_q   <= '0;
      crit_level_q  <= count_t'(ClaimSectors);
      claim_lock_q  <= '0;
      claim_ready_q <= 1'b0;
      demand_q      <= 1'b0;
      refused_q     <= 1'b0;
      crit_o        <= 1'b0;
      low_o         <= 1'b0;
    end else if (drop_set_i) begin
      free_count_q  <= region_size_i;
      free_delta_q  <= '0;
      claims_low_q  <= '0;
      claims_high_q <= '0;
      claims_up_q   <= ClaimHighW'(1);
      claims_down_q <= '1;
      claim_delta_q <= '0;
      claim_lock_q  <= 2'b11;
      claim_ready_q <= 1'b0;
      demand_q      <= 1'b0;
      refused_q     <= 1'b0;
      crit_o        <= 1'b0;
    end else begin
      free_delta_q <= scount_t'(ret_push_i) - scount_t'(offer_take_i);
      free_count_q <= count_t'(scount_t'({1'b0, free_count_q}) + free_delta_q);

      claim_delta_q <= 2'(claim_grant) - 2'(claim_rel_gbuf_i) - 2'(claim_rel_tag_i);
      claims_low_q <= claims_low_sum[ClaimLowW-1:0];
      if (claims_carry) begin
        claims_high_q <= claims_up_q;
        claims_up_q   <= claims_up_q + 1'b1;
        claims_down_q <= claims_high_q;
      end else if (claims_borrow) begin
        claims_high_q <= claims_down_q;
        claims_up_q   <= claims_high_q;
        claims_down_q <= claims_down_q - 1'b1;
      end
      available_q <= available_next;
      crit_level_q <= (wm_crit_i < jg_sector_t'(ClaimSectors - 1)) ? count_t'(ClaimSectors) :
                      count_t'(wm_crit_i) + count_t'(1);

      claim_lock_q <= claim_lock_set ? 2'b11 : {1'b0, claim_lock_q[1]};
      claim_ready_q <= claim_ok && !claim_lock_set && (claim_lock_q == '0) && !claim_hold_i;
      demand_q <= claim_valid_i && !claim_ok;

      crit_o <= claim_valid_i && !claim_ok && !refused_q;
      if (claim_grant) begin
        refused_q <= 1'b0;
      end else if (claim_valid_i && !claim_ok) begin
        refused_q <= 1'b1;
      end
      low_o <= (available_q < scount_t'({2'b00, wm_low_i}));
    end
  end

  // available count to the status registers
  assign available_next = scount_t'({1'b0, free_count_q}) - scount_t'({1'b0, claimed});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      available_out_q <= '0;
    end else begin
      available_out_q <= (available_next < 0) ? '0 : count_t'(available_next);
    end
  end

  assign free_count_o = free_count_q;
  assign claimed_o    = claimed;
  assign available_o  = available_out_q;
  assign changing_o   = (free_delta_q != '0) || (claim_delta_q != '0);

`ifndef SYNTHESIS
  a_claimed_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scount_t'({1'b0, claimed}) + scount_t'(ClaimSectors) * scount_t'(claim_delta_q) >= 0);
  a_free_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scount_t'({1'b0, free_count_q}) + free_delta_q >= 0);
  a_crit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crit_o |=> !crit_o);

  // the threshold against WM_CRIT and the available count that the status register shows
  jg_sector_t wm_crit_last_q;
  logic       drop_last_q;
  logic       claim_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_crit_last_q <= '0;
      drop_last_q    <= 1'b0;
    end else begin
      wm_crit_last_q <= wm_crit_i;
      drop_last_q    <= drop_set_i;
    end
  end

  assign claim_fits = ({1'b0, available_out_q} > {2'b00, wm_crit_last_q}) &&
                      (available_out_q >= count_t'(ClaimSectors));

  a_claim_ok_spec :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drop_last_q |-> claim_ok == claim_fits);

  // a claim that fits is ready three cycles after the last grant or allocation
  a_claim_fit_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (claim_valid_i && claim_ok && !claim_hold_i && !claim_lock_set && !drop_set_i) [* 3] |=>
    claim_ready_o);

  // cover points
  cp_claim_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) claim_valid_i && !claim_ok);
`endif

endmodule
