module jg_top
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull
) (
    input logic clk_i,
    input logic rst_ni,

    // host AXI4 slave
    input  logic                 s_awvalid_i,
    output logic                 s_awready_o,
    input  logic [  HostIdW-1:0] s_awid_i,
    input  logic [HostAddrW-1:0] s_awaddr_i,
    input  logic [          7:0] s_awlen_i,
    input  logic [          2:0] s_awsize_i,
    input  logic [          1:0] s_awburst_i,
    input  logic                 s_wvalid_i,
    output logic                 s_wready_o,
    input  logic [    DataW-1:0] s_wdata_i,
    input  logic [    StrbW-1:0] s_wstrb_i,
    input  logic                 s_wlast_i,
    output logic                 s_bvalid_o,
    input  logic                 s_bready_i,
    output logic [  HostIdW-1:0] s_bid_o,
    output logic [          1:0] s_bresp_o,
    input  logic                 s_arvalid_i,
    output logic                 s_arready_o,
    input  logic [  HostIdW-1:0] s_arid_i,
    input  logic [HostAddrW-1:0] s_araddr_i,
    input  logic [          7:0] s_arlen_i,
    input  logic [          2:0] s_arsize_i,
    input  logic [          1:0] s_arburst_i,
    output logic                 s_rvalid_o,
    input  logic                 s_rready_i,
    output logic [  HostIdW-1:0] s_rid_o,
    output logic [    DataW-1:0] s_rdata_o,
    output logic [          1:0] s_rresp_o,
    output logic                 s_rlast_o,

    // DRAM AXI4 master
    output logic [Cfg.DramChannels-1:0] m_awvalid_o,
    input logic [Cfg.DramChannels-1:0] m_awready_i,
    output logic [Cfg.DramChannels-1:0][DramIdW-1:0] m_awid_o,
    output logic [Cfg.DramChannels-1:0][dram_chan_addr_w(Cfg)-1:0] m_awaddr_o,
    output logic [Cfg.DramChannels-1:0][7:0] m_awlen_o,
    output logic [Cfg.DramChannels-1:0][2:0] m_awsize_o,
    output logic [Cfg.DramChannels-1:0][1:0] m_awburst_o,
    output logic [Cfg.DramChannels-1:0] m_wvalid_o,
    input logic [Cfg.DramChannels-1:0] m_wready_i,
    output logic [Cfg.DramChannels-1:0][DataW-1:0] m_wdata_o,
    output logic [Cfg.DramChannels-1:0][StrbW-1:0] m_wstrb_o,
    output logic [Cfg.DramChannels-1:0] m_wlast_o,
    input logic [Cfg.DramChannels-1:0] m_bvalid_i,
    output logic [Cfg.DramChannels-1:0] m_bready_o,
    input logic [Cfg.DramChannels-1:0][DramIdW-1:0] m_bid_i,
    input logic [Cfg.DramChannels-1:0][1:0] m_bresp_i,
    output logic [Cfg.DramChannels-1:0] m_arvalid_o,
    input logic [Cfg.DramChannels-1:0] m_arready_i,
    output logic [Cfg.DramChannels-1:0][DramIdW-1:0] m_arid_o,
    output logic [Cfg.DramChannels-1:0][dram_chan_addr_w(Cfg)-1:0] m_araddr_o,
    output logic [Cfg.DramChannels-1:0][7:0] m_arlen_o,
    output logic [Cfg.DramChannels-1:0][2:0] m_arsize_o,
    output logic [Cfg.DramChannels-1:0][1:0] m_arburst_o,
    input logic [Cfg.DramChannels-1:0] m_rvalid_i,
    output logic [Cfg.DramChannels-1:0] m_rready_o,
    input logic [Cfg.DramChannels-1:0][DramIdW-1:0] m_rid_i,
    input logic [Cfg.DramChannels-1:0][DataW-1:0] m_rdata_i,
    input logic [Cfg.DramChannels-1:0][1:0] m_rresp_i,
    input logic [Cfg.DramChannels-1:0] m_rlast_i,

    // APB3 registers
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    output logic irq_o
);

  localparam int unsigned NumErrSrc = 5;
  localparam int unsigned NumClkEn = Cfg.NumDcmp + Cfg.NumCmp + 1;

  jg_regs_t                          regs;

  // host tracker and buffer
  logic                              rd_req_valid;
  logic                              rd_req_ready;
  jg_rd_req_t                        rd_req;
  logic                              rd_rsp_valid;
  logic                              rd_rsp_ready;
  jg_rd_rsp_t                        rd_rsp;
  logic            [Cfg.RdOutstanding-1:0] rd_head;
  logic                              wr_req_valid;
  logic                              wr_req_ready;
  jg_wr_req_t                        wr_req;
  logic                              wr_rsp_valid;
  jg_wr_rsp_t                        wr_rsp;
  logic                              trk_hold;
  logic                              claim_hold;
  logic                              trk_rd_idle;
  logic                              trk_wr_idle;

  // fills and decoded lines
  logic                              fill_req_valid;
  logic                              fill_req_ready;
  jg_fill_req_t                      fill_req;
  logic                              fill_rsp_valid;
  logic                              fill_rsp_ready;
  jg_fill_rsp_t                      fill_rsp;
  logic                              line_valid;
  logic                              line_ready;
  jg_line_wr_t                       line;

  // write-back and insert
  logic                              wb_valid;
  logic                              wb_ready;
  jg_wb_job_t                        wb_job;
  logic                              enc_rd_valid;
  logic                              enc_rd_ready;
  jg_gbuf_rd_req_t                   enc_rd;
  logic                              enc_rsp_valid;
  jg_gbuf_rd_rsp_t                   enc_rsp;
  logic                              ins_valid;
  logic                              ins_ready;
  jg_ins_req_t                       ins;
  logic                              obuf_rd_valid;
  logic                              obuf_rd_ready;
  jg_obuf_rd_req_t                   obuf_rd;
  logic                              obuf_rsp_valid;
  jg_data_t                          obuf_rsp_data;
  logic                              release_valid;
  logic            [  CmpEngIdW-1:0] release_eng;
  logic                              ins_done_valid;
  jg_ins_done_t                      ins_done;

  // decoder
  logic                              dcmp_job_valid;
  logic                              dcmp_job_ready;
  jg_dcmp_job_t                      dcmp_job;
  logic                              dcmp_done_valid;
  logic                              dcmp_done_ready;
  jg_dcmp_done_t                     dcmp_done;

  // sub-block array
  logic                              sba_gw_valid;
  logic                              sba_gw_ready;
  jg_sba_wr_t                        sba_gw;
  logic                              sba_iw_valid;
  logic                              sba_iw_ready;
  jg_sba_wr_t                        sba_iw;
  logic                              sba_dr_valid;
  logic                              sba_dr_ready;
  jg_sba_addr_t                      sba_dr_addr;
  logic                              sba_dr_rsp_valid;
  jg_data_t                          sba_dr_rsp_data;
  logic                              sba_sr_valid;
  logic                              sba_sr_ready;
  jg_sba_addr_t                      sba_sr_addr;
  logic                              sba_sr_rsp_valid;
  jg_data_t                          sba_sr_rsp_data;
  logic                              sb_free_valid;
  logic                              sb_free_ready;
  jg_sb_ptr_t                        sb_free_ptr;
  logic                              sb_ret_valid;
  logic                              sb_ret_ready;
  jg_sb_ptr_t                        sb_ret_ptr;
  logic            [       SbPtrW:0] sb_free_count;
  logic                              sba_pool_reset;

  // translation table
  logic                              stt_req_valid;
  logic                              stt_req_ready;
  jg_stt_req_t                       stt_req;
  logic                              stt_rsp_valid;
  logic                              stt_rsp_ready;
  jg_stt_rsp_t                       stt_rsp;

  // transfers
  logic                              gather_valid;
  logic                              gather_ready;
  jg_xfer_req_t                      gather;
  logic                              gather_done_valid;
  jg_xfer_rsp_t                      gather_done;
  logic                              scatter_valid;
  logic                              scatter_ready;
  jg_xfer_req_t                      scatter;
  logic                              scatter_done_valid;
  jg_xfer_rsp_t                      scatter_done;

  // DRAM clients
  logic                              stt_mreq_valid;
  logic                              stt_mreq_ready;
  jg_mreq_t                          stt_mreq;
  logic                              stt_mw_valid;
  logic                              stt_mw_ready;
  jg_mwdata_t                        stt_mw;
  logic                              stt_mr_valid;
  logic                              stt_mr_ready;
  jg_mrdata_t                        stt_mr;
  logic                              stt_mb_valid;
  logic                              stt_mb_err;
  logic                              lst_mreq_valid;
  logic                              lst_mreq_ready;
  jg_mreq_t                          lst_mreq;
  logic                              lst_mw_valid;
  logic                              lst_mw_ready;
  jg_mwdata_t                        lst_mw;
  logic                              lst_mr_valid;
  logic                              lst_mr_ready;
  jg_mrdata_t                        lst_mr;
  logic                              lst_mb_valid;
  logic                              lst_mb_err;

  // sectors and claims
  logic                              sec_alloc_valid;
  logic                              sec_alloc_ready;
  jg_sector_t                        sec_alloc;
  logic                              sec_free_valid;
  logic                              sec_free_ready;
  jg_sector_t                        sec_free;
  logic                              claim_valid;
  logic                              claim_ready;
  logic                              claim_rel_gbuf;
  logic                              claim_rel_tag;
  logic                              sec_demand;
  logic            [      SectorW:0] free_count;
  logic            [      SectorW:0] claimed;
  logic            [      SectorW:0] available;
  logic                              sec_low;
  logic                              sec_crit;
  logic            [           31:0] free_head;
  jg_sector_t                        bump;

  // replacement
  logic            [            1:0] gen_evt_valid;
  jg_gen_evt_t                       gen_evt            [        2];
  logic                              tag_lookup;
  logic                              vic_valid;
  logic                              vic_ready;
  jg_tag_idx_t                       vic_idx;
  logic                              vic_need;

  // maintenance
  logic                              gbuf_mnt_valid;
  logic                              gbuf_mnt_ready;
  jg_mnt_req_t                       gbuf_mnt;
  logic                              gbuf_mnt_done;
  logic                              tag_mnt_valid;
  logic                              tag_mnt_ready;
  jg_mnt_req_t                       tag_mnt;
  logic                              tag_mnt_done;
  logic                              tag_mnt_err;
  logic                              stt_mnt_valid;
  logic                              stt_mnt_ready;
  jg_mnt_req_t                       stt_mnt;
  logic                              stt_mnt_done;
  logic                              sec_mnt_valid;
  logic                              sec_mnt_ready;
  jg_mnt_req_t                       sec_mnt;
  logic                              sec_mnt_done;

  // status
  logic                              gbuf_wr_held;
  logic            [     GbufIdxW:0] gbuf_dirty_count;
  logic            [  NumErrSrc-1:0] err_valid;
  jg_err_t                           err                [NumErrSrc];
  jg_stat_evt_t                      stat_trk;
  jg_stat_evt_t                      stat_gbuf;
  jg_stat_evt_t                      stat_tag;
  jg_stat_evt_t                      stat_stt;
  jg_stat_evt_t                      stat_mem;
  jg_stat_evt_t                      stat;
  logic            [Cfg.NumDcmp-1:0] dcmp_clk_en;
  logic            [Cfg.NumDcmp-1:0] dcmp_accept_valid;
  jg_gbuf_idx_t    [Cfg.NumDcmp-1:0] dcmp_accept_entry;
  logic            [ Cfg.NumCmp-1:0] cmp_clk_en;
  logic                              gen_clk_en;
  logic            [   NumClkEn-1:0] clk_en;
  logic            [            5:0] unit_busy;

  assign stat   = stat_trk | stat_gbuf | stat_tag | stat_stt | stat_mem;
  assign clk_en = {gen_clk_en, cmp_clk_en, dcmp_clk_en};

  jg_host_trk #(
      .Cfg(Cfg),
      .rd_req_t(jg_rd_req_t),
      .rd_rsp_t(jg_rd_rsp_t),
      .wr_req_t(jg_wr_req_t),
      .wr_rsp_t(jg_wr_rsp_t)
  ) u_host_trk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_awvalid_i(s_awvalid_i),
      .s_awready_o(s_awready_o),
      .s_awid_i(s_awid_i),
      .s_awaddr_i(s_awaddr_i),
      .s_awlen_i(s_awlen_i),
      .s_awsize_i(s_awsize_i),
      .s_awburst_i(s_awburst_i),
      .s_wvalid_i(s_wvalid_i),
      .s_wready_o(s_wready_o),
      .s_wdata_i(s_wdata_i),
      .s_wstrb_i(s_wstrb_i),
      .s_wlast_i(s_wlast_i),
      .s_bvalid_o(s_bvalid_o),
      .s_bready_i(s_bready_i),
      .s_bid_o(s_bid_o),
      .s_bresp_o(s_bresp_o),
      .s_arvalid_i(s_arvalid_i),
      .s_arready_o(s_arready_o),
      .s_arid_i(s_arid_i),
      .s_araddr_i(s_araddr_i),
      .s_arlen_i(s_arlen_i),
      .s_arsize_i(s_arsize_i),
      .s_arburst_i(s_arburst_i),
      .s_rvalid_o(s_rvalid_o),
      .s_rready_i(s_rready_i),
      .s_rid_o(s_rid_o),
      .s_rdata_o(s_rdata_o),
      .s_rresp_o(s_rresp_o),
      .s_rlast_o(s_rlast_o),
      .enable_i(regs.enable),
      .hold_i(trk_hold),
      .park_i(claim_hold),
      .rd_idle_o(trk_rd_idle),
      .wr_idle_o(trk_wr_idle),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o(rd_req),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i(rd_rsp),
      .rd_head_o(rd_head),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready),
      .wr_req_o(wr_req),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i(wr_rsp),
      .stat_o(stat_trk)
  );

  jg_gbuf #(
      .Cfg(Cfg),
      .rd_req_t(jg_rd_req_t),
      .rd_rsp_t(jg_rd_rsp_t),
      .wr_req_t(jg_wr_req_t),
      .wr_rsp_t(jg_wr_rsp_t),
      .fill_req_t(jg_fill_req_t),
      .fill_rsp_t(jg_fill_rsp_t),
      .line_t(jg_line_wr_t),
      .wb_job_t(jg_wb_job_t),
      .enc_rd_t(jg_gbuf_rd_req_t),
      .enc_rsp_t(jg_gbuf_rd_rsp_t),
      .ins_done_t(jg_ins_done_t),
      .mnt_t(jg_mnt_req_t)
  ) u_gbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i(rd_req),
      .rd_rsp_valid_o(rd_rsp_valid),
      .rd_rsp_ready_i(rd_rsp_ready),
      .rd_rsp_o(rd_rsp),
      .rd_head_i(rd_head),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i(wr_req),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o(wr_rsp),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_ready_i(fill_req_ready),
      .fill_req_o(fill_req),
      .fill_rsp_valid_i(fill_rsp_valid),
      .fill_rsp_ready_o(fill_rsp_ready),
      .fill_rsp_i(fill_rsp),
      .line_valid_i(line_valid),
      .line_ready_o(line_ready),
      .line_i(line),
      .accept_valid_i(dcmp_accept_valid),
      .accept_entry_i(dcmp_accept_entry),
      .wb_valid_o(wb_valid),
      .wb_ready_i(wb_ready),
      .wb_o(wb_job),
      .enc_rd_valid_i(enc_rd_valid),
      .enc_rd_ready_o(enc_rd_ready),
      .enc_rd_i(enc_rd),
      .enc_rsp_valid_o(enc_rsp_valid),
      .enc_rsp_o(enc_rsp),
      .ins_done_valid_i(ins_done_valid),
      .ins_done_i(ins_done),
      .claim_valid_o(claim_valid),
      .claim_ready_i(claim_ready),
      .claim_stop_i(trk_hold),
      .claim_rel_o(claim_rel_gbuf),
      .mnt_valid_i(gbuf_mnt_valid),
      .mnt_ready_o(gbuf_mnt_ready),
      .mnt_i(gbuf_mnt),
      .mnt_done_o(gbuf_mnt_done),
      .wr_held_o(gbuf_wr_held),
      .dirty_count_o(gbuf_dirty_count),
      .busy_o(unit_busy[0]),
      .stat_o(stat_gbuf),
      .err_valid_o(err_valid[0]),
      .err_o(err[0])
  );

  jg_tag #(
      .Cfg(Cfg),
      .fill_req_t(jg_fill_req_t),
      .fill_rsp_t(jg_fill_rsp_t),
      .dcmp_job_t(jg_dcmp_job_t),
      .dcmp_done_t(jg_dcmp_done_t),
      .ins_t(jg_ins_req_t),
      .obuf_req_t(jg_obuf_rd_req_t),
      .ins_done_t(jg_ins_done_t),
      .sba_wr_t(jg_sba_wr_t),
      .stt_req_t(jg_stt_req_t),
      .stt_rsp_t(jg_stt_rsp_t),
      .xfer_req_t(jg_xfer_req_t),
      .xfer_rsp_t(jg_xfer_rsp_t),
      .gen_evt_t(jg_gen_evt_t),
      .mnt_t(jg_mnt_req_t)
  ) u_tag (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .fill_req_valid_i(fill_req_valid),
      .fill_req_ready_o(fill_req_ready),
      .fill_req_i(fill_req),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_ready_i(fill_rsp_ready),
      .fill_rsp_o(fill_rsp),
      .dcmp_job_valid_o(dcmp_job_valid),
      .dcmp_job_ready_i(dcmp_job_ready),
      .dcmp_job_o(dcmp_job),
      .dcmp_done_valid_i(dcmp_done_valid),
      .dcmp_done_ready_o(dcmp_done_ready),
      .dcmp_done_i(dcmp_done),
      .ins_valid_i(ins_valid),
      .ins_ready_o(ins_ready),
      .ins_i(ins),
      .obuf_rd_valid_o(obuf_rd_valid),
      .obuf_rd_ready_i(obuf_rd_ready),
      .obuf_rd_o(obuf_rd),
      .obuf_rsp_valid_i(obuf_rsp_valid),
      .obuf_rsp_data_i(obuf_rsp_data),
      .release_valid_o(release_valid),
      .release_eng_o(release_eng),
      .ins_done_valid_o(ins_done_valid),
      .ins_done_o(ins_done),
      .sba_wr_valid_o(sba_iw_valid),
      .sba_wr_ready_i(sba_iw_ready),
      .sba_wr_o(sba_iw),
      .sb_free_valid_i(sb_free_valid),
      .sb_free_ready_o(sb_free_ready),
      .sb_free_ptr_i(sb_free_ptr),
      .sb_ret_valid_o(sb_ret_valid),
      .sb_ret_ready_i(sb_ret_ready),
      .sb_ret_ptr_o(sb_ret_ptr),
      .sb_free_count_i(sb_free_count),
      .stt_req_valid_o(stt_req_valid),
      .stt_req_ready_i(stt_req_ready),
      .stt_req_o(stt_req),
      .stt_rsp_valid_i(stt_rsp_valid),
      .stt_rsp_ready_o(stt_rsp_ready),
      .stt_rsp_i(stt_rsp),
      .gather_valid_o(gather_valid),
      .gather_ready_i(gather_ready),
      .gather_o(gather),
      .gather_done_valid_i(gather_done_valid),
      .gather_done_i(gather_done),
      .scatter_valid_o(scatter_valid),
      .scatter_ready_i(scatter_ready),
      .scatter_o(scatter),
      .scatter_done_valid_i(scatter_done_valid),
      .scatter_done_i(scatter_done),
      .sec_alloc_valid_i(sec_alloc_valid),
      .sec_alloc_ready_o(sec_alloc_ready),
      .sec_alloc_i(sec_alloc),
      .sec_free_valid_o(sec_free_valid),
      .sec_free_ready_i(sec_free_ready),
      .sec_free_o(sec_free),
      .claim_rel_o(claim_rel_tag),
      .demand_i(sec_demand),
      .gen_evt_valid_o(gen_evt_valid),
      .gen_evt_o(gen_evt),
      .lookup_o(tag_lookup),
      .vic_valid_i(vic_valid),
      .vic_ready_o(vic_ready),
      .vic_idx_i(vic_idx),
      .vic_need_o(vic_need),
      .mnt_valid_i(tag_mnt_valid),
      .mnt_ready_o(tag_mnt_ready),
      .mnt_i(tag_mnt),
      .mnt_done_o(tag_mnt_done),
      .mnt_err_o(tag_mnt_err),
      .busy_o(unit_busy[1]),
      .stat_o(stat_tag),
      .err_valid_o(err_valid[1]),
      .err_o(err[1])
  );

  jg_gen #(
      .Cfg  (Cfg),
      .evt_t(jg_gen_evt_t)
  ) u_gen (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cg_force_i(regs.cg_force),
      .gen_period_i(regs.gen_period),
      .evt_valid_i(gen_evt_valid),
      .evt_i(gen_evt),
      .lookup_i(tag_lookup),
      .vic_valid_o(vic_valid),
      .vic_ready_i(vic_ready),
      .vic_idx_o(vic_idx),
      .vic_need_i(vic_need),
      .clk_en_o(gen_clk_en)
  );

  jg_dcmp #(
      .Cfg(Cfg),
      .job_t(jg_dcmp_job_t),
      .done_t(jg_dcmp_done_t),
      .line_t(jg_line_wr_t),
      .sba_addr_t(jg_sba_addr_t)
  ) u_dcmp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cg_force_i(regs.cg_force),
      .job_valid_i(dcmp_job_valid),
      .job_ready_o(dcmp_job_ready),
      .job_i(dcmp_job),
      .sba_rd_valid_o(sba_dr_valid),
      .sba_rd_ready_i(sba_dr_ready),
      .sba_rd_addr_o(sba_dr_addr),
      .sba_rd_rsp_valid_i(sba_dr_rsp_valid),
      .sba_rd_rsp_data_i(sba_dr_rsp_data),
      .line_valid_o(line_valid),
      .line_ready_i(line_ready),
      .line_o(line),
      .done_valid_o(dcmp_done_valid),
      .done_ready_i(dcmp_done_ready),
      .done_o(dcmp_done),
      .accept_valid_o(dcmp_accept_valid),
      .accept_entry_o(dcmp_accept_entry),
      .clk_en_o(dcmp_clk_en)
  );

  jg_cmp #(
      .Cfg(Cfg),
      .job_t(jg_wb_job_t),
      .ins_t(jg_ins_req_t),
      .rd_req_t(jg_gbuf_rd_req_t),
      .rd_rsp_t(jg_gbuf_rd_rsp_t),
      .obuf_req_t(jg_obuf_rd_req_t)
  ) u_cmp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cg_force_i(regs.cg_force),
      .job_valid_i(wb_valid),
      .job_ready_o(wb_ready),
      .job_i(wb_job),
      .gbuf_rd_valid_o(enc_rd_valid),
      .gbuf_rd_ready_i(enc_rd_ready),
      .gbuf_rd_o(enc_rd),
      .gbuf_rd_rsp_valid_i(enc_rsp_valid),
      .gbuf_rd_rsp_i(enc_rsp),
      .ins_valid_o(ins_valid),
      .ins_ready_i(ins_ready),
      .ins_o(ins),
      .obuf_rd_valid_i(obuf_rd_valid),
      .obuf_rd_ready_o(obuf_rd_ready),
      .obuf_rd_i(obuf_rd),
      .obuf_rsp_valid_o(obuf_rsp_valid),
      .obuf_rsp_data_o(obuf_rsp_data),
      .release_valid_i(release_valid),
      .release_eng_i(release_eng),
      .clk_en_o(cmp_clk_en)
  );

  jg_sba #(
      .Cfg(Cfg),
      .addr_t(jg_sba_addr_t),
      .wr_t(jg_sba_wr_t)
  ) u_sba (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gw_valid_i(sba_gw_valid),
      .gw_ready_o(sba_gw_ready),
      .gw_i(sba_gw),
      .iw_valid_i(sba_iw_valid),
      .iw_ready_o(sba_iw_ready),
      .iw_i(sba_iw),
      .dr_valid_i(sba_dr_valid),
      .dr_ready_o(sba_dr_ready),
      .dr_addr_i(sba_dr_addr),
      .dr_rsp_valid_o(sba_dr_rsp_valid),
      .dr_rsp_data_o(sba_dr_rsp_data),
      .sr_valid_i(sba_sr_valid),
      .sr_ready_o(sba_sr_ready),
      .sr_addr_i(sba_sr_addr),
      .sr_rsp_valid_o(sba_sr_rsp_valid),
      .sr_rsp_data_o(sba_sr_rsp_data),
      .free_valid_o(sb_free_valid),
      .free_ready_i(sb_free_ready),
      .free_ptr_o(sb_free_ptr),
      .ret_valid_i(sb_ret_valid),
      .ret_ready_o(sb_ret_ready),
      .ret_ptr_i(sb_ret_ptr),
      .free_count_o(sb_free_count),
      .pool_reset_i(sba_pool_reset),
      .busy_o(unit_busy[2])
  );

  jg_stt #(
      .Cfg(Cfg),
      .req_t(jg_stt_req_t),
      .rsp_t(jg_stt_rsp_t),
      .mreq_t(jg_mreq_t),
      .mwdata_t(jg_mwdata_t),
      .mrdata_t(jg_mrdata_t),
      .mnt_t(jg_mnt_req_t)
  ) u_stt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .req_valid_i(stt_req_valid),
      .req_ready_o(stt_req_ready),
      .req_i(stt_req),
      .rsp_valid_o(stt_rsp_valid),
      .rsp_ready_i(stt_rsp_ready),
      .rsp_o(stt_rsp),
      .mreq_valid_o(stt_mreq_valid),
      .mreq_ready_i(stt_mreq_ready),
      .mreq_o(stt_mreq),
      .mw_valid_o(stt_mw_valid),
      .mw_ready_i(stt_mw_ready),
      .mw_o(stt_mw),
      .mr_valid_i(stt_mr_valid),
      .mr_ready_o(stt_mr_ready),
      .mr_i(stt_mr),
      .mb_valid_i(stt_mb_valid),
      .mb_err_i(stt_mb_err),
      .mnt_valid_i(stt_mnt_valid),
      .mnt_ready_o(stt_mnt_ready),
      .mnt_i(stt_mnt),
      .mnt_done_o(stt_mnt_done),
      .busy_o(unit_busy[3]),
      .stat_o(stat_stt),
      .err_valid_o(err_valid[2]),
      .err_o(err[2])
  );

  jg_sec #(
      .Cfg(Cfg),
      .mreq_t(jg_mreq_t),
      .mwdata_t(jg_mwdata_t),
      .mrdata_t(jg_mrdata_t),
      .mnt_t(jg_mnt_req_t)
  ) u_sec (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .alloc_valid_o(sec_alloc_valid),
      .alloc_ready_i(sec_alloc_ready),
      .alloc_sector_o(sec_alloc),
      .free_valid_i(sec_free_valid),
      .free_ready_o(sec_free_ready),
      .free_sector_i(sec_free),
      .claim_hold_i(claim_hold),
      .claim_valid_i(claim_valid),
      .claim_ready_o(claim_ready),
      .claim_rel_gbuf_i(claim_rel_gbuf),
      .claim_rel_tag_i(claim_rel_tag),
      .demand_o(sec_demand),
      .mreq_valid_o(lst_mreq_valid),
      .mreq_ready_i(lst_mreq_ready),
      .mreq_o(lst_mreq),
      .mw_valid_o(lst_mw_valid),
      .mw_ready_i(lst_mw_ready),
      .mw_o(lst_mw),
      .mr_valid_i(lst_mr_valid),
      .mr_ready_o(lst_mr_ready),
      .mr_i(lst_mr),
      .mb_valid_i(lst_mb_valid),
      .mb_err_i(lst_mb_err),
      .mnt_valid_i(sec_mnt_valid),
      .mnt_ready_o(sec_mnt_ready),
      .mnt_i(sec_mnt),
      .mnt_done_o(sec_mnt_done),
      .free_count_o(free_count),
      .claimed_o(claimed),
      .available_o(available),
      .free_head_o(free_head),
      .bump_o(bump),
      .low_o(sec_low),
      .crit_o(sec_crit),
      .busy_o(unit_busy[4]),
      .err_valid_o(err_valid[3]),
      .err_o(err[3])
  );

  jg_mem #(
      .Cfg(Cfg),
      .mreq_t(jg_mreq_t),
      .mwdata_t(jg_mwdata_t),
      .mrdata_t(jg_mrdata_t),
      .xfer_req_t(jg_xfer_req_t),
      .xfer_rsp_t(jg_xfer_rsp_t),
      .sba_addr_t(jg_sba_addr_t),
      .sba_wr_t(jg_sba_wr_t)
  ) u_mem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .m_awvalid_o(m_awvalid_o),
      .m_awready_i(m_awready_i),
      .m_awid_o(m_awid_o),
      .m_awaddr_o(m_awaddr_o),
      .m_awlen_o(m_awlen_o),
      .m_awsize_o(m_awsize_o),
      .m_awburst_o(m_awburst_o),
      .m_wvalid_o(m_wvalid_o),
      .m_wready_i(m_wready_i),
      .m_wdata_o(m_wdata_o),
      .m_wstrb_o(m_wstrb_o),
      .m_wlast_o(m_wlast_o),
      .m_bvalid_i(m_bvalid_i),
      .m_bready_o(m_bready_o),
      .m_bid_i(m_bid_i),
      .m_bresp_i(m_bresp_i),
      .m_arvalid_o(m_arvalid_o),
      .m_arready_i(m_arready_i),
      .m_arid_o(m_arid_o),
      .m_araddr_o(m_araddr_o),
      .m_arlen_o(m_arlen_o),
      .m_arsize_o(m_arsize_o),
      .m_arburst_o(m_arburst_o),
      .m_rvalid_i(m_rvalid_i),
      .m_rready_o(m_rready_o),
      .m_rid_i(m_rid_i),
      .m_rdata_i(m_rdata_i),
      .m_rresp_i(m_rresp_i),
      .m_rlast_i(m_rlast_i),
      .stt_mreq_valid_i(stt_mreq_valid),
      .stt_mreq_ready_o(stt_mreq_ready),
      .stt_mreq_i(stt_mreq),
      .stt_mw_valid_i(stt_mw_valid),
      .stt_mw_ready_o(stt_mw_ready),
      .stt_mw_i(stt_mw),
      .stt_mr_valid_o(stt_mr_valid),
      .stt_mr_ready_i(stt_mr_ready),
      .stt_mr_o(stt_mr),
      .stt_mb_valid_o(stt_mb_valid),
      .stt_mb_err_o(stt_mb_err),
      .lst_mreq_valid_i(lst_mreq_valid),
      .lst_mreq_ready_o(lst_mreq_ready),
      .lst_mreq_i(lst_mreq),
      .lst_mw_valid_i(lst_mw_valid),
      .lst_mw_ready_o(lst_mw_ready),
      .lst_mw_i(lst_mw),
      .lst_mr_valid_o(lst_mr_valid),
      .lst_mr_ready_i(lst_mr_ready),
      .lst_mr_o(lst_mr),
      .lst_mb_valid_o(lst_mb_valid),
      .lst_mb_err_o(lst_mb_err),
      .gather_valid_i(gather_valid),
      .gather_ready_o(gather_ready),
      .gather_i(gather),
      .gather_done_valid_o(gather_done_valid),
      .gather_done_o(gather_done),
      .sba_gw_valid_o(sba_gw_valid),
      .sba_gw_ready_i(sba_gw_ready),
      .sba_gw_o(sba_gw),
      .scatter_valid_i(scatter_valid),
      .scatter_ready_o(scatter_ready),
      .scatter_i(scatter),
      .scatter_done_valid_o(scatter_done_valid),
      .scatter_done_o(scatter_done),
      .sba_sr_valid_o(sba_sr_valid),
      .sba_sr_ready_i(sba_sr_ready),
      .sba_sr_addr_o(sba_sr_addr),
      .sba_sr_rsp_valid_i(sba_sr_rsp_valid),
      .sba_sr_rsp_data_i(sba_sr_rsp_data),
      .busy_o(unit_busy[5]),
      .stat_o(stat_mem),
      .err_valid_o(err_valid[4]),
      .err_o(err[4])
  );

  jg_ctl #(
      .Cfg(Cfg),
      .NumErrSrc(NumErrSrc),
      .NumClkEn(NumClkEn),
      .mnt_t(jg_mnt_req_t)
  ) u_ctl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .irq_o(irq_o),
      .regs_o(regs),
      .trk_hold_o(trk_hold),
      .claim_hold_o(claim_hold),
      .trk_rd_idle_i(trk_rd_idle),
      .trk_wr_idle_i(trk_wr_idle),
      .gbuf_wr_held_i(gbuf_wr_held),
      .gbuf_dirty_count_i(gbuf_dirty_count),
      .gbuf_mnt_valid_o(gbuf_mnt_valid),
      .gbuf_mnt_ready_i(gbuf_mnt_ready),
      .gbuf_mnt_o(gbuf_mnt),
      .gbuf_mnt_done_i(gbuf_mnt_done),
      .tag_mnt_valid_o(tag_mnt_valid),
      .tag_mnt_ready_i(tag_mnt_ready),
      .tag_mnt_o(tag_mnt),
      .tag_mnt_done_i(tag_mnt_done),
      .tag_mnt_err_i(tag_mnt_err),
      .stt_mnt_valid_o(stt_mnt_valid),
      .stt_mnt_ready_i(stt_mnt_ready),
      .stt_mnt_o(stt_mnt),
      .stt_mnt_done_i(stt_mnt_done),
      .sec_mnt_valid_o(sec_mnt_valid),
      .sec_mnt_ready_i(sec_mnt_ready),
      .sec_mnt_o(sec_mnt),
      .sec_mnt_done_i(sec_mnt_done),
      .sba_pool_reset_o(sba_pool_reset),
      .free_count_i(free_count),
      .claimed_i(claimed),
      .available_i(available),
      .sec_low_i(sec_low),
      .sec_crit_i(sec_crit),
      .free_head_i(free_head),
      .bump_i(bump),
      .err_valid_i(err_valid),
      .err_i(err),
      .stat_i(stat),
      .clk_en_i(clk_en),
      .busy_i(unit_busy)
  );

endmodule
