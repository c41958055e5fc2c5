module jg_tag
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type fill_req_t = jg_fill_req_t,
    parameter type fill_rsp_t = jg_fill_rsp_t,
    parameter type dcmp_job_t = jg_dcmp_job_t,
    parameter type dcmp_done_t = jg_dcmp_done_t,
    parameter type ins_t = jg_ins_req_t,
    parameter type obuf_req_t = jg_obuf_rd_req_t,
    parameter type ins_done_t = jg_ins_done_t,
    parameter type sba_wr_t = jg_sba_wr_t,
    parameter type stt_req_t = jg_stt_req_t,
    parameter type stt_rsp_t = jg_stt_rsp_t,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    parameter type gen_evt_t = jg_gen_evt_t,
    parameter type mnt_t = jg_mnt_req_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  jg_regs_t                     regs_i,
    // fills from the granule buffer
    input  logic                         fill_req_valid_i,
    output logic                         fill_req_ready_o,
    input  fill_req_t                    fill_req_i,
    output logic                         fill_rsp_valid_o,
    input  logic                         fill_rsp_ready_i,
    output fill_rsp_t                    fill_rsp_o,
    // decoder
    output logic                         dcmp_job_valid_o,
    input  logic                         dcmp_job_ready_i,
    output dcmp_job_t                    dcmp_job_o,
    input  logic                         dcmp_done_valid_i,
    output logic                         dcmp_done_ready_o,
    input  dcmp_done_t                   dcmp_done_i,
    // inserts from the encoders
    input  logic                         ins_valid_i,
    output logic                         ins_ready_o,
    input  ins_t                         ins_i,
    output logic                         obuf_rd_valid_o,
    input  logic                         obuf_rd_ready_i,
    output obuf_req_t                    obuf_rd_o,
    input  logic                         obuf_rsp_valid_i,
    input  jg_data_t                     obuf_rsp_data_i,
    output logic                         release_valid_o,
    output logic         [CmpEngIdW-1:0] release_eng_o,
    output logic                         ins_done_valid_o,
    output ins_done_t                    ins_done_o,
    // sub-block array
    output logic                         sba_wr_valid_o,
    input  logic                         sba_wr_ready_i,
    output sba_wr_t                      sba_wr_o,
    input  logic                         sb_free_valid_i,
    output logic                         sb_free_ready_o,
    input  jg_sb_ptr_t                   sb_free_ptr_i,
    output logic                         sb_ret_valid_o,
    input  logic                         sb_ret_ready_i,
    output jg_sb_ptr_t                   sb_ret_ptr_o,
    input  logic         [     SbPtrW:0] sb_free_count_i,
    // translation table
    output logic                         stt_req_valid_o,
    input  logic                         stt_req_ready_i,
    output stt_req_t                     stt_req_o,
    input  logic                         stt_rsp_valid_i,
    output logic                         stt_rsp_ready_o,
    input  stt_rsp_t                     stt_rsp_i,
    // DRAM transfers
    output logic                         gather_valid_o,
    input  logic                         gather_ready_i,
    output xfer_req_t                    gather_o,
    input  logic                         gather_done_valid_i,
    input  xfer_rsp_t                    gather_done_i,
    output logic                         scatter_valid_o,
    input  logic                         scatter_ready_i,
    output xfer_req_t                    scatter_o,
    input  logic                         scatter_done_valid_i,
    input  xfer_rsp_t                    scatter_done_i,
    // sectors and claims
    input  logic                         sec_alloc_valid_i,
    output logic                         sec_alloc_ready_o,
    input  jg_sector_t                   sec_alloc_i,
    output logic                         sec_free_valid_o,
    input  logic                         sec_free_ready_i,
    output jg_sector_t                   sec_free_o,
    output logic                         claim_rel_o,
    input  logic                         demand_i,
    // replacement
    output logic         [          1:0] gen_evt_valid_o,
    output gen_evt_t                     gen_evt_o           [2],
    output logic                         lookup_o,
    input  logic                         vic_valid_i,
    output logic                         vic_ready_o,
    input  jg_tag_idx_t                  vic_idx_i,
    output logic                         vic_need_o,
    // maintenance
    input  logic                         mnt_valid_i,
    output logic                         mnt_ready_o,
    input  mnt_t                         mnt_i,
    output logic                         mnt_done_o,
    output logic                         mnt_err_o,
    // status
    output logic                         busy_o,
    output jg_stat_evt_t                 stat_o,
    output logic                         err_valid_o,
    output jg_err_t                      err_o
);

  localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays;
  localparam int unsigned NumPay = FillSlots + EvictSlots + 2;
  localparam int unsigned PayIns = FillSlots;
  localparam int unsigned PayEvict = FillSlots + 1;
  localparam int unsigned PayRel = FillSlots + EvictSlots + 1;
  localparam int unsigned NumStt = FillSlots + EvictSlots + 1;
  localparam int unsigned SttMnt = FillSlots + EvictSlots;
  localparam int unsigned NumSbReq = FillSlots + 1;
  localparam int unsigned NumSbRet = FillSlots + 2;
  localparam int unsigned NumSecFree = EvictSlots + 1;
  localparam int unsigned NumUpd = FillSlots + 1 + EvictSlots;
  localparam int unsigned NumClaim = EvictSlots + 2;
  localparam int unsigned NumErr = FillSlots + EvictSlots + 1;
  localparam int unsigned KickPeriodW = 6;

  // lookup pipeline
  logic        [     NumReq-1:0] op_valid;
  logic        [     NumReq-1:0] op_ready;
  tag_op_t                       op                [    NumReq];
  logic                          rsp_valid;
  tag_rsp_t                      rsp;
  logic        [     NumReq-1:0] rsp_hit;
  logic                          ev_start_valid;
  ev_start_t                     ev_start;
  logic                          ref_valid;
  jg_tag_idx_t                   ref_idx;
  logic                          rel_ready;
  logic                          drop_valid;
  jg_tag_idx_t                   drop_idx;
  logic                          entry_free_valid;
  jg_tag_idx_t                   entry_free_idx;
  logic                          upd_valid;
  tag_upd_t                      upd;
  logic                          upd_pick_valid;
  tag_upd_t                      upd_pick;
  logic                          clear_start;
  logic                          clear_done;
  logic        [    NumTags-1:0] tag_busy;
  logic        [    NumTags-1:0] tag_dirty;
  logic        [    NumTags-1:0] tag_linked;
  logic                          free_avail;
  logic                          lookup_idle;
  logic                          kick_q;
  logic        [KickPeriodW-1:0] kick_timer_q;

  // payload array
  logic        [     NumPay-1:0] pay_req;
  pay_req_t                      pay_req_data      [    NumPay];
  logic        [     NumPay-1:0] pay_gnt;
  jg_tag_pay_t                   pay_rdata;
  logic        [     NumPay-1:0] pay_rvalid;
  logic                          hit_read;

  // table requests
  logic        [     NumStt-1:0] stt_req;
  logic        [     NumStt-1:0] stt_gnt;
  stt_req_t                      stt_req_data      [    NumStt];

  // sub-blocks
  logic        [   NumSbReq-1:0] sb_req;
  logic        [   NumSbReq-1:0] sb_gnt;
  logic        [   NumSbRet-1:0] sb_ret_req;
  logic        [   NumSbRet-1:0] sb_ret_gnt;
  jg_sb_ptr_t                    sb_ret_ptr        [  NumSbRet];

  // sectors, claims, state updates and errors
  logic        [ EvictSlots-1:0] sec_req;
  logic        [ EvictSlots-1:0] sec_gnt;
  logic        [ NumSecFree-1:0] sec_free_req;
  logic        [ NumSecFree-1:0] sec_free_gnt;
  jg_sector_t                    sec_free_data     [NumSecFree];
  logic        [     NumUpd-1:0] upd_req;
  logic        [     NumUpd-1:0] upd_gnt;
  tag_upd_t                      upd_data          [    NumUpd];
  logic        [   NumClaim-1:0] claim_req;
  logic        [   NumClaim-1:0] claim_gnt;
  logic        [     NumErr-1:0] err_req;
  logic        [     NumErr-1:0] err_gnt;
  jg_err_t                       err_data          [    NumErr];

  logic                          claim_data        [  NumClaim];
  logic                          unused_claim_data;

  // fill slots
  logic        [  FillSlots-1:0] fill_idle;
  logic                          fill_ready_q;
  logic        [  FillSlots-1:0] fill_start;
  logic        [  FillSlots-1:0] fill_busy;
  logic        [  FillSlots-1:0] fill_wait_res;
  logic        [  FillSlots-1:0] fill_hit;
  logic        [  FillSlots-1:0] fill_miss;
  logic        [  FillSlots-1:0] fill_tag_valid;
  jg_tag_idx_t                   fill_tag          [ FillSlots];
  logic        [  FillSlots-1:0] gather_req;
  logic        [  FillSlots-1:0] gather_gnt;
  xfer_req_t                     gather_data       [ FillSlots];
  logic        [  FillSlots-1:0] job_req;
  logic        [  FillSlots-1:0] job_gnt;
  dcmp_job_t                     job_data          [ FillSlots];
  logic        [  FillSlots-1:0] frsp_req;
  logic        [  FillSlots-1:0] frsp_gnt;
  fill_rsp_t                     frsp_data         [ FillSlots];

  // insert sequencer
  logic                          ins_busy;
  logic                          ins_wait_res;

  // eviction slots
  logic        [ EvictSlots-1:0] ev_free;
  logic        [ EvictSlots-1:0] ev_start_slot;
  logic        [ EvictSlots-1:0] ev_done;
  logic        [ EvictSlots-1:0] ev_failed;
  logic        [ EvictSlots-1:0] ev_tag_valid;
  jg_tag_idx_t                   ev_tag            [EvictSlots];
  jg_granule_t                   ev_granule        [EvictSlots];
  logic        [ EvictSlots-1:0] ev_drop_valid;
  logic        [ EvictSlots-1:0] ev_drop_ready;
  ev_start_t                     ev_drop           [EvictSlots];
  logic        [ EvictSlots-1:0] scatter_req;
  logic        [ EvictSlots-1:0] scatter_gnt;
  xfer_req_t                     scatter_data      [EvictSlots];
  logic                          ev_ctl_busy;
  logic                          victim_need;
  logic                          flush_start;
  logic                          flush_done;
  logic                          flush_err;

  // maintenance and release
  logic                          mnt_busy;
  jg_stt_op_e                    mnt_stt_op;
  jg_granule_t                   mnt_stt_granule;
  logic                          rel_busy;
  logic                          quiet;
  logic                          busy_q;

  assign quiet = !(fill_busy != '0) && !ins_busy && (ev_free == '1) && !ev_ctl_busy && !rel_busy &&
      lookup_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !quiet || mnt_busy;
    end
  end
  assign busy_o = busy_q;

  // responses go to the requester named in them
  always_comb begin
    rsp_hit = '0;
    rsp_hit[rsp.req] = rsp_valid;
  end

  // waiting sequencers retry when a tag or entry is freed, and at a slow period otherwise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_q       <= 1'b0;
      kick_timer_q <= '0;
    end else begin
      if ((fill_wait_res != '0) || ins_wait_res) begin
        kick_timer_q <= kick_timer_q + 1'b1;
      end
      kick_q <= entry_free_valid || (upd_valid && upd.busy_clr) || (kick_timer_q == '1);
    end
  end

  jg_tag_lookup #(
      .Cfg(Cfg),
      .gen_evt_t(gen_evt_t)
  ) u_lookup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(op_valid),
      .req_ready_o(op_ready),
      .req_op_i(op),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .pay_read_o(hit_read),
      .ev_slot_free_i(ev_free != '0),
      .ev_start_valid_o(ev_start_valid),
      .ev_start_o(ev_start),
      .ref_valid_o(ref_valid),
      .ref_idx_o(ref_idx),
      .rel_ready_i(rel_ready),
      .drop_valid_o(drop_valid),
      .drop_idx_o(drop_idx),
      .entry_free_valid_i(entry_free_valid),
      .entry_free_idx_i(entry_free_idx),
      .upd_valid_i(upd_valid),
      .upd_i(upd),
      .clear_start_i(clear_start),
      .clear_done_o(clear_done),
      .busy_o(tag_busy),
      .dirty_o(tag_dirty),
      .linked_o(tag_linked),
      .free_avail_o(free_avail),
      .idle_o(lookup_idle),
      .gen_evt_valid_o(gen_evt_valid_o),
      .gen_evt_o(gen_evt_o),
      .lookup_o(lookup_o)
  );

  // payload array, one access per cycle
  jg_tag_pay #(
      .NumTags(NumTags),
      .N(NumPay)
  ) u_pay (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(pay_req),
      .req_data_i(pay_req_data),
      .gnt_o(pay_gnt),
      .hit_read_i(hit_read),
      .hit_idx_i(rsp.result.idx),
      .hit_src_i($clog2(NumPay)'(rsp.req)),
      .rvalid_o(pay_rvalid),
      .rdata_o(pay_rdata)
  );

  // fill requests go to the first idle slot
  always_comb begin
    fill_start = '0;
    for (int s = FillSlots - 1; s >= 0; s--) begin
      if (fill_idle[s]) begin
        fill_start    = '0;
        fill_start[s] = fill_req_valid_i && fill_ready_q;
      end
    end
  end

  // ready from a flop: a slot idle now and not started stays idle in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ready_q <= 1'b0;
    end else begin
      fill_ready_q <= ((fill_idle & ~fill_start) != '0);
    end
  end
  assign fill_req_ready_o = fill_ready_q;

  for (genvar s = 0; s < FillSlots; s++) begin : g_fill
    logic        stt_rsp_this;
    jg_granule_t stt_granule;
    logic        gather_done_this;
    logic        done_this;
    logic        sb_ret_valid;
    logic        err_valid;
    logic        upd_req_valid;

    assign stt_rsp_this = stt_rsp_valid_i && (stt_rsp_i.id == SttReqIdW'(s));
    assign gather_done_this = gather_done_valid_i && fill_tag_valid[s] && (gather_done_i.tag == fill_tag[s]);
    assign done_this = dcmp_done_valid_i && fill_tag_valid[s] && (dcmp_done_i.tag == fill_tag[s]);
    assign stt_req_data[s] = '{op: SttRead, id: SttReqIdW'(s), granule: stt_granule, entry: '0};
    assign sb_ret_req[s] = sb_ret_valid;
    assign err_req[s] = err_valid;
    assign upd_req[s] = upd_req_valid;

    jg_tag_fill #(
        .Cfg(Cfg),
        .fill_req_t(fill_req_t),
        .fill_rsp_t(fill_rsp_t),
        .dcmp_job_t(dcmp_job_t),
        .xfer_req_t(xfer_req_t)
    ) u_fill (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .start_valid_i(fill_start[s]),
        .start_ready_o(fill_idle[s]),
        .start_i(fill_req_i),
        .op_valid_o(op_valid[s]),
        .op_ready_i(op_ready[s]),
        .op_o(op[s]),
        .rsp_valid_i(rsp_hit[s]),
        .rsp_i(rsp.result),
        .busy_i(tag_busy),
        .kick_i(kick_q),
        .pay_valid_o(pay_req[s]),
        .pay_ready_i(pay_gnt[s]),
        .pay_o(pay_req_data[s]),
        .pay_rvalid_i(pay_rvalid[s]),
        .pay_rdata_i(pay_rdata),
        .stt_valid_o(stt_req[s]),
        .stt_ready_i(stt_gnt[s]),
        .stt_granule_o(stt_granule),
        .stt_rsp_valid_i(stt_rsp_this),
        .stt_entry_i(stt_rsp_i.entry),
        .stt_err_i(stt_rsp_i.err),
        .sb_req_o(sb_req[s]),
        .sb_gnt_i(sb_gnt[s]),
        .sb_ptr_i(sb_free_ptr_i),
        .sb_ret_valid_o(sb_ret_valid),
        .sb_ret_ready_i(sb_ret_gnt[s]),
        .sb_ret_ptr_o(sb_ret_ptr[s]),
        .gather_valid_o(gather_req[s]),
        .gather_ready_i(gather_gnt[s]),
        .gather_o(gather_data[s]),
        .gather_done_i(gather_done_this),
        .gather_err_i(gather_done_i.err),
        .job_valid_o(job_req[s]),
        .job_ready_i(job_gnt[s]),
        .job_o(job_data[s]),
        .done_i(done_this),
        .done_err_i(dcmp_done_i.err),
        .upd_valid_o(upd_req_valid),
        .upd_ready_i(upd_gnt[s]),
        .upd_o(upd_data[s]),
        .fill_rsp_valid_o(frsp_req[s]),
        .fill_rsp_ready_i(frsp_gnt[s]),
        .fill_rsp_o(frsp_data[s]),
        .err_valid_o(err_valid),
        .err_ready_i(err_gnt[s]),
        .err_o(err_data[s]),
        .tag_valid_o(fill_tag_valid[s]),
        .tag_o(fill_tag[s]),
        .hit_o(fill_hit[s]),
        .miss_o(fill_miss[s]),
        .wait_res_o(fill_wait_res[s]),
        .busy_o(fill_busy[s])
    );
  end

  assign dcmp_done_ready_o = 1'b1;

  jg_tag_ins #(
      .Cfg(Cfg),
      .ins_t(ins_t),
      .obuf_req_t(obuf_req_t),
      .ins_done_t(ins_done_t),
      .sba_wr_t(sba_wr_t)
  ) u_ins (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ins_valid_i(ins_valid_i),
      .ins_ready_o(ins_ready_o),
      .ins_i(ins_i),
      .op_valid_o(op_valid[ReqIns]),
      .op_ready_i(op_ready[ReqIns]),
      .op_o(op[ReqIns]),
      .rsp_valid_i(rsp_hit[ReqIns]),
      .rsp_i(rsp.result),
      .busy_i(tag_busy),
      .kick_i(kick_q),
      .pay_valid_o(pay_req[PayIns]),
      .pay_ready_i(pay_gnt[PayIns]),
      .pay_o(pay_req_data[PayIns]),
      .pay_rvalid_i(pay_rvalid[PayIns]),
      .pay_rdata_i(pay_rdata),
      .sb_req_o(sb_req[FillSlots]),
      .sb_gnt_i(sb_gnt[FillSlots]),
      .sb_ptr_i(sb_free_ptr_i),
      .sb_ret_valid_o(sb_ret_req[FillSlots]),
      .sb_ret_ready_i(sb_ret_gnt[FillSlots]),
      .sb_ret_ptr_o(sb_ret_ptr[FillSlots]),
      .obuf_rd_valid_o(obuf_rd_valid_o),
      .obuf_rd_ready_i(obuf_rd_ready_i),
      .obuf_rd_o(obuf_rd_o),
      .obuf_rsp_valid_i(obuf_rsp_valid_i),
      .obuf_rsp_data_i(obuf_rsp_data_i),
      .sba_wr_valid_o(sba_wr_valid_o),
      .sba_wr_ready_i(sba_wr_ready_i),
      .sba_wr_o(sba_wr_o),
      .release_valid_o(release_valid_o),
      .release_eng_o(release_eng_o),
      .claim_rel_valid_o(claim_req[0]),
      .claim_rel_ready_i(claim_gnt[0]),
      .upd_valid_o(upd_req[FillSlots]),
      .upd_ready_i(upd_gnt[FillSlots]),
      .upd_o(upd_data[FillSlots]),
      .ins_done_valid_o(ins_done_valid_o),
      .ins_done_o(ins_done_o),
      .wait_res_o(ins_wait_res),
      .busy_o(ins_busy)
  );

  // evictions start in the first free slot
  always_comb begin
    ev_start_slot = '0;
    for (int s = EvictSlots - 1; s >= 0; s--) begin
      if (ev_free[s]) begin
        ev_start_slot    = '0;
        ev_start_slot[s] = ev_start_valid;
      end
    end
  end

  for (genvar s = 0; s < EvictSlots; s++) begin : g_evict
    logic          stt_rsp_this;
    logic          scatter_done_this;
    jg_stt_op_e    stt_op;
    jg_granule_t   stt_granule;
    jg_stt_entry_t stt_entry;

    assign stt_rsp_this = stt_rsp_valid_i && (stt_rsp_i.id == SttReqIdW'(SttIdEvict + s));
    assign scatter_done_this = scatter_done_valid_i && ev_tag_valid[s] &&
        (scatter_done_i.tag == ev_tag[s]);
    assign stt_req_data[FillSlots+s] = '{
            op: stt_op,
            id: SttReqIdW'(SttIdEvict + s),
            granule: stt_granule,
            entry: stt_entry
        };
    assign ev_granule[s] = stt_granule;

    jg_tag_evict #(
        .xfer_req_t(xfer_req_t)
    ) u_evict (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .start_valid_i(ev_start_slot[s]),
        .start_i(ev_start),
        .free_o(ev_free[s]),
        .ref_valid_i(ref_valid),
        .ref_idx_i(ref_idx),
        .pay_valid_o(pay_req[PayEvict+s]),
        .pay_ready_i(pay_gnt[PayEvict+s]),
        .pay_o(pay_req_data[PayEvict+s]),
        .pay_rvalid_i(pay_rvalid[PayEvict+s]),
        .pay_rdata_i(pay_rdata),
        .stt_valid_o(stt_req[FillSlots+s]),
        .stt_ready_i(stt_gnt[FillSlots+s]),
        .stt_op_o(stt_op),
        .stt_granule_o(stt_granule),
        .stt_entry_o(stt_entry),
        .stt_rsp_valid_i(stt_rsp_this),
        .stt_entry_i(stt_rsp_i.entry),
        .stt_err_i(stt_rsp_i.err),
        .sec_req_o(sec_req[s]),
        .sec_gnt_i(sec_gnt[s]),
        .sec_i(sec_alloc_i),
        .sec_free_valid_o(sec_free_req[s]),
        .sec_free_ready_i(sec_free_gnt[s]),
        .sec_free_o(sec_free_data[s]),
        .scatter_valid_o(scatter_req[s]),
        .scatter_ready_i(scatter_gnt[s]),
        .scatter_o(scatter_data[s]),
        .scatter_done_i(scatter_done_this),
        .scatter_err_i(scatter_done_i.err),
        .claim_rel_valid_o(claim_req[1+s]),
        .claim_rel_ready_i(claim_gnt[1+s]),
        .upd_valid_o(upd_req[FillSlots+1+s]),
        .upd_ready_i(upd_gnt[FillSlots+1+s]),
        .upd_o(upd_data[FillSlots+1+s]),
        .err_valid_o(err_req[FillSlots+s]),
        .err_ready_i(err_gnt[FillSlots+s]),
        .err_o(err_data[FillSlots+s]),
        .drop_valid_o(ev_drop_valid[s]),
        .drop_ready_i(ev_drop_ready[s]),
        .drop_o(ev_drop[s]),
        .done_o(ev_done[s]),
        .failed_o(ev_failed[s]),
        .tag_valid_o(ev_tag_valid[s]),
        .tag_o(ev_tag[s])
    );
  end

  // victims are wanted when an allocation finds no free entry or sub-blocks run low
  assign victim_need = (((fill_wait_res != '0) || ins_wait_res) && !free_avail) ||
      (sb_free_count_i < {1'b0, regs_i.sba_low}) || (sb_req != '0 && !sb_free_valid_i);

  jg_tag_evict_ctl #(
      .Cfg(Cfg)
  ) u_evict_ctl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .op_valid_o(op_valid[ReqEvict]),
      .op_ready_i(op_ready[ReqEvict]),
      .op_o(op[ReqEvict]),
      .rsp_valid_i(rsp_hit[ReqEvict]),
      .rsp_i(rsp.result),
      .dirty_i(tag_dirty),
      .linked_i(tag_linked),
      .upd_valid_i(upd_valid),
      .upd_i(upd),
      .clear_i(clear_start),
      .drop_valid_i(ev_drop_valid),
      .drop_ready_o(ev_drop_ready),
      .drop_i(ev_drop),
      .slot_free_i(ev_free),
      .slot_done_i(ev_done),
      .slot_failed_i(ev_failed),
      .slot_granule_i(ev_granule),
      .need_i(victim_need),
      .vic_valid_i(vic_valid_i),
      .vic_ready_o(vic_ready_o),
      .vic_idx_i(vic_idx_i),
      .vic_need_o(vic_need_o),
      .demand_i(demand_i),
      .flush_start_i(flush_start),
      .flush_done_o(flush_done),
      .flush_err_o(flush_err),
      .err_valid_o(err_req[FillSlots+EvictSlots]),
      .err_ready_i(err_gnt[FillSlots+EvictSlots]),
      .err_o(err_data[FillSlots+EvictSlots]),
      .busy_o(ev_ctl_busy)
  );

  // maintenance
  assign stt_req_data[SttMnt] = '{
          op: mnt_stt_op,
          id: SttReqIdW'(SttIdMnt),
          granule: mnt_stt_granule,
          entry: '0
      };

  jg_tag_maint #(
      .Cfg  (Cfg),
      .mnt_t(mnt_t)
  ) u_maint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready_o),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done_o),
      .mnt_err_o(mnt_err_o),
      .op_valid_o(op_valid[ReqMnt]),
      .op_ready_i(op_ready[ReqMnt]),
      .op_o(op[ReqMnt]),
      .rsp_valid_i(rsp_hit[ReqMnt]),
      .rsp_i(rsp.result),
      .busy_i(tag_busy),
      .flush_start_o(flush_start),
      .flush_done_i(flush_done),
      .flush_err_i(flush_err),
      .quiet_i(quiet),
      .clear_start_o(clear_start),
      .clear_done_i(clear_done),
      .claim_rel_valid_o(claim_req[1+EvictSlots]),
      .claim_rel_ready_i(claim_gnt[1+EvictSlots]),
      .stt_valid_o(stt_req[SttMnt]),
      .stt_ready_i(stt_gnt[SttMnt]),
      .stt_op_o(mnt_stt_op),
      .stt_granule_o(mnt_stt_granule),
      .stt_rsp_valid_i(stt_rsp_valid_i && (stt_rsp_i.id == SttReqIdW'(SttIdMnt))),
      .stt_entry_i(stt_rsp_i.entry),
      .stt_err_i(stt_rsp_i.err),
      .sec_free_valid_o(sec_free_req[EvictSlots]),
      .sec_free_ready_i(sec_free_gnt[EvictSlots]),
      .sec_free_o(sec_free_data[EvictSlots]),
      .busy_o(mnt_busy)
  );

  jg_tag_release u_release (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_start),
      .drop_valid_i(drop_valid),
      .drop_idx_i(drop_idx),
      .ready_o(rel_ready),
      .pay_valid_o(pay_req[PayRel]),
      .pay_ready_i(pay_gnt[PayRel]),
      .pay_o(pay_req_data[PayRel]),
      .pay_rvalid_i(pay_rvalid[PayRel]),
      .pay_rdata_i(pay_rdata),
      .sb_ret_valid_o(sb_ret_req[FillSlots+1]),
      .sb_ret_ready_i(sb_ret_gnt[FillSlots+1]),
      .sb_ret_ptr_o(sb_ret_ptr[FillSlots+1]),
      .entry_free_valid_o(entry_free_valid),
      .entry_free_idx_o(entry_free_idx),
      .busy_o(rel_busy)
  );

  // shared ports, each sent from a register
  jg_tag_port #(
      .N(NumStt),
      .T(stt_req_t)
  ) u_stt_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (stt_req),
      .data_i (stt_req_data),
      .gnt_o  (stt_gnt),
      .valid_o(stt_req_valid_o),
      .ready_i(stt_req_ready_i),
      .data_o (stt_req_o)
  );
  assign stt_rsp_ready_o = 1'b1;

  jg_tag_port #(
      .N(FillSlots),
      .T(xfer_req_t)
  ) u_gather_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (gather_req),
      .data_i (gather_data),
      .gnt_o  (gather_gnt),
      .valid_o(gather_valid_o),
      .ready_i(gather_ready_i),
      .data_o (gather_o)
  );

  jg_tag_port #(
      .N(EvictSlots),
      .T(xfer_req_t)
  ) u_scatter_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (scatter_req),
      .data_i (scatter_data),
      .gnt_o  (scatter_gnt),
      .valid_o(scatter_valid_o),
      .ready_i(scatter_ready_i),
      .data_o (scatter_o)
  );

  jg_tag_port #(
      .N(FillSlots),
      .T(dcmp_job_t)
  ) u_job_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (job_req),
      .data_i (job_data),
      .gnt_o  (job_gnt),
      .valid_o(dcmp_job_valid_o),
      .ready_i(dcmp_job_ready_i),
      .data_o (dcmp_job_o)
  );

  jg_tag_port #(
      .N(FillSlots),
      .T(fill_rsp_t)
  ) u_frsp_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (frsp_req),
      .data_i (frsp_data),
      .gnt_o  (frsp_gnt),
      .valid_o(fill_rsp_valid_o),
      .ready_i(fill_rsp_ready_i),
      .data_o (fill_rsp_o)
  );

  jg_tag_port #(
      .N(NumSbRet),
      .T(jg_sb_ptr_t)
  ) u_sb_ret_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sb_ret_req),
      .data_i (sb_ret_ptr),
      .gnt_o  (sb_ret_gnt),
      .valid_o(sb_ret_valid_o),
      .ready_i(sb_ret_ready_i),
      .data_o (sb_ret_ptr_o)
  );

  jg_tag_port #(
      .N(NumSecFree),
      .T(jg_sector_t)
  ) u_sec_free_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sec_free_req),
      .data_i (sec_free_data),
      .gnt_o  (sec_free_gnt),
      .valid_o(sec_free_valid_o),
      .ready_i(sec_free_ready_i),
      .data_o (sec_free_o)
  );

  jg_tag_port #(
      .N(NumErr),
      .T(jg_err_t)
  ) u_err_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (err_req),
      .data_i (err_data),
      .gnt_o  (err_gnt),
      .valid_o(err_valid_o),
      .ready_i(1'b1),
      .data_o (err_o)
  );

  jg_tag_port #(
      .N(NumClaim),
      .T(logic)
  ) u_claim_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (claim_req),
      .data_i (claim_data),
      .gnt_o  (claim_gnt),
      .valid_o(claim_rel_o),
      .ready_i(1'b1),
      .data_o (unused_claim_data)
  );
  assign claim_data = '{default: 1'b0};

  // state updates stay inside the unit
  jg_tag_port #(
      .N(NumUpd),
      .T(tag_upd_t),
      .Registered(1'b0)
  ) u_upd_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (upd_req),
      .data_i (upd_data),
      .gnt_o  (upd_gnt),
      .valid_o(upd_pick_valid),
      .ready_i(1'b1),
      .data_o (upd_pick)
  );

  // state updates reach the tag flops a cycle after the grant, which keeps the arbiter off the
  // 2,048-way decode of the flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= upd_pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    upd <= upd_pick;
  end

  // offered sub-blocks and sectors go to a requester picked a cycle ahead, so ready is a flop
  jg_tag_take #(
      .N(NumSbReq)
  ) u_sb_take (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(sb_req),
      .offer_valid_i(sb_free_valid_i),
      .ready_o(sb_free_ready_o),
      .gnt_o(sb_gnt)
  );

  jg_tag_take #(
      .N(EvictSlots)
  ) u_sec_take (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(sec_req),
      .offer_valid_i(sec_alloc_valid_i),
      .ready_o(sec_alloc_ready_o),
      .gnt_o(sec_gnt)
  );

  // fields that are routed on or unused here
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, dcmp_done_i.entry, rsp.req, stt_rsp_i.granule};

  // statistics, one cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
    end else begin
      stat_o          <= '0;
      stat_o.tag_hit  <= (fill_hit != '0);
      stat_o.tag_miss <= (fill_miss != '0);
      stat_o.eviction <= ((ev_done & ~ev_failed) != '0);
    end
  end

`ifndef SYNTHESIS
  // sub-block accounting: every pointer is held by one tag, one sequencer or the pool
  logic [SbPtrW+3:0] sb_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_held_q <= '0;
    end else if (clear_start) begin
      sb_held_q <= '0;
    end else begin
      sb_held_q <= sb_held_q + (SbPtrW + 4)'(sb_free_valid_i && sb_free_ready_o) -
          (SbPtrW + 4)'(sb_ret_valid_o && sb_ret_ready_i);
    end
  end

  a_sb_accounting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (SbPtrW + 4)'(sb_free_count_i) + sb_held_q <= (SbPtrW + 4)'(Cfg.SubBlocks));

  // test plan cover point: an insert that finds its tag held by an eviction
  cp_insert_under_eviction :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid && (rsp.req == ReqW'(ReqIns)) && (rsp.result.code == RspWait) &&
    ((ev_tag_valid[0] && (ev_tag[0] == rsp.result.idx)) ||
     (ev_tag_valid[1] && (ev_tag[1] == rsp.result.idx))));

  a_fill_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_rsp_valid_o && !fill_rsp_ready_i |=> fill_rsp_valid_o && $stable(
      fill_rsp_o
  ));

  a_stt_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stt_req_valid_o && !stt_req_ready_i |=> stt_req_valid_o && $stable(
      stt_req_o
  ));

  a_gather_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_o && !gather_ready_i |=> gather_valid_o && $stable(
      gather_o
  ));

  a_scatter_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scatter_valid_o && !scatter_ready_i |=> scatter_valid_o && $stable(
      scatter_o
  ));

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dcmp_job_valid_o && !dcmp_job_ready_i |=> dcmp_job_valid_o && $stable(
      dcmp_job_o
  ));

  a_sb_ret_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_ret_valid_o && !sb_ret_ready_i |=> sb_ret_valid_o && $stable(
      sb_ret_ptr_o
  ));

  a_sec_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sec_free_valid_o && !sec_free_ready_i |=> sec_free_valid_o && $stable(
      sec_free_o
  ));

  a_fill_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_req_valid_i && fill_req_ready_o |-> $onehot(
      fill_start
  ));
`endif

endmodule
