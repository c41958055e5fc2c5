module jg_sec_props
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type mnt_t = jg_mnt_req_t,
    parameter int unsigned RegionMax = 1024,
    parameter int unsigned AllocBound = 2,
    parameter int unsigned ClaimBound = 4,
    parameter bit ListWaitBounded = 1'b0
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input jg_regs_t               regs_i,
    input logic                   alloc_valid_o,
    input logic                   alloc_ready_i,
    input jg_sector_t             alloc_sector_o,
    input logic                   free_valid_i,
    input logic                   free_ready_o,
    input jg_sector_t             free_sector_i,
    input logic                   claim_valid_i,
    input logic                   claim_ready_o,
    input logic                   claim_rel_gbuf_i,
    input logic                   claim_rel_tag_i,
    input logic                   claim_hold_i,
    input logic                   mreq_valid_o,
    input logic                   mb_valid_i,
    input logic                   mb_err_i,
    input logic                   mnt_valid_i,
    input logic                   mnt_ready_o,
    input mnt_t                   mnt_i,
    input logic                   mnt_done_o,
    input logic       [SectorW:0] free_count_o,
    input logic       [SectorW:0] claimed_o,
    input logic                   err_valid_o
);

  localparam int unsigned IndexW = $clog2(RegionMax);
  localparam int unsigned WaitW = $clog2(AllocBound + 2);
  localparam int unsigned ClaimLateW = $clog2(ClaimBound + 1);

  typedef logic [IndexW-1:0] index_t;

  // format window: from the accepted UnitDrop to its done pulse
  logic       drop_accept;
  logic       format_q;
  logic       format_done;
  logic       format_done_q;
  logic       formatted_q;
  jg_sector_t first_q;
  int         size_q;

  assign drop_accept = mnt_valid_i && mnt_ready_o && (mnt_i.op == UnitDrop);
  assign format_done = format_q && mnt_done_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_q      <= 1'b0;
      format_done_q <= 1'b0;
      formatted_q   <= 1'b0;
      first_q       <= '0;
      size_q        <= 0;
    end else begin
      format_done_q <= format_done;
      if (drop_accept) begin
        format_q <= 1'b1;
        first_q <= regs_i.data_first;
        size_q   <= (regs_i.data_last < regs_i.data_first) ? 0 :
                    int'(regs_i.data_last - regs_i.data_first) + 1;
      end else if (format_done) begin
        format_q    <= 1'b0;
        formatted_q <= 1'b1;
      end
    end
  end

  // sectors and claims held by the environment
  logic                 take;
  logic                 give;
  logic                 grant;
  int                   released;
  logic [RegionMax-1:0] held_q;
  int                   held_count_q;
  int                   claims_q;
  int                   free_now;
  int                   free_seen_q;
  int                   claims_seen_q;

  assign take = alloc_valid_o && alloc_ready_i;
  assign give = free_valid_i && free_ready_o;
  assign grant = claim_valid_i && claim_ready_o;
  assign released = int'(claim_rel_gbuf_i) + int'(claim_rel_tag_i);
  assign free_now = formatted_q ? size_q - held_count_q : 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      held_count_q  <= 0;
      claims_q      <= 0;
      free_seen_q   <= 0;
      claims_seen_q <= 0;
    end else begin
      if (format_done) begin
        held_q       <= '0;
        held_count_q <= 0;
        claims_q     <= 0;
      end else begin
        if (take) begin
          held_q[index_t'(alloc_sector_o-first_q)] <= 1'b1;
        end
        if (give) begin
          held_q[index_t'(free_sector_i-first_q)] <= 1'b0;
        end
        held_count_q <= held_count_q + int'(take) - int'(give);
        claims_q     <= claims_q + int'(grant) - released;
      end
      free_seen_q   <= free_now;
      claims_seen_q <= claims_q;
    end
  end

  // a failed list read or write delays a refill until DRAM answers again
  logic list_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_err_q <= 1'b0;
    end else if (format_done) begin
      list_err_q <= 1'b0;
    end else if (err_valid_o || (mb_valid_i && mb_err_i)) begin
      list_err_q <= 1'b1;
    end
  end

  // cycles with free sectors and nothing offered. Unless the DRAM answers within a bound, the
  // count stops once the list engine has run
  logic             list_used_q;
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_used_q <= 1'b0;
      wait_q      <= '0;
    end else begin
      if (mreq_valid_o) begin
        list_used_q <= 1'b1;
      end
      if (!formatted_q || format_q || alloc_valid_o || (free_now == 0)) begin
        wait_q <= '0;
      end else if (wait_q <= WaitW'(AllocBound)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  logic claim_fits;

  // cycles a fitting claim waits with nothing allocated or held meanwhile
  logic                  claim_blocked;
  logic [ClaimLateW-1:0] claim_late_q;

  assign claim_blocked = !claim_valid_i || !claim_fits || claim_hold_i || take || !formatted_q ||
      format_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_late_q <= '0;
    end else if (claim_blocked || claim_ready_o) begin
      claim_late_q <= '0;
    end else if (claim_late_q < ClaimLateW'(ClaimBound)) begin
      claim_late_q <= claim_late_q + 1'b1;
    end
  end

  // a held handshake must stay. The granule buffer may withdraw a claim that was not granted, so
  // the claim request is left free
  logic       free_wait_q;
  jg_sector_t free_sector_q;
  logic       mnt_wait_q;
  mnt_t       mnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_wait_q   <= 1'b0;
      free_sector_q <= '0;
      mnt_wait_q    <= 1'b0;
      mnt_q         <= '0;
    end else begin
      free_wait_q   <= free_valid_i && !free_ready_o;
      free_sector_q <= free_sector_i;
      mnt_wait_q    <= mnt_valid_i && !mnt_ready_o;
      mnt_q         <= mnt_i;
    end
  end

  logic offer_index_ok;
  logic free_index_ok;
  logic offer_in_region;
  logic offer_not_held;
  logic ret_legal;
  logic quiet_in_format;
  logic rel_legal;
  logic handshakes_kept;
  logic count_exact;
  logic claimed_exact;
  logic offer_soon;
  logic checked;

  assign offer_index_ok = (alloc_sector_o >= first_q) && (int'(alloc_sector_o - first_q) < size_q);
  assign free_index_ok = (free_sector_i >= first_q) && (int'(free_sector_i - first_q) < size_q);
  assign offer_in_region = formatted_q && offer_index_ok;
  assign offer_not_held = !held_q[index_t'(alloc_sector_o-first_q)];
  assign ret_legal = formatted_q && free_index_ok && held_q[index_t'(free_sector_i-first_q)];
  assign quiet_in_format = !(mnt_valid_i || format_q) ||
      (!claim_valid_i && !free_valid_i && !alloc_ready_i && (released == 0));
  assign rel_legal = released <= claims_q;
  assign handshakes_kept = (!free_wait_q || (free_valid_i && (free_sector_i == free_sector_q))) &&
      (!mnt_wait_q || (mnt_valid_i && (mnt_i == mnt_q)));
  assign checked = !format_q && !format_done_q;
  assign count_exact = int'(free_count_o) == free_seen_q;
  assign claimed_exact = int'(claimed_o) == 4 * claims_seen_q;
  assign claim_fits = (free_now - 4 * claims_q > int'(regs_i.wm_crit)) &&
      (free_now - 4 * claims_q >= 4);
  assign offer_soon = (list_used_q && !ListWaitBounded) || list_err_q || (32'(wait_q) < AllocBound);

`ifdef FORMAL
  // environment
  m_ret_legal :
  assume property (@(posedge clk_i) !rst_ni || !free_valid_i || ret_legal);
  m_quiet_in_format :
  assume property (@(posedge clk_i) !rst_ni || quiet_in_format);
  m_rel_legal :
  assume property (@(posedge clk_i) !rst_ni || rel_legal);
  m_handshakes_kept :
  assume property (@(posedge clk_i) !rst_ni || handshakes_kept);

  // allocator, proved for every depth by the task prove
`ifndef FORMAL_LIVENESS
  a_offer_in_region :
  assert property (@(posedge clk_i) !rst_ni || !alloc_valid_o || format_q || offer_in_region);
  a_offer_not_held :
  assert property (@(posedge clk_i) !rst_ni || !alloc_valid_o || format_q || offer_not_held);
  a_count_exact :
  assert property (@(posedge clk_i) !rst_ni || !checked || count_exact);
  a_claimed_exact :
  assert property (@(posedge clk_i) !rst_ni || !checked || claimed_exact);
  a_claim_soon :
  assert property (@(posedge clk_i) !rst_ni || (32'(claim_late_q) < ClaimBound));
  a_claim_fits :
  assert property (@(posedge clk_i) !rst_ni || !grant || claim_fits);
`else
  // offer bound, checked from reset by the task bmc
  a_offer_soon :
  assert property (@(posedge clk_i) !rst_ni || offer_soon);
`endif
`else
  a_ret_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> ret_legal);
  a_quiet_in_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mnt_valid_i || format_q |-> !claim_valid_i && !free_valid_i && !alloc_ready_i &&
    !claim_rel_gbuf_i && !claim_rel_tag_i);
  a_rel_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_legal);
  a_handshakes_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (free_valid_i && !free_ready_o |=> free_valid_i && $stable(
      free_sector_i
  )) and(mnt_valid_i && !mnt_ready_o |=> mnt_valid_i && $stable(
      mnt_i
  )));

  a_offer_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o && !format_q |-> offer_in_region);
  a_offer_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o && !format_q |-> offer_not_held);
  a_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> int'(free_count_o) == $past(
      free_now
  ));
  a_claimed_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked |-> int'(claimed_o) == 4 * $past(
      claims_q
  ));
  a_claim_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> claim_fits);
  a_offer_soon :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    formatted_q && !format_q && (free_now != 0) && !list_err_q &&
    (!list_used_q || ListWaitBounded) |->
    ##[0:AllocBound] alloc_valid_o || format_q || (free_now == 0) || list_err_q ||
    (list_used_q && !ListWaitBounded));
  a_claim_soon :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !claim_blocked && !claim_ready_o |-> ##[1:ClaimBound-1] claim_blocked || claim_ready_o);
`endif

endmodule
