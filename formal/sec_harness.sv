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
    input logic              mr_err_i,
    input logic              mb_valid_i,
    input logic              mb_err_i,
    input logic        [1:0] junk_valid_i,
    input logic        [3:0] junk_index_i
);

  localparam int unsigned DataFirst = 5;
  localparam int unsigned RegionSize = 4;
  localparam int unsigned ListWords = 2;
  localparam int unsigned IndexW = $clog2(RegionSize);
  localparam int unsigned StallMax = 2;
  localparam int unsigned ClaimBound = 4;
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
      SecRetDepth: 2,
      DramChannels: 2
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
      .mb_err_i(mb_err_i),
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
  logic          [           1:0]                            rd_wait_q;
  logic                                                      bad_valid_q;
  index_t                                                    bad_index_q;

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
      bad_valid_q    <= 1'b0;
      bad_index_q    <= '0;
    end else begin
      if (mw_fire) begin
        for (int w = 0; w < ListWords; w++) begin
          mem_valid_q[mreq_index][w] <= mw_word[w].valid;
          mem_index_q[mreq_index][w] <= index_t'(mw_word[w].sector - jg_sector_t'(DataFirst));
        end
      end
      // a refused write leaves any contents in its line. The write is the one the engine still
      // holds, because the next request waits for its response
      if (mb_valid_i && mb_err_i) begin
        for (int w = 0; w < ListWords; w++) begin
          mem_valid_q[mreq_index][w] <= junk_valid_i[w];
          mem_index_q[mreq_index][w] <= junk_index_i[IndexW*w+:IndexW];
        end
        bad_valid_q <= 1'b1;
        bad_index_q <= mreq_index;
      end else if (mw_fire) begin
        bad_valid_q <= 1'b0;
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

  // a failed read returns junk
  always_comb begin
    mr = '0;
    mr.last = 1'b1;
    mr.err = mr_err_i;
    for (int w = 0; w < ListWords; w++) begin
      mr.data[32*w+31] = mr_err_i ? junk_valid_i[w] : mem_valid_q[rd_index_q][w];
      mr.data[32*w+:SectorW] = jg_sector_t'(DataFirst) + jg_sector_t'(
          mr_err_i ? junk_index_i[IndexW*w+:IndexW] : mem_index_q[rd_index_q][w]);
    end
  end

  assign mr_valid = rd_armed_q && mr_valid_i;

  // the model answers within a few cycles, so progress can be bounded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mreq_stall_q <= '0;
      mw_stall_q   <= '0;
      rd_wait_q    <= '0;
    end else begin
      mreq_stall_q <= (mreq_valid && !mreq_ready_i) ? mreq_stall_q + 1'b1 : '0;
      mw_stall_q   <= (mw_valid && !mw_ready_i) ? mw_stall_q + 1'b1 : '0;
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
  // a write response comes in the cycle after its write, so at most one is owed
  m_b_wait :
  assume property (@(posedge clk_i) !rst_ni || (b_owed_q == '0) || mb_valid_i);
  m_rd_wait :
  assume property (@(posedge clk_i) !rst_ni || !rd_armed_q || !mr_ready || mr_valid_i ||
    (rd_wait_q < 2'(StallMax)));

  // list traffic stays in the region
`ifndef FORMAL_LIVENESS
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
`endif

  // list engine and maintenance states as the units encode them
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StSpillLink = 4'd1;
  localparam logic [3:0] StSpillBuild = 4'd2;
  localparam logic [3:0] StSpillSend = 4'd3;
  localparam logic [3:0] StRefillBeat = 4'd4;
  localparam logic [3:0] StRefillWords = 4'd5;
  localparam logic [3:0] StSpillEnd = 4'd6;
  localparam logic [3:0] StRefillEnd = 4'd7;
  localparam logic [3:0] StRetrySend = 4'd8;
  localparam logic [3:0] StPatchSend = 4'd9;
  localparam logic [3:0] StPatchEnd = 4'd10;
  localparam logic [3:0] StRetryEnd = 4'd11;
  localparam logic [2:0] MntIdle = 3'd0;
  localparam logic [2:0] MntSpill = 3'd1;
  localparam logic [2:0] MntSpillWait = 3'd2;
  localparam logic [2:0] MntDropWait = 3'd3;
  localparam logic [2:0] MntDropSize = 3'd4;
  localparam logic [2:0] MntDropCount = 3'd5;
  localparam logic [2:0] MntDropSet = 3'd6;
  localparam logic [2:0] MntDone = 3'd7;

  function automatic logic in_region(jg_sector_t sector);
    return (sector >= jg_sector_t'(DataFirst)) && (sector < jg_sector_t'(DataFirst + RegionSize));
  endfunction

  function automatic index_t index_of(jg_sector_t sector);
    return index_t'(sector - jg_sector_t'(DataFirst));
  endfunction

  logic          [3:0] list_state;
  logic          [2:0] mnt_state;
  jg_list_word_t       beat_word   [ListWords];
  jg_list_word_t       x_link;
  logic                formatted;
  logic                live;

  assign list_state = 4'(u_sec.u_list.state_q);
  assign mnt_state = 3'(u_sec.u_mnt.mnt_state_q);
  assign formatted = u_props.formatted_q && !u_props.format_q;
  assign live = u_props.formatted_q && !((mnt_state == MntDone) && (u_sec.u_mnt.mnt_op_q == UnitDrop));
  assign x_link = jg_list_word_t'(u_sec.x_beat_q[31:0]);

  always_comb begin
    for (int w = 0; w < ListWords; w++) begin
      beat_word[w] = jg_list_word_t'(u_sec.u_list.sector_q[32*w+:32]);
    end
  end

  // the list sectors as the engine will leave them: a line whose write was refused holds the beat
  // that the engine sends again
  logic [RegionSize-1:0][ListWords-1:0]             vmem_valid;
  logic [RegionSize-1:0][ListWords-1:0][IndexW-1:0] vmem_index;

  always_comb begin
    vmem_valid = mem_valid_q;
    vmem_index = mem_index_q;
    if (bad_valid_q) begin
      for (int w = 0; w < ListWords; w++) begin
        vmem_valid[bad_index_q][w] = beat_word[w].valid;
        vmem_index[bad_index_q][w] = index_of(beat_word[w].sector);
      end
    end
  end

  // ownership: every sector of the region is in exactly one place
  typedef logic [4:0] own_t;

  logic   [RegionSize-1:0] held;
  logic                    own_exact;
  own_t                    own_count   [RegionSize];
  logic                    root_valid;
  jg_sector_t              root;
  logic   [RegionSize-1:0] link_valid;
  index_t                  link_index  [RegionSize];
  index_t                  x_index;
  logic   [   SectorW+1:0] bump_end;
  logic                    spill_built;
  logic                    refill_words;
  logic                    refill_good;
  logic                    refill_holds;
  logic                    x_in_beat;

  assign held = u_props.held_q[RegionSize-1:0];
  assign x_index = index_of(u_sec.x_list_q);
  assign bump_end = {2'b00, u_sec.bump_q} + {1'b0, u_sec.bump_left_q};

  // sectors the list engine holds: the list sector of a spill with its entries, and once a refill
  // has read its list sector whole, that sector and the entries not yet in the pool
  assign spill_built = (list_state == StSpillSend) || (list_state == StSpillEnd);
  assign refill_words = (list_state == StRefillWords);
  assign refill_good = (list_state == StRefillEnd) && !u_sec.u_list.any_err_q;
  assign refill_holds = refill_words || refill_good;
  assign x_in_beat = u_sec.x_listed_q && (u_sec.x_list_q == u_sec.u_list.list_q);

  // a refill that has read its list sector whole follows the chain from the link it read, and a
  // failed one keeps the head
  always_comb begin
    root_valid = u_sec.u_list.head_valid_q;
    root       = u_sec.u_list.head_q;
    if (refill_words && (u_sec.u_list.word_q == '0)) begin
      root_valid = beat_word[0].valid;
      root       = beat_word[0].sector;
    end else if (refill_holds) begin
      root_valid = u_sec.u_list.next_valid_q;
      root       = u_sec.u_list.next_q;
    end
  end

  // the stack, followed from its root at most once round the region
  always_comb begin
    link_valid[0] = root_valid;
    link_index[0] = index_of(root);
    for (int k = 1; k < RegionSize; k++) begin
      link_valid[k] = link_valid[k-1] && vmem_valid[link_index[k-1]][0];
      link_index[k] = vmem_index[link_index[k-1]][0];
    end
  end

  always_comb begin
    for (int s = 0; s < RegionSize; s++) begin
      own_count[s] = own_t'(held[s]);
      if (u_sec.offer_valid_q && (u_sec.offer_q == jg_sector_t'(DataFirst + s))) begin
        own_count[s] += 1'b1;
      end
      if ((jg_sector_t'(DataFirst + s) >= u_sec.bump_q) &&
          ({2'b00, jg_sector_t'(DataFirst + s)} < bump_end)) begin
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
          if (link_valid[k] && vmem_valid[link_index[k]][w] &&
              (vmem_index[link_index[k]][w] == index_t'(s)) &&
              !(u_sec.x_listed_q && (x_index == link_index[k]) &&
                (int'(u_sec.x_word_q) == w))) begin
            own_count[s] += 1'b1;
          end
        end
      end
      if ((spill_built || (list_state == StSpillBuild) || refill_holds) &&
          (u_sec.u_list.list_q == jg_sector_t'(DataFirst + s))) begin
        own_count[s] += 1'b1;
      end
      for (int w = 1; w < ListWords; w++) begin
        if ((spill_built || refill_words) && beat_word[w].valid &&
            (beat_word[w].sector == jg_sector_t'(DataFirst + s)) &&
            !(x_in_beat && (int'(u_sec.x_word_q) == w))) begin
          own_count[s] += 1'b1;
        end
      end
    end

    own_exact = 1'b1;
    for (int s = 0; s < RegionSize; s++) begin
      if (own_count[s] != own_t'(1)) begin
        own_exact = 1'b0;
      end
    end
  end

`ifndef FORMAL_LIVENESS
`ifdef FORMAL
  a_own_exact :
  assert property (@(posedge clk_i) !rst_ni || !live || own_exact);
`else
  a_own_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live |-> own_exact);
`endif

  // invariants that make the properties above inductive, each checked like them
`ifdef FORMAL
`define SEC_INVARIANT(name, cond, expr) \
  name : assert property (@(posedge clk_i) !rst_ni || !(cond) || (expr));
`else
`define SEC_INVARIANT(name, cond, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |-> (expr));
`endif

  logic [RegionSize-1:0] x_chain_hit;
  logic [RegionSize-1:0] list_chain_hit;
  logic                  beat_is_list;
  logic                  write_held;
  logic                  line_is_beat;
  logic       ret_in_region;
  logic       pool_in_region;
  logic [2:0] spill_pops;
  logic [2:0] held_total;

  always_comb begin
    ret_in_region  = 1'b1;
    pool_in_region = 1'b1;
    for (int e = 0; e < Cfg.SecRetDepth; e++) begin
      if ((e < int'(u_sec.ret_count)) &&
          !in_region(u_sec.u_ret.mem_q[(int'(u_sec.u_ret.head_q) + e) % Cfg.SecRetDepth])) begin
        ret_in_region = 1'b0;
      end
    end
    for (int e = 0; e < Cfg.SecPoolDepth; e++) begin
      if ((e < int'(u_sec.pool_count)) &&
          !in_region(u_sec.u_pool.mem_q[(int'(u_sec.u_pool.head_q) + e) % Cfg.SecPoolDepth])) begin
        pool_in_region = 1'b0;
      end
    end
    held_total = '0;
    for (int s = 0; s < RegionSize; s++) begin
      held_total += 3'(held[s]);
    end
  end

  assign write_held = (list_state == StSpillEnd) || (list_state == StPatchEnd) ||
      (list_state == StRetrySend) || (list_state == StRetryEnd) ||
      ((list_state == StIdle) && ((u_sec.u_list.writes_q != '0) || u_sec.u_list.write_err_q));

  always_comb begin
    for (int k = 0; k < RegionSize; k++) begin
      x_chain_hit[k]    = (link_index[k] == x_index);
      list_chain_hit[k] = (link_index[k] == index_of(u_sec.u_list.list_q));
    end
    line_is_beat = 1'b1;
    for (int w = 0; w < ListWords; w++) begin
      if ((beat_word[w].valid != vmem_valid[mreq_index][w]) ||
          (beat_word[w].valid && (beat_word[w].sector != jg_sector_t'(DataFirst) +
           jg_sector_t'(vmem_index[mreq_index][w])))) begin
        line_is_beat = 1'b0;
      end
    end
    beat_is_list = 1'b1;
    for (int w = 0; w < ListWords; w++) begin
      if ((beat_word[w].valid != vmem_valid[index_of(u_sec.u_list.list_q)][w]) ||
          (beat_word[w].valid && (beat_word[w].sector != jg_sector_t'(DataFirst) +
           jg_sector_t'(vmem_index[index_of(u_sec.u_list.list_q)][w])))) begin
        beat_is_list = 1'b0;
      end
    end
  end

  // sector accounts, exact across list errors. The stack is followed from FREE_HEAD in the DRAM
  // model, which a failed list read leaves intact
  logic                  skipped_q;
  logic [RegionSize-1:0] stack_valid;
  index_t                stack_index  [RegionSize];
  int                    stack_places;
  logic                  refill_busy;
  logic                  x_in_stack;
  int                    stack_held;
  int                    free_places;
  int                    free_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_q <= 1'b0;
    end else if (list_state == StRefillBeat) begin
      skipped_q <= 1'b0;
    end else if (u_sec.skip_done) begin
      skipped_q <= 1'b1;
    end
  end

  always_comb begin
    stack_valid[0] = u_sec.u_list.head_valid_q;
    stack_index[0] = index_of(u_sec.u_list.head_q);
    for (int k = 1; k < RegionSize; k++) begin
      stack_valid[k] = stack_valid[k-1] && vmem_valid[stack_index[k-1]][0];
      stack_index[k] = vmem_index[stack_index[k-1]][0];
    end
    stack_places = 0;
    for (int k = 0; k < RegionSize; k++) begin
      stack_places += int'(stack_valid[k]);
      for (int w = 1; w < ListWords; w++) begin
        if (stack_valid[k] && vmem_valid[stack_index[k]][w] &&
            !(u_sec.x_listed_q && (x_index == stack_index[k]) && (int'(u_sec.x_word_q) == w))) begin
          stack_places += 1;
        end
      end
    end
  end

  assign refill_busy = refill_words || (list_state == StRefillEnd);
  assign x_in_stack = u_sec.x_listed_q &&
      !(((list_state == StSpillBuild) || spill_built) && x_in_beat);
  assign stack_held = stack_places + int'(x_in_stack) - int'(refill_busy && skipped_q);

  always_comb begin
    free_places = int'(u_sec.offer_valid_q) + int'(u_sec.ret_count) + int'(u_sec.pool_count) +
        int'(u_sec.bump_left_q) + int'(u_sec.u_list.stack_count_o) - int'(u_sec.x_listed_q);
    if ((list_state == StSpillBuild) || spill_built) begin
      free_places += 1 + int'(u_sec.u_list.listed_q);
    end
    if (refill_words || (list_state == StRefillEnd)) begin
      free_places -= int'(u_sec.u_list.pushed_q);
    end
    free_seen = int'(u_sec.u_count.free_count_q) + int'(u_sec.u_count.free_delta_q);
  end

  `SEC_INVARIANT(a_stack_count, 1'b1, int'(u_sec.u_list.stack_count_o) == stack_held)
  `SEC_INVARIANT(a_free_places, 1'b1, free_seen == free_places)
  `SEC_INVARIANT(a_refill_pushed, (list_state == StRefillBeat) || refill_words ||
                 (list_state == StRefillEnd),
                 (list_state == StRefillBeat) ?
                 ((u_sec.u_list.pushed_q == '0) && !u_sec.u_list.any_err_q) :
                 refill_words ? (u_sec.u_list.pushed_q == '0) :
                 (int'(u_sec.u_list.pushed_q) ==
                  int'(refill_good && beat_word[1].valid && !skipped_q)))
  `SEC_INVARIANT(a_x_entry,
                 live && u_sec.x_listed_q && !u_sec.x_capture_q && (list_state != StPatchEnd),
                 vmem_valid[x_index][1])
  `SEC_INVARIANT(a_refill_error, refill_words, !u_sec.u_list.any_err_q)
  `SEC_INVARIANT(a_refill_skip, refill_busy && skipped_q, !refill_words && !u_sec.x_listed_q)
  `SEC_INVARIANT(a_spill_listed,
                 (list_state == StSpillLink) || (list_state == StSpillBuild) || spill_built,
                 int'(u_sec.u_list.listed_q) == (spill_built ? int'(beat_word[1].valid) : 0))

  // sources a spill still pops: the list sector, then the entries
  assign spill_pops = (list_state == StSpillLink) ? 3'(u_sec.u_list.left_q) + 3'd1 :
      (list_state == StSpillBuild) ? 3'(u_sec.u_list.left_q) : 3'd0;

  // sectors stay in the region
  `SEC_INVARIANT(a_ret_in_region, 1'b1, ret_in_region)
  `SEC_INVARIANT(a_pool_in_region, 1'b1, pool_in_region)
  `SEC_INVARIANT(a_offered_in_region, u_sec.offer_valid_q, in_region(u_sec.offer_q))
  `SEC_INVARIANT(a_bump_in_region, u_sec.bump_left_q != '0,
                 (u_sec.bump_q >= jg_sector_t'(DataFirst)) &&
                 (bump_end <= (SectorW + 2)'(DataFirst + RegionSize)))
  `SEC_INVARIANT(a_root_in_region, root_valid, in_region(root))
  `SEC_INVARIANT(a_chain_ends, live,
                 !link_valid[RegionSize-1] || !vmem_valid[link_index[RegionSize-1]][0])
  `SEC_INVARIANT(a_list_in_region,
                 (list_state != StIdle) && (list_state != StSpillLink) &&
                 (list_state != StRetrySend) && (list_state != StRetryEnd) &&
                 (list_state != StPatchSend) && (list_state != StPatchEnd),
                 in_region(u_sec.u_list.list_q))
  `SEC_INVARIANT(a_beat_in_region, spill_built || refill_holds || write_held,
                 (!beat_word[0].valid || in_region(beat_word[0].sector)) &&
                 (!beat_word[1].valid || in_region(beat_word[1].sector)))

  // queues
  `SEC_INVARIANT(a_ret_queue, 1'b1,
                 (u_sec.ret_count <= 2'd2) &&
                 (u_sec.u_ret.tail_q == (u_sec.u_ret.head_q ^ (u_sec.ret_count == 2'd1))))
  `SEC_INVARIANT(a_pool_queue, 1'b1,
                 (u_sec.pool_count <= 2'd2) &&
                 (u_sec.u_pool.tail_q == (u_sec.u_pool.head_q ^ (u_sec.pool_count == 2'd1))))
  `SEC_INVARIANT(a_free_ready, u_sec.free_ready_q, (u_sec.ret_count != 2'd2) && !u_sec.u_mnt.dropping_q)

  // registered decodes and the claim count
  `SEC_INVARIANT(a_drop_flags, 1'b1,
                 (u_sec.u_mnt.dropping_q == ((mnt_state >= MntDropWait) && (mnt_state <= MntDropSet))) &&
                 (u_sec.u_mnt.drop_set_q == (mnt_state == MntDropSet)))
  `SEC_INVARIANT(a_claim_steps, 1'b1,
                 (u_sec.u_count.claims_up_q == u_sec.u_count.claims_high_q + 1'b1) &&
                 (u_sec.u_count.claims_down_q == u_sec.u_count.claims_high_q - 1'b1))

  // maintenance and format
  `SEC_INVARIANT(a_mnt_ready, 1'b1,
                 (u_sec.u_mnt.mnt_ready_q == (!u_sec.u_mnt.mnt_pending_q && (mnt_state == MntIdle))) &&
                 (!u_sec.u_mnt.mnt_pending_q || (mnt_state == MntIdle)))
  `SEC_INVARIANT(a_mnt_op, (mnt_state == MntSpill) || (mnt_state == MntSpillWait),
                 u_sec.u_mnt.mnt_op_q == UnitSpill)
  `SEC_INVARIANT(a_drop_op, u_sec.u_mnt.dropping_q, u_sec.u_mnt.mnt_op_q == UnitDrop)
  `SEC_INVARIANT(a_op_known, 1'b1, (u_sec.u_mnt.mnt_op_q == UnitDrop) || (u_sec.u_mnt.mnt_op_q == UnitSpill))
  `SEC_INVARIANT(a_format_window, 1'b1,
                 u_props.format_q == ((u_sec.u_mnt.mnt_op_q == UnitDrop) &&
                                      (u_sec.u_mnt.mnt_pending_q || u_sec.u_mnt.dropping_q ||
                                       (mnt_state == MntDone))))
  `SEC_INVARIANT(a_format_region, u_props.formatted_q || u_props.format_q,
                 (u_props.first_q == jg_sector_t'(DataFirst)) && (u_props.size_q == RegionSize))
  `SEC_INVARIANT(a_drop_region, (mnt_state >= MntDropSize) && (mnt_state <= MntDropSet),
                 (u_sec.u_mnt.region_first_q == jg_sector_t'(DataFirst)) &&
                 (u_sec.u_mnt.region_last_q == jg_sector_t'(DataFirst + RegionSize - 1)))
  `SEC_INVARIANT(a_drop_diff, (mnt_state == MntDropCount) || (mnt_state == MntDropSet),
                 u_sec.u_mnt.region_diff_q == (SectorW + 2)'(RegionSize - 1))
  `SEC_INVARIANT(a_drop_size, mnt_state == MntDropSet,
                 u_sec.u_mnt.region_size_q == (SectorW + 1)'(RegionSize))
  `SEC_INVARIANT(a_drop_list_idle,
                 ((mnt_state >= MntDropSize) && (mnt_state <= MntDropSet)) ||
                 ((mnt_state == MntDone) && (u_sec.u_mnt.mnt_op_q == UnitDrop)),
                 (list_state == StIdle) && !u_sec.u_list.mreq_pending_q &&
                 (u_sec.u_list.writes_q == '0) && !u_sec.u_list.write_err_q)
  `SEC_INVARIANT(a_unformatted, !u_props.formatted_q,
                 !u_sec.offer_valid_q && (held == '0) && (u_props.claims_q == 0))
  `SEC_INVARIANT(a_unformatted_empty, !u_props.formatted_q && (mnt_state != MntDone),
                 (u_sec.ret_count == '0) && (u_sec.pool_count == '0) &&
                 (u_sec.bump_left_q == '0) && !u_sec.u_list.head_valid_q &&
                 (list_state == StIdle) && !u_sec.u_list.mreq_pending_q &&
                 (u_sec.u_list.writes_q == '0) && !u_sec.u_list.write_err_q &&
                 (u_sec.u_count.free_count_q == '0) &&
                 (u_sec.u_count.free_delta_q == '0) && (u_sec.u_count.claimed == '0) &&
                 (u_sec.u_count.claim_delta_q == '0) && !u_sec.x_listed_q &&
                 (u_sec.u_count.available_q == '0) && !u_sec.u_count.claim_ready_q)
  `SEC_INVARIANT(a_held_count, 1'b1, u_props.held_count_q == int'(held_total))

  // counts seen from outside
  `SEC_INVARIANT(a_free_exact, live,
                 int'(u_sec.u_count.free_count_q) + int'(u_sec.u_count.free_delta_q) ==
                 u_props.size_q - u_props.held_count_q)
  `SEC_INVARIANT(a_claims_exact, live,
                 (int'(u_sec.u_count.claimed) + 4 * int'(u_sec.u_count.claim_delta_q) == 4 * u_props.claims_q) &&
                 (u_props.claims_q <= RegionSize / 4))
  `SEC_INVARIANT(a_crit_level, u_props.formatted_q,
                 u_sec.u_count.crit_level_q == ((wm_crit_i < 3'(ClaimSectors - 1)) ?
                                                (SectorW + 1)'(ClaimSectors) :
                                                (SectorW + 1)'(wm_crit_i) + (SectorW + 1)'(1)))
  `SEC_INVARIANT(a_claims_positive, 1'b1, u_props.claims_q >= 0)
  `SEC_INVARIANT(a_claim_ready_locked, u_sec.u_count.claim_ready_q, u_sec.u_count.claim_lock_q == '0)

  // spill sources
  `SEC_INVARIANT(a_spill_idle, mnt_state != MntSpill,
                 (u_sec.spill_pool_left_q == '0) && !u_sec.spill_offer_left_q &&
                 !u_sec.spill_bump_left_q)
  `SEC_INVARIANT(a_spill_auto, mnt_state == MntIdle,
                 int'(u_sec.spill_ret_left_q) == int'(spill_pops))
  `SEC_INVARIANT(a_spill_done, (mnt_state != MntIdle) && (mnt_state != MntSpill),
                 (u_sec.spill_total == '0) && (list_state != StSpillLink) &&
                 (list_state != StSpillBuild) && !spill_built && (list_state != StRefillBeat) &&
                 !refill_words && (list_state != StRefillEnd))
  `SEC_INVARIANT(a_spill_enough, mnt_state == MntSpill,
                 int'(u_sec.spill_total) >= int'(spill_pops))
  `SEC_INVARIANT(a_spill_offer_last, (mnt_state == MntSpill) && u_sec.spill_offer_left_q,
                 int'(u_sec.spill_total) != int'(spill_pops) + 1)
  `SEC_INVARIANT(a_spill_sizes, 1'b1,
                 (int'(u_sec.spill_ret_left_q) <= Cfg.SecRetDepth) &&
                 (int'(u_sec.spill_pool_left_q) <= Cfg.SecPoolDepth) &&
                 (int'(u_sec.u_list.left_q) < ListWords))
  `SEC_INVARIANT(a_spill_bump, u_sec.spill_bump_left_q, u_sec.bump_left_q != '0)
  `SEC_INVARIANT(a_spill_offer, u_sec.spill_offer_left_q && u_sec.offer_valid_q,
                 !u_sec.offer_bump_q && !u_sec.x_listed_q)
  `SEC_INVARIANT(a_spill_link_source, list_state == StSpillLink, !u_sec.src_from_offer)
  `SEC_INVARIANT(a_offer_bump, u_sec.offer_bump_q, u_sec.offer_valid_q)

  // the listed offer
  `SEC_INVARIANT(a_x_word, u_sec.x_listed_q, int'(u_sec.x_word_q) == 1)
  `SEC_INVARIANT(a_x_capture, u_sec.x_capture_q,
                 u_sec.x_listed_q && (list_state == StSpillSend) && x_in_beat)
  `SEC_INVARIANT(a_x_patch_capture, u_sec.x_patch_q, u_sec.x_listed_q)
  `SEC_INVARIANT(a_x_link, live && u_sec.x_listed_q && !u_sec.x_capture_q,
                 (x_link.valid == vmem_valid[x_index][0]) &&
                 (!x_link.valid || (x_link.sector ==
                                    jg_sector_t'(DataFirst) + jg_sector_t'(vmem_index[x_index][0]))) &&
                 in_region(u_sec.x_list_q))
  `SEC_INVARIANT(a_x_offered, live && u_sec.x_listed_q && !u_sec.x_patch_q,
                 u_sec.offer_valid_q && !u_sec.offer_bump_q &&
                 ((spill_built && x_in_beat) ?
                  (beat_word[1].valid && (beat_word[1].sector == u_sec.offer_q)) :
                  (vmem_valid[x_index][1] &&
                   (jg_sector_t'(DataFirst) + jg_sector_t'(vmem_index[x_index][1]) == u_sec.offer_q))))
  `SEC_INVARIANT(a_x_listed_where, live && u_sec.x_listed_q && !(spill_built && x_in_beat),
                 (refill_words && x_in_beat) || (|(link_valid & x_chain_hit)))
  `SEC_INVARIANT(a_patch, (list_state == StPatchSend) || (list_state == StPatchEnd),
                 u_sec.x_listed_q && u_sec.x_patch_q && !u_sec.x_capture_q &&
                 u_sec.u_list.mreq_we_q &&
                 (u_sec.u_list.mreq_addr_q == {u_sec.x_list_q, 8'h00}) &&
                 (beat_word[0] == x_link) && !beat_word[1].valid)

  // the list engine against the DRAM model
  `SEC_INVARIANT(a_list_state, 1'b1, list_state <= StRetryEnd)
  `SEC_INVARIANT(a_list_beat, 1'b1,
                 (u_sec.u_list.mw_valid_q == ((list_state == StSpillSend) ||
                                              (list_state == StPatchSend) ||
                                              (list_state == StRetrySend))) &&
                 (u_sec.u_list.mw_last_q == u_sec.u_list.mw_valid_q) &&
                 (u_sec.u_list.mr_ready_q == (list_state == StRefillBeat)))
  `SEC_INVARIANT(a_list_request, u_sec.u_list.mreq_pending_q,
                 (list_state == StSpillBuild) || spill_built || (list_state == StRefillBeat) ||
                 (list_state == StPatchSend) || (list_state == StPatchEnd) ||
                 (list_state == StRetrySend) || (list_state == StRetryEnd))
  `SEC_INVARIANT(a_list_spill_request, (list_state == StSpillBuild) || spill_built,
                 u_sec.u_list.mreq_we_q && (u_sec.u_list.mreq_beats_q == '0) &&
                 (u_sec.u_list.mreq_addr_q == {u_sec.u_list.list_q, 8'h00}))
  `SEC_INVARIANT(a_list_refill_request, list_state == StRefillBeat,
                 !u_sec.u_list.mreq_we_q && (u_sec.u_list.mreq_beats_q == '0) &&
                 (u_sec.u_list.mreq_addr_q == {u_sec.u_list.list_q, 8'h00}) &&
                 (u_sec.u_list.list_q == u_sec.u_list.head_q) && u_sec.u_list.head_valid_q &&
                 (u_sec.u_list.word_q == '0) &&
                 (rd_armed_q == !u_sec.u_list.mreq_pending_q) &&
                 (!rd_armed_q || (rd_index_q == index_of(u_sec.u_list.list_q))))
  `SEC_INVARIANT(a_list_reading, rd_armed_q, list_state == StRefillBeat)
  `SEC_INVARIANT(a_refill_head, list_state == StRefillEnd,
                 u_sec.u_list.head_valid_q && (u_sec.u_list.head_q == u_sec.u_list.list_q))
  `SEC_INVARIANT(a_refill_list, refill_holds,
                 u_sec.u_list.head_valid_q && (u_sec.u_list.head_q == u_sec.u_list.list_q) &&
                 beat_is_list && !(|(link_valid & list_chain_hit)))
  `SEC_INVARIANT(a_refill_next, (refill_words && (u_sec.u_list.word_q != '0)) || refill_good,
                 (u_sec.u_list.next_valid_q == beat_word[0].valid) &&
                 (!u_sec.u_list.next_valid_q || (u_sec.u_list.next_q == beat_word[0].sector)))
  `SEC_INVARIANT(a_list_words, spill_built, int'(u_sec.u_list.word_q) == 1)
  `SEC_INVARIANT(a_spill_link,
                 spill_built || ((list_state == StSpillBuild) && (u_sec.u_list.word_q != '0)),
                 (beat_word[0].valid == u_sec.u_list.head_valid_q) &&
                 (!beat_word[0].valid || (beat_word[0].sector == u_sec.u_list.head_q)))
  `SEC_INVARIANT(a_list_refill_end, list_state == StRefillEnd, u_sec.u_list.word_q == '0)
  `SEC_INVARIANT(a_list_write_open,
                 (list_state == StSpillBuild) || (list_state == StSpillSend) ||
                 (list_state == StPatchSend) || (list_state == StRetrySend),
                 !wr_beat_done_q && (wr_req_done_q == !u_sec.u_list.mreq_pending_q))
  `SEC_INVARIANT(a_list_write_sent,
                 (list_state == StSpillEnd) || (list_state == StPatchEnd) ||
                 (list_state == StRetryEnd),
                 !wr_req_done_q && (wr_beat_done_q == u_sec.u_list.mreq_pending_q))
  `SEC_INVARIANT(a_list_write_none,
                 !((list_state == StSpillBuild) || spill_built || (list_state == StPatchSend) ||
                   (list_state == StPatchEnd) || (list_state == StRetrySend) ||
                   (list_state == StRetryEnd)), !wr_req_done_q && !wr_beat_done_q)
  `SEC_INVARIANT(a_list_writes, 1'b1,
                 (u_sec.u_list.writes_q == b_owed_q + 3'(wr_req_done_q)) && (b_owed_q <= 3'd1))

  // a write in flight or refused: its line holds, or is to hold again, the beat in the engine
  `SEC_INVARIANT(a_write_held, write_held,
                 u_sec.u_list.mreq_we_q && (u_sec.u_list.mreq_beats_q == '0) &&
                 (u_sec.u_list.mreq_addr_q[7:0] == '0) && in_region(mreq_sector) && line_is_beat)
  `SEC_INVARIANT(a_write_refused, 1'b1,
                 (bad_valid_q == (u_sec.u_list.write_err_q || (list_state == StRetrySend))) &&
                 (!bad_valid_q || (bad_index_q == mreq_index)))
  `SEC_INVARIANT(a_write_err_idle, u_sec.u_list.write_err_q,
                 (list_state == StIdle) && (u_sec.u_list.writes_q == '0) &&
                 !u_sec.u_list.mreq_pending_q)
`endif

`ifdef COVER
  // reachability: a spill and then a refill of its list sector, and a returned sector offered
  // again
  logic spilled_q;
  logic refilled_q;
  logic returned_q;
  logic read_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spilled_q     <= 1'b0;
      refilled_q    <= 1'b0;
      returned_q    <= 1'b0;
      read_failed_q <= 1'b0;
    end else begin
      if (mr_valid && mr_ready && mr_err_i) begin
        read_failed_q <= 1'b1;
      end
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

  // a claim granted after the longest wait the bound allows, a failed list read, a refused list
  // write sent again, and a list sector read again after a failed read
  c_claim_late :
  cover property (@(posedge clk_i) rst_ni && claim_valid_i && claim_ready &&
    (32'(u_props.claim_late_q) == ClaimBound - 1));
  c_read_error :
  cover property (@(posedge clk_i) rst_ni && mr_valid && mr_ready && mr_err_i);
  c_write_retry :
  cover property (@(posedge clk_i) rst_ni && mw_fire && (list_state == StRetrySend));
  c_read_retry :
  cover property (@(posedge clk_i) rst_ni && read_failed_q && mr_valid && mr_ready && !mr_err_i);
`endif

  jg_sec_props #(
      .Cfg(Cfg),
      .RegionMax(RegionSize),
      .AllocBound(24),
      .ClaimBound(ClaimBound),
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
      .claim_hold_i(claim_hold_i),
      .mreq_valid_o(mreq_valid),
      .mb_valid_i(mb_valid_i),
      .mb_err_i(mb_err_i),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done),
      .free_count_o(free_count),
      .claimed_o(claimed),
      .err_valid_o(err_valid)
  );

endmodule
