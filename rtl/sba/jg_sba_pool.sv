module jg_sba_pool
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  free_valid_o,
    input  logic                  free_ready_i,
    output jg_sb_ptr_t            free_ptr_o,
    input  logic                  ret_valid_i,
    output logic                  ret_ready_o,
    input  jg_sb_ptr_t            ret_ptr_i,
    output logic       [SbPtrW:0] free_count_o,
    input  logic                  pool_reset_i,
    output logic                  busy_o
);

  localparam int unsigned SbAddrW = $clog2(Cfg.SubBlocks);
  localparam int unsigned RetDepth = 4;
  localparam int unsigned RetPtrW = $clog2(RetDepth);
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchPtrW = $clog2(PrefetchDepth);

  typedef logic [SbAddrW-1:0] ram_ptr_t;
  typedef logic [SbAddrW:0] ram_count_t;

  // return buffer in front of the list RAM
  jg_sb_ptr_t                    ret_q          [     RetDepth];
  logic       [     RetPtrW-1:0] ret_head_q;
  logic       [     RetPtrW-1:0] ret_tail_q;
  logic       [       RetPtrW:0] ret_count_q;
  logic                          ret_push;
  logic                          ret_pop;

  // list RAM holding returned pointers
  ram_ptr_t                      ram_wr_q;
  ram_ptr_t                      ram_rd_q;
  ram_count_t                    ram_count_q;
  logic                          ram_read;
  logic                          ram_write;
  logic                          ram_read_next;
  logic                          ram_write_next;
  ram_count_t                    ram_count_next;
  logic       [       RetPtrW:0] ret_count_next;
  logic       [  PrefetchPtrW:0] pf_count_next;
  logic                          ret_room_q;
  ram_ptr_t                      ram_wr_next;
  ram_ptr_t                      ram_rd_next;
  ram_ptr_t                      ram_addr_q;
  logic       [     RetPtrW-1:0] ret_head_next;
  jg_sb_ptr_t                    ret_data_next;
  jg_sb_ptr_t                    ram_wdata_q;
  logic       [      SbPtrW-1:0] ram_rdata;
  logic                          read_d1_q;
  logic                          read_d2_q;
  logic                          ram_read_q;
  logic                          ram_write_q;

  // prefetch queue and offer register
  jg_sb_ptr_t                    pf_q           [PrefetchDepth];
  logic       [PrefetchPtrW-1:0] pf_head_q;
  logic       [PrefetchPtrW-1:0] pf_tail_q;
  logic       [  PrefetchPtrW:0] pf_count_q;
  logic                          pf_push;
  jg_sb_ptr_t                    pf_push_ptr;
  logic                          pf_pop;
  logic                          offer_valid_q;
  jg_sb_ptr_t                    offer_ptr_q;
  logic                          offer_take;
  logic       [  PrefetchPtrW:0] pf_pending;

  // untouched range
  ram_count_t                    untouched_q;
  logic                          take_untouched;

  logic       [        SbPtrW:0] free_count_q;

  // a return offered in the cycle of a pool reset is dropped with the rest
  assign ret_ready_o = ret_room_q && rst_ni;
  assign ret_push = ret_valid_i && ret_ready_o && !pool_reset_i;

  // The RAM serves one read or one write a cycle, reads first. The choice is made a cycle
  // ahead from the next counts and kept in flops, because its select fans out to every macro.
  assign ram_read = ram_read_q;
  assign ram_write = ram_write_q;
  assign ret_pop = ram_write;
  assign ret_count_next = ret_count_q + (RetPtrW + 1)'(ret_push) - (RetPtrW + 1)'(ret_pop);
  assign ram_count_next = ram_count_q + ram_count_t'(ram_write) - ram_count_t'(ram_read);
  assign pf_count_next = pf_count_q + (PrefetchPtrW + 1)'(pf_push) - (PrefetchPtrW + 1)'(pf_pop);
  assign pf_pending = pf_count_next + (PrefetchPtrW + 1)'(ram_read) + (PrefetchPtrW + 1)'(read_d1_q);
  assign ram_read_next = (ram_count_next != '0) &&
                         (pf_pending < (PrefetchPtrW + 1)'(PrefetchDepth));
  assign ram_write_next = !ram_read_next && (ret_count_next != '0);

  // the address and data of the next access are kept in flops too
  assign ram_wr_next = ram_write ? ram_wr_q + 1'b1 : ram_wr_q;
  assign ram_rd_next = ram_read ? ram_rd_q + 1'b1 : ram_rd_q;
  assign ret_head_next = ret_pop ? ret_head_q + 1'b1 : ret_head_q;
  assign ret_data_next = (ret_push && ret_tail_q == ret_head_next) ? ret_ptr_i : ret_q[ret_head_next];

  always_ff @(posedge clk_i) begin
    ram_addr_q  <= ram_write_next ? ram_wr_next : ram_rd_next;
    ram_wdata_q <= ret_data_next;
  end

  assign take_untouched = (ram_count_q == '0) && !read_d1_q && !read_d2_q &&
                          (untouched_q != ram_count_t'(Cfg.SubBlocks)) &&
                          (pf_count_q < (PrefetchPtrW + 1)'(PrefetchDepth));

  jg_ram_1rw #(
      .Depth(Cfg.SubBlocks),
      .Width(SbPtrW)
  ) u_list (
      .clk_i(clk_i),
      .req_i(ram_read || ram_write),
      .we_i(ram_write),
      .addr_i(ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  assign pf_push      = read_d2_q || take_untouched;
  assign pf_push_ptr  = read_d2_q ? ram_rdata : SbPtrW'(untouched_q);

  assign offer_take   = free_valid_o && free_ready_i;
  assign pf_pop       = (pf_count_q != '0) && (!offer_valid_q || offer_take);

  assign free_valid_o = offer_valid_q;
  assign free_ptr_o   = offer_ptr_q;
  assign free_count_o = free_count_q;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_head_q    <= '0;
      ret_tail_q    <= '0;
      ret_count_q   <= '0;
      ram_wr_q      <= '0;
      ram_rd_q      <= '0;
      ram_count_q   <= '0;
      read_d1_q     <= 1'b0;
      read_d2_q     <= 1'b0;
      ram_read_q    <= 1'b0;
      ram_write_q   <= 1'b0;
      ret_room_q    <= 1'b1;
      pf_head_q     <= '0;
      pf_tail_q     <= '0;
      pf_count_q    <= '0;
      offer_valid_q <= 1'b0;
      untouched_q   <= '0;
      free_count_q  <= (SbPtrW + 1)'(Cfg.SubBlocks);
    end else if (pool_reset_i) begin
      ret_head_q    <= '0;
      ret_tail_q    <= '0;
      ret_count_q   <= '0;
      ram_wr_q      <= '0;
      ram_rd_q      <= '0;
      ram_count_q   <= '0;
      read_d1_q     <= 1'b0;
      read_d2_q     <= 1'b0;
      ram_read_q    <= 1'b0;
      ram_write_q   <= 1'b0;
      ret_room_q    <= 1'b1;
      pf_head_q     <= '0;
      pf_tail_q     <= '0;
      pf_count_q    <= '0;
      offer_valid_q <= 1'b0;
      untouched_q   <= '0;
      free_count_q  <= (SbPtrW + 1)'(Cfg.SubBlocks);
    end else begin
      if (ret_push) begin
        ret_tail_q <= ret_tail_q + 1'b1;
      end
      if (ret_pop) begin
        ret_head_q <= ret_head_q + 1'b1;
      end
      ret_count_q <= ret_count_next;
      ret_room_q  <= (ret_count_next != (RetPtrW + 1)'(RetDepth));

      if (ram_write) begin
        ram_wr_q <= ram_wr_q + 1'b1;
      end
      if (ram_read) begin
        ram_rd_q <= ram_rd_q + 1'b1;
      end
      ram_count_q <= ram_count_next;
      ram_read_q  <= ram_read_next;
      ram_write_q <= ram_write_next;
      read_d1_q   <= ram_read;
      read_d2_q   <= read_d1_q;

      if (take_untouched) begin
        untouched_q <= untouched_q + 1'b1;
      end

      if (pf_push) begin
        pf_tail_q <= pf_tail_q + 1'b1;
      end
      if (pf_pop) begin
        pf_head_q <= pf_head_q + 1'b1;
      end
      pf_count_q <= pf_count_next;

      if (pf_pop) begin
        offer_valid_q <= 1'b1;
      end else if (offer_take) begin
        offer_valid_q <= 1'b0;
      end

      free_count_q <= free_count_q + (SbPtrW + 1)'(ret_push) - (SbPtrW + 1)'(offer_take);
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (ret_push) begin
      ret_q[ret_tail_q] <= ret_ptr_i;
    end
    if (pf_push) begin
      pf_q[pf_tail_q] <= pf_push_ptr;
    end
    if (pf_pop) begin
      offer_ptr_q <= pf_q[pf_head_q];
    end
  end

  assign busy_o = (ret_count_q != '0) || read_d1_q || read_d2_q;

`ifndef SYNTHESIS
  a_count_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_count_q) <= Cfg.SubBlocks);
  a_ram_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ram_count_q) <= Cfg.SubBlocks);
  a_ram_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ram_read || ram_write) |-> ram_addr_q == (ram_write ? ram_wr_q : ram_rd_q) &&
    (!ram_write || ram_wdata_q == ret_q[ret_head_q]));
  a_ram_choice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_read == ((ram_count_q != '0) && (pf_count_q + (PrefetchPtrW + 1)'(read_d1_q) +
    (PrefetchPtrW + 1)'(read_d2_q) < (PrefetchPtrW + 1)'(PrefetchDepth))));
  a_pf_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pf_count_q) <= PrefetchDepth);
  a_offer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i && !pool_reset_i |=> free_valid_o && $stable(
      free_ptr_o
  ));
  a_ret_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_i |-> 32'(ret_ptr_i) < Cfg.SubBlocks);
  a_no_offer_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_o |-> free_count_q != '0);

  // simulation-only ownership map: a pointer is returned only while allocated
  logic free_map[Cfg.SubBlocks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Cfg.SubBlocks; i++) begin
        free_map[i] <= 1'b1;
      end
    end else if (pool_reset_i) begin
      for (int i = 0; i < Cfg.SubBlocks; i++) begin
        free_map[i] <= 1'b1;
      end
    end else begin
      if (offer_take) begin
        a_pop_is_free :
        assert (free_map[SbAddrW'(offer_ptr_q)])
        else $error("sub-block %0d allocated while not free", offer_ptr_q);
        free_map[SbAddrW'(offer_ptr_q)] <= 1'b0;
      end
      if (ret_push) begin
        a_ret_not_free :
        assert (!free_map[SbAddrW'(ret_ptr_i)])
        else $error("sub-block %0d returned while free", ret_ptr_i);
        free_map[SbAddrW'(ret_ptr_i)] <= 1'b1;
      end
    end
  end

  // cover points
  cp_sub_block_pool_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) free_count_q == '0);
  cp_sub_block_from_list :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_d2_q);
`endif

endmodule
