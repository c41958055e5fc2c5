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
  localparam int unsigned ClaimShift = $clog2(ClaimSectors);
  localparam int unsigned ClaimW = SectorW + 1 - ClaimShift;
  localparam int unsigned ClaimLowW = 8;
  localparam int unsigned ClaimHighW = ClaimW - ClaimLowW;

  typedef logic [SectorW:0] count_t;
  typedef logic signed [SectorW+1:0] scount_t;

  typedef enum logic [2:0] {
    MntIdle,
    MntSpill,
    MntSpillWait,
    MntDropWait,
    MntDropSize,
    MntDropCount,
    MntDropSet,
    MntDone
  } mnt_state_e;

  // on-chip pools
  logic                         ret_push;
  logic                         ret_pop;
  jg_sector_t                   ret_head;
  logic        [ RetCountW-1:0] ret_count;
  logic                         pool_push;
  jg_sector_t                   pool_push_sector;
  logic                         pool_pop;
  jg_sector_t                   pool_head;
  logic        [PoolCountW-1:0] pool_count;
  logic                         pools_flush;

  // list engine
  logic                         list_spill;
  logic        [           6:0] list_spill_count;
  logic                         list_refill;
  logic                         list_drop;
  logic                         list_idle;
  logic                         src_valid;
  jg_sector_t                   src_sector;
  logic                         src_pop;
  logic                         sink_ready;
  logic                         head_valid;
  jg_sector_t                   head;
  count_t                       stack_count;
  logic                         loss_valid;
  count_t                       loss_count;
  logic                         list_writes_pending;

  // spill source bookkeeping
  logic        [SpillLeftW-1:0] spill_ret_left_q;
  logic        [SpillLeftW-1:0] spill_pool_left_q;
  logic                         spill_offer_left_q;
  logic                         spill_bump_left_q;
  logic                         spill_left;
  logic        [SpillLeftW-1:0] spill_total;
  logic                         src_from_bump;
  logic                         src_from_ret;
  logic                         src_from_pool;
  logic                         src_from_offer;
  logic                         src_none;
  jg_sector_t                   list_sector;
  logic        [  WordIdxW-1:0] list_word;

  // offered sector written into the DRAM stack by a spill
  logic                         x_listed_q;
  logic                         x_capture_q;
  logic                         x_patch_q;
  jg_sector_t                   x_list_q;
  logic        [  WordIdxW-1:0] x_word_q;
  logic        [     BeatW-1:0] x_beat_q;
  logic        [     BeatW-1:0] x_patch_data;
  logic        [ DramAddrW-1:0] patch_addr;
  logic                         list_patch;
  logic                         patch_done;
  logic                         skip_done;
  logic                         stack_dec;

  // maintenance
  mnt_state_e                   mnt_state_q;
  logic                         mnt_accept;
  logic                         mnt_ready_q;
  logic                         mnt_pending_q;
  jg_unit_op_e                  mnt_op_q;
  logic                         mnt_start;
  logic                         mnt_done_q;
  jg_sector_t                   region_first_q;
  jg_sector_t                   region_last_q;
  scount_t                      region_diff_q;
  logic                         spilling;
  logic                         dropping;
  logic                         dropping_q;
  logic                         drop_set_q;

  // allocation offer
  logic                         offer_valid_q;
  jg_sector_t                   offer_q;
  logic                         offer_bump_q;
  logic                         offer_take;
  logic                         offer_load;
  logic                         load_ret;
  logic                         load_pool;
  logic                         load_bump;
  jg_sector_t                   bump_q;
  count_t                       bump_left_q;

  // counters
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
  count_t                       crit_level_q;
  count_t                       region_size_q;
  logic        [           1:0] claim_lock_q;
  logic                         claim_lock_set;
  logic                         claim_ok;
  logic                         claim_ready_q;
  logic                         claim_grant;
  logic                         demand_q;
  logic                         refused_q;

  // boundary registers
  logic                         free_ready_q;
  logic        [ RetCountW-1:0] ret_count_next;
  logic                         dropping_next;
  scount_t                      available_next;
  count_t                       available_out_q;
  jg_sector_t                   bump_out_q;
  logic                         busy_q;

  // fields this unit does not use
  logic                         unused_bits;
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
  assign offer_load = (!offer_valid_q || offer_take) && !spilling && !dropping;
  assign load_ret = offer_load && (ret_count != '0);
  assign load_pool = offer_load && (ret_count == '0) && (pool_count != '0);
  assign load_bump  = offer_load && (ret_count == '0) && (pool_count == '0) && !head_valid &&
                      list_idle && (bump_left_q != '0);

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
    end else if (drop_set_q) begin
      // the offered sector is withdrawn, because a format holds every client
      offer_valid_q <= 1'b0;
      offer_bump_q  <= 1'b0;
      bump_q        <= region_first_q;
      bump_left_q   <= region_size_q;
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
    list_drop        = drop_set_q;
    if (list_patch) begin
      list_spill  = 1'b0;
      list_refill = 1'b0;
    end else if (mnt_state_q == MntSpill) begin
      // a batch never leaves the offered sector alone for the next one, where it would
      // become a list sector
      list_spill = list_idle && spill_left;
      if (spill_total < SpillLeftW'(ListWords)) begin
        list_spill_count = 7'(spill_total);
      end else if ((spill_total == SpillLeftW'(ListWords + 1)) && spill_offer_left_q) begin
        list_spill_count = 7'(ListWords - 1);
      end else begin
        list_spill_count = 7'(ListWords);
      end
    end else if (mnt_state_q == MntIdle) begin
      list_spill = list_idle && (ret_count == RetCountW'(Cfg.SecRetDepth));
      list_refill = list_idle && !list_spill && head_valid && !list_writes_pending &&
                    !offer_valid_q && (ret_count == '0) && (pool_count == '0);
    end
  end

  // the offer is not loaded while a spill takes sectors, so the spill count stays true
  assign spilling = (mnt_start && (mnt_op_q == UnitSpill)) || (mnt_state_q == MntSpill) ||
                    (mnt_state_q == MntSpillWait) || list_spill || spill_left;
  assign dropping = dropping_q;

  // snapshot of the sectors a spill takes. The offered sector is listed too, unless it sits in
  // the untouched range, so the image accounts for it while it is still offered
  logic offer_listable;
  logic others_on_chip;

  assign offer_listable = offer_valid_q && !offer_bump_q && !x_listed_q;
  assign others_on_chip = (ret_count != '0) || ret_push || (pool_count != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_ret_left_q   <= '0;
      spill_pool_left_q  <= '0;
      spill_offer_left_q <= 1'b0;
      spill_bump_left_q  <= 1'b0;
    end else if (mnt_start && (mnt_op_q == UnitSpill)) begin
      spill_ret_left_q   <= SpillLeftW'(ret_count) + SpillLeftW'(ret_push);
      spill_pool_left_q  <= SpillLeftW'(pool_count);
      spill_offer_left_q <= offer_listable && (others_on_chip || (bump_left_q != '0));
      spill_bump_left_q  <= offer_listable && !others_on_chip && (bump_left_q != '0);
    end else if ((mnt_state_q == MntIdle) && list_spill) begin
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
  // and a refill of that list sector while it is still offered leaves it out. No rewrite starts
  // as a loss drops the chain, whose stack count would then go below zero
  assign list_patch = x_patch_q && !x_capture_q && list_idle && !dropping && !loss_valid;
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
    end else if (drop_set_q) begin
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
        if (patch_done || skip_done || loss_valid) begin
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

  assign pools_flush = drop_set_q;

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
      .loss_valid_o(loss_valid),
      .loss_count_o(loss_count),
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

  // maintenance: one step is held until the list engine is free
  assign mnt_accept = mnt_valid_i && mnt_ready_q;
  assign mnt_start  = mnt_pending_q && (mnt_state_q == MntIdle) && list_idle && !list_spill &&
                      !list_refill && !list_patch;
  assign mnt_ready_o = mnt_ready_q;
  assign dropping_next = (mnt_start && (mnt_op_q == UnitDrop)) ||
      (dropping_q && !drop_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_ready_q   <= 1'b1;
      mnt_pending_q <= 1'b0;
      mnt_op_q      <= UnitSpill;
    end else if (mnt_accept) begin
      mnt_ready_q   <= 1'b0;
      mnt_pending_q <= 1'b1;
      mnt_op_q      <= mnt_i.op;
    end else begin
      if (mnt_start) begin
        mnt_pending_q <= 1'b0;
      end
      if (mnt_state_q == MntDone) begin
        mnt_ready_q <= 1'b1;
      end
    end
  end

  // decoded format states, registered because they load or clear most of the unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q <= 1'b0;
      drop_set_q <= 1'b0;
    end else begin
      dropping_q <= dropping_next;
      drop_set_q <= (mnt_state_q == MntDropCount);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_state_q    <= MntIdle;
      mnt_done_q     <= 1'b0;
      region_first_q <= '0;
      region_last_q  <= '0;
      region_diff_q  <= '0;
      region_size_q  <= '0;
    end else begin
      mnt_done_q <= 1'b0;
      case (mnt_state_q)
        MntIdle: begin
          if (mnt_start) begin
            mnt_state_q <= (mnt_op_q == UnitDrop) ? MntDropWait : MntSpill;
          end
        end
        MntSpill: begin
          if (list_idle && !list_spill && !spill_left) begin
            mnt_state_q <= MntSpillWait;
          end
        end
        MntSpillWait: begin
          if (list_idle && !list_writes_pending && !x_patch_q) begin
            mnt_state_q <= MntDone;
            mnt_done_q  <= 1'b1;
          end
        end
        MntDropWait: begin
          region_first_q <= regs_i.data_first;
          region_last_q  <= regs_i.data_last;
          if (list_idle && !list_writes_pending) begin
            mnt_state_q <= MntDropSize;
          end
        end
        MntDropSize: begin
          region_diff_q <= scount_t'({2'b00, region_last_q}) - scount_t'({2'b00, region_first_q});
          mnt_state_q   <= MntDropCount;
        end
        MntDropCount: begin
          region_size_q <= (region_diff_q < 0) ? '0 : count_t'(region_diff_q + 1'b1);
          mnt_state_q   <= MntDropSet;
        end
        MntDropSet: begin
          mnt_state_q <= MntDone;
          mnt_done_q  <= 1'b1;
        end
        MntDone: begin
          mnt_state_q <= MntIdle;
        end
        default: mnt_state_q <= MntIdle;
      endcase
    end
  end

  assign mnt_done_o = mnt_done_q;

  // claim count in claims. The low part takes the change, and its carry or borrow steps the high
  // part to one of two registers that hold it plus and minus one, so no carry runs the whole width
  assign claims_low_sum = $signed({2'b00, claims_low_q}) + (ClaimLowW + 2)'(claim_delta_q);
  assign claims_borrow = claims_low_sum[ClaimLowW+1];
  assign claims_carry = !claims_borrow && claims_low_sum[ClaimLowW];

  assign claimed = {claims_high_q, claims_low_q, ClaimShift'(0)};

  // free count and claims, each updated from a registered increment
  // a grant, an allocation or a loss is seen in available_q three cycles later, and the ready is
  // registered from the available count, so no claim is granted in the three cycles after one
  assign claim_ok = (available_q >= scount_t'({1'b0, crit_level_q}));
  assign claim_grant = claim_valid_i && claim_ready_q;
  assign claim_lock_set = claim_grant || offer_take || loss_valid;
  assign claim_ready_o = claim_ready_q;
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
    end else if (drop_set_q) begin
      free_count_q  <= region_size_q;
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
      // a listed offer lost with the chain is still free on chip, or already counted as taken
      free_delta_q <= scount_t'(ret_push) - scount_t'(offer_take) -
                      (loss_valid ? scount_t'({1'b0, loss_count}) - scount_t'(x_listed_q) : '0);
      free_count_q <= count_t'(scount_t'({1'b0, free_count_q}) + free_delta_q);

      claim_delta_q <= 2'(claim_grant) - 2'(claim_rel_gbuf_i) - 2'(claim_rel_tag_i);
      claims_low_q  <= claims_low_sum[ClaimLowW-1:0];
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
      crit_level_q <= count_t'(regs_i.wm_crit) + count_t'(ClaimSectors);

      claim_lock_q <= claim_lock_set ? 2'b11 : {1'b0, claim_lock_q[1]};
      claim_ready_q <= claim_ok && !claim_lock_set && (claim_lock_q == '0) && !claim_hold_i;
      demand_q <= claim_valid_i && !claim_ok;

      crit_o <= claim_valid_i && !claim_ok && !refused_q;
      if (claim_grant) begin
        refused_q <= 1'b0;
      end else if (claim_valid_i && !claim_ok) begin
        refused_q <= 1'b1;
      end
      low_o <= (available_q < scount_t'({2'b00, regs_i.wm_low}));
    end
  end

  assign free_count_o = free_count_q;
  assign claimed_o = claimed;
  assign available_o = available_out_q;
  assign free_head_o = {head_valid, 3'b000, head};
  assign bump_o = bump_out_q;
  assign busy_o = busy_q;

  // status registers. BUMP lags by a cycle, and busy also covers the cycle after each event
  assign available_next = scount_t'({1'b0, free_count_q}) - scount_t'({1'b0, claimed});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      available_out_q <= '0;
      bump_out_q      <= '0;
      busy_q          <= 1'b0;
    end else begin
      available_out_q <= (available_next < 0) ? '0 : count_t'(available_next);
      bump_out_q <= offer_bump_q ? offer_q : bump_q;
      busy_q          <= (mnt_state_q != MntIdle) || mnt_pending_q || !list_idle ||
                         list_writes_pending || (free_delta_q != '0) || (claim_delta_q != '0) ||
                         ret_push || offer_take || loss_valid || claim_grant || claim_rel_gbuf_i ||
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
  a_claim_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_valid_i && !claim_ready_o |=> claim_valid_i);
  a_mnt_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mnt_valid_i |-> (mnt_i.op == UnitSpill) || (mnt_i.op == UnitDrop));
  a_claimed_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scount_t'({1'b0, claimed}) + scount_t'(ClaimSectors) * scount_t'(claim_delta_q) >= 0);
  a_free_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scount_t'({1'b0, free_count_q}) + free_delta_q >= 0);
  // every free sector sits in exactly one of the five places
  a_free_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !dropping && list_idle && !loss_valid && (mnt_state_q != MntDone) |->
    scount_t'({1'b0, free_count_q}) + free_delta_q ==
    scount_t'(ret_count) + scount_t'(pool_count) + scount_t'(offer_valid_q) +
    scount_t'({1'b0, stack_count}) + scount_t'({1'b0, bump_left_q}) - scount_t'(x_listed_q));
  a_offer_never_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    list_spill && (mnt_state_q == MntSpill) |-> !src_from_offer);
  a_crit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crit_o |=> !crit_o);
  a_alloc_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_o |-> free_count_q != '0 || free_delta_q != '0);

  // cover points
  cp_spill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) list_spill && (mnt_state_q == MntIdle));
  cp_spill_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    list_spill && (mnt_state_q == MntSpill) && (list_spill_count < 7'(ListWords)));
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
  cp_claim_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) claim_valid_i && !claim_ok);
  cp_list_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o);
  cp_list_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mb_valid_i && mb_err_i);
  cp_list_loss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) loss_valid && (loss_count != '0));
`endif

endmodule
