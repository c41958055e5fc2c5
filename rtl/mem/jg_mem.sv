module jg_mem
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type mreq_t = jg_mreq_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter type mrdata_t = jg_mrdata_t,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    parameter type sba_addr_t = jg_sba_addr_t,
    parameter type sba_wr_t = jg_sba_wr_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // AXI4 master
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
    // translation table lines
    input  logic                         stt_mreq_valid_i,
    output logic                         stt_mreq_ready_o,
    input  mreq_t                        stt_mreq_i,
    input  logic                         stt_mw_valid_i,
    output logic                         stt_mw_ready_o,
    input  mwdata_t                      stt_mw_i,
    output logic                         stt_mr_valid_o,
    input  logic                         stt_mr_ready_i,
    output mrdata_t                      stt_mr_o,
    output logic                         stt_mb_valid_o,
    output logic                         stt_mb_err_o,
    // list sectors
    input  logic                         lst_mreq_valid_i,
    output logic                         lst_mreq_ready_o,
    input  mreq_t                        lst_mreq_i,
    input  logic                         lst_mw_valid_i,
    output logic                         lst_mw_ready_o,
    input  mwdata_t                      lst_mw_i,
    output logic                         lst_mr_valid_o,
    input  logic                         lst_mr_ready_i,
    output mrdata_t                      lst_mr_o,
    output logic                         lst_mb_valid_o,
    output logic                         lst_mb_err_o,
    // gather into sub-blocks
    input  logic                         gather_valid_i,
    output logic                         gather_ready_o,
    input  xfer_req_t                    gather_i,
    output logic                         gather_done_valid_o,
    output xfer_rsp_t                    gather_done_o,
    output logic                         sba_gw_valid_o,
    input  logic                         sba_gw_ready_i,
    output sba_wr_t                      sba_gw_o,
    // scatter from sub-blocks
    input  logic                         scatter_valid_i,
    output logic                         scatter_ready_o,
    input  xfer_req_t                    scatter_i,
    output logic                         scatter_done_valid_o,
    output xfer_rsp_t                    scatter_done_o,
    output logic                         sba_sr_valid_o,
    input  logic                         sba_sr_ready_i,
    output sba_addr_t                    sba_sr_addr_o,
    input  logic                         sba_sr_rsp_valid_i,
    input  jg_data_t                     sba_sr_rsp_data_i,
    // status
    output logic                         busy_o,
    output jg_stat_evt_t                 stat_o,
    output logic                         err_valid_o,
    output jg_err_t                      err_o
);

  localparam int unsigned NumRdCls = 3;
  localparam int unsigned NumWrCls = 3;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned SttRdTrack = 8;
  localparam int unsigned LstRdTrack = 2;
  localparam int unsigned GatherTrack = 16;
  localparam int unsigned SttWrTrack = 8;
  localparam int unsigned LstWrTrack = 2;
  localparam int unsigned ScatterTrack = 8;
  localparam int unsigned GatherJobs = 4;
  localparam int unsigned ScatterJobs = 2;
  localparam int unsigned GatherJobW = $clog2(GatherJobs);
  localparam int unsigned ScatterJobW = $clog2(ScatterJobs);

  // request queues and data buffers of the table and list clients
  logic                    stt_q_valid;
  mreq_t                   stt_q_head;
  logic                    stt_wbuf_valid;
  jg_data_t                stt_wbuf_data;
  logic                    stt_wbuf_pop;
  logic                    stt_rbuf_push;
  logic                    lst_q_valid;
  mreq_t                   lst_q_head;
  logic                    lst_wbuf_valid;
  jg_data_t                lst_wbuf_data;
  logic                    lst_wbuf_pop;
  logic                    lst_rbuf_push;
  logic                    r_err;
  logic     [NumRdCls-1:0] rd_cand;
  logic     [NumWrCls-1:0] wr_cand;
  logic     [NumRdCls-1:0] rd_track_push;
  logic     [NumWrCls-1:0] wr_track_push;
  logic                    rd_track_full  [NumRdCls];
  logic                    wr_track_full  [NumWrCls];

  jg_mem_client #(
      .ReqDepth(ReqDepth),
      .RbufDepth(8),
      .WbufDepth(2),
      .mreq_t(mreq_t),
      .mwdata_t(mwdata_t),
      .mrdata_t(mrdata_t)
  ) u_stt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mreq_valid_i(stt_mreq_valid_i),
      .mreq_ready_o(stt_mreq_ready_o),
      .mreq_i(stt_mreq_i),
      .mw_valid_i(stt_mw_valid_i),
      .mw_ready_o(stt_mw_ready_o),
      .mw_i(stt_mw_i),
      .mr_valid_o(stt_mr_valid_o),
      .mr_ready_i(stt_mr_ready_i),
      .mr_o(stt_mr_o),
      .head_valid_o(stt_q_valid),
      .head_o(stt_q_head),
      .rd_full_i(rd_track_full[0]),
      .wr_full_i(wr_track_full[0]),
      .rd_cand_o(rd_cand[0]),
      .wr_cand_o(wr_cand[0]),
      .rd_issue_i(rd_track_push[0]),
      .wr_issue_i(wr_track_push[0]),
      .wbuf_valid_o(stt_wbuf_valid),
      .wbuf_data_o(stt_wbuf_data),
      .wbuf_pop_i(stt_wbuf_pop),
      .r_push_i(stt_rbuf_push),
      .r_data_i(m_rdata_i),
      .r_last_i(m_rlast_i),
      .r_err_i(r_err)
  );

  jg_mem_client #(
      .ReqDepth(ReqDepth),
      .RbufDepth(4),
      .WbufDepth(4),
      .mreq_t(mreq_t),
      .mwdata_t(mwdata_t),
      .mrdata_t(mrdata_t)
  ) u_lst (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mreq_valid_i(lst_mreq_valid_i),
      .mreq_ready_o(lst_mreq_ready_o),
      .mreq_i(lst_mreq_i),
      .mw_valid_i(lst_mw_valid_i),
      .mw_ready_o(lst_mw_ready_o),
      .mw_i(lst_mw_i),
      .mr_valid_o(lst_mr_valid_o),
      .mr_ready_i(lst_mr_ready_i),
      .mr_o(lst_mr_o),
      .head_valid_o(lst_q_valid),
      .head_o(lst_q_head),
      .rd_full_i(rd_track_full[1]),
      .wr_full_i(wr_track_full[1]),
      .rd_cand_o(rd_cand[1]),
      .wr_cand_o(wr_cand[1]),
      .rd_issue_i(rd_track_push[1]),
      .wr_issue_i(wr_track_push[1]),
      .wbuf_valid_o(lst_wbuf_valid),
      .wbuf_data_o(lst_wbuf_data),
      .wbuf_pop_i(lst_wbuf_pop),
      .r_push_i(lst_rbuf_push),
      .r_data_i(m_rdata_i),
      .r_last_i(m_rlast_i),
      .r_err_i(r_err)
  );

  // gather and scatter engines
  logic                         gather_burst_valid;
  logic                         gather_burst_issue;
  jg_sector_t                   gather_burst_sector;
  logic       [            1:0] gather_burst_beats_m1;
  logic       [ GatherJobW-1:0] gather_burst_job;
  logic       [            3:0] gather_burst_first;
  logic                         gather_beat_valid;
  logic       [ GatherJobW-1:0] gather_beat_job;
  logic       [            3:0] gather_beat_idx;
  logic                         gather_r_ready;
  logic                         gather_busy;
  logic                         scatter_burst_valid;
  logic                         scatter_burst_issue;
  jg_sector_t                   scatter_burst_sector;
  logic       [            1:0] scatter_burst_beats_m1;
  logic       [ScatterJobW-1:0] scatter_burst_job;
  logic                         scatter_wbeat_valid;
  logic                         scatter_wbeat_pop;
  jg_data_t                     scatter_wbeat_data;
  logic                         scatter_bresp_valid;
  logic       [ScatterJobW-1:0] scatter_bresp_job;
  logic                         scatter_busy;
  logic                         b_err;

  // jobs enter through skid buffers, so their readies come from flops
  logic                         gather_job_valid;
  logic                         gather_job_ready;
  xfer_req_t                    gather_job;
  logic                         scatter_job_valid;
  logic                         scatter_job_ready;
  xfer_req_t                    scatter_job;

  jg_skid #(
      .T(xfer_req_t)
  ) u_gather_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(gather_valid_i),
      .in_ready_o(gather_ready_o),
      .in_data_i(gather_i),
      .out_valid_o(gather_job_valid),
      .out_ready_i(gather_job_ready),
      .out_data_o(gather_job)
  );

  jg_skid #(
      .T(xfer_req_t)
  ) u_scatter_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(scatter_valid_i),
      .in_ready_o(scatter_ready_o),
      .in_data_i(scatter_i),
      .out_valid_o(scatter_job_valid),
      .out_ready_i(scatter_job_ready),
      .out_data_o(scatter_job)
  );

  jg_mem_gather #(
      .NumJobs(GatherJobs),
      .BufDepth(8),
      .xfer_req_t(xfer_req_t),
      .xfer_rsp_t(xfer_rsp_t),
      .sba_wr_t(sba_wr_t)
  ) u_gather (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gather_valid_i(gather_job_valid),
      .gather_ready_o(gather_job_ready),
      .gather_i(gather_job),
      .done_valid_o(gather_done_valid_o),
      .done_o(gather_done_o),
      .burst_valid_o(gather_burst_valid),
      .burst_issue_i(gather_burst_issue),
      .burst_sector_o(gather_burst_sector),
      .burst_beats_m1_o(gather_burst_beats_m1),
      .burst_job_o(gather_burst_job),
      .burst_first_o(gather_burst_first),
      .beat_valid_i(gather_beat_valid),
      .beat_data_i(m_rdata_i),
      .beat_err_i(r_err),
      .beat_job_i(gather_beat_job),
      .beat_idx_i(gather_beat_idx),
      .buf_ready_o(gather_r_ready),
      .sba_gw_valid_o(sba_gw_valid_o),
      .sba_gw_ready_i(sba_gw_ready_i),
      .sba_gw_o(sba_gw_o),
      .busy_o(gather_busy)
  );

  jg_mem_scatter #(
      .NumJobs(ScatterJobs),
      .BufDepth(8),
      .xfer_req_t(xfer_req_t),
      .xfer_rsp_t(xfer_rsp_t),
      .sba_addr_t(sba_addr_t)
  ) u_scatter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .scatter_valid_i(scatter_job_valid),
      .scatter_ready_o(scatter_job_ready),
      .scatter_i(scatter_job),
      .done_valid_o(scatter_done_valid_o),
      .done_o(scatter_done_o),
      .sba_sr_valid_o(sba_sr_valid_o),
      .sba_sr_ready_i(sba_sr_ready_i),
      .sba_sr_addr_o(sba_sr_addr_o),
      .sba_sr_rsp_valid_i(sba_sr_rsp_valid_i),
      .sba_sr_rsp_data_i(sba_sr_rsp_data_i),
      .burst_valid_o(scatter_burst_valid),
      .burst_issue_i(scatter_burst_issue),
      .burst_sector_o(scatter_burst_sector),
      .burst_beats_m1_o(scatter_burst_beats_m1),
      .burst_job_o(scatter_burst_job),
      .wbeat_valid_o(scatter_wbeat_valid),
      .wbeat_pop_i(scatter_wbeat_pop),
      .wbeat_data_o(scatter_wbeat_data),
      .bresp_valid_i(scatter_bresp_valid),
      .bresp_err_i(b_err),
      .bresp_job_i(scatter_bresp_job),
      .busy_o(scatter_busy)
  );

  // candidates of each channel
  logic       [NumRdCls-1:0] rd_hazard;
  logic       [NumRdCls-1:0] rd_req;
  logic       [         1:0] rd_gnt_idx;
  jg_sector_t                rd_sector  [NumRdCls];
  addr_beat_t                rd_burst   [NumRdCls];
  logic                      rd_issue;
  logic       [NumWrCls-1:0] wr_hazard;
  logic       [NumWrCls-1:0] wr_req;
  jg_sector_t                wr_sector  [NumWrCls];
  addr_beat_t                wr_burst   [NumWrCls];

  assign rd_cand[2] = gather_burst_valid && !rd_track_full[2];
  assign wr_cand[2] = scatter_burst_valid && !wr_track_full[2];

  assign rd_sector[0] = stt_q_head.addr[DramAddrW-1:8];
  assign rd_sector[1] = lst_q_head.addr[DramAddrW-1:8];
  assign rd_sector[2] = gather_burst_sector;

  assign rd_burst[0] = '{
          id: DramIdW'(ClsStt),
          addr: stt_q_head.addr,
          beats_m1: stt_q_head.beats_m1
      };
  assign rd_burst[1] = '{
          id: DramIdW'(ClsLst),
          addr: lst_q_head.addr,
          beats_m1: lst_q_head.beats_m1
      };
  assign rd_burst[2] = '{
          id: DramIdW'(ClsGather),
          addr: {gather_burst_sector, 8'h00},
          beats_m1: gather_burst_beats_m1
      };

  assign wr_sector[0] = stt_q_head.addr[DramAddrW-1:8];
  assign wr_sector[1] = lst_q_head.addr[DramAddrW-1:8];
  assign wr_sector[2] = scatter_burst_sector;

  assign wr_burst[0] = '{
          id: DramIdW'(ClsStt),
          addr: stt_q_head.addr,
          beats_m1: stt_q_head.beats_m1
      };
  assign wr_burst[1] = '{
          id: DramIdW'(ClsLst),
          addr: lst_q_head.addr,
          beats_m1: lst_q_head.beats_m1
      };
  assign wr_burst[2] = '{
          id: DramIdW'(ClsScatter),
          addr: {scatter_burst_sector, 8'h00},
          beats_m1: scatter_burst_beats_m1
      };

  // in-flight trackers
  logic       [   NumRdCls-1:0] rd_track_pop;
  logic       [   NumWrCls-1:0] wr_track_pop;
  logic       [ GatherJobW-1:0] gather_head_job;
  logic       [            3:0] gather_head_first;
  jg_sector_t                   stt_wr_head_sector;
  logic       [            1:0] stt_wr_head_info;
  jg_sector_t                   lst_wr_head_sector;
  logic       [            1:0] lst_wr_head_info;
  jg_sector_t                   scatter_head_sector;
  logic       [ScatterJobW-1:0] scatter_head_job;

  jg_mem_hazard #(
      .SttRdTrack  (SttRdTrack),
      .LstRdTrack  (LstRdTrack),
      .GatherTrack (GatherTrack),
      .SttWrTrack  (SttWrTrack),
      .LstWrTrack  (LstWrTrack),
      .ScatterTrack(ScatterTrack),
      .GatherJobW  (GatherJobW),
      .ScatterJobW (ScatterJobW)
  ) u_hazard (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_sector_i(rd_sector),
      .rd_push_i(rd_track_push),
      .rd_pop_i(rd_track_pop),
      .wr_sector_i(wr_sector),
      .wr_push_i(wr_track_push),
      .wr_pop_i(wr_track_pop),
      .gather_job_i(gather_burst_job),
      .gather_first_i(gather_burst_first),
      .stt_offset_i(stt_q_head.addr[7:6]),
      .lst_offset_i(lst_q_head.addr[7:6]),
      .scatter_job_i(scatter_burst_job),
      .rd_full_o(rd_track_full),
      .wr_full_o(wr_track_full),
      .rd_hazard_o(rd_hazard),
      .wr_hazard_o(wr_hazard),
      .gather_head_job_o(gather_head_job),
      .gather_head_first_o(gather_head_first),
      .stt_wr_head_sector_o(stt_wr_head_sector),
      .stt_wr_head_offset_o(stt_wr_head_info),
      .lst_wr_head_sector_o(lst_wr_head_sector),
      .lst_wr_head_offset_o(lst_wr_head_info),
      .scatter_head_sector_o(scatter_head_sector),
      .scatter_head_job_o(scatter_head_job)
  );

  assign rd_req = rd_cand & ~rd_hazard;
  assign wr_req = wr_cand & ~wr_hazard;
  assign gather_burst_issue = rd_track_push[2];
  assign scatter_burst_issue = wr_track_push[2];

  // R and B are ready from the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // AXI read and write channels
  logic         r_fire;
  logic   [1:0] gather_beat;
  logic         rd_busy;
  logic         w_fire;
  logic         b_fire;
  class_e       b_cls;
  logic         wr_busy;

  jg_mem_rd #(
      .Cfg(Cfg),
      .NumCls(NumRdCls)
  ) u_rd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active_q),
      .req_i(rd_req),
      .burst_i(rd_burst),
      .issue_o(rd_issue),
      .push_o(rd_track_push),
      .gnt_idx_o(rd_gnt_idx),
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
      .m_rresp_i(m_rresp_i),
      .m_rlast_i(m_rlast_i),
      .gather_ready_i(gather_r_ready),
      .r_fire_o(r_fire),
      .r_err_o(r_err),
      .stt_push_o(stt_rbuf_push),
      .lst_push_o(lst_rbuf_push),
      .gather_push_o(gather_beat_valid),
      .gather_beat_o(gather_beat),
      .pop_o(rd_track_pop),
      .busy_o(rd_busy)
  );

  assign gather_beat_job = gather_head_job;
  assign gather_beat_idx = gather_head_first + 4'(gather_beat);

  jg_mem_wr #(
      .Cfg(Cfg),
      .NumCls(NumWrCls),
      .NumRdCls(NumRdCls)
  ) u_wr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active_q),
      .req_i(wr_req),
      .sector_i(wr_sector),
      .burst_i(wr_burst),
      .rd_cand_i(rd_cand),
      .rd_sector_i(rd_sector),
      .push_o(wr_track_push),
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
      .stt_valid_i(stt_wbuf_valid),
      .stt_data_i(stt_wbuf_data),
      .stt_pop_o(stt_wbuf_pop),
      .lst_valid_i(lst_wbuf_valid),
      .lst_data_i(lst_wbuf_data),
      .lst_pop_o(lst_wbuf_pop),
      .scatter_valid_i(scatter_wbeat_valid),
      .scatter_data_i(scatter_wbeat_data),
      .scatter_pop_o(scatter_wbeat_pop),
      .w_fire_o(w_fire),
      .b_fire_o(b_fire),
      .b_err_o(b_err),
      .b_cls_o(b_cls),
      .pop_o(wr_track_pop),
      .busy_o(wr_busy)
  );

  assign scatter_bresp_valid = wr_track_pop[2];

  // write responses to the clients leave from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stt_mb_valid_o <= 1'b0;
      stt_mb_err_o   <= 1'b0;
      lst_mb_valid_o <= 1'b0;
      lst_mb_err_o   <= 1'b0;
    end else begin
      stt_mb_valid_o <= wr_track_pop[0];
      stt_mb_err_o   <= b_err;
      lst_mb_valid_o <= wr_track_pop[1];
      lst_mb_err_o   <= b_err;
    end
  end
  assign scatter_bresp_job = scatter_head_job;

  // write errors are reported here, read errors by the client that asked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      err_valid_o <= b_fire && b_err;
      err_o.code  <= ErrDramWrite;
      case (b_cls)
        ClsStt:  err_o.addr <= (DramAddrW + 1)'({stt_wr_head_sector, stt_wr_head_info, 6'h00});
        ClsLst:  err_o.addr <= (DramAddrW + 1)'({lst_wr_head_sector, lst_wr_head_info, 6'h00});
        default: err_o.addr <= (DramAddrW + 1)'({scatter_head_sector, 8'h00});
      endcase
    end
  end


  logic unused_bits;
  assign unused_bits = ^{stt_q_head.we, lst_q_head.we};

  // status from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
      busy_o <= 1'b0;
    end else begin
      stat_o <= '0;
      stat_o.dram_rd_beat[0] <= r_fire;
      stat_o.dram_wr_beat[0] <= w_fire;
      busy_o              <= stt_q_valid || lst_q_valid || stt_wbuf_valid || lst_wbuf_valid ||
                             stt_mr_valid_o || lst_mr_valid_o || rd_busy || wr_busy ||
                             m_arvalid_o || m_awvalid_o || gather_busy || scatter_busy ||
                             gather_job_valid || scatter_job_valid || stt_mb_valid_o ||
                             lst_mb_valid_o || gather_valid_i || scatter_valid_i;
    end
  end

`ifndef SYNTHESIS
  a_no_rd_wr_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |-> !rd_hazard[rd_gnt_idx]);
  for (genvar r = 0; r < NumRdCls; r++) begin : g_pair_assert
    for (genvar w = 0; w < NumWrCls; w++) begin : g_wr
      a_no_same_cycle_pair :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_track_push[r] && wr_track_push[w] |-> rd_sector[r] != wr_sector[w]);
    end
  end

  // cover points
  cp_read_waits_on_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (rd_cand & rd_hazard) != '0);
  cp_write_waits_on_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (wr_cand & wr_hazard) != '0);
`endif

endmodule
