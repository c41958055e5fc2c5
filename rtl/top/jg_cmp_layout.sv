module jg_cmp_layout
  import jg_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  cg_force_i,
    input  logic                  job_valid_i,
    output logic                  job_ready_o,
    input  jg_wb_job_t            job_i,
    output logic                  gbuf_rd_valid_o,
    input  logic                  gbuf_rd_ready_i,
    output jg_gbuf_rd_req_t       gbuf_rd_o,
    input  logic                  gbuf_rd_rsp_valid_i,
    input  jg_gbuf_rd_rsp_t       gbuf_rd_rsp_i,
    output logic                  ins_valid_o,
    input  logic                  ins_ready_i,
    output jg_ins_req_t           ins_o,
    input  logic                  obuf_rd_valid_i,
    output logic                  obuf_rd_ready_o,
    input  jg_obuf_rd_req_t       obuf_rd_i,
    output logic                  obuf_rsp_valid_o,
    output jg_data_t              obuf_rsp_data_o,
    input  logic                  release_valid_i,
    input  logic [CmpEngIdW-1:0]  release_eng_i,
    output logic [0:0]            clk_en_o
);

  function automatic jg_cfg_t single_cfg();
    jg_cfg_t cfg;
    cfg = JgCfgFull;
    cfg.NumCmp = 1;
    return cfg;
  endfunction

  localparam jg_cfg_t SingleCfg = single_cfg();

  jg_cmp #(
      .Cfg(SingleCfg),
      .job_t(jg_wb_job_t),
      .ins_t(jg_ins_req_t),
      .rd_req_t(jg_gbuf_rd_req_t),
      .rd_rsp_t(jg_gbuf_rd_rsp_t),
      .obuf_req_t(jg_obuf_rd_req_t)
  ) u_cmp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cg_force_i(cg_force_i),
      .job_valid_i(job_valid_i),
      .job_ready_o(job_ready_o),
      .job_i(job_i),
      .gbuf_rd_valid_o(gbuf_rd_valid_o),
      .gbuf_rd_ready_i(gbuf_rd_ready_i),
      .gbuf_rd_o(gbuf_rd_o),
      .gbuf_rd_rsp_valid_i(gbuf_rd_rsp_valid_i),
      .gbuf_rd_rsp_i(gbuf_rd_rsp_i),
      .ins_valid_o(ins_valid_o),
      .ins_ready_i(ins_ready_i),
      .ins_o(ins_o),
      .obuf_rd_valid_i(obuf_rd_valid_i),
      .obuf_rd_ready_o(obuf_rd_ready_o),
      .obuf_rd_i(obuf_rd_i),
      .obuf_rsp_valid_o(obuf_rsp_valid_o),
      .obuf_rsp_data_o(obuf_rsp_data_o),
      .release_valid_i(release_valid_i),
      .release_eng_i(release_eng_i),
      .clk_en_o(clk_en_o)
  );

endmodule
