module jg_sba_layout
  import jg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    gw_valid_i,
    output logic                    gw_ready_o,
    input  jg_sba_wr_t              gw_i,
    input  logic                    iw_valid_i,
    output logic                    iw_ready_o,
    input  jg_sba_wr_t              iw_i,
    input  logic                    dr_valid_i,
    output logic                    dr_ready_o,
    input  jg_sba_addr_t            dr_addr_i,
    output logic                    dr_rsp_valid_o,
    output jg_data_t                dr_rsp_data_o,
    input  logic                    sr_valid_i,
    output logic                    sr_ready_o,
    input  jg_sba_addr_t            sr_addr_i,
    output logic                    sr_rsp_valid_o,
    output jg_data_t                sr_rsp_data_o,
    output logic                    free_valid_o,
    input  logic                    free_ready_i,
    output jg_sb_ptr_t              free_ptr_o,
    input  logic                    ret_valid_i,
    output logic                    ret_ready_o,
    input  jg_sb_ptr_t              ret_ptr_i,
    output logic         [SbPtrW:0] free_count_o,
    input  logic                    pool_reset_i,
    output logic                    busy_o
);

  // the sub-block array at the layout size, which the full size exceeds in macros
  jg_sba #(
      .Cfg(JgCfgLayout),
      .addr_t(jg_sba_addr_t),
      .wr_t(jg_sba_wr_t)
  ) u_sba (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gw_valid_i(gw_valid_i),
      .gw_ready_o(gw_ready_o),
      .gw_i(gw_i),
      .iw_valid_i(iw_valid_i),
      .iw_ready_o(iw_ready_o),
      .iw_i(iw_i),
      .dr_valid_i(dr_valid_i),
      .dr_ready_o(dr_ready_o),
      .dr_addr_i(dr_addr_i),
      .dr_rsp_valid_o(dr_rsp_valid_o),
      .dr_rsp_data_o(dr_rsp_data_o),
      .sr_valid_i(sr_valid_i),
      .sr_ready_o(sr_ready_o),
      .sr_addr_i(sr_addr_i),
      .sr_rsp_valid_o(sr_rsp_valid_o),
      .sr_rsp_data_o(sr_rsp_data_o),
      .free_valid_o(free_valid_o),
      .free_ready_i(free_ready_i),
      .free_ptr_o(free_ptr_o),
      .ret_valid_i(ret_valid_i),
      .ret_ready_o(ret_ready_o),
      .ret_ptr_i(ret_ptr_i),
      .free_count_o(free_count_o),
      .pool_reset_i(pool_reset_i),
      .busy_o(busy_o)
  );

endmodule
