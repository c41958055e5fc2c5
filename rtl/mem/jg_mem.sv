module jg_mem
  import jg_pkg::*;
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
    output logic                         m_awvalid_o,
    input  logic                         m_awready_i,
    output logic         [  DramIdW-1:0] m_awid_o,
    output logic         [DramAddrW-1:0] m_awaddr_o,
    output logic         [          7:0] m_awlen_o,
    output logic         [          2:0] m_awsize_o,
    output logic         [          1:0] m_awburst_o,
    output logic                         m_wvalid_o,
    input  logic                         m_wready_i,
    output logic         [    DataW-1:0] m_wdata_o,
    output logic         [    StrbW-1:0] m_wstrb_o,
    output logic                         m_wlast_o,
    input  logic                         m_bvalid_i,
    output logic                         m_bready_o,
    input  logic         [  DramIdW-1:0] m_bid_i,
    input  logic         [          1:0] m_bresp_i,
    output logic                         m_arvalid_o,
    input  logic                         m_arready_i,
    output logic         [  DramIdW-1:0] m_arid_o,
    output logic         [DramAddrW-1:0] m_araddr_o,
    output logic         [          7:0] m_arlen_o,
    output logic         [          2:0] m_arsize_o,
    output logic         [          1:0] m_arburst_o,
    input  logic                         m_rvalid_i,
    output logic                         m_rready_o,
    input  logic         [  DramIdW-1:0] m_rid_i,
    input  logic         [    DataW-1:0] m_rdata_i,
    input  logic         [          1:0] m_rresp_i,
    input  logic                         m_rlast_i,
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

  // one AXI ID per class, so each class is answered in order
  typedef enum logic [1:0] {
    ClsStt     = 2'd0,
    ClsLst     = 2'd1,
    ClsGather  = 2'd2,
    ClsScatter = 2'd3
  } class_e;

  localparam int unsigned NumRdCls = 3;
  localparam int unsigned NumWrCls = 3;
  localparam int unsigned ReqDepth = 4;
  localparam int unsigned SttRdTrack = 8;
  localparam int unsigned LstRdTrack = 2;
  localparam int unsigned GatherTrack = 16;
  localparam int unsigned SttWrTrack = 8;
  localparam int unsigned LstWrTrack = 2;
  localparam int unsigned ScatterTrack = 8;
  localparam int unsigned SttRbufDepth = 8;
  localparam int unsigned LstRbufDepth = 4;
  localparam int unsigned SttWbufDepth = 2;
  localparam int unsigned LstWbufDepth = 4;
  localparam int unsigned GatherJobs = 4;
  localparam int unsigned ScatterJobs = 2;
  localparam int unsigned GatherJobW = $clog2(GatherJobs);
  localparam int unsigned ScatterJobW = $clog2(ScatterJobs);
  localparam int unsigned RdCountW = $clog2(Cfg.DramRdMax + 1);
  localparam int unsigned WrCountW = $clog2(Cfg.DramWrMax + 1);
  localparam int unsigned WorderDepth = 16;

  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [1:0] AxiIncr = 2'b01;

  typedef struct packed {
    logic [DramIdW-1:0]   id;
    logic [DramAddrW-1:0] addr;
    logic [1:0]           beats_m1;
  } addr_beat_t;

  typedef logic [1:0] line_offset_t;

  typedef struct packed {
    logic [GatherJobW-1:0] job;
    logic [3:0]            first;
  } gather_info_t;

  typedef struct packed {
    class_e     cls;
    logic [1:0] beats_m1;
  } worder_t;

  typedef struct packed {
    logic last;
    logic err;
  } rflags_t;

  rflags_t                                stt_rflags;
  rflags_t                                lst_rflags;
  logic                                   unused_stt_rflags_ready;
  logic                                   unused_stt_rflags_valid;
  logic                                   unused_lst_rflags_ready;
  logic                                   unused_lst_rflags_valid;
  logic       [          $clog2(8+1)-1:0] unused_stt_rflags_count;
  logic       [          $clog2(4+1)-1:0] unused_lst_rflags_count;

  // outputs this unit does not need
  logic       [   $clog2(ReqDepth+1)-1:0] unused_stt_q_count;
  logic       [   $clog2(ReqDepth+1)-1:0] unused_lst_q_count;
  logic       [          $clog2(8+1)-1:0] unused_stt_rbuf_count;
  logic       [          $clog2(4+1)-1:0] unused_lst_rbuf_count;
  logic       [$clog2(WorderDepth+1)-1:0] unused_worder_count;
  jg_sector_t                             unused_rd_head_sector   [NumRdCls];
  logic                                   unused_rd_head_info     [       2];
  logic                                   unused_bits;

  // client request queues, reads and writes kept in order
  logic                                   stt_q_valid;
  logic                                   stt_q_pop;
  mreq_t                                  stt_q_head;
  logic                                   lst_q_valid;
  logic                                   lst_q_pop;
  mreq_t                                  lst_q_head;

  jg_fifo #(
      .T(mreq_t),
      .Depth(ReqDepth)
  ) u_stt_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(stt_mreq_valid_i),
      .push_ready_o(stt_mreq_ready_o),
      .push_data_i(stt_mreq_i),
      .pop_valid_o(stt_q_valid),
      .pop_ready_i(stt_q_pop),
      .pop_data_o(stt_q_head),
      .count_o(unused_stt_q_count)
  );

  jg_fifo #(
      .T(mreq_t),
      .Depth(ReqDepth)
  ) u_lst_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(lst_mreq_valid_i),
      .push_ready_o(lst_mreq_ready_o),
      .push_data_i(lst_mreq_i),
      .pop_valid_o(lst_q_valid),
      .pop_ready_i(lst_q_pop),
      .pop_data_o(lst_q_head),
      .count_o(unused_lst_q_count)
  );

  // client write data, held until its whole burst is here
  logic                                 stt_wbuf_valid;
  logic                                 stt_wbuf_pop;
  mwdata_t                              stt_wbuf_head;
  logic    [$clog2(SttWbufDepth+1)-1:0] stt_wbuf_count;
  logic    [$clog2(SttWbufDepth+1)-1:0] stt_wres_q;
  logic                                 lst_wbuf_valid;
  logic                                 lst_wbuf_pop;
  mwdata_t                              lst_wbuf_head;
  logic    [$clog2(LstWbufDepth+1)-1:0] lst_wbuf_count;
  logic    [$clog2(LstWbufDepth+1)-1:0] lst_wres_q;

  jg_fifo #(
      .T(mwdata_t),
      .Depth(SttWbufDepth)
  ) u_stt_wbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(stt_mw_valid_i),
      .push_ready_o(stt_mw_ready_o),
      .push_data_i(stt_mw_i),
      .pop_valid_o(stt_wbuf_valid),
      .pop_ready_i(stt_wbuf_pop),
      .pop_data_o(stt_wbuf_head),
      .count_o(stt_wbuf_count)
  );

  jg_fifo #(
      .T(mwdata_t),
      .Depth(LstWbufDepth)
  ) u_lst_wbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(lst_mw_valid_i),
      .push_ready_o(lst_mw_ready_o),
      .push_data_i(lst_mw_i),
      .pop_valid_o(lst_wbuf_valid),
      .pop_ready_i(lst_wbuf_pop),
      .pop_data_o(lst_wbuf_head),
      .count_o(lst_wbuf_count)
  );

  // client read data, space reserved at issue so R is never stalled
  logic                                 stt_rbuf_push;
  logic                                 lst_rbuf_push;
  rflags_t                              rbeat;
  logic    [$clog2(SttRbufDepth+1)-1:0] stt_rres_q;
  logic    [$clog2(LstRbufDepth+1)-1:0] lst_rres_q;
  logic                                 stt_rbuf_ready;
  logic                                 lst_rbuf_ready;

  jg_fifo #(
      .T(jg_data_t),
      .Depth(SttRbufDepth)
  ) u_stt_rbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(stt_rbuf_push),
      .push_ready_o(stt_rbuf_ready),
      .push_data_i(m_rdata_i),
      .pop_valid_o(stt_mr_valid_o),
      .pop_ready_i(stt_mr_ready_i),
      .pop_data_o(stt_mr_o.data),
      .count_o(unused_stt_rbuf_count)
  );

  jg_fifo #(
      .T(rflags_t),
      .Depth(SttRbufDepth)
  ) u_stt_rflags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(stt_rbuf_push),
      .push_ready_o(unused_stt_rflags_ready),
      .push_data_i(rbeat),
      .pop_valid_o(unused_stt_rflags_valid),
      .pop_ready_i(stt_mr_ready_i),
      .pop_data_o(stt_rflags),
      .count_o(unused_stt_rflags_count)
  );

  assign stt_mr_o.last = stt_rflags.last;
  assign stt_mr_o.err  = stt_rflags.err;

  jg_fifo #(
      .T(jg_data_t),
      .Depth(LstRbufDepth)
  ) u_lst_rbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(lst_rbuf_push),
      .push_ready_o(lst_rbuf_ready),
      .push_data_i(m_rdata_i),
      .pop_valid_o(lst_mr_valid_o),
      .pop_ready_i(lst_mr_ready_i),
      .pop_data_o(lst_mr_o.data),
      .count_o(unused_lst_rbuf_count)
  );

  jg_fifo #(
      .T(rflags_t),
      .Depth(LstRbufDepth)
  ) u_lst_rflags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(lst_rbuf_push),
      .push_ready_o(unused_lst_rflags_ready),
      .push_data_i(rbeat),
      .pop_valid_o(unused_lst_rflags_valid),
      .pop_ready_i(lst_mr_ready_i),
      .pop_data_o(lst_rflags),
      .count_o(unused_lst_rflags_count)
  );

  assign lst_mr_o.last = lst_rflags.last;
  assign lst_mr_o.err  = lst_rflags.err;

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

  jg_mem_gather #(
      .NumJobs(GatherJobs),
      .BufDepth(8),
      .xfer_req_t(xfer_req_t),
      .xfer_rsp_t(xfer_rsp_t),
      .sba_wr_t(sba_wr_t)
  ) u_gather (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .gather_valid_i(gather_valid_i),
      .gather_ready_o(gather_ready_o),
      .gather_i(gather_i),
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
      .beat_err_i(rbeat.err),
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
      .scatter_valid_i(scatter_valid_i),
      .scatter_ready_o(scatter_ready_o),
      .scatter_i(scatter_i),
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

  // read candidates
  logic       [            NumRdCls-1:0] rd_cand;
  logic       [            NumRdCls-1:0] rd_hazard;
  logic       [            NumRdCls-1:0] rd_req;
  logic       [            NumRdCls-1:0] rd_gnt;
  logic       [                     1:0] rd_gnt_idx;
  jg_sector_t                            rd_sector    [NumRdCls];
  addr_beat_t                            rd_burst     [NumRdCls];
  logic                                  rd_issue;
  logic                                  ar_in_ready;
  logic                                  rd_track_full[NumRdCls];
  logic       [            RdCountW-1:0] rd_out_q;
  logic                                  rd_done;

  // write candidates
  logic       [            NumWrCls-1:0] wr_cand;
  logic       [            NumWrCls-1:0] wr_hazard;
  logic       [            NumWrCls-1:0] wr_req;
  logic       [            NumWrCls-1:0] wr_gnt;
  logic       [                     1:0] wr_gnt_idx;
  jg_sector_t                            wr_sector    [NumWrCls];
  addr_beat_t                            wr_burst     [NumWrCls];
  logic                                  wr_issue;
  logic                                  aw_in_ready;
  logic                                  wr_track_full[NumWrCls];
  logic       [            WrCountW-1:0] wr_out_q;
  logic                                  wr_done;
  logic                                  wr_cross;

  // stt and lst heads
  logic       [$clog2(SttRbufDepth+1):0] stt_rneed;
  logic       [$clog2(LstRbufDepth+1):0] lst_rneed;

  assign stt_rneed = ($clog2(
      SttRbufDepth + 1
  ) + 1)'(stt_rres_q) + ($clog2(
      SttRbufDepth + 1
  ) + 1)'(stt_q_head.beats_m1) + 1'b1;
  assign lst_rneed = ($clog2(
      LstRbufDepth + 1
  ) + 1)'(lst_rres_q) + ($clog2(
      LstRbufDepth + 1
  ) + 1)'(lst_q_head.beats_m1) + 1'b1;

  assign rd_cand[0] = stt_q_valid && !stt_q_head.we && !rd_track_full[0] && (stt_rneed <= ($clog2(
      SttRbufDepth + 1
  ) + 1)'(SttRbufDepth));
  assign rd_cand[1] = lst_q_valid && !lst_q_head.we && !rd_track_full[1] && (lst_rneed <= ($clog2(
      LstRbufDepth + 1
  ) + 1)'(LstRbufDepth));
  assign rd_cand[2] = gather_burst_valid && !rd_track_full[2];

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

  assign wr_cand[0] = stt_q_valid && stt_q_head.we && !wr_track_full[0] &&
                      ({1'b0, stt_wbuf_count} >= {1'b0, stt_wres_q} + stt_q_head.beats_m1 + 1'b1);
  assign wr_cand[1] = lst_q_valid && lst_q_head.we && !wr_track_full[1] &&
                      ({1'b0, lst_wbuf_count} >= {1'b0, lst_wres_q} + 3'(lst_q_head.beats_m1) + 1'b1);
  assign wr_cand[2] = scatter_burst_valid && !wr_track_full[2];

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

  // in-flight trackers, compared against every candidate of the other direction
  logic         [   NumWrCls-1:0] rd_match_wr         [NumWrCls];
  logic         [   NumRdCls-1:0] wr_match_rd         [NumRdCls];
  logic         [   NumRdCls-1:0] rd_track_push;
  logic         [   NumRdCls-1:0] rd_track_pop;
  logic         [   NumWrCls-1:0] wr_track_push;
  logic         [   NumWrCls-1:0] wr_track_pop;
  gather_info_t                   gather_head_info;
  line_offset_t                   stt_wr_head_info;
  line_offset_t                   lst_wr_head_info;
  logic         [ScatterJobW-1:0] scatter_head_job;
  jg_sector_t                     stt_wr_head_sector;
  jg_sector_t                     lst_wr_head_sector;
  jg_sector_t                     scatter_head_sector;

  jg_mem_track #(
      .Depth(SttRdTrack),
      .NumMatch(NumWrCls),
      .info_t(logic)
  ) u_stt_rd_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rd_track_push[0]),
      .push_sector_i(rd_sector[0]),
      .push_info_i(1'b0),
      .pop_i(rd_track_pop[0]),
      .full_o(rd_track_full[0]),
      .head_sector_o(unused_rd_head_sector[0]),
      .head_info_o(unused_rd_head_info[0]),
      .match_sector_i(wr_sector),
      .match_o(wr_match_rd[0])
  );

  jg_mem_track #(
      .Depth(LstRdTrack),
      .NumMatch(NumWrCls),
      .info_t(logic)
  ) u_lst_rd_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rd_track_push[1]),
      .push_sector_i(rd_sector[1]),
      .push_info_i(1'b0),
      .pop_i(rd_track_pop[1]),
      .full_o(rd_track_full[1]),
      .head_sector_o(unused_rd_head_sector[1]),
      .head_info_o(unused_rd_head_info[1]),
      .match_sector_i(wr_sector),
      .match_o(wr_match_rd[1])
  );

  jg_mem_track #(
      .Depth(GatherTrack),
      .NumMatch(NumWrCls),
      .info_t(gather_info_t)
  ) u_gather_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rd_track_push[2]),
      .push_sector_i(rd_sector[2]),
      .push_info_i('{job: gather_burst_job, first: gather_burst_first}),
      .pop_i(rd_track_pop[2]),
      .full_o(rd_track_full[2]),
      .head_sector_o(unused_rd_head_sector[2]),
      .head_info_o(gather_head_info),
      .match_sector_i(wr_sector),
      .match_o(wr_match_rd[2])
  );

  jg_mem_track #(
      .Depth(SttWrTrack),
      .NumMatch(NumRdCls),
      .info_t(line_offset_t)
  ) u_stt_wr_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wr_track_push[0]),
      .push_sector_i(wr_sector[0]),
      .push_info_i(stt_q_head.addr[7:6]),
      .pop_i(wr_track_pop[0]),
      .full_o(wr_track_full[0]),
      .head_sector_o(stt_wr_head_sector),
      .head_info_o(stt_wr_head_info),
      .match_sector_i(rd_sector),
      .match_o(rd_match_wr[0])
  );

  jg_mem_track #(
      .Depth(LstWrTrack),
      .NumMatch(NumRdCls),
      .info_t(line_offset_t)
  ) u_lst_wr_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wr_track_push[1]),
      .push_sector_i(wr_sector[1]),
      .push_info_i(lst_q_head.addr[7:6]),
      .pop_i(wr_track_pop[1]),
      .full_o(wr_track_full[1]),
      .head_sector_o(lst_wr_head_sector),
      .head_info_o(lst_wr_head_info),
      .match_sector_i(rd_sector),
      .match_o(rd_match_wr[1])
  );

  jg_mem_track #(
      .Depth(ScatterTrack),
      .NumMatch(NumRdCls),
      .info_t(logic [ScatterJobW-1:0])
  ) u_scatter_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wr_track_push[2]),
      .push_sector_i(wr_sector[2]),
      .push_info_i(scatter_burst_job),
      .pop_i(wr_track_pop[2]),
      .full_o(wr_track_full[2]),
      .head_sector_o(scatter_head_sector),
      .head_info_o(scatter_head_job),
      .match_sector_i(rd_sector),
      .match_o(rd_match_wr[2])
  );

  always_comb begin
    for (int c = 0; c < NumRdCls; c++) begin
      rd_hazard[c] = 1'b0;
      for (int w = 0; w < NumWrCls; w++) begin
        rd_hazard[c] |= rd_match_wr[w][c];
      end
    end
    for (int c = 0; c < NumWrCls; c++) begin
      wr_hazard[c] = 1'b0;
      for (int r = 0; r < NumRdCls; r++) begin
        wr_hazard[c] |= wr_match_rd[r][c];
      end
    end
  end

  // read issue
  assign rd_req   = rd_cand & ~rd_hazard;
  assign rd_issue = (|rd_req) && ar_in_ready && (rd_out_q < RdCountW'(Cfg.DramRdMax));

  jg_rr_arb #(
      .N(NumRdCls)
  ) u_rd_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(rd_req),
      .advance_i(rd_issue),
      .gnt_o(rd_gnt),
      .gnt_idx_o(rd_gnt_idx)
  );

  assign rd_track_push = rd_issue ? rd_gnt : '0;
  assign gather_burst_issue = rd_track_push[2];

  // write issue, where a write loses to a read of the same sector picked in the same cycle
  assign wr_req = wr_cand & ~wr_hazard;
  // picked bursts, as muxes over the three classes of each channel
  jg_sector_t rd_pick_sector;
  jg_sector_t wr_pick_sector;
  addr_beat_t rd_pick_burst;
  addr_beat_t wr_pick_burst;

  always_comb begin
    rd_pick_sector = rd_sector[0];
    rd_pick_burst  = rd_burst[0];
    wr_pick_sector = wr_sector[0];
    wr_pick_burst  = wr_burst[0];
    for (int c = 1; c < NumRdCls; c++) begin
      if (rd_gnt_idx == 2'(c)) begin
        rd_pick_sector = rd_sector[c];
        rd_pick_burst  = rd_burst[c];
      end
    end
    for (int c = 1; c < NumWrCls; c++) begin
      if (wr_gnt_idx == 2'(c)) begin
        wr_pick_sector = wr_sector[c];
        wr_pick_burst  = wr_burst[c];
      end
    end
  end

  assign wr_cross = rd_issue && (wr_pick_sector == rd_pick_sector);
  assign wr_issue = (|wr_req) && aw_in_ready && !wr_cross && (wr_out_q < WrCountW'(Cfg.DramWrMax));

  jg_rr_arb #(
      .N(NumWrCls)
  ) u_wr_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(wr_req),
      .advance_i(wr_issue),
      .gnt_o(wr_gnt),
      .gnt_idx_o(wr_gnt_idx)
  );

  assign wr_track_push       = wr_issue ? wr_gnt : '0;
  assign scatter_burst_issue = wr_track_push[2];

  assign stt_q_pop           = rd_track_push[0] || wr_track_push[0];
  assign lst_q_pop           = rd_track_push[1] || wr_track_push[1];

  // address channels, registered
  addr_beat_t ar_out;
  addr_beat_t aw_out;

  jg_skid #(
      .T(addr_beat_t)
  ) u_ar (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(rd_issue),
      .in_ready_o(ar_in_ready),
      .in_data_i(rd_pick_burst),
      .out_valid_o(m_arvalid_o),
      .out_ready_i(m_arready_i),
      .out_data_o(ar_out)
  );

  jg_skid #(
      .T(addr_beat_t)
  ) u_aw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(wr_issue),
      .in_ready_o(aw_in_ready),
      .in_data_i(wr_pick_burst),
      .out_valid_o(m_awvalid_o),
      .out_ready_i(m_awready_i),
      .out_data_o(aw_out)
  );

  assign m_arid_o    = ar_out.id;
  assign m_araddr_o  = ar_out.addr;
  assign m_arlen_o   = 8'(ar_out.beats_m1);
  assign m_arsize_o  = AxiSize64;
  assign m_arburst_o = AxiIncr;
  assign m_awid_o    = aw_out.id;
  assign m_awaddr_o  = aw_out.addr;
  assign m_awlen_o   = 8'(aw_out.beats_m1);
  assign m_awsize_o  = AxiSize64;
  assign m_awburst_o = AxiIncr;

  // W follows AW handshakes in order
  logic    worder_valid;
  logic    worder_pop;
  worder_t worder_head;
  logic    worder_ready;
  logic [1:0] wbeat_q;
  logic    w_fire;
  logic    w_src_valid;

  jg_fifo #(
      .T(worder_t),
      .Depth(WorderDepth)
  ) u_worder (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(m_awvalid_o && m_awready_i),
      .push_ready_o(worder_ready),
      .push_data_i('{cls: class_e'(aw_out.id[1:0]), beats_m1: aw_out.beats_m1}),
      .pop_valid_o(worder_valid),
      .pop_ready_i(worder_pop),
      .pop_data_o(worder_head),
      .count_o(unused_worder_count)
  );

  always_comb begin
    case (worder_head.cls)
      ClsStt: begin
        w_src_valid = stt_wbuf_valid;
        m_wdata_o   = stt_wbuf_head.data;
      end
      ClsLst: begin
        w_src_valid = lst_wbuf_valid;
        m_wdata_o   = lst_wbuf_head.data;
      end
      default: begin
        w_src_valid = scatter_wbeat_valid;
        m_wdata_o   = scatter_wbeat_data;
      end
    endcase
  end

  assign m_wvalid_o        = worder_valid && w_src_valid;
  assign m_wstrb_o         = '1;
  assign m_wlast_o         = (wbeat_q == worder_head.beats_m1);
  assign w_fire            = m_wvalid_o && m_wready_i;
  assign worder_pop        = w_fire && m_wlast_o;

  assign stt_wbuf_pop      = w_fire && (worder_head.cls == ClsStt);
  assign lst_wbuf_pop      = w_fire && (worder_head.cls == ClsLst);
  assign scatter_wbeat_pop = w_fire && (worder_head.cls == ClsScatter);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= '0;
    end else if (w_fire) begin
      wbeat_q <= m_wlast_o ? '0 : wbeat_q + 1'b1;
    end
  end

  // R and B are ready from the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // R: the table and list classes have room reserved at issue, gathers drain to the
  // sub-block array and hold R only while their buffer is full
  class_e       r_cls;
  logic   [1:0] rbeat_q;
  logic         r_fire;

  assign m_rready_o        = active_q && gather_r_ready;
  assign r_fire            = m_rvalid_i && m_rready_o;
  assign r_cls             = class_e'(m_rid_i[1:0]);
  assign rbeat.err         = (m_rresp_i != 2'b00);
  assign rbeat.last        = m_rlast_i;
  assign stt_rbuf_push     = r_fire && (r_cls == ClsStt);
  assign lst_rbuf_push     = r_fire && (r_cls == ClsLst);
  assign gather_beat_valid = r_fire && (r_cls == ClsGather);
  assign gather_beat_job   = gather_head_info.job;
  assign gather_beat_idx   = gather_head_info.first + 4'(rbeat_q);

  assign rd_track_pop[0]   = stt_rbuf_push && m_rlast_i;
  assign rd_track_pop[1]   = lst_rbuf_push && m_rlast_i;
  assign rd_track_pop[2]   = gather_beat_valid && m_rlast_i;
  assign rd_done           = r_fire && m_rlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbeat_q <= '0;
    end else if (gather_beat_valid) begin
      rbeat_q <= m_rlast_i ? '0 : rbeat_q + 1'b1;
    end
  end

  // B
  class_e b_cls;

  logic   b_fire;

  assign m_bready_o          = active_q;
  assign b_fire              = m_bvalid_i && active_q;
  assign b_cls               = class_e'(m_bid_i[1:0]);
  assign b_err               = (m_bresp_i != 2'b00);
  assign wr_track_pop[0]     = b_fire && (b_cls == ClsStt);
  assign wr_track_pop[1]     = b_fire && (b_cls == ClsLst);
  assign wr_track_pop[2]     = b_fire && (b_cls == ClsScatter);
  assign wr_done             = b_fire;
  assign stt_mb_valid_o      = wr_track_pop[0];
  assign stt_mb_err_o        = b_err;
  assign lst_mb_valid_o      = wr_track_pop[1];
  assign lst_mb_err_o        = b_err;
  assign scatter_bresp_valid = wr_track_pop[2];
  assign scatter_bresp_job   = scatter_head_job;

  // reservation and outstanding counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q   <= '0;
      wr_out_q   <= '0;
      stt_rres_q <= '0;
      lst_rres_q <= '0;
      stt_wres_q <= '0;
      lst_wres_q <= '0;
    end else begin
      rd_out_q <= rd_out_q + RdCountW'(rd_issue) - RdCountW'(rd_done);
      wr_out_q <= wr_out_q + WrCountW'(wr_issue) - WrCountW'(wr_done);
      stt_rres_q <= stt_rres_q + (rd_track_push[0] ? 4'(stt_q_head.beats_m1) + 1'b1 : '0) -
                    4'(stt_mr_valid_o && stt_mr_ready_i);
      lst_rres_q <= lst_rres_q + (rd_track_push[1] ? 3'(lst_q_head.beats_m1) + 1'b1 : '0) -
                    3'(lst_mr_valid_o && lst_mr_ready_i);
      stt_wres_q <= stt_wres_q + (wr_track_push[0] ? stt_q_head.beats_m1 + 1'b1 : '0) -
                    2'(stt_wbuf_pop);
      lst_wres_q <= lst_wres_q + (wr_track_push[1] ? 3'(lst_q_head.beats_m1) + 1'b1 : '0) -
                    3'(lst_wbuf_pop);
    end
  end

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

  assign unused_bits = ^{m_bid_i[DramIdW-1:2], m_rid_i[DramIdW-1:2], stt_wbuf_head.last,
                         lst_wbuf_head.last};

  always_comb begin
    stat_o              = '0;
    stat_o.dram_rd_beat = r_fire;
    stat_o.dram_wr_beat = w_fire;
  end

  assign busy_o = stt_q_valid || lst_q_valid || stt_wbuf_valid || lst_wbuf_valid ||
                  stt_mr_valid_o || lst_mr_valid_o || (rd_out_q != '0) || (wr_out_q != '0) ||
                  m_arvalid_o || m_awvalid_o || gather_busy || scatter_busy;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(
      ar_out
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(
      aw_out
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable(
      m_wdata_o
  ) && $stable(
      m_wlast_o
  ));
  a_rd_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_out_q <= RdCountW'(Cfg.DramRdMax));
  a_wr_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_out_q <= WrCountW'(Cfg.DramWrMax));
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> (r_cls != ClsScatter) && (rd_out_q != '0));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire |-> (b_cls != ClsGather) && (wr_out_q != '0));
  a_stt_r_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stt_rbuf_push |-> stt_rbuf_ready);
  a_lst_r_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lst_rbuf_push |-> lst_rbuf_ready);
  a_worder_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o && m_awready_i |-> worder_ready);
  a_w_data_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) worder_valid |-> w_src_valid);
  a_burst_in_sector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o |-> 32'(ar_out.addr[7:6]) + 32'(ar_out.beats_m1) < 4);
  a_wburst_in_sector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o |-> 32'(aw_out.addr[7:6]) + 32'(aw_out.beats_m1) < 4);
  a_no_rd_wr_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_issue |-> !(|(rd_match_wr[0][rd_gnt_idx] | rd_match_wr[1][rd_gnt_idx] |
                     rd_match_wr[2][rd_gnt_idx])));
`endif

endmodule
