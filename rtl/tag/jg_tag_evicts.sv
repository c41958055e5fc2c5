module jg_tag_evicts
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type stt_req_t = jg_stt_req_t,
    parameter type stt_rsp_t = jg_stt_rsp_t,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    parameter type mnt_t = jg_mnt_req_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // lookup pipeline
    input  logic                         start_valid_i,
    input  ev_start_t                    start_i,
    input  logic                         ref_valid_i,
    input  jg_tag_idx_t                  ref_idx_i,
    output logic                         ev_op_valid_o,
    input  logic                         ev_op_ready_i,
    output tag_op_t                      ev_op_o,
    input  logic                         ev_rsp_valid_i,
    output logic                         mnt_op_valid_o,
    input  logic                         mnt_op_ready_i,
    output tag_op_t                      mnt_op_o,
    input  logic                         mnt_rsp_valid_i,
    input  tag_result_t                  rsp_i,
    input  logic        [   NumTags-1:0] busy_i,
    input  logic        [   NumTags-1:0] dirty_i,
    input  logic        [   NumTags-1:0] linked_i,
    input  logic                         upd_valid_i,
    input  tag_upd_t                     upd_i,
    // payload array, the last requester is the release queue
    output logic        [  EvictSlots:0] pay_req_o,
    input  logic        [  EvictSlots:0] pay_gnt_i,
    output pay_req_t                     pay_data_o          [EvictSlots+1],
    input  logic        [  EvictSlots:0] pay_rvalid_i,
    input  jg_tag_pay_t                  pay_rdata_i,
    // table, the last requester is maintenance
    output logic        [  EvictSlots:0] stt_req_o,
    input  logic        [  EvictSlots:0] stt_gnt_i,
    output stt_req_t                     stt_data_o          [EvictSlots+1],
    input  logic                         stt_rsp_valid_i,
    input  stt_rsp_t                     stt_rsp_i,
    // sectors and scatters
    output logic        [EvictSlots-1:0] sec_req_o,
    output logic        [EvictSlots-1:0] sec_more_o,
    input  logic        [EvictSlots-1:0] sec_gnt_i,
    input  jg_sector_t                   sec_i,
    output logic        [NumSecFree-1:0] sec_free_req_o,
    input  logic        [NumSecFree-1:0] sec_free_gnt_i,
    output jg_sector_t                   sec_free_data_o     [  NumSecFree],
    output logic        [EvictSlots-1:0] scatter_req_o,
    input  logic        [EvictSlots-1:0] scatter_gnt_i,
    output xfer_req_t                    scatter_data_o      [  EvictSlots],
    input  logic                         scatter_done_valid_i,
    input  xfer_rsp_t                    scatter_done_i,
    // claims, state updates and errors: the slots, then control and maintenance
    output logic        [  EvictSlots:0] claim_req_o,
    input  logic        [  EvictSlots:0] claim_gnt_i,
    output logic        [EvictSlots-1:0] upd_req_o,
    input  logic        [EvictSlots-1:0] upd_gnt_i,
    output tag_upd_t                     upd_data_o          [  EvictSlots],
    output logic        [EvictSlots+1:0] err_req_o,
    input  logic        [EvictSlots+1:0] err_gnt_i,
    output jg_err_t                      err_data_o          [EvictSlots+2],
    // victims and demand
    input  logic                         need_i,
    input  logic                         need_dirty_i,
    input  logic                         vic_valid_i,
    output logic                         vic_ready_o,
    input  jg_tag_idx_t                  vic_idx_i,
    output logic                         vic_need_o,
    input  logic                         demand_i,
    // maintenance
    input  logic                         mnt_valid_i,
    output logic                         mnt_ready_o,
    input  mnt_t                         mnt_i,
    output logic                         mnt_done_o,
    output logic                         mnt_err_o,
    output logic                         zero_hold_o,
    output jg_granule_t                  zero_granule_o,
    input  logic                         zero_wait_i,
    input  logic                         quiet_i,
    output logic                         clear_start_o,
    input  logic                         clear_done_i,
    // status
    output logic        [EvictSlots-1:0] free_o,
    output logic        [EvictSlots-1:0] done_o,
    output logic        [EvictSlots-1:0] failed_o,
    output logic        [EvictSlots-1:0] tag_valid_o,
    output jg_tag_idx_t                  tag_o               [  EvictSlots],
    output logic        [EvictSlots-1:0] for_alloc_o,
    output logic        [EvictSlots-1:0] alloc_start_o,
    output logic                         vic_evict_o,
    output logic                         vic_done_o,
    output logic                         ctl_busy_o,
    output logic                         mnt_busy_o,
    // release of dropped entries
    input  logic                         drop_valid_i,
    input  jg_tag_idx_t                  drop_idx_i,
    output logic                         rel_ready_o,
    output logic                         sb_ret_req_o,
    input  logic                         sb_ret_gnt_i,
    output jg_sb_ptr_t                   sb_ret_ptr_o,
    output logic                         entry_free_valid_o,
    output jg_tag_idx_t                  entry_free_idx_o,
    output logic                         rel_busy_o
);

  logic        [EvictSlots-1:0] ev_start_slot;
  jg_granule_t                  ev_granule      [EvictSlots];
  logic        [EvictSlots-1:0] ev_drop_valid;
  logic        [EvictSlots-1:0] ev_drop_ready;
  ev_start_t                    ev_drop         [EvictSlots];
  logic                         flush_start;
  logic                         flush_done;
  logic                         flush_err;
  jg_stt_op_e                   mnt_stt_op;
  jg_granule_t                  mnt_stt_granule;

  // evictions start in the first free slot
  always_comb begin
    ev_start_slot = '0;
    for (int s = EvictSlots - 1; s >= 0; s--) begin
      if (free_o[s]) begin
        ev_start_slot    = '0;
        ev_start_slot[s] = start_valid_i;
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
    assign scatter_done_this = scatter_done_valid_i && tag_valid_o[s] &&
        (scatter_done_i.tag == tag_o[s]);
    assign stt_data_o[s] = '{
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
        .start_i(start_i),
        .free_o(free_o[s]),
        .ref_valid_i(ref_valid_i),
        .ref_idx_i(ref_idx_i),
        .pay_valid_o(pay_req_o[s]),
        .pay_ready_i(pay_gnt_i[s]),
        .pay_o(pay_data_o[s]),
        .pay_rvalid_i(pay_rvalid_i[s]),
        .pay_rdata_i(pay_rdata_i),
        .stt_valid_o(stt_req_o[s]),
        .stt_ready_i(stt_gnt_i[s]),
        .stt_op_o(stt_op),
        .stt_granule_o(stt_granule),
        .stt_entry_o(stt_entry),
        .stt_rsp_valid_i(stt_rsp_this),
        .stt_entry_i(stt_rsp_i.entry),
        .stt_err_i(stt_rsp_i.err),
        .sec_req_o(sec_req_o[s]),
        .sec_more_o(sec_more_o[s]),
        .sec_gnt_i(sec_gnt_i[s]),
        .sec_i(sec_i),
        .sec_free_valid_o(sec_free_req_o[s]),
        .sec_free_ready_i(sec_free_gnt_i[s]),
        .sec_free_o(sec_free_data_o[s]),
        .scatter_valid_o(scatter_req_o[s]),
        .scatter_ready_i(scatter_gnt_i[s]),
        .scatter_o(scatter_data_o[s]),
        .scatter_done_i(scatter_done_this),
        .scatter_err_i(scatter_done_i.err),
        .claim_rel_valid_o(claim_req_o[s]),
        .claim_rel_ready_i(claim_gnt_i[s]),
        .upd_valid_o(upd_req_o[s]),
        .upd_ready_i(upd_gnt_i[s]),
        .upd_o(upd_data_o[s]),
        .err_valid_o(err_req_o[s]),
        .err_ready_i(err_gnt_i[s]),
        .err_o(err_data_o[s]),
        .drop_valid_o(ev_drop_valid[s]),
        .drop_ready_i(ev_drop_ready[s]),
        .drop_o(ev_drop[s]),
        .done_o(done_o[s]),
        .failed_o(failed_o[s]),
        .tag_valid_o(tag_valid_o[s]),
        .tag_o(tag_o[s]),
        .for_alloc_o(for_alloc_o[s]),
        .alloc_start_o(alloc_start_o[s])
    );
  end

  jg_tag_evict_ctl #(
      .Cfg(Cfg)
  ) u_evict_ctl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .op_valid_o(ev_op_valid_o),
      .op_ready_i(ev_op_ready_i),
      .op_o(ev_op_o),
      .rsp_valid_i(ev_rsp_valid_i),
      .rsp_i(rsp_i),
      .dirty_i(dirty_i),
      .linked_i(linked_i),
      .upd_valid_i(upd_valid_i),
      .upd_i(upd_i),
      .clear_i(clear_start_o),
      .drop_valid_i(ev_drop_valid),
      .drop_ready_o(ev_drop_ready),
      .drop_i(ev_drop),
      .slot_free_i(free_o),
      .slot_done_i(done_o),
      .slot_failed_i(failed_o),
      .slot_granule_i(ev_granule),
      .need_i(need_i),
      .need_dirty_i(need_dirty_i),
      .rel_busy_i(rel_busy_o),
      .vic_valid_i(vic_valid_i),
      .vic_ready_o(vic_ready_o),
      .vic_idx_i(vic_idx_i),
      .vic_need_o(vic_need_o),
      .vic_evict_o(vic_evict_o),
      .vic_done_o(vic_done_o),
      .demand_i(demand_i),
      .flush_start_i(flush_start),
      .flush_done_o(flush_done),
      .flush_err_o(flush_err),
      .err_valid_o(err_req_o[EvictSlots]),
      .err_ready_i(err_gnt_i[EvictSlots]),
      .err_o(err_data_o[EvictSlots]),
      .busy_o(ctl_busy_o)
  );

  // maintenance
  assign stt_data_o[EvictSlots] = '{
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
      .op_valid_o(mnt_op_valid_o),
      .op_ready_i(mnt_op_ready_i),
      .op_o(mnt_op_o),
      .rsp_valid_i(mnt_rsp_valid_i),
      .rsp_i(rsp_i),
      .busy_i(busy_i),
      .flush_start_o(flush_start),
      .flush_done_i(flush_done),
      .flush_err_i(flush_err),
      .quiet_i(quiet_i),
      .clear_start_o(clear_start_o),
      .clear_done_i(clear_done_i),
      .zero_hold_o(zero_hold_o),
      .zero_granule_o(zero_granule_o),
      .zero_wait_i(zero_wait_i),
      .claim_rel_valid_o(claim_req_o[EvictSlots]),
      .claim_rel_ready_i(claim_gnt_i[EvictSlots]),
      .stt_valid_o(stt_req_o[EvictSlots]),
      .stt_ready_i(stt_gnt_i[EvictSlots]),
      .stt_op_o(mnt_stt_op),
      .stt_granule_o(mnt_stt_granule),
      .stt_rsp_valid_i(stt_rsp_valid_i && (stt_rsp_i.id == SttReqIdW'(SttIdMnt))),
      .stt_entry_i(stt_rsp_i.entry),
      .stt_err_i(stt_rsp_i.err),
      .sec_free_valid_o(sec_free_req_o[EvictSlots]),
      .sec_free_ready_i(sec_free_gnt_i[EvictSlots]),
      .sec_free_o(sec_free_data_o[EvictSlots]),
      .err_valid_o(err_req_o[EvictSlots+1]),
      .err_ready_i(err_gnt_i[EvictSlots+1]),
      .err_o(err_data_o[EvictSlots+1]),
      .busy_o(mnt_busy_o)
  );

  jg_tag_release u_release (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_start_o),
      .drop_valid_i(drop_valid_i),
      .drop_idx_i(drop_idx_i),
      .ready_o(rel_ready_o),
      .pay_valid_o(pay_req_o[EvictSlots]),
      .pay_ready_i(pay_gnt_i[EvictSlots]),
      .pay_o(pay_data_o[EvictSlots]),
      .pay_rvalid_i(pay_rvalid_i[EvictSlots]),
      .pay_rdata_i(pay_rdata_i),
      .sb_ret_valid_o(sb_ret_req_o),
      .sb_ret_ready_i(sb_ret_gnt_i),
      .sb_ret_ptr_o(sb_ret_ptr_o),
      .entry_free_valid_o(entry_free_valid_o),
      .entry_free_idx_o(entry_free_idx_o),
      .busy_o(rel_busy_o)
  );

  // the granule of a response is known from its id
  logic unused_fields;
  assign unused_fields = ^stt_rsp_i.granule;

endmodule
