module jg_sec
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type mreq_t = jg_mreq_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter type mrdata_t = jg_mrdata_t,
    parameter type mnt_t = jg_mnt_req_t,
    parameter int unsigned ListWords = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  jg_regs_t                 regs_i,
    // allocation and return
    output logic                     alloc_valid_o,
    input  logic                     alloc_ready_i,
    output jg_sector_t               alloc_sector_o,
    input  logic                     free_valid_i,
    output logic                     free_ready_o,
    input  jg_sector_t               free_sector_i,
    // claims
    input  logic                     claim_hold_i,
    input  logic                     claim_valid_i,
    output logic                     claim_ready_o,
    input  logic                     claim_rel_gbuf_i,
    input  logic                     claim_rel_tag_i,
    output logic                     demand_o,
    // DRAM client for list sectors
    output logic                     mreq_valid_o,
    input  logic                     mreq_ready_i,
    output mreq_t                    mreq_o,
    output logic                     mw_valid_o,
    input  logic                     mw_ready_i,
    output mwdata_t                  mw_o,
    input  logic                     mr_valid_i,
    output logic                     mr_ready_o,
    input  mrdata_t                  mr_i,
    input  logic                     mb_valid_i,
    input  logic                     mb_err_i,
    // maintenance
    input  logic                     mnt_valid_i,
    output logic                     mnt_ready_o,
    input  mnt_t                     mnt_i,
    output logic                     mnt_done_o,
    // status
    output logic       [  SectorW:0] free_count_o,
    output logic       [  SectorW:0] claimed_o,
    output logic       [  SectorW:0] available_o,
    output logic       [       31:0] free_head_o,
    output logic       [SectorW-1:0] bump_o,
    output logic                     low_o,
    output logic                     crit_o,
    output logic                     busy_o,
    output logic                     err_valid_o,
    output jg_err_t                  err_o
);

  localparam int unsigned WordIdxW = $clog2(ListWords);
  localparam int unsigned WordsPerLine = DataW / 32;
  localparam int unsigned WordsPerBeat = (ListWords < WordsPerLine) ? ListWords : WordsPerLine;
  localparam int unsigned BeatWordW = $clog2(WordsPerBeat);
  localparam int unsigned BeatW = 32 * WordsPerBeat;
  localparam int unsigned SpillChunk = (Cfg.SecRetDepth < ListWords) ? Cfg.SecRetDepth : ListWords;
  localparam int unsigned PoolCountW = $clog2(Cfg.SecPoolDepth + 1);
  localparam int unsigned RetCountW = $clog2(Cfg.SecRetDepth + 1);
  localparam int unsigned SpillLeftW = (PoolCountW > RetCountW) ? PoolCountW + 1 : RetCountW + 1;

  typedef logic [SectorW:0] count_t;
  typedef logic signed [SectorW+1:0] scount_t;

  // on-chip pools
  logic                        ret_push;
  logic                        ret_pop;
  jg_sector_t                  ret_head;
  logic       [ RetCountW-1:0] ret_count;
  logic                        pool_push;
  jg_sector_t                  pool_push_sector;
  logic                        pool_pop;
  jg_sector_t                  pool_head;
  logic       [PoolCountW-1:0] pool_count;
  logic                        pools_flush;

  // list engine
  logic                        list_spill;
  logic       [           6:0] list_spill_count;
  logic                        list_refill;
  logic                        list_drop;
  logic                        list_idle;
  logic                        src_valid;
  jg_sector_t                  src_sector;
  logic                        src_pop;
  logic                        sink_ready;
  logic                        head_valid;
  jg_sector_t                  head;
  count_t                      stack_count;
  logic                        list_writes_pending;

  // spill source bookkeeping
  logic       [SpillLeftW-1:0] spill_ret_left_q;
  logic       [SpillLeftW-1:0] spill_pool_left_q;
  logic                        spill_offer_left_q;
  logic                        spill_bump_left_q;
  logic                        spill_left;
  logic       [SpillLeftW-1:0] spill_total;
  logic                        src_from_bump;
  logic                        src_from_ret;
  logic                        src_from_pool;
  logic                        src_from_offer;
  logic                        src_none;
  jg_sector_t                  list_sector;
  logic       [  WordIdxW-1:0] list_word;

  // offered sector written into the DRAM stack by a spill
  logic                        x_listed_q;
  logic                        x_capture_q;
  logic                        x_patch_q;
  jg_sector_t                  x_list_q;
  logic       [  WordIdxW-1:0] x_word_q;
  logic       [     BeatW-1:0] x_beat_q;
  logic       [     BeatW-1:0] x_patch_data;
  logic       [ DramAddrW-1:0] patch_addr;
  logic                        list_patch;
  logic                        patch_done;
  logic                        skip_done;
  logic                        stack_dec;

  // maintenance
  logic                        mnt_idle;
  logic                        mnt_spill;
  logic                        mnt_spill_wait;
  logic                        mnt_done;
  logic                        spill_start;
  logic                        spilling;
  logic                        dropping;
  logic                        drop_set;
  jg_sector_t                  region_first;
  count_t                      region_size;
  logic                        mnt_busy;

  // allocation offer
  logic                        offer_valid_q;
  jg_sector_t                  offer_q;
  logic                        offer_bump_q;
  logic                        offer_take;
  logic                        offer_need;
  logic                        offer_load;
  logic                        load_ret;
  logic                        load_pool;
  logic                        load_bump;
  logic                        bump_in_spill;
  logic                        batch_load;
  logic                        batch_from_ret;
  jg_sector_t                  bump_q;
  count_t                      bump_left_q;

  // counters
  logic                        claim_grant;
  logic                        counts_changing;

  // boundary registers
  logic                        free_ready_q;
  logic       [ RetCountW-1:0] ret_count_next;
  logic                        dropping_next;
  jg_sector_t                  bump_out_q;
  logic                        busy_q;

  // fields this unit does not use
  logic                        unused_bits;
  assign unused_bits = ^{regs_i.enable, regs_i.cg_force, regs_i.stt_base, regs_i.gen_period,
                         regs_i.sba_low, mnt_i.granule};

  // ret buffer: returns from the tag unit, reused first
  assign free_ready_o = free_ready_q;
  assign ret_push = free_valid_i && free_ready_q;
  assign ret_count_next = pools_flush ? '0 : ret_count + RetCountW'(ret_push) - RetCountW'(ret_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ready_q <= 1'b0;
    end else begin
      free_ready_q <= (ret_count_next != RetCountW'(Cfg.SecRetDepth)) && !dropping_next;
    end
  end

  jg_sec_queue #(
      .T(jg_sector_t),
      .Depth(Cfg.SecRetDepth)
  ) u_ret (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(pools_flush),
      .push_i(ret_push),
      .push_data_i(free_sector_i),
      .pop_i(ret_pop),
      .head_o(ret_head),
      .count_o(ret_count)
  );

  // allocation pool: refills from the DRAM stack
  jg_sec_queue #(
      .T(jg_sector_t),
      .Depth(Cfg.SecPoolDepth)
  ) u_pool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(pools_flush),
      .push_i(pool_push),
      .push_data_i(pool_push_sector),
      .pop_i(pool_pop),
      .head_o(pool_head),
      .count_o(pool_count)
  );

  // a refill starts with the pool empty, so at full size the pool never holds it up
  assign sink_ready = (pool_count != PoolCountW'(Cfg.SecPoolDepth));

  // spill source order: a list sector from the untouched range when nothing else holds the list,
  // then the ret buffer, the pool, and last the offered sector
  assign spill_left     = spill_bump_left_q || (spill_ret_left_q != '0) || (spill_pool_left_q != '0) ||
                          spill_offer_left_q;
  assign spill_total = spill_ret_left_q + spill_pool_left_q + SpillLeftW'(spill_offer_left_q) +
      SpillLeftW'(spill_bump_left_q);
  assign src_from_bump = spill_bump_left_q;
  assign src_from_ret = !src_from_bump && (spill_ret_left_q != '0);
  assign src_from_pool = !src_from_bump && !src_from_ret && (spill_pool_left_q != '0);
  assign src_from_offer = !src_from_bump && !src_from_ret && !src_from_pool;
  assign src_none = src_from_offer && !offer_valid_q;

  always_comb begin
    src_valid  = 1'b1;
    src_sector = offer_q;
    if (src_from_bump) begin
      src_sector = bump_q;
    end else if (src_from_ret) begin
      src_valid  = (ret_count != '0);
      src_sector = ret_head;
    end else if (src_from_pool) begin
      src_valid  = (pool_count != '0);
      src_sector = pool_head;
    end
  end

  // allocation offer, registered
  assign offer_take = offer_valid_q && alloc_ready_i;
  assign offer_need = !offer_valid_q || offer_take;
  assign offer_load = offer_need && !spilling && !dropping;
  assign load_ret = (offer_load && (ret_count != '0)) || (batch_load && batch_from_ret);
  assign load_pool = (offer_load && (ret_count == '0) && (pool_count != '0)) ||
      (batch_load && !batch_from_ret);
  assign load_bump = (bump_in_spill || (offer_load && (ret_count == '0) && (pool_count == '0) &&
      !head_valid && list_idle)) && (bump_left_q != '0);

  // a refill waits for the spill, so the offer comes from the untouched range meanwhile, once the
  // spill needs neither the offer nor a list sector from that range
  assign bump_in_spill = offer_need && spilling && !dropping && !batch_load &&
      !spill_offer_left_q && !spill_bump_left_q;

  // an offer allocated during UnitSpill is replaced before the next batch by a sector that batch
  // would have written, and the offer is then left out of the spill
  assign batch_from_ret = (spill_ret_left_q != '0);
  assign batch_load = mnt_spill && list_idle && !list_patch && !offer_valid_q &&
      (batch_from_ret ? (ret_count != '0) : ((spill_pool_left_q != '0) && (pool_count != '0)));

  assign ret_pop = load_ret || (src_pop && src_from_ret);
  assign pool_pop = load_pool || (src_pop && src_from_pool);

  assign alloc_valid_o = offer_valid_q;
  assign alloc_sector_o = offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_bump_q  <= 1'b0;
      bump_q        <= '0;
      bump_left_q   <= '0;
    end else if (drop_set) begin
      // the offered sector is withdrawn, because a format holds every client
      offer_valid_q <= 1'b0;
      offer_bump_q  <= 1'b0;
      bump_q        <= region_first;
      bump_left_q   <= region_size;
    end else begin
      if (load_ret || load_pool || load_bump) begin
        offer_valid_q <= 1'b1;
        offer_bump_q  <= load_bump;
      end else if (offer_take) begin
        offer_valid_q <= 1'b0;
        offer_bump_q  <= 1'b0;
      end
      if (load_bump || (src_pop && src_from_bump)) begin
        bump_q      <= bump_q + 1'b1;
        bump_left_q <= bump_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_ret) begin
      offer_q <= ret_head;
    end else if (load_pool) begin
      offer_q <= pool_head;
    end else if (load_bump) begin
      offer_q <= bump_q;
    end
  end

  // list engine commands
  always_comb begin
    list_spill       = 1'b0;
    list_spill_count = 7'(SpillChunk);
    list_refill      = 1'b0;
    list_drop        = drop_set;
    if (list_patch) begin
      list_spill  = 1'b0;
      list_refill = 1'b0;
    end else if (mnt_spill) begin
      // a batch never leaves the offered sector alone for the next one, where it would
      // become a list sector
      list_spill = list_idle && spill_left && !batch_load;
      if (spill_total < SpillLeftW'(ListWords)) begin
        list_spill_count = 7'(spill_total);
      end else if ((spill_total == SpillLeftW'(ListWords + 1)) && spill_offer_left_q) begin
        list_spill_count = 7'(ListWords - 1);
      end else begin
        list_spill_count = 7'(ListWords);
      end
    end else if (mnt_idle) begin
      // an empty offer takes the head of a full ret buffer before it spills, so the offer is not
      // left waiting for the refill of the list sector just written
      list_spill = list_idle && (ret_count == RetCountW'(Cfg.SecRetDepth)) && !offer_need;
      list_refill = list_idle && !list_spill && head_valid && !list_writes_pending &&
                    !offer_valid_q && (ret_count == '0) && (pool_count == '0);
    end
  end

  // the pools do not load the offer while a spill counts on them. UnitSpill counts them after the
  // load in its first cycle, and a spill of the full ret buffer never starts in a loading cycle
  assign spilling = mnt_spill || mnt_spill_wait || spill_left;

  // snapshot of the sectors a spill takes. The offered sector is listed too, unless it sits in
  // the untouched range, so the image accounts for it while it is still offered
  logic                  offer_listable;
  logic                  others_on_chip;
  logic [ RetCountW-1:0] ret_left;
  logic [PoolCountW-1:0] pool_left;

  assign ret_left = ret_count + RetCountW'(ret_push) - RetCountW'(load_ret);
  assign pool_left = pool_count - PoolCountW'(load_pool);
  assign offer_listable = (load_ret || load_pool) ? !x_listed_q :
      offer_valid_q && !offer_bump_q && !x_listed_q && !load_bump;
  assign others_on_chip = (ret_left != '0) || (pool_left != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_ret_left_q   <= '0;
      spill_pool_left_q  <= '0;
      spill_offer_left_q <= 1'b0;
      spill_bump_left_q  <= 1'b0;
    end else if (spill_start) begin
      spill_ret_left_q   <= SpillLeftW'(ret_left);
      spill_pool_left_q  <= SpillLeftW'(pool_left);
      spill_offer_left_q <= offer_listable && (others_on_chip || (bump_left_q != '0));
      spill_bump_left_q  <= offer_listable && !others_on_chip && (bump_left_q != '0);
    end else if (batch_load) begin
      if (batch_from_ret) begin
        spill_ret_left_q <= spill_ret_left_q - 1'b1;
      end else begin
        spill_pool_left_q <= spill_pool_left_q - 1'b1;
      end
      spill_offer_left_q <= 1'b0;
      spill_bump_left_q  <= 1'b0;
    end else if (mnt_idle && list_spill) begin
      spill_ret_left_q <= SpillLeftW'(SpillChunk);
    end else if (src_pop) begin
      if (src_from_bump) begin
        spill_bump_left_q <= 1'b0;
      end else if (src_from_ret) begin
        spill_ret_left_q <= spill_ret_left_q - 1'b1;
      end else if (src_from_pool) begin
        spill_pool_left_q <= spill_pool_left_q - 1'b1;
      end else begin
        spill_offer_left_q <= 1'b0;
      end
    end
  end

  // a listed offer that is then allocated is struck from its list sector by a one-beat rewrite,
  // and a refill of that list sector while it is still offered leaves it out
  assign list_patch = x_patch_q && !x_capture_q && list_idle && !dropping;
  assign stack_dec  = patch_done || skip_done;

  always_comb begin
    x_patch_data = x_beat_q;
    x_patch_data[32*x_word_q[BeatWordW-1:0]+:32] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_listed_q  <= 1'b0;
      x_capture_q <= 1'b0;
      x_patch_q   <= 1'b0;
      x_list_q    <= '0;
      x_word_q    <= '0;
    end else if (drop_set) begin
      x_listed_q  <= 1'b0;
      x_capture_q <= 1'b0;
      x_patch_q   <= 1'b0;
    end else begin
      if (src_pop && src_from_offer && !src_none) begin
        x_listed_q  <= 1'b1;
        x_capture_q <= 1'b1;
        x_list_q    <= list_sector;
        x_word_q    <= list_word;
        x_patch_q   <= offer_take;
      end else begin
        if (x_capture_q && mw_valid_o && mw_ready_i) begin
          x_capture_q <= 1'b0;
        end
        if (x_listed_q && offer_take) begin
          x_patch_q <= 1'b1;
        end
        if (patch_done || skip_done) begin
          x_listed_q <= 1'b0;
          x_patch_q  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_capture_q && mw_valid_o && mw_ready_i) begin
      x_beat_q <= mw_o.data[BeatW-1:0];
    end
  end

  assign pools_flush = drop_set;

  assign patch_addr  = {x_list_q, 2'(x_word_q >> BeatWordW), 6'h00};

  jg_sec_list #(
      .mreq_t(mreq_t),
      .mwdata_t(mwdata_t),
      .mrdata_t(mrdata_t),
      .ListWords(ListWords)
  ) u_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .spill_i(list_spill),
      .spill_count_i(list_spill_count),
      .refill_i(list_refill),
      .drop_i(list_drop),
      .idle_o(list_idle),
      .src_valid_i(src_valid),
      .src_none_i(src_none),
      .src_sector_i(src_sector),
      .src_pop_o(src_pop),
      .list_o(list_sector),
      .word_o(list_word),
      .patch_i(list_patch),
      .patch_addr_i(patch_addr),
      .patch_data_i(x_patch_data),
      .patch_done_o(patch_done),
      .skip_valid_i(x_listed_q),
      .skip_list_i(x_list_q),
      .skip_word_i(x_word_q),
      .skip_o(skip_done),
      .stack_dec_i(stack_dec),
      .sink_push_o(pool_push),
      .sink_sector_o(pool_push_sector),
      .sink_ready_i(sink_ready),
      .head_valid_o(head_valid),
      .head_o(head),
      .stack_count_o(stack_count),
      .writes_pending_o(list_writes_pending),
      .mreq_valid_o(mreq_valid_o),
      .mreq_ready_i(mreq_ready_i),
      .mreq_o(mreq_o),
      .mw_valid_o(mw_valid_o),
      .mw_ready_i(mw_ready_i),
      .mw_o(mw_o),
      .mr_valid_i(mr_valid_i),
      .mr_ready_o(mr_ready_o),
      .mr_i(mr_i),
      .mb_valid_i(mb_valid_i),
      .mb_err_i(mb_err_i),
      .err_valid_o(err_valid_o),
      .err_o(err_o)
  );

  // maintenance steps
  jg_sec_mnt u_mnt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data_first_i(regs_i.data_first),
      .data_last_i(regs_i.data_last),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready_o),
      .mnt_op_i(mnt_i.op),
      .mnt_done_o(mnt_done_o),
      .list_idle_i(list_idle),
      .list_spill_i(list_spill),
      .list_refill_i(list_refill),
      .list_patch_i(list_patch),
      .list_writes_pending_i(list_writes_pending),
      .spill_left_i(spill_left),
      .x_patch_i(x_patch_q),
      .idle_o(mnt_idle),
      .spill_o(mnt_spill),
      .spill_wait_o(mnt_spill_wait),
      .done_o(mnt_done),
      .spill_start_o(spill_start),
      .dropping_o(dropping),
      .dropping_next_o(dropping_next),
      .drop_set_o(drop_set),
      .region_first_o(region_first),
      .region_size_o(region_size),
      .busy_o(mnt_busy)
  );

  // free count, claims and watermarks
  jg_sec_count u_count (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wm_low_i(regs_i.wm_low),
      .wm_crit_i(regs_i.wm_crit),
      .drop_set_i(drop_set),
      .region_size_i(region_size),
      .ret_push_i(ret_push),
      .offer_take_i(offer_take),
      .claim_hold_i(claim_hold_i),
      .claim_valid_i(claim_valid_i),
      .claim_ready_o(claim_ready_o),
      .claim_grant_o(claim_grant),
      .claim_rel_gbuf_i(claim_rel_gbuf_i),
      .claim_rel_tag_i(claim_rel_tag_i),
      .demand_o(demand_o),
      .free_count_o(free_count_o),
      .claimed_o(claimed_o),
      .available_o(available_o),
      .low_o(low_o),
      .crit_o(crit_o),
      .changing_o(counts_changing)
  );

  assign free_head_o = {head_valid, 3'b000, head};
  assign bump_o = bump_out_q;
  assign busy_o = busy_q;

  // status registers. BUMP lags by a cycle, and busy also covers the cycle after each event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_out_q <= '0;
      busy_q     <= 1'b0;
    end else begin
      bump_out_q <= offer_bump_q ? offer_q : bump_q;
      busy_q          <= mnt_busy || !list_idle || list_writes_pending || counts_changing ||
                         ret_push || offer_take || claim_grant || claim_rel_gbuf_i ||
                         claim_rel_tag_i || list_spill || list_refill || list_patch ||
                         (mb_valid_i && mb_err_i);
    end
  end

`ifndef SYNTHESIS
  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o && !alloc_ready_i && !dropping |=> alloc_valid_o && $stable(
      alloc_sector_o
  ));
  // every free sector sits in exactly one of the five places
  a_free_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dropping && list_idle && !mnt_done |->
    scount_t'({1'b0, u_count.free_count_q}) + u_count.free_delta_q ==
    scount_t'(ret_count) + scount_t'(pool_count) + scount_t'(offer_valid_q) +
    scount_t'({1'b0, stack_count}) + scount_t'({1'b0, bump_left_q}) - scount_t'(x_listed_q));
  a_offer_never_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    list_spill && mnt_spill |-> !src_from_offer);
  a_alloc_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o |-> u_count.free_count_q != '0 || u_count.free_delta_q != '0);

  // cover points
  cp_spill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) list_spill && mnt_idle);
  cp_spill_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    list_spill && mnt_spill && (list_spill_count < 7'(ListWords)));
  cp_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) list_refill);
  cp_patch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) patch_done);
  cp_bump_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) offer_take && offer_bump_q);
  cp_watermark_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(low_o));
  cp_watermark_crit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crit_o);
  cp_list_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o);
  cp_list_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mb_valid_i && mb_err_i);
`endif

endmodule
