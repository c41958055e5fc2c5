module jg_tag_fills
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type fill_req_t = jg_fill_req_t,
    parameter type fill_rsp_t = jg_fill_rsp_t,
    parameter type dcmp_job_t = jg_dcmp_job_t,
    parameter type dcmp_done_t = jg_dcmp_done_t,
    parameter type stt_req_t = jg_stt_req_t,
    parameter type stt_rsp_t = jg_stt_rsp_t,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        fill_req_valid_i,
    output logic                        fill_req_ready_o,
    input  fill_req_t                   fill_req_i,
    // lookup pipeline
    output logic        [FillSlots-1:0] op_valid_o,
    input  logic        [FillSlots-1:0] op_ready_i,
    output tag_op_t                     op_o               [FillSlots],
    input  logic        [FillSlots-1:0] rsp_valid_i,
    input  tag_result_t                 rsp_i,
    input  logic        [  NumTags-1:0] busy_i,
    input  logic                        kick_i,
    // zeroing of one granule by maintenance
    input  logic                        zero_hold_i,
    input  jg_granule_t                 zero_granule_i,
    output logic                        zero_wait_o,
    // payload array
    output logic        [FillSlots-1:0] pay_req_o,
    input  logic        [FillSlots-1:0] pay_gnt_i,
    output pay_req_t                    pay_data_o         [FillSlots],
    input  logic        [FillSlots-1:0] pay_rvalid_i,
    input  jg_tag_pay_t                 pay_rdata_i,
    // table, sub-blocks, gathers and decodes
    output logic        [FillSlots-1:0] stt_req_o,
    input  logic        [FillSlots-1:0] stt_gnt_i,
    output stt_req_t                    stt_data_o         [FillSlots],
    input  logic                        stt_rsp_valid_i,
    input  stt_rsp_t                    stt_rsp_i,
    output logic        [FillSlots-1:0] sb_req_o,
    output logic        [FillSlots-1:0] sb_more_o,
    input  logic        [FillSlots-1:0] sb_gnt_i,
    input  jg_sb_ptr_t                  sb_ptr_i,
    input  logic                        sb_empty_i,
    input  logic                        vic_evict_i,
    input  logic                        vic_done_i,
    input  ev_slots_t                   ev_for_alloc_i,
    input  ev_slots_t                   ev_alloc_start_i,
    output logic        [FillSlots-1:0] sb_ret_req_o,
    input  logic        [FillSlots-1:0] sb_ret_gnt_i,
    output jg_sb_ptr_t                  sb_ret_ptr_o       [FillSlots],
    output logic        [FillSlots-1:0] gather_req_o,
    input  logic        [FillSlots-1:0] gather_gnt_i,
    output xfer_req_t                   gather_data_o      [FillSlots],
    input  logic                        gather_done_valid_i,
    input  xfer_rsp_t                   gather_done_i,
    output logic        [FillSlots-1:0] job_req_o,
    input  logic        [FillSlots-1:0] job_gnt_i,
    output dcmp_job_t                   job_data_o         [FillSlots],
    input  logic                        done_valid_i,
    input  dcmp_done_t                  done_i,
    // busy release, answers and errors
    output logic        [FillSlots-1:0] upd_req_o,
    input  logic        [FillSlots-1:0] upd_gnt_i,
    output tag_upd_t                    upd_data_o         [FillSlots],
    output logic        [FillSlots-1:0] frsp_req_o,
    input  logic        [FillSlots-1:0] frsp_gnt_i,
    output fill_rsp_t                   frsp_data_o        [FillSlots],
    output logic        [FillSlots-1:0] err_req_o,
    input  logic        [FillSlots-1:0] err_gnt_i,
    output jg_err_t                     err_data_o         [FillSlots],
    // status
    output logic        [FillSlots-1:0] hit_o,
    output logic        [FillSlots-1:0] miss_o,
    output logic        [FillSlots-1:0] wait_res_o,
    output logic        [FillSlots-1:0] busy_o
);

  logic [FillSlots-1:0] idle;
  logic [FillSlots-1:0] start;
  logic ready_q;
  logic [FillSlots-1:0] tag_valid;
  jg_tag_idx_t tag[FillSlots];
  logic [FillSlots-1:0] zero_wait;

  assign zero_wait_o = (zero_wait != '0);

  // fill requests go to the first idle slot
  always_comb begin
    start = '0;
    for (int s = FillSlots - 1; s >= 0; s--) begin
      if (idle[s]) begin
        start    = '0;
        start[s] = fill_req_valid_i && ready_q;
      end
    end
  end

  // ready from a flop: a slot idle now and not started stays idle in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ((idle & ~start) != '0);
    end
  end
  assign fill_req_ready_o = ready_q;

  for (genvar s = 0; s < FillSlots; s++) begin : g_fill
    logic        stt_rsp_this;
    jg_granule_t stt_granule;
    logic        gather_done_this;
    logic        done_this;
    logic        sb_ret_valid;
    logic        err_valid;
    logic        upd_req_valid;

    assign stt_rsp_this = stt_rsp_valid_i && (stt_rsp_i.id == SttReqIdW'(s));
    assign gather_done_this = gather_done_valid_i && tag_valid[s] && (gather_done_i.tag == tag[s]);
    assign done_this = done_valid_i && tag_valid[s] && (done_i.tag == tag[s]);
    assign stt_data_o[s] = '{op: SttRead, id: SttReqIdW'(s), granule: stt_granule, entry: '0};
    assign sb_ret_req_o[s] = sb_ret_valid;
    assign err_req_o[s] = err_valid;
    assign upd_req_o[s] = upd_req_valid;

    jg_tag_fill #(
        .Cfg(Cfg),
        .fill_req_t(fill_req_t),
        .fill_rsp_t(fill_rsp_t),
        .dcmp_job_t(dcmp_job_t),
        .xfer_req_t(xfer_req_t)
    ) u_fill (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .start_valid_i(start[s]),
        .start_ready_o(idle[s]),
        .start_i(fill_req_i),
        .op_valid_o(op_valid_o[s]),
        .op_ready_i(op_ready_i[s]),
        .op_o(op_o[s]),
        .rsp_valid_i(rsp_valid_i[s]),
        .rsp_i(rsp_i),
        .busy_i(busy_i),
        .kick_i(kick_i),
        .zero_hold_i(zero_hold_i),
        .zero_granule_i(zero_granule_i),
        .zero_wait_o(zero_wait[s]),
        .pay_valid_o(pay_req_o[s]),
        .pay_ready_i(pay_gnt_i[s]),
        .pay_o(pay_data_o[s]),
        .pay_rvalid_i(pay_rvalid_i[s]),
        .pay_rdata_i(pay_rdata_i),
        .stt_valid_o(stt_req_o[s]),
        .stt_ready_i(stt_gnt_i[s]),
        .stt_granule_o(stt_granule),
        .stt_rsp_valid_i(stt_rsp_this),
        .stt_entry_i(stt_rsp_i.entry),
        .stt_err_i(stt_rsp_i.err),
        .sb_req_o(sb_req_o[s]),
        .sb_more_o(sb_more_o[s]),
        .sb_gnt_i(sb_gnt_i[s]),
        .sb_ptr_i(sb_ptr_i),
        .sb_empty_i(sb_empty_i),
        .vic_evict_i(vic_evict_i),
        .vic_done_i(vic_done_i),
        .ev_for_alloc_i(ev_for_alloc_i),
        .ev_alloc_start_i(ev_alloc_start_i),
        .sb_ret_valid_o(sb_ret_valid),
        .sb_ret_ready_i(sb_ret_gnt_i[s]),
        .sb_ret_ptr_o(sb_ret_ptr_o[s]),
        .gather_valid_o(gather_req_o[s]),
        .gather_ready_i(gather_gnt_i[s]),
        .gather_o(gather_data_o[s]),
        .gather_done_i(gather_done_this),
        .gather_err_i(gather_done_i.err),
        .job_valid_o(job_req_o[s]),
        .job_ready_i(job_gnt_i[s]),
        .job_o(job_data_o[s]),
        .done_i(done_this),
        .done_err_i(done_i.err),
        .upd_valid_o(upd_req_valid),
        .upd_ready_i(upd_gnt_i[s]),
        .upd_o(upd_data_o[s]),
        .fill_rsp_valid_o(frsp_req_o[s]),
        .fill_rsp_ready_i(frsp_gnt_i[s]),
        .fill_rsp_o(frsp_data_o[s]),
        .err_valid_o(err_valid),
        .err_ready_i(err_gnt_i[s]),
        .err_o(err_data_o[s]),
        .tag_valid_o(tag_valid[s]),
        .tag_o(tag[s]),
        .hit_o(hit_o[s]),
        .miss_o(miss_o[s]),
        .wait_res_o(wait_res_o[s]),
        .busy_o(busy_o[s])
    );
  end

  // fields that are routed on or unused here
  logic unused_fields;
  assign unused_fields = ^{done_i.entry, stt_rsp_i.granule};

`ifndef SYNTHESIS
  a_fill_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_req_valid_i && fill_req_ready_o |-> $onehot(
      start
  ));
`endif

endmodule
