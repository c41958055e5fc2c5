module jg_sec_harness
  import jg_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              alloc_ready_i,
    input logic              free_valid_i,
    input logic        [1:0] free_index_i,
    input logic              claim_valid_i,
    input logic              claim_hold_i,
    input logic              claim_rel_gbuf_i,
    input logic              claim_rel_tag_i,
    input logic              mnt_valid_i,
    input jg_mnt_req_t       mnt_i,
    input logic        [2:0] wm_crit_i,
    input logic              mreq_ready_i,
    input logic              mw_ready_i,
    input logic              mr_valid_i,
    input logic              mb_valid_i
);

  localparam int unsigned DataFirst = 5;
  localparam int unsigned RegionSize = 4;
  localparam int unsigned ListWords = 2;
  localparam int unsigned IndexW = $clog2(RegionSize);
  localparam int unsigned StallMax = 2;
  localparam jg_cfg_t Cfg = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: 64,
      WrOutstanding: 32,
      TagSets: 8,
      TagWays: 4,
      ChainMax: 4,
      SttSets: 8,
      SttWays: 4,
      SttMissMax: 8,
      SubBlocks: 256,
      NumDcmp: 1,
      NumCmp: 1,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 2,
      SecRetDepth: 2
  };

  typedef logic [IndexW-1:0] index_t;

  // returned sectors are named by their place in the region, which the environment rules need
  // anyway, so the solver does not search the whole sector width
  jg_sector_t free_sector_i;

  assign free_sector_i = jg_sector_t'(DataFirst) + jg_sector_t'(free_index_i);

  jg_regs_t               regs;
  logic                   alloc_valid;
  jg_sector_t             alloc_sector;
  logic                   free_ready;
  logic                   claim_ready;
  logic                   demand;
  logic                   mreq_valid;
  jg_mreq_t               mreq;
  logic                   mw_valid;
  jg_mwdata_t             mw;
  logic                   mr_ready;
  jg_mrdata_t             mr;
  logic                   mnt_ready;
  logic                   mnt_done;
  logic       [SectorW:0] free_count;
  logic       [SectorW:0] claimed;
  logic       [SectorW:0] available;
  logic       [     31:0] free_head;
  jg_sector_t             bump;
  logic                   low;
  logic                   crit;
  logic                   busy;
  logic                   err_valid;
  jg_err_t                err;
  logic                   started_q = 1'b0;
  logic                   run_q = 1'b0;
  logic       [      2:0] wm_crit_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    run_q     <= run_q || rst_ni;
    wm_crit_q <= wm_crit_i;
  end

  // reset comes only at the start. A later reset returns every register that a property reads to
  // its reset value, so the traces after it are covered from the start
  m_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  m_reset_once :
  assume property (@(posedge clk_i) !run_q || rst_ni);
  m_wm_stable :
  assume property (@(posedge clk_i) !started_q || (wm_crit_i == wm_crit_q));
  m_mnt_ops :
  assume property (@(posedge clk_i) !mnt_valid_i || (mnt_i.op == UnitDrop) ||
    (mnt_i.op == UnitSpill));

  always_comb begin
    regs            = '0;
    regs.data_first = jg_sector_t'(DataFirst);
    regs.data_last  = jg_sector_t'(DataFirst + RegionSize - 1);
    regs.wm_low     = jg_sector_t'(3);
    regs.wm_crit    = jg_sector_t'(wm_crit_i);
  end

  jg_sec #(
      .Cfg(Cfg),
      .ListWords(ListWords)
  ) u_sec (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready_i),
      .alloc_sector_o(alloc_sector),
      .free_valid_i(free_valid_i),
      .free_ready_o(free_ready),
      .free_sector_i(free_sector_i),
      .claim_valid_i(claim_valid_i),
      .claim_ready_o(claim_ready),
      .claim_hold_i(claim_hold_i),
      .claim_rel_gbuf_i(claim_rel_gbuf_i),
      .claim_rel_tag_i(claim_rel_tag_i),
      .demand_o(demand),
      .mreq_valid_o(mreq_valid),
      .mreq_ready_i(mreq_ready_i),
      .mreq_o(mreq),
      .mw_valid_o(mw_valid),
      .mw_ready_i(mw_ready_i),
      .mw_o(mw),
      .mr_valid_i(mr_valid),
      .mr_ready_o(mr_ready),
      .mr_i(mr),
      .mb_valid_i(mb_valid_i),
      .mb_err_i(1'b0),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done),
      .free_count_o(free_count),
      .claimed_o(claimed),
      .available_o(available),
      .free_head_o(free_head),
      .bump_o(bump),
      .low_o(low),
      .crit_o(crit),
      .busy_o(busy),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  // DRAM model of the region's list sectors. A list sector is one beat, and the next request
  // waits for it, so a beat belongs to the request the engine holds
  logic          [RegionSize-1:0][ListWords-1:0]             mem_valid_q;
  logic          [RegionSize-1:0][ListWords-1:0][IndexW-1:0] mem_index_q;
  logic                                                      wr_req_done_q;
  logic                                                      wr_beat_done_q;
  logic          [           2:0]                            b_owed_q;
  logic                                                      rd_armed_q;
  index_t                                                    rd_index_q;
  logic          [           1:0]                            mreq_stall_q;
  logic          [           1:0]                            mw_stall_q;
  logic          [           1:0]                            b_wait_q;
  logic          [           1:0]                            rd_wait_q;

  jg_sector_t                                                mreq_sector;
  index_t                                                    mreq_index;
  logic                                                      mreq_fire;
  logic                                                      mw_fire;
  logic                                                      wr_req_now;
  logic                                                      wr_beat_now;
  jg_list_word_t                                             mw_word        [ListWords];
  logic                                                      mw_in_region;
  logic                                                      mw_words_ok;

  assign mreq_sector = mreq.addr[DramAddrW-1:8];
  assign mreq_index = index_t'(mreq_sector - jg_sector_t'(DataFirst));
  assign mreq_fire = mreq_valid && mreq_ready_i;
  assign mw_fire = mw_valid && mw_ready_i;
  assign wr_req_now = wr_req_done_q || (mreq_fire && mreq.we);
  assign wr_beat_now = wr_beat_done_q || mw_fire;
  assign mw_in_region = (mreq_sector >= jg_sector_t'(DataFirst)) &&
      (mreq_sector < jg_sector_t'(DataFirst + RegionSize)) && (mreq.addr[7:0] == '0);

  always_comb begin
    mw_words_ok = 1'b1;
    for (int w = 0; w < ListWords; w++) begin
      mw_word[w] = jg_list_word_t'(mw.data[32*w+:32]);
      if (mw_word[w].valid && ((mw_word[w].sector < jg_sector_t'(DataFirst)) ||
                               (mw_word[w].sector >= jg_sector_t'(DataFirst + RegionSize)))) begin
        mw_words_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q    <= '0;
      mem_index_q    <= '0;
      wr_req_done_q  <= 1'b0;
      wr_beat_done_q <= 1'b0;
      b_owed_q       <= '0;
      rd_armed_q     <= 1'b0;
      rd_index_q     <= '0;
    end else begin
      if (mw_fire) begin
        for (int w = 0; w < ListWords; w++) begin
          mem_valid_q[mreq_index][w] <= mw_word[w].valid;
          mem_index_q[mreq_index][w] <= index_t'(mw_word[w].sector - jg_sector_t'(DataFirst));
        end
      end
      if (wr_req_now && wr_beat_now) begin
        wr_req_done_q  <= 1'b0;
        wr_beat_done_q <= 1'b0;
      end else begin
        wr_req_done_q  <= wr_req_now;
        wr_beat_done_q <= wr_beat_now;
      end
      b_owed_q <= b_owed_q + 3'(wr_req_now && wr_beat_now) - 3'(mb_valid_i);
      if (mreq_fire && !mreq.we) begin
        rd_armed_q <= 1'b1;
        rd_index_q <= mreq_index;
      end else if (mr_valid && mr_ready) begin
        rd_armed_q <= 1'b0;
      end
    end
  end

  always_comb begin
    mr = '0;
    mr.last = 1'b1;
    for (int w = 0; w < ListWords; w++) begin
      mr.data[32*w+31] = mem_valid_q[rd_index_q][w];
      mr.data[32*w+:SectorW] = jg_sector_t'(DataFirst) + jg_sector_t'(mem_index_q[rd_index_q][w]);
    end
  end

  assign mr_valid = rd_armed_q && mr_valid_i;

  // the model answers within a few cycles, so progress can be bounded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mreq_stall_q <= '0;
      mw_stall_q   <= '0;
      b_wait_q     <= '0;
      rd_wait_q    <= '0;
    end else begin
      mreq_stall_q <= (mreq_valid && !mreq_ready_i) ? mreq_stall_q + 1'b1 : '0;
      mw_stall_q   <= (mw_valid && !mw_ready_i) ? mw_stall_q + 1'b1 : '0;
      b_wait_q     <= ((b_owed_q != '0) && !mb_valid_i) ? b_wait_q + 1'b1 : '0;
      rd_wait_q    <= (rd_armed_q && !(mr_valid && mr_ready)) ? rd_wait_q + 1'b1 : '0;
    end
  end

  m_b_owed :
  assume property (@(posedge clk_i) !rst_ni || !mb_valid_i || (b_owed_q != '0));
  m_mreq_stall :
  assume property (@(posedge clk_i) !rst_ni || !mreq_valid || mreq_ready_i ||
    (mreq_stall_q < 2'(StallMax)));
  m_mw_stall :
  assume property (@(posedge clk_i) !rst_ni || !mw_valid || mw_ready_i ||
    (mw_stall_q < 2'(StallMax)));
  m_b_wait :
  assume property (@(posedge clk_i) !rst_ni || (b_owed_q == '0) || mb_valid_i ||
    (b_wait_q < 2'(StallMax)));
  m_rd_wait :
  assume property (@(posedge clk_i) !rst_ni || !rd_armed_q || !mr_ready || mr_valid_i ||
    (rd_wait_q < 2'(StallMax)));

  // list traffic stays in the region
`ifdef FORMAL
  a_list_write_in_region :
  assert property (@(posedge clk_i) !rst_ni || !mw_fire || (mw_in_region && mw_words_ok));
  a_list_read_in_region :
  assert property (@(posedge clk_i) !rst_ni || !mreq_fire || mreq.we || mw_in_region);
`else
  a_list_write_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mw_fire |-> mw_in_region && mw_words_ok);
  a_list_read_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mreq_fire && !mreq.we |-> mw_in_region);
`endif

  // ownership: with the list engine idle, every sector of the region is in exactly one place
  typedef logic [2:0] own_t;

  logic   [RegionSize-1:0] held;
  logic                    own_checked;
  logic                    own_exact;
  own_t                    own_count   [RegionSize];
  logic   [RegionSize-1:0] link_valid;
  index_t                  link_index  [RegionSize];
  index_t                  x_index;
  logic   [     SectorW:0] bump_end;

  assign held = u_props.held_q[RegionSize-1:0];
  assign x_index = index_t'(u_sec.x_list_q - jg_sector_t'(DataFirst));
  assign bump_end = {1'b0, u_sec.bump_q} + u_sec.bump_left_q;

  // the stack, followed from the head at most once round the region
  always_comb begin
    link_valid[0] = u_sec.u_list.head_valid_q;
    link_index[0] = index_t'(u_sec.u_list.head_q - jg_sector_t'(DataFirst));
    for (int k = 1; k < RegionSize; k++) begin
      link_valid[k] = link_valid[k-1] && mem_valid_q[link_index[k-1]][0];
      link_index[k] = mem_index_q[link_index[k-1]][0];
    end
  end

  always_comb begin
    for (int s = 0; s < RegionSize; s++) begin
      own_count[s] = own_t'(held[s]);
      if (u_sec.offer_valid_q && (u_sec.offer_q == jg_sector_t'(DataFirst + s))) begin
        own_count[s] += 1'b1;
      end
      if ((jg_sector_t'(DataFirst + s) >= u_sec.bump_q) &&
          ({1'b0, jg_sector_t'(DataFirst + s)} < bump_end)) begin
        own_count[s] += 1'b1;
      end
      for (int e = 0; e < Cfg.SecRetDepth; e++) begin
        if ((e < int'(u_sec.ret_count)) &&
            (u_sec.u_ret.mem_q[(int'(u_sec.u_ret.head_q) + e) % Cfg.SecRetDepth] ==
             jg_sector_t'(DataFirst + s))) begin
          own_count[s] += 1'b1;
        end
      end
      for (int e = 0; e < Cfg.SecPoolDepth; e++) begin
        if ((e < int'(u_sec.pool_count)) &&
            (u_sec.u_pool.mem_q[(int'(u_sec.u_pool.head_q) + e) % Cfg.SecPoolDepth] ==
             jg_sector_t'(DataFirst + s))) begin
          own_count[s] += 1'b1;
        end
      end
      for (int k = 0; k < RegionSize; k++) begin
        if (link_valid[k] && (link_index[k] == index_t'(s))) begin
          own_count[s] += 1'b1;
        end
        for (int w = 1; w < ListWords; w++) begin
          // the offered sector is listed too until it is struck out or skipped
          if (link_valid[k] && mem_valid_q[link_index[k]][w] &&
              (mem_index_q[link_index[k]][w] == index_t'(s)) &&
              !(u_sec.x_listed_q && (x_index == link_index[k]) &&
                (int'(u_sec.x_word_q) == w))) begin
            own_count[s] += 1'b1;
          end
        end
      end
    end

    own_exact = 1'b1;
    for (int s = 0; s < RegionSize; s++) begin
      if (own_count[s] != 3'd1) begin
        own_exact = 1'b0;
      end
    end
  end

  assign own_checked = u_props.formatted_q && !u_props.format_q && u_sec.list_idle;

`ifdef FORMAL
  a_own_exact :
  assert property (@(posedge clk_i) !rst_ni || !own_checked || own_exact);
`else
  a_own_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_checked |-> own_exact);
`endif

`ifdef COVER
  // reachability: a spill and then a refill of its list sector, and a returned sector offered
  // again
  logic spilled_q;
  logic refilled_q;
  logic returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spilled_q  <= 1'b0;
      refilled_q <= 1'b0;
      returned_q <= 1'b0;
    end else begin
      if (mw_fire) begin
        spilled_q <= 1'b1;
      end
      if (spilled_q && mr_valid && mr_ready) begin
        refilled_q <= 1'b1;
      end
      if (free_valid_i && free_ready) begin
        returned_q <= 1'b1;
      end
    end
  end

  c_spill :
  cover property (@(posedge clk_i) rst_ni && mw_fire && !u_sec.x_patch_q);
  c_spill_refill :
  cover property (@(posedge clk_i) rst_ni && refilled_q && alloc_valid && alloc_ready_i &&
    u_sec.list_idle);
  c_reoffer :
  cover property (@(posedge clk_i) rst_ni && returned_q && alloc_valid && alloc_ready_i &&
    (bump == jg_sector_t'(DataFirst + RegionSize)));
  c_claim :
  cover property (@(posedge clk_i) rst_ni && (free_count != '0) && claim_valid_i && claim_ready);
`endif

  jg_sec_props #(
      .Cfg(Cfg),
      .RegionMax(RegionSize),
      .AllocBound(24),
      .ListWaitBounded(1'b1)
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready_i),
      .alloc_sector_o(alloc_sector),
      .free_valid_i(free_valid_i),
      .free_ready_o(free_ready),
      .free_sector_i(free_sector_i),
      .claim_valid_i(claim_valid_i),
      .claim_ready_o(claim_ready),
      .claim_rel_gbuf_i(claim_rel_gbuf_i),
      .claim_rel_tag_i(claim_rel_tag_i),
      .mreq_valid_o(mreq_valid),
      .mb_valid_i(mb_valid_i),
      .mb_err_i(1'b0),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done),
      .free_count_o(free_count),
      .claimed_o(claimed),
      .err_valid_o(err_valid)
  );

endmodule
