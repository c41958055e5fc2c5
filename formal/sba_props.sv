module jg_sba_pool_props
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned OfferBound = 6
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  free_valid_o,
    input logic                  free_ready_i,
    input jg_sb_ptr_t            free_ptr_o,
    input logic                  ret_valid_i,
    input logic                  ret_ready_o,
    input jg_sb_ptr_t            ret_ptr_i,
    input logic       [SbPtrW:0] free_count_o,
    input logic                  pool_reset_i,
    input logic                  busy_o
);

  localparam int unsigned SbAddrW = $clog2(Cfg.SubBlocks);
  localparam int unsigned WaitW = $clog2(OfferBound + 2);

  typedef logic [SbAddrW-1:0] index_t;

  logic                           take;
  logic                           give;
  logic       [         SbPtrW:0] held_count_q;
  logic       [        WaitW-1:0] wait_q;
  logic                           ret_wait_q;
  jg_sb_ptr_t                     ret_ptr_q;
  logic                           offer_in_range;
  logic                           ret_in_range;
  logic                           offer_held;
  logic                           ret_held;
  logic                           count_exact;
  logic                           offer_soon;
  logic                           ret_kept;
  logic                           unused_busy;

  logic       [Cfg.SubBlocks-1:0] held_q;

  assign take = free_valid_o && free_ready_i && !pool_reset_i;
  assign give = ret_valid_i && ret_ready_o && !pool_reset_i;
  assign unused_busy = busy_o;

  // pointers held by the environment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else if (pool_reset_i) begin
      held_q       <= '0;
      held_count_q <= '0;
    end else begin
      if (take) begin
        held_q[index_t'(free_ptr_o)] <= 1'b1;
      end
      if (give) begin
        held_q[index_t'(ret_ptr_i)] <= 1'b0;
      end
      held_count_q <= held_count_q + (SbPtrW + 1)'(take) - (SbPtrW + 1)'(give);
    end
  end

  // cycles with free pointers and nothing offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (pool_reset_i || free_valid_o || (free_count_o == '0)) begin
      wait_q <= '0;
    end else if (wait_q <= WaitW'(OfferBound)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // a return that waits must stay
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_wait_q <= 1'b0;
      ret_ptr_q  <= '0;
    end else begin
      ret_wait_q <= ret_valid_i && !ret_ready_o && !pool_reset_i;
      ret_ptr_q  <= ret_ptr_i;
    end
  end

  assign offer_in_range = 32'(free_ptr_o) < Cfg.SubBlocks;
  assign ret_in_range = 32'(ret_ptr_i) < Cfg.SubBlocks;
  assign offer_held = offer_in_range && held_q[index_t'(free_ptr_o)];
  assign ret_held = ret_in_range && held_q[index_t'(ret_ptr_i)];
  assign count_exact = 32'(free_count_o) == Cfg.SubBlocks - 32'(held_count_q);
  assign offer_soon = 32'(wait_q) < OfferBound;
  assign ret_kept = pool_reset_i || (ret_valid_i && (ret_ptr_i == ret_ptr_q));

`ifdef FORMAL
  // environment
  m_ret_held :
  assume property (@(posedge clk_i) !rst_ni || !ret_valid_i || ret_held);
  m_ret_kept :
  assume property (@(posedge clk_i) !rst_ni || !ret_wait_q || ret_kept);
  m_reset_quiet :
  assume property (@(posedge clk_i) !rst_ni || !pool_reset_i || (!ret_valid_i && !free_ready_i));

  // pool
  a_offer_in_range :
  assert property (@(posedge clk_i) !rst_ni || !free_valid_o || offer_in_range);
  a_offer_not_held :
  assert property (@(posedge clk_i) !rst_ni || !free_valid_o || !offer_held);
  a_count_exact :
  assert property (@(posedge clk_i) !rst_ni || count_exact);
  a_offer_soon :
  assert property (@(posedge clk_i) !rst_ni || offer_soon);
`else
  a_ret_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i |-> ret_held);
  a_ret_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_i && !ret_ready_o && !pool_reset_i |=> pool_reset_i || ret_valid_i && $stable(
      ret_ptr_i
  ));
  a_reset_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pool_reset_i |-> !ret_valid_i && !free_ready_i);

  a_offer_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> offer_in_range);
  a_offer_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> !offer_held);
  a_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_exact);
  a_offer_soon :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (free_count_o != '0) && !pool_reset_i |-> ##[0:OfferBound] free_valid_o || pool_reset_i ||
    (free_count_o == '0));
`endif

endmodule
