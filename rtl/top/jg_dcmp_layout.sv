module jg_dcmp_layout
  import jg_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            cg_force_i,
    input  logic            job_valid_i,
    output logic            job_ready_o,
    input  jg_dcmp_job_t    job_i,
    output logic            sba_rd_valid_o,
    input  logic            sba_rd_ready_i,
    output jg_sba_addr_t    sba_rd_addr_o,
    input  logic            sba_rd_rsp_valid_i,
    input  jg_data_t        sba_rd_rsp_data_i,
    output logic            line_valid_o,
    input  logic            line_ready_i,
    output jg_line_wr_t     line_o,
    output logic            done_valid_o,
    input  logic            done_ready_i,
    output jg_dcmp_done_t   done_o,
    output logic      [0:0] accept_valid_o,
    output jg_gbuf_idx_t [0:0] accept_entry_o,
    output logic      [0:0] clk_en_o
);

  function automatic jg_cfg_t single_cfg();
    jg_cfg_t cfg;
    cfg = JgCfgFull;
    cfg.NumDcmp = 1;
    return cfg;
  endfunction

  localparam jg_cfg_t SingleCfg = single_cfg();

  jg_dcmp #(
      .Cfg(SingleCfg)
  ) u_dcmp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cg_force_i(cg_force_i),
      .job_valid_i(job_valid_i),
      .job_ready_o(job_ready_o),
      .job_i(job_i),
      .sba_rd_valid_o(sba_rd_valid_o),
      .sba_rd_ready_i(sba_rd_ready_i),
      .sba_rd_addr_o(sba_rd_addr_o),
      .sba_rd_rsp_valid_i(sba_rd_rsp_valid_i),
      .sba_rd_rsp_data_i(sba_rd_rsp_data_i),
      .line_valid_o(line_valid_o),
      .line_ready_i(line_ready_i),
      .line_o(line_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o(done_o),
      .accept_valid_o(accept_valid_o),
      .accept_entry_o(accept_entry_o),
      .clk_en_o(clk_en_o)
  );

endmodule
