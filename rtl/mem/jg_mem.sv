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
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // AXI4 master
    output logic         [Cfg.DramChannels-1:0]                            m_awvalid_o,
    input  logic         [Cfg.DramChannels-1:0]                            m_awready_i,
    output logic         [Cfg.DramChannels-1:0][              DramIdW-1:0] m_awid_o,
    output logic         [Cfg.DramChannels-1:0][dram_chan_addr_w(Cfg)-1:0] m_awaddr_o,
    output logic         [Cfg.DramChannels-1:0][                      7:0] m_awlen_o,
    output logic         [Cfg.DramChannels-1:0][                      2:0] m_awsize_o,
    output logic         [Cfg.DramChannels-1:0][                      1:0] m_awburst_o,
    output logic         [Cfg.DramChannels-1:0]                            m_wvalid_o,
    input  logic         [Cfg.DramChannels-1:0]                            m_wready_i,
    output logic         [Cfg.DramChannels-1:0][                DataW-1:0] m_wdata_o,
    output logic         [Cfg.DramChannels-1:0][                StrbW-1:0] m_wstrb_o,
    output logic         [Cfg.DramChannels-1:0]                            m_wlast_o,
    input  logic         [Cfg.DramChannels-1:0]                            m_bvalid_i,
    output logic         [Cfg.DramChannels-1:0]                            m_bready_o,
    input  logic         [Cfg.DramChannels-1:0][              DramIdW-1:0] m_bid_i,
    input  logic         [Cfg.DramChannels-1:0][                      1:0] m_bresp_i,
    output logic         [Cfg.DramChannels-1:0]                            m_arvalid_o,
    input  logic         [Cfg.DramChannels-1:0]                            m_arready_i,
    output logic         [Cfg.DramChannels-1:0][              DramIdW-1:0] m_arid_o,
    output logic         [Cfg.DramChannels-1:0][dram_chan_addr_w(Cfg)-1:0] m_araddr_o,
    output logic         [Cfg.DramChannels-1:0][                      7:0] m_arlen_o,
    output logic         [Cfg.DramChannels-1:0][                      2:0] m_arsize_o,
    output logic         [Cfg.DramChannels-1:0][                      1:0] m_arburst_o,
    input  logic         [Cfg.DramChannels-1:0]                            m_rvalid_i,
    output logic         [Cfg.DramChannels-1:0]                            m_rready_o,
    input  logic         [Cfg.DramChannels-1:0][              DramIdW-1:0] m_rid_i,
    input  logic         [Cfg.DramChannels-1:0][                DataW-1:0] m_rdata_i,
    input  logic         [Cfg.DramChannels-1:0][                      1:0] m_rresp_i,
    input  logic         [Cfg.DramChannels-1:0]                            m_rlast_i,
    // translation table lines
    input  logic                                                           stt_mreq_valid_i,
    output logic                                                           stt_mreq_ready_o,
    input  mreq_t                                                          stt_mreq_i,
    input  logic                                                           stt_mw_valid_i,
    output logic                                                           stt_mw_ready_o,
    input  mwdata_t                                                        stt_mw_i,
    output logic                                                           stt_mr_valid_o,
    input  logic                                                           stt_mr_ready_i,
    output mrdata_t                                                        stt_mr_o,
    output logic                                                           stt_mb_valid_o,
    output logic                                                           stt_mb_err_o,
    // list sectors
    input  logic                                                           lst_mreq_valid_i,
    output logic                                                           lst_mreq_ready_o,
    input  mreq_t                                                          lst_mreq_i,
    input  logic                                                           lst_mw_valid_i,
    output logic                                                           lst_mw_ready_o,
    input  mwdata_t                                                        lst_mw_i,
    output logic                                                           lst_mr_valid_o,
    input  logic                                                           lst_mr_ready_i,
    output mrdata_t                                                        lst_mr_o,
    output logic                                                           lst_mb_valid_o,
    output logic                                                           lst_mb_err_o,
    // gather into sub-blocks
    input  logic                                                           gather_valid_i,
    output logic                                                           gather_ready_o,
    input  xfer_req_t                                                      gather_i,
    output logic                                                           gather_done_valid_o,
    output xfer_rsp_t                                                      gather_done_o,
    output logic                                                           sba_gw_valid_o,
    input  logic                                                           sba_gw_ready_i,
    output sba_wr_t                                                        sba_gw_o,
    // scatter from sub-blocks
    input  logic                                                           scatter_valid_i,
    output logic                                                           scatter_ready_o,
    input  xfer_req_t                                                      scatter_i,
    output logic                                                           scatter_done_valid_o,
    output xfer_rsp_t                                                      scatter_done_o,
    output logic                                                           sba_sr_valid_o,
    input  logic                                                           sba_sr_ready_i,
    output sba_addr_t                                                      sba_sr_addr_o,
    input  logic                                                           sba_sr_rsp_valid_i,
    input  jg_data_t                                                       sba_sr_rsp_data_i,
    // status
    output logic                                                           busy_o,
    output jg_stat_evt_t                                                   stat_o,
    output logic                                                           err_valid_o,
    output jg_err_t                                                        err_o
);

  localparam int unsigned NumChan = Cfg.DramChannels;
  localparam int unsigned NumRdCls = 3;
  localparam int unsigned NumWrCls = 3;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned SttRdTrack = 8;
  localparam int unsigned LstRdTrack = 2;
  localparam int unsigned GatherTrack = 16;
  localparam int unsigned SttWrTrack = 8;
  localparam int unsigned LstWrTrack = 2;
  localparam int unsigned ScatterTrack = 8;
  // job slots scale with the channel count, so the channels and not the slots bind
  localparam int unsigned GatherJobs = 4 * NumChan;
  localparam int unsigned ScatterJobs = 2 * NumChan;
  localparam int unsigned GatherJobW = $clog2(GatherJobs);
  localparam int unsigned ScatterJobW = $clog2(ScatterJobs);

  // per channel: trackers' room, issues and completions of every class
  logic                                       rd_full            [NumChan] [NumRdCls];
  logic                                       wr_full            [NumChan] [NumWrCls];
  logic        [NumChan-1:0][   NumRdCls-1:0] rd_push;
  logic        [NumChan-1:0][   NumWrCls-1:0] wr_push;
  logic        [NumChan-1:0][   NumRdCls-1:0] rd_pop;
  logic        [NumChan-1:0][   NumWrCls-1:0] wr_pop;
  logic        [NumChan-1:0][   NumRdCls-1:0] rd_cand;
  logic        [NumChan-1:0][   NumWrCls-1:0] wr_cand;
  logic        [NumChan-1:0][ GatherJobW-1:0] gather_head_job;
  logic        [NumChan-1:0][            3:0] gather_head_first;
  cl_slot_t                                   stt_rd_head_slot   [NumChan];
  cl_slot_t                                   lst_rd_head_slot   [NumChan];
  jg_sector_t                                 stt_wr_head_sector [NumChan];
  cl_wr_info_t                                stt_wr_head_info   [NumChan];
  jg_sector_t                                 lst_wr_head_sector [NumChan];
  cl_wr_info_t                                lst_wr_head_info   [NumChan];
  jg_sector_t                                 scatter_head_sector[NumChan];
  logic        [NumChan-1:0][ScatterJobW-1:0] scatter_head_job;
  logic        [NumChan-1:0]                  r_fire;
  logic        [NumChan-1:0]                  r_err;
  logic        [NumChan-1:0]                  stt_r_push;
  logic        [NumChan-1:0]                  lst_r_push;
  logic        [NumChan-1:0]                  gather_r_push;
  logic        [        1:0]                  r_beat             [NumChan];
  logic        [NumChan-1:0]                  w_fire;
  logic        [NumChan-1:0]                  b_fire;
  logic        [NumChan-1:0]                  b_err;
  class_e                                     b_cls              [NumChan];
  logic        [NumChan-1:0]                  chan_busy;
  logic        [NumChan-1:0]                  werr_room;
  logic                                       err_pending;
  jg_data_t                                   r_data             [NumChan];

  for (genvar c = 0; c < NumChan; c++) begin : g_rdata
    assign r_data[c] = m_rdata_i[c];
  end

  // table and list clients
  logic                   stt_q_valid;
  mreq_t                  stt_q_head;
  logic                   stt_chan;
  logic                   stt_rd_cand;
  logic                   stt_wr_cand;
  cl_slot_t               stt_rd_slot;
  cl_slot_t               stt_wr_slot;
  logic     [NumChan-1:0] stt_wbuf_valid;
  jg_data_t               stt_wbuf_data  [NumChan];
  logic     [NumChan-1:0] stt_wbuf_pop;
  logic                   stt_busy;
  logic                   stt_rd_full    [NumChan];
  logic                   stt_wr_full    [NumChan];
  logic     [NumChan-1:0] stt_rd_issue;
  logic     [NumChan-1:0] stt_wr_issue;
  logic     [NumChan-1:0] stt_b_push;
  cl_slot_t               stt_b_slot     [NumChan];
  logic                   lst_q_valid;
  mreq_t                  lst_q_head;
  logic                   lst_chan;
  logic                   lst_rd_cand;
  logic                   lst_wr_cand;
  cl_slot_t               lst_rd_slot;
  cl_slot_t               lst_wr_slot;
  logic     [NumChan-1:0] lst_wbuf_valid;
  jg_data_t               lst_wbuf_data  [NumChan];
  logic     [NumChan-1:0] lst_wbuf_pop;
  logic                   lst_busy;
  logic                   lst_rd_full    [NumChan];
  logic                   lst_wr_full    [NumChan];
  logic     [NumChan-1:0] lst_rd_issue;
  logic     [NumChan-1:0] lst_wr_issue;
  logic     [NumChan-1:0] lst_b_push;
  cl_slot_t               lst_b_slot     [NumChan];

  for (genvar c = 0; c < NumChan; c++) begin : g_client_chan
    assign stt_rd_full[c]  = rd_full[c][0];
    assign stt_wr_full[c]  = wr_full[c][0];
    assign stt_rd_issue[c] = rd_push[c][0];
    assign stt_wr_issue[c] = wr_push[c][0];
    assign stt_b_push[c]   = wr_pop[c][0];
    assign stt_b_slot[c]   = stt_wr_head_info[c].slot;
    assign lst_rd_full[c]  = rd_full[c][1];
    assign lst_wr_full[c]  = wr_full[c][1];
    assign lst_rd_issue[c] = rd_push[c][1];
    assign lst_wr_issue[c] = wr_push[c][1];
    assign lst_b_push[c]   = wr_pop[c][1];
    assign lst_b_slot[c]   = lst_wr_head_info[c].slot;
  end

  jg_mem_client #(
      .Cfg(Cfg),
      .ReqDepth(ReqDepth),
      .RbufDepth(8),
      .WbufDepth(2),
      .BslotDepth(SttWrTrack * NumChan),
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
      .mb_valid_o(stt_mb_valid_o),
      .mb_err_o(stt_mb_err_o),
      .head_valid_o(stt_q_valid),
      .head_o(stt_q_head),
      .head_chan_o(stt_chan),
      .rd_full_i(stt_rd_full),
      .wr_full_i(stt_wr_full),
      .rd_cand_o(stt_rd_cand),
      .wr_cand_o(stt_wr_cand),
      .rd_issue_i(stt_rd_issue),
      .wr_issue_i(stt_wr_issue),
      .rd_slot_o(stt_rd_slot),
      .wr_slot_o(stt_wr_slot),
      .wbuf_valid_o(stt_wbuf_valid),
      .wbuf_data_o(stt_wbuf_data),
      .wbuf_pop_i(stt_wbuf_pop),
      .r_push_i(stt_r_push),
      .r_base_i(stt_rd_head_slot),
      .r_beat_i(r_beat),
      .r_data_i(r_data),
      .r_last_i(m_rlast_i),
      .r_err_i(r_err),
      .b_push_i(stt_b_push),
      .b_slot_i(stt_b_slot),
      .b_err_i(b_err),
      .busy_o(stt_busy)
  );

  jg_mem_client #(
      .Cfg(Cfg),
      .ReqDepth(ReqDepth),
      .RbufDepth(4 * NumChan),
      .WbufDepth(4),
      .BslotDepth(LstWrTrack * NumChan),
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
      .mb_valid_o(lst_mb_valid_o),
      .mb_err_o(lst_mb_err_o),
      .head_valid_o(lst_q_valid),
      .head_o(lst_q_head),
      .head_chan_o(lst_chan),
      .rd_full_i(lst_rd_full),
      .wr_full_i(lst_wr_full),
      .rd_cand_o(lst_rd_cand),
      .wr_cand_o(lst_wr_cand),
      .rd_issue_i(lst_rd_issue),
      .wr_issue_i(lst_wr_issue),
      .rd_slot_o(lst_rd_slot),
      .wr_slot_o(lst_wr_slot),
      .wbuf_valid_o(lst_wbuf_valid),
      .wbuf_data_o(lst_wbuf_data),
      .wbuf_pop_i(lst_wbuf_pop),
      .r_push_i(lst_r_push),
      .r_base_i(lst_rd_head_slot),
      .r_beat_i(r_beat),
      .r_data_i(r_data),
      .r_last_i(m_rlast_i),
      .r_err_i(r_err),
      .b_push_i(lst_b_push),
      .b_slot_i(lst_b_slot),
      .b_err_i(b_err),
      .busy_o(lst_busy)
  );

  // gather and scatter engines
  logic       [NumChan-1:0]                  gather_burst_valid;
  jg_sector_t                                gather_burst_sector    [NumChan];
  logic       [NumChan-1:0][            1:0] gather_burst_beats_m1;
  logic       [NumChan-1:0][ GatherJobW-1:0] gather_burst_job;
  logic       [NumChan-1:0][            3:0] gather_burst_first;
  logic       [NumChan-1:0][            3:0] gather_beat_idx;
  logic       [NumChan-1:0]                  gather_r_ready;
  logic       [NumChan-1:0]                  gather_burst_issue;
  logic                                      gather_busy;
  logic       [NumChan-1:0]                  scatter_burst_valid;
  jg_sector_t                                scatter_burst_sector   [NumChan];
  logic       [NumChan-1:0][            1:0] scatter_burst_beats_m1;
  logic       [NumChan-1:0][ScatterJobW-1:0] scatter_burst_job;
  logic       [NumChan-1:0]                  scatter_burst_issue;
  logic       [NumChan-1:0]                  scatter_wbeat_valid;
  logic       [NumChan-1:0]                  scatter_wbeat_pop;
  jg_data_t                                  scatter_wbeat_data     [NumChan];
  logic       [NumChan-1:0]                  scatter_bresp_valid;
  logic                                      scatter_busy;

  // jobs enter through skid buffers, so their readies come from flops
  logic                                      gather_job_valid;
  logic                                      gather_job_ready;
  xfer_req_t                                 gather_job;
  logic                                      scatter_job_valid;
  logic                                      scatter_job_ready;
  xfer_req_t                                 scatter_job;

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

  for (genvar c = 0; c < NumChan; c++) begin : g_engine_chan
    assign gather_burst_issue[c]  = rd_push[c][2];
    assign gather_beat_idx[c]     = gather_head_first[c] + 4'(r_beat[c]);
    assign scatter_burst_issue[c] = wr_push[c][2];
    assign scatter_bresp_valid[c] = wr_pop[c][2];
  end

  jg_mem_gather #(
      .Cfg(Cfg),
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
      .beat_valid_i(gather_r_push),
      .beat_data_i(r_data),
      .beat_err_i(r_err),
      .beat_job_i(gather_head_job),
      .beat_idx_i(gather_beat_idx),
      .buf_ready_o(gather_r_ready),
      .sba_gw_valid_o(sba_gw_valid_o),
      .sba_gw_ready_i(sba_gw_ready_i),
      .sba_gw_o(sba_gw_o),
      .busy_o(gather_busy)
  );

  jg_mem_scatter #(
      .Cfg(Cfg),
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
      .bresp_job_i(scatter_head_job),
      .busy_o(scatter_busy)
  );

  // R and B are ready from the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // one master per channel; each candidate is offered only to the channel of its sector
  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    jg_sector_t rd_sector[NumRdCls];
    addr_beat_t rd_burst [NumRdCls];
    jg_sector_t wr_sector[NumWrCls];
    addr_beat_t wr_burst [NumWrCls];
    logic       rd_full_c[NumRdCls];
    logic       wr_full_c[NumWrCls];

    for (genvar k = 0; k < NumRdCls; k++) begin : g_full
      assign rd_full[c][k] = rd_full_c[k];
      assign wr_full[c][k] = wr_full_c[k];
    end

    assign rd_cand[c][0] = stt_rd_cand && (stt_chan == 1'(c));
    assign rd_cand[c][1] = lst_rd_cand && (lst_chan == 1'(c));
    assign rd_cand[c][2] = gather_burst_valid[c] && !rd_full_c[2];
    assign wr_cand[c][0] = stt_wr_cand && (stt_chan == 1'(c));
    assign wr_cand[c][1] = lst_wr_cand && (lst_chan == 1'(c));
    assign wr_cand[c][2] = scatter_burst_valid[c] && !wr_full_c[2];

    assign rd_sector[0] = stt_q_head.addr[DramAddrW-1:8];
    assign rd_sector[1] = lst_q_head.addr[DramAddrW-1:8];
    assign rd_sector[2] = gather_burst_sector[c];
    assign wr_sector[0] = stt_q_head.addr[DramAddrW-1:8];
    assign wr_sector[1] = lst_q_head.addr[DramAddrW-1:8];
    assign wr_sector[2] = scatter_burst_sector[c];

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
            addr: {gather_burst_sector[c], 8'h00},
            beats_m1: gather_burst_beats_m1[c]
        };
    assign wr_burst[0] = rd_burst[0];
    assign wr_burst[1] = rd_burst[1];
    assign wr_burst[2] = '{
            id: DramIdW'(ClsScatter),
            addr: {scatter_burst_sector[c], 8'h00},
            beats_m1: scatter_burst_beats_m1[c]
        };

    jg_mem_chan #(
        .Cfg(Cfg),
        .Chan(c),
        .SttRdTrack(SttRdTrack),
        .LstRdTrack(LstRdTrack),
        .GatherTrack(GatherTrack),
        .SttWrTrack(SttWrTrack),
        .LstWrTrack(LstWrTrack),
        .ScatterTrack(ScatterTrack),
        .GatherJobW(GatherJobW),
        .ScatterJobW(ScatterJobW)
    ) u_chan (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .active_i(active_q),
        .b_active_i(active_q && werr_room[c]),
        .rd_cand_i(rd_cand[c]),
        .rd_sector_i(rd_sector),
        .rd_burst_i(rd_burst),
        .wr_cand_i(wr_cand[c]),
        .wr_sector_i(wr_sector),
        .wr_burst_i(wr_burst),
        .stt_rd_info_i(stt_rd_slot),
        .lst_rd_info_i(lst_rd_slot),
        .stt_wr_info_i('{slot: stt_wr_slot, offset: stt_q_head.addr[7:6]}),
        .lst_wr_info_i('{slot: lst_wr_slot, offset: lst_q_head.addr[7:6]}),
        .gather_job_i(gather_burst_job[c]),
        .gather_first_i(gather_burst_first[c]),
        .scatter_job_i(scatter_burst_job[c]),
        .rd_full_o(rd_full_c),
        .wr_full_o(wr_full_c),
        .rd_push_o(rd_push[c]),
        .wr_push_o(wr_push[c]),
        .rd_pop_o(rd_pop[c]),
        .wr_pop_o(wr_pop[c]),
        .gather_head_job_o(gather_head_job[c]),
        .gather_head_first_o(gather_head_first[c]),
        .stt_rd_head_info_o(stt_rd_head_slot[c]),
        .lst_rd_head_info_o(lst_rd_head_slot[c]),
        .stt_wr_head_sector_o(stt_wr_head_sector[c]),
        .stt_wr_head_info_o(stt_wr_head_info[c]),
        .lst_wr_head_sector_o(lst_wr_head_sector[c]),
        .lst_wr_head_info_o(lst_wr_head_info[c]),
        .scatter_head_sector_o(scatter_head_sector[c]),
        .scatter_head_job_o(scatter_head_job[c]),
        .m_awvalid_o(m_awvalid_o[c]),
        .m_awready_i(m_awready_i[c]),
        .m_awid_o(m_awid_o[c]),
        .m_awaddr_o(m_awaddr_o[c]),
        .m_awlen_o(m_awlen_o[c]),
        .m_awsize_o(m_awsize_o[c]),
        .m_awburst_o(m_awburst_o[c]),
        .m_wvalid_o(m_wvalid_o[c]),
        .m_wready_i(m_wready_i[c]),
        .m_wdata_o(m_wdata_o[c]),
        .m_wstrb_o(m_wstrb_o[c]),
        .m_wlast_o(m_wlast_o[c]),
        .m_bvalid_i(m_bvalid_i[c]),
        .m_bready_o(m_bready_o[c]),
        .m_bid_i(m_bid_i[c]),
        .m_bresp_i(m_bresp_i[c]),
        .m_arvalid_o(m_arvalid_o[c]),
        .m_arready_i(m_arready_i[c]),
        .m_arid_o(m_arid_o[c]),
        .m_araddr_o(m_araddr_o[c]),
        .m_arlen_o(m_arlen_o[c]),
        .m_arsize_o(m_arsize_o[c]),
        .m_arburst_o(m_arburst_o[c]),
        .m_rvalid_i(m_rvalid_i[c]),
        .m_rready_o(m_rready_o[c]),
        .m_rid_i(m_rid_i[c]),
        .m_rresp_i(m_rresp_i[c]),
        .m_rlast_i(m_rlast_i[c]),
        .gather_ready_i(gather_r_ready[c]),
        .r_fire_o(r_fire[c]),
        .r_err_o(r_err[c]),
        .stt_push_o(stt_r_push[c]),
        .lst_push_o(lst_r_push[c]),
        .gather_push_o(gather_r_push[c]),
        .r_beat_o(r_beat[c]),
        .stt_valid_i(stt_wbuf_valid[c]),
        .stt_data_i(stt_wbuf_data[c]),
        .stt_pop_o(stt_wbuf_pop[c]),
        .lst_valid_i(lst_wbuf_valid[c]),
        .lst_data_i(lst_wbuf_data[c]),
        .lst_pop_o(lst_wbuf_pop[c]),
        .scatter_valid_i(scatter_wbeat_valid[c]),
        .scatter_data_i(scatter_wbeat_data[c]),
        .scatter_pop_o(scatter_wbeat_pop[c]),
        .w_fire_o(w_fire[c]),
        .b_fire_o(b_fire[c]),
        .b_err_o(b_err[c]),
        .b_cls_o(b_cls[c]),
        .busy_o(chan_busy[c])
    );
  end

  // write errors, with the global address of the burst
  logic [NumChan-1:0] werr_valid;
  logic [DramAddrW:0] werr_addr  [NumChan];

  for (genvar c = 0; c < NumChan; c++) begin : g_werr
    assign werr_valid[c] = b_fire[c] && b_err[c];
    always_comb begin
      case (b_cls[c])
        ClsStt:
        werr_addr[c] = (DramAddrW + 1)'({stt_wr_head_sector[c], stt_wr_head_info[c].offset, 6'h00});
        ClsLst:
        werr_addr[c] = (DramAddrW + 1)'({lst_wr_head_sector[c], lst_wr_head_info[c].offset, 6'h00});
        default: werr_addr[c] = (DramAddrW + 1)'({scatter_head_sector[c], 8'h00});
      endcase
    end
  end

  // write errors are reported here, read errors by the client that asked
  if (NumChan == 1) begin : g_err_one
    assign werr_room   = 1'b1;
    assign err_pending = 1'b0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_valid_o <= 1'b0;
        err_o       <= '0;
      end else begin
        err_valid_o <= werr_valid[0];
        err_o.code  <= ErrDramWrite;
        err_o.addr  <= werr_addr[0];
      end
    end
  end else begin : g_err_multi
    // Each channel queues its failed responses and the queues take turns at the one report
    // register. A channel's BREADY, a register, drops only while its queue could overflow
    logic [NumChan-1:0] eq_valid;
    logic [NumChan-1:0] eq_pop;
    logic [DramAddrW:0] eq_head    [NumChan];
    logic               sel;
    logic               sel_last_q;

    for (genvar c = 0; c < NumChan; c++) begin : g_eq
      logic [1:0] eq_count;
      logic       eq_ready;
      logic       room_q;

      jg_fifo #(
          .T(logic [DramAddrW:0]),
          .Depth(2)
      ) u_eq (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .push_valid_i(werr_valid[c]),
          .push_ready_o(eq_ready),
          .push_data_i(werr_addr[c]),
          .pop_valid_o(eq_valid[c]),
          .pop_ready_i(eq_pop[c]),
          .pop_data_o(eq_head[c]),
          .count_o(eq_count)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          room_q <= 1'b1;
        end else begin
          room_q <= (eq_count + 2'(werr_valid[c]) - 2'(eq_pop[c])) < 2'd2;
        end
      end

      assign werr_room[c] = room_q;
      assign eq_pop[c]    = eq_valid[c] && (sel == 1'(c));

`ifndef SYNTHESIS
      a_err_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni) werr_valid[c] |-> eq_ready);
`endif
    end

    assign sel = (eq_valid[0] && eq_valid[NumChan-1]) ? !sel_last_q : eq_valid[NumChan-1];
    assign err_pending = (eq_valid != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_last_q  <= 1'b0;
        err_valid_o <= 1'b0;
        err_o       <= '0;
      end else begin
        err_valid_o <= eq_valid != '0;
        err_o.code  <= ErrDramWrite;
        if (eq_valid != '0) begin
          sel_last_q <= sel;
          err_o.addr <= eq_head[sel];
        end
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{stt_q_head.we, lst_q_head.we, rd_pop};

  // status from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_o <= '0;
      busy_o <= 1'b0;
    end else begin
      stat_o <= '0;
      stat_o.dram_rd_beat[NumChan-1:0] <= r_fire;
      stat_o.dram_wr_beat[NumChan-1:0] <= w_fire;
      busy_o <= stt_q_valid || lst_q_valid || stt_busy || lst_busy || stt_mr_valid_o ||
                lst_mr_valid_o || (chan_busy != '0) || gather_busy || scatter_busy ||
                gather_job_valid || scatter_job_valid || stt_mb_valid_o || lst_mb_valid_o ||
                gather_valid_i || scatter_valid_i || err_pending;
    end
  end

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumChan; c++) begin : g_assert
    a_r_chan_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stt_r_push[c] || lst_r_push[c] || gather_r_push[c] |-> r_fire[c]);
  end

  // cover points
  cp_r_both_channels :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &(m_rvalid_i & m_rready_o) && (NumChan > 1));
  cp_ar_both_channels :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &(m_arvalid_o & m_arready_i) && (NumChan > 1));
  cp_werr_both_channels :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &werr_valid && (NumChan > 1));
`endif

endmodule
