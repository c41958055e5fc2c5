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
  localparam int unsigned ReserveCycles = 16;
  localparam int unsigned ReserveW = $clog2(ReserveCycles + 1);

  // lookup pipeline
  logic        [    NumReq-1:0] op_valid;
  logic        [    NumReq-1:0] op_ready;
  tag_op_t                      op               [      NumReq];
  logic                         rsp_valid;
  tag_rsp_t                     rsp;
  logic        [    NumReq-1:0] rsp_hit;
  logic                         ev_start_valid;
  ev_start_t                    ev_start;
  logic                         ref_valid;
  jg_tag_idx_t                  ref_idx;
  logic                         rel_ready;
  logic                         drop_valid;
  jg_tag_idx_t                  drop_idx;
  logic                         entry_free_valid;
  jg_tag_idx_t                  entry_free_idx;
  logic                         upd_valid;
  tag_upd_t                     upd;
  logic                         clear_start;
  logic                         clear_done;
  logic        [   NumTags-1:0] tag_busy;
  logic        [   NumTags-1:0] tag_dirty;
  logic        [   NumTags-1:0] tag_linked;
  logic                         free_avail;
  logic                         lookup_idle;
  logic                         kick_q;

  // payload array
  logic        [    NumPay-1:0] pay_req;
  pay_req_t                     pay_req_data     [      NumPay];
  logic        [    NumPay-1:0] pay_gnt;
  jg_tag_pay_t                  pay_rdata;
  logic        [    NumPay-1:0] pay_rvalid;
  logic                         hit_read;

  // table requests
  logic        [    NumStt-1:0] stt_req;
  logic        [    NumStt-1:0] stt_gnt;
  stt_req_t                     stt_req_data     [      NumStt];

  // sub-blocks
  logic        [  NumSbReq-1:0] sb_req;
  logic        [  NumSbReq-1:0] sb_more;
  logic        [  NumSbReq-1:0] sb_gnt;
  logic        [  NumSbRet-1:0] sb_ret_req;
  logic        [  NumSbRet-1:0] sb_ret_gnt;
  jg_sb_ptr_t                   sb_ret_ptr       [    NumSbRet];

  // sectors, claims, state updates and errors
  logic        [EvictSlots-1:0] sec_req;
  logic        [EvictSlots-1:0] sec_more;
  logic        [EvictSlots-1:0] sec_gnt;
  logic        [NumSecFree-1:0] sec_free_req;
  logic        [NumSecFree-1:0] sec_free_gnt;
  jg_sector_t                   sec_free_data    [  NumSecFree];
  logic        [    NumUpd-1:0] upd_req;
  logic        [    NumUpd-1:0] upd_gnt;
  tag_upd_t                     upd_data         [      NumUpd];
  logic        [  NumClaim-1:0] claim_req;
  logic        [  NumClaim-1:0] claim_gnt;
  logic        [    NumErr-1:0] err_req;
  logic        [    NumErr-1:0] err_gnt;
  jg_err_t                      err_data         [      NumErr];


  // fill slots
  logic        [ FillSlots-1:0] fill_busy;
  tag_op_t                      fill_op          [   FillSlots];
  pay_req_t                     fill_pay         [   FillSlots];
  stt_req_t                     fill_stt         [   FillSlots];
  jg_sb_ptr_t                   fill_sb_ret      [   FillSlots];
  tag_upd_t                     fill_upd         [   FillSlots];
  jg_err_t                      fill_err         [   FillSlots];
  logic        [ FillSlots-1:0] fill_wait_res;
  logic        [ FillSlots-1:0] fill_hit;
  logic        [ FillSlots-1:0] fill_miss;
  logic        [ FillSlots-1:0] gather_req;
  logic        [ FillSlots-1:0] gather_gnt;
  xfer_req_t                    gather_data      [   FillSlots];
  logic        [ FillSlots-1:0] job_req;
  logic        [ FillSlots-1:0] job_gnt;
  dcmp_job_t                    job_data         [   FillSlots];
  logic        [ FillSlots-1:0] frsp_req;
  logic        [ FillSlots-1:0] frsp_gnt;
  fill_rsp_t                    frsp_data        [   FillSlots];

  // insert sequencer
  logic                         ins_busy;
  logic                         ins_wait_res;

  // eviction slots
  logic        [EvictSlots-1:0] ev_free;
  logic        [EvictSlots-1:0] ev_done;
  logic        [EvictSlots-1:0] ev_failed;
  logic        [EvictSlots-1:0] ev_tag_valid;
  logic        [EvictSlots-1:0] ev_for_alloc;
  logic        [EvictSlots-1:0] ev_alloc_start;
  logic                         vic_evict;
  logic                         vic_done;
  jg_tag_idx_t                  ev_tag           [  EvictSlots];
  logic        [EvictSlots-1:0] scatter_req;
  logic        [EvictSlots-1:0] scatter_gnt;
  xfer_req_t                    scatter_data     [  EvictSlots];
  logic                         ev_ctl_busy;
  pay_req_t                     ev_pay           [EvictSlots+1];
  tag_upd_t                     ev_upd           [  EvictSlots];
  stt_req_t                     ev_stt           [EvictSlots+1];
  jg_err_t                      ev_err           [EvictSlots+2];
  logic                         victim_need;
  logic                         victim_wait;
  logic                         host_take;
  logic        [  ReserveW-1:0] reserve_count_q;

  // maintenance and release
  logic                         mnt_busy;
  logic                         rel_busy;
  logic                         quiet;
  logic                         busy_q;
  logic                         zero_hold;
  jg_granule_t                  zero_granule;
  logic                         fill_zero_wait;
  logic                         ins_zero_wait;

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

  // fill slots
  jg_tag_fills #(
      .Cfg(Cfg),
      .fill_req_t(fill_req_t),
      .fill_rsp_t(fill_rsp_t),
      .dcmp_job_t(dcmp_job_t),
      .dcmp_done_t(dcmp_done_t),
      .stt_req_t(stt_req_t),
      .stt_rsp_t(stt_rsp_t),
      .xfer_req_t(xfer_req_t),
      .xfer_rsp_t(xfer_rsp_t)
  ) u_fills (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fill_req_valid_i(fill_req_valid_i),
      .fill_req_ready_o(fill_req_ready_o),
      .fill_req_i(fill_req_i),
      .op_valid_o(op_valid[FillSlots-1:0]),
      .op_ready_i(op_ready[FillSlots-1:0]),
      .op_o(fill_op),
      .rsp_valid_i(rsp_hit[FillSlots-1:0]),
      .rsp_i(rsp.result),
      .busy_i(tag_busy),
      .kick_i(kick_q),
      .zero_hold_i(zero_hold),
      .zero_granule_i(zero_granule),
      .zero_wait_o(fill_zero_wait),
      .pay_req_o(pay_req[FillSlots-1:0]),
      .pay_gnt_i(pay_gnt[FillSlots-1:0]),
      .pay_data_o(fill_pay),
      .pay_rvalid_i(pay_rvalid[FillSlots-1:0]),
      .pay_rdata_i(pay_rdata),
      .stt_req_o(stt_req[FillSlots-1:0]),
      .stt_gnt_i(stt_gnt[FillSlots-1:0]),
      .stt_data_o(fill_stt),
      .stt_rsp_valid_i(stt_rsp_valid_i),
      .stt_rsp_i(stt_rsp_i),
      .sb_req_o(sb_req[FillSlots-1:0]),
      .sb_more_o(sb_more[FillSlots-1:0]),
      .sb_gnt_i(sb_gnt[FillSlots-1:0]),
      .sb_ptr_i(sb_free_ptr_i),
      .sb_empty_i(!sb_free_valid_i),
      .vic_evict_i(vic_evict),
      .vic_done_i(vic_done),
      .ev_for_alloc_i(ev_for_alloc),
      .ev_alloc_start_i(ev_alloc_start),
      .sb_ret_req_o(sb_ret_req[FillSlots-1:0]),
      .sb_ret_gnt_i(sb_ret_gnt[FillSlots-1:0]),
      .sb_ret_ptr_o(fill_sb_ret),
      .gather_req_o(gather_req),
      .gather_gnt_i(gather_gnt),
      .gather_data_o(gather_data),
      .gather_done_valid_i(gather_done_valid_i),
      .gather_done_i(gather_done_i),
      .job_req_o(job_req),
      .job_gnt_i(job_gnt),
      .job_data_o(job_data),
      .done_valid_i(dcmp_done_valid_i),
      .done_i(dcmp_done_i),
      .upd_req_o(upd_req[FillSlots-1:0]),
      .upd_gnt_i(upd_gnt[FillSlots-1:0]),
      .upd_data_o(fill_upd),
      .frsp_req_o(frsp_req),
      .frsp_gnt_i(frsp_gnt),
      .frsp_data_o(frsp_data),
      .err_req_o(err_req[FillSlots-1:0]),
      .err_gnt_i(err_gnt[FillSlots-1:0]),
      .err_data_o(fill_err),
      .hit_o(fill_hit),
      .miss_o(fill_miss),
      .wait_res_o(fill_wait_res),
      .busy_o(fill_busy)
  );

  for (genvar s = 0; s < FillSlots; s++) begin : g_fill_data
    assign op[s]           = fill_op[s];
    assign pay_req_data[s] = fill_pay[s];
    assign stt_req_data[s] = fill_stt[s];
    assign sb_ret_ptr[s]   = fill_sb_ret[s];
    assign upd_data[s]     = fill_upd[s];
    assign err_data[s]     = fill_err[s];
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
      .zero_hold_i(zero_hold),
      .zero_granule_i(zero_granule),
      .zero_wait_o(ins_zero_wait),
      .pay_valid_o(pay_req[PayIns]),
      .pay_ready_i(pay_gnt[PayIns]),
      .pay_o(pay_req_data[PayIns]),
      .pay_rvalid_i(pay_rvalid[PayIns]),
      .pay_rdata_i(pay_rdata),
      .sb_req_o(sb_req[FillSlots]),
      .sb_more_o(sb_more[FillSlots]),
      .sb_gnt_i(sb_gnt[FillSlots]),
      .sb_ptr_i(sb_free_ptr_i),
      .sb_empty_i(!sb_free_valid_i),
      .vic_evict_i(vic_evict),
      .vic_done_i(vic_done),
      .ev_for_alloc_i(ev_for_alloc),
      .ev_alloc_start_i(ev_alloc_start),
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

  // sub-block reserve window
  // The reserve below SBA_LOW takes victims only within ReserveCycles of the last fill, insert or
  // sub-block take, each of which serves an unanswered host transfer, so the work stops soon after
  // the last response. It drops clean victims only, because an eviction waits on DRAM.
  assign host_take = (fill_req_valid_i && fill_req_ready_o) || (ins_valid_i && ins_ready_o) ||
      (sb_free_valid_i && sb_free_ready_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_count_q <= '0;
    end else if (host_take) begin
      reserve_count_q <= ReserveW'(ReserveCycles);
    end else if (reserve_count_q != '0) begin
      reserve_count_q <= reserve_count_q - 1'b1;
    end
  end

  // victims are wanted when an allocation finds no free entry or sub-blocks run low
  assign victim_wait = (((fill_wait_res != '0) || ins_wait_res) && !free_avail) ||
      (sb_req != '0 && !sb_free_valid_i);
  assign victim_need = victim_wait || ((reserve_count_q != '0) && !rel_busy &&
      (sb_free_count_i < {1'b0, regs_i.sba_low}));

  // eviction slots, their control and maintenance
  jg_tag_evicts #(
      .Cfg(Cfg),
      .stt_req_t(stt_req_t),
      .stt_rsp_t(stt_rsp_t),
      .xfer_req_t(xfer_req_t),
      .xfer_rsp_t(xfer_rsp_t),
      .mnt_t(mnt_t)
  ) u_evicts (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_valid_i(ev_start_valid),
      .start_i(ev_start),
      .ref_valid_i(ref_valid),
      .ref_idx_i(ref_idx),
      .ev_op_valid_o(op_valid[ReqEvict]),
      .ev_op_ready_i(op_ready[ReqEvict]),
      .ev_op_o(op[ReqEvict]),
      .ev_rsp_valid_i(rsp_hit[ReqEvict]),
      .mnt_op_valid_o(op_valid[ReqMnt]),
      .mnt_op_ready_i(op_ready[ReqMnt]),
      .mnt_op_o(op[ReqMnt]),
      .mnt_rsp_valid_i(rsp_hit[ReqMnt]),
      .rsp_i(rsp.result),
      .busy_i(tag_busy),
      .dirty_i(tag_dirty),
      .linked_i(tag_linked),
      .upd_valid_i(upd_valid),
      .upd_i(upd),
      .pay_req_o(pay_req[PayEvict+:EvictSlots+1]),
      .pay_gnt_i(pay_gnt[PayEvict+:EvictSlots+1]),
      .pay_data_o(ev_pay),
      .pay_rvalid_i(pay_rvalid[PayEvict+:EvictSlots+1]),
      .pay_rdata_i(pay_rdata),
      .stt_req_o(stt_req[FillSlots+:EvictSlots+1]),
      .stt_gnt_i(stt_gnt[FillSlots+:EvictSlots+1]),
      .stt_data_o(ev_stt),
      .stt_rsp_valid_i(stt_rsp_valid_i),
      .stt_rsp_i(stt_rsp_i),
      .sec_req_o(sec_req),
      .sec_more_o(sec_more),
      .sec_gnt_i(sec_gnt),
      .sec_i(sec_alloc_i),
      .sec_free_req_o(sec_free_req),
      .sec_free_gnt_i(sec_free_gnt),
      .sec_free_data_o(sec_free_data),
      .scatter_req_o(scatter_req),
      .scatter_gnt_i(scatter_gnt),
      .scatter_data_o(scatter_data),
      .scatter_done_valid_i(scatter_done_valid_i),
      .scatter_done_i(scatter_done_i),
      .claim_req_o(claim_req[1+:EvictSlots+1]),
      .claim_gnt_i(claim_gnt[1+:EvictSlots+1]),
      .upd_req_o(upd_req[FillSlots+1+:EvictSlots]),
      .upd_gnt_i(upd_gnt[FillSlots+1+:EvictSlots]),
      .upd_data_o(ev_upd),
      .err_req_o(err_req[FillSlots+:EvictSlots+2]),
      .err_gnt_i(err_gnt[FillSlots+:EvictSlots+2]),
      .err_data_o(ev_err),
      .need_i(victim_need),
      .need_dirty_i(victim_wait),
      .vic_valid_i(vic_valid_i),
      .vic_ready_o(vic_ready_o),
      .vic_idx_i(vic_idx_i),
      .vic_need_o(vic_need_o),
      .demand_i(demand_i),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready_o),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done_o),
      .mnt_err_o(mnt_err_o),
      .zero_hold_o(zero_hold),
      .zero_granule_o(zero_granule),
      .zero_wait_i(fill_zero_wait || ins_zero_wait),
      .quiet_i(quiet),
      .clear_start_o(clear_start),
      .clear_done_i(clear_done),
      .free_o(ev_free),
      .done_o(ev_done),
      .failed_o(ev_failed),
      .tag_valid_o(ev_tag_valid),
      .tag_o(ev_tag),
      .for_alloc_o(ev_for_alloc),
      .alloc_start_o(ev_alloc_start),
      .vic_evict_o(vic_evict),
      .vic_done_o(vic_done),
      .ctl_busy_o(ev_ctl_busy),
      .mnt_busy_o(mnt_busy),
      .drop_valid_i(drop_valid),
      .drop_idx_i(drop_idx),
      .rel_ready_o(rel_ready),
      .sb_ret_req_o(sb_ret_req[FillSlots+1]),
      .sb_ret_gnt_i(sb_ret_gnt[FillSlots+1]),
      .sb_ret_ptr_o(sb_ret_ptr[FillSlots+1]),
      .entry_free_valid_o(entry_free_valid),
      .entry_free_idx_o(entry_free_idx),
      .rel_busy_o(rel_busy)
  );

  for (genvar s = 0; s <= EvictSlots; s++) begin : g_evict_data
    assign pay_req_data[PayEvict+s]  = ev_pay[s];
    assign stt_req_data[FillSlots+s] = ev_stt[s];
    assign err_data[FillSlots+s]     = ev_err[s];
    if (s < EvictSlots) begin : g_upd
      assign upd_data[FillSlots+1+s] = ev_upd[s];
    end
  end
  assign err_data[FillSlots+EvictSlots+1] = ev_err[EvictSlots+1];


  // shared ports, each sent from a register
  jg_tag_ports #(
      .fill_rsp_t(fill_rsp_t),
      .dcmp_job_t(dcmp_job_t),
      .stt_req_t (stt_req_t),
      .xfer_req_t(xfer_req_t)
  ) u_ports (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .stt_req_i(stt_req),
      .stt_data_i(stt_req_data),
      .stt_gnt_o(stt_gnt),
      .stt_req_valid_o(stt_req_valid_o),
      .stt_req_ready_i(stt_req_ready_i),
      .stt_req_o(stt_req_o),
      .gather_req_i(gather_req),
      .gather_data_i(gather_data),
      .gather_gnt_o(gather_gnt),
      .gather_valid_o(gather_valid_o),
      .gather_ready_i(gather_ready_i),
      .gather_o(gather_o),
      .scatter_req_i(scatter_req),
      .scatter_data_i(scatter_data),
      .scatter_gnt_o(scatter_gnt),
      .scatter_valid_o(scatter_valid_o),
      .scatter_ready_i(scatter_ready_i),
      .scatter_o(scatter_o),
      .job_req_i(job_req),
      .job_data_i(job_data),
      .job_gnt_o(job_gnt),
      .dcmp_job_valid_o(dcmp_job_valid_o),
      .dcmp_job_ready_i(dcmp_job_ready_i),
      .dcmp_job_o(dcmp_job_o),
      .frsp_req_i(frsp_req),
      .frsp_data_i(frsp_data),
      .frsp_gnt_o(frsp_gnt),
      .fill_rsp_valid_o(fill_rsp_valid_o),
      .fill_rsp_ready_i(fill_rsp_ready_i),
      .fill_rsp_o(fill_rsp_o),
      .sb_req_i(sb_req),
      .sb_more_i(sb_more),
      .sb_gnt_o(sb_gnt),
      .sb_free_valid_i(sb_free_valid_i),
      .sb_free_ready_o(sb_free_ready_o),
      .sb_ret_req_i(sb_ret_req),
      .sb_ret_data_i(sb_ret_ptr),
      .sb_ret_gnt_o(sb_ret_gnt),
      .sb_ret_valid_o(sb_ret_valid_o),
      .sb_ret_ready_i(sb_ret_ready_i),
      .sb_ret_ptr_o(sb_ret_ptr_o),
      .sec_req_i(sec_req),
      .sec_more_i(sec_more),
      .sec_gnt_o(sec_gnt),
      .sec_alloc_valid_i(sec_alloc_valid_i),
      .sec_alloc_ready_o(sec_alloc_ready_o),
      .sec_free_req_i(sec_free_req),
      .sec_free_data_i(sec_free_data),
      .sec_free_gnt_o(sec_free_gnt),
      .sec_free_valid_o(sec_free_valid_o),
      .sec_free_ready_i(sec_free_ready_i),
      .sec_free_o(sec_free_o),
      .claim_req_i(claim_req),
      .claim_gnt_o(claim_gnt),
      .claim_rel_o(claim_rel_o),
      .err_req_i(err_req),
      .err_data_i(err_data),
      .err_gnt_o(err_gnt),
      .err_valid_o(err_valid_o),
      .err_o(err_o),
      .upd_req_i(upd_req),
      .upd_data_i(upd_data),
      .upd_gnt_o(upd_gnt),
      .upd_valid_o(upd_valid),
      .upd_o(upd),
      .wait_res_i((fill_wait_res != '0) || ins_wait_res),
      .entry_free_i(entry_free_valid),
      .kick_o(kick_q)
  );
  assign stt_rsp_ready_o = 1'b1;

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

`endif

endmodule
