module jg_stt_layout
  import jg_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  jg_regs_t     regs_i,
    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  jg_stt_req_t  req_i,
    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output jg_stt_rsp_t  rsp_o,
    output logic         mreq_valid_o,
    input  logic         mreq_ready_i,
    output jg_mreq_t     mreq_o,
    output logic         mw_valid_o,
    input  logic         mw_ready_i,
    output jg_mwdata_t   mw_o,
    input  logic         mr_valid_i,
    output logic         mr_ready_o,
    input  jg_mrdata_t   mr_i,
    input  logic         mb_valid_i,
    input  logic         mb_err_i,
    input  logic         mnt_valid_i,
    output logic         mnt_ready_o,
    input  jg_mnt_req_t  mnt_i,
    output logic         mnt_done_o,
    output logic         busy_o,
    output jg_stat_evt_t stat_o,
    output logic         err_valid_o,
    output jg_err_t      err_o
);

  jg_stt #(
      .Cfg(JgCfgLayout)
  ) u_stt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_i(req_i),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o(rsp_o),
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
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready_o),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done_o),
      .busy_o(busy_o),
      .stat_o(stat_o),
      .err_valid_o(err_valid_o),
      .err_o(err_o)
  );

endmodule
