module jg_mem_chan
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned Chan = 0,
    parameter int unsigned SttRdTrack = 8,
    parameter int unsigned LstRdTrack = 2,
    parameter int unsigned GatherTrack = 16,
    parameter int unsigned SttWrTrack = 8,
    parameter int unsigned LstWrTrack = 2,
    parameter int unsigned ScatterTrack = 8,
    parameter int unsigned GatherJobW = 2,
    parameter int unsigned ScatterJobW = 1,
    localparam int unsigned NumRdCls = 3,
    localparam int unsigned NumWrCls = 3,
    localparam int unsigned ChanAddrW = dram_chan_addr_w(Cfg)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          active_i,
    input  logic                          b_active_i,
    // candidates of this channel, each with room in its tracker
    input  logic        [   NumRdCls-1:0] rd_cand_i,
    input  jg_sector_t                    rd_sector_i          [NumRdCls],
    input  addr_beat_t                    rd_burst_i           [NumRdCls],
    input  logic        [   NumWrCls-1:0] wr_cand_i,
    input  jg_sector_t                    wr_sector_i          [NumWrCls],
    input  addr_beat_t                    wr_burst_i           [NumWrCls],
    input  cl_slot_t                      stt_rd_info_i,
    input  cl_slot_t                      lst_rd_info_i,
    input  cl_wr_info_t                   stt_wr_info_i,
    input  cl_wr_info_t                   lst_wr_info_i,
    input  logic        [ GatherJobW-1:0] gather_job_i,
    input  logic        [            3:0] gather_first_i,
    input  logic        [ScatterJobW-1:0] scatter_job_i,
    output logic                          rd_full_o            [NumRdCls],
    output logic                          wr_full_o            [NumWrCls],
    output logic        [   NumRdCls-1:0] rd_push_o,
    output logic        [   NumWrCls-1:0] wr_push_o,
    output logic        [   NumRdCls-1:0] rd_pop_o,
    output logic        [   NumWrCls-1:0] wr_pop_o,
    // oldest burst of each class in flight on this channel
    output logic        [ GatherJobW-1:0] gather_head_job_o,
    output logic        [            3:0] gather_head_first_o,
    output cl_slot_t                      stt_rd_head_info_o,
    output cl_slot_t                      lst_rd_head_info_o,
    output jg_sector_t                    stt_wr_head_sector_o,
    output cl_wr_info_t                   stt_wr_head_info_o,
    output jg_sector_t                    lst_wr_head_sector_o,
    output cl_wr_info_t                   lst_wr_head_info_o,
    output jg_sector_t                    scatter_head_sector_o,
    output logic        [ScatterJobW-1:0] scatter_head_job_o,
    // AXI4 master of this channel
    output logic                          m_awvalid_o,
    input  logic                          m_awready_i,
    output logic        [    DramIdW-1:0] m_awid_o,
    output logic        [  ChanAddrW-1:0] m_awaddr_o,
    output logic        [            7:0] m_awlen_o,
    output logic        [            2:0] m_awsize_o,
    output logic        [            1:0] m_awburst_o,
    output logic                          m_wvalid_o,
    input  logic                          m_wready_i,
    output logic        [      DataW-1:0] m_wdata_o,
    output logic        [      StrbW-1:0] m_wstrb_o,
    output logic                          m_wlast_o,
    input  logic                          m_bvalid_i,
    output logic                          m_bready_o,
    input  logic        [    DramIdW-1:0] m_bid_i,
    input  logic        [            1:0] m_bresp_i,
    output logic                          m_arvalid_o,
    input  logic                          m_arready_i,
    output logic        [    DramIdW-1:0] m_arid_o,
    output logic        [  ChanAddrW-1:0] m_araddr_o,
    output logic        [            7:0] m_arlen_o,
    output logic        [            2:0] m_arsize_o,
    output logic        [            1:0] m_arburst_o,
    input  logic                          m_rvalid_i,
    output logic                          m_rready_o,
    input  logic        [    DramIdW-1:0] m_rid_i,
    input  logic        [            1:0] m_rresp_i,
    input  logic                          m_rlast_i,
    // read beats
    input  logic                          gather_ready_i,
    output logic                          r_fire_o,
    output logic                          r_err_o,
    output logic                          stt_push_o,
    output logic                          lst_push_o,
    output logic                          gather_push_o,
    output logic        [            1:0] r_beat_o,
    // write beats of this channel's buffers
    input  logic                          stt_valid_i,
    input  jg_data_t                      stt_data_i,
    output logic                          stt_pop_o,
    input  logic                          lst_valid_i,
    input  jg_data_t                      lst_data_i,
    output logic                          lst_pop_o,
    input  logic                          scatter_valid_i,
    input  jg_data_t                      scatter_data_i,
    output logic                          scatter_pop_o,
    // write responses
    output logic                          w_fire_o,
    output logic                          b_fire_o,
    output logic                          b_err_o,
    output class_e                        b_cls_o,
    output logic                          busy_o
);

  logic [NumRdCls-1:0] rd_hazard;
  logic [NumWrCls-1:0] wr_hazard;
  logic [NumRdCls-1:0] rd_req;
  logic [NumWrCls-1:0] wr_req;
  logic                rd_issue;
  logic [         1:0] rd_gnt_idx;
  logic                rd_busy;
  logic                wr_busy;

  // in-flight trackers of this channel: a sector lies in one channel, so no compare crosses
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
      .rd_sector_i(rd_sector_i),
      .rd_push_i(rd_push_o),
      .rd_pop_i(rd_pop_o),
      .wr_sector_i(wr_sector_i),
      .wr_push_i(wr_push_o),
      .wr_pop_i(wr_pop_o),
      .gather_job_i(gather_job_i),
      .gather_first_i(gather_first_i),
      .stt_rd_info_i(stt_rd_info_i),
      .lst_rd_info_i(lst_rd_info_i),
      .stt_wr_info_i(stt_wr_info_i),
      .lst_wr_info_i(lst_wr_info_i),
      .scatter_job_i(scatter_job_i),
      .rd_full_o(rd_full_o),
      .wr_full_o(wr_full_o),
      .rd_hazard_o(rd_hazard),
      .wr_hazard_o(wr_hazard),
      .gather_head_job_o(gather_head_job_o),
      .gather_head_first_o(gather_head_first_o),
      .stt_rd_head_info_o(stt_rd_head_info_o),
      .lst_rd_head_info_o(lst_rd_head_info_o),
      .stt_wr_head_sector_o(stt_wr_head_sector_o),
      .stt_wr_head_info_o(stt_wr_head_info_o),
      .lst_wr_head_sector_o(lst_wr_head_sector_o),
      .lst_wr_head_info_o(lst_wr_head_info_o),
      .scatter_head_sector_o(scatter_head_sector_o),
      .scatter_head_job_o(scatter_head_job_o)
  );

  assign rd_req = rd_cand_i & ~rd_hazard;
  assign wr_req = wr_cand_i & ~wr_hazard;

  jg_mem_rd #(
      .Cfg(Cfg),
      .NumCls(NumRdCls),
      .Chan(Chan)
  ) u_rd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(active_i),
      .req_i(rd_req),
      .burst_i(rd_burst_i),
      .issue_o(rd_issue),
      .push_o(rd_push_o),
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
      .gather_ready_i(gather_ready_i),
      .r_fire_o(r_fire_o),
      .r_err_o(r_err_o),
      .stt_push_o(stt_push_o),
      .lst_push_o(lst_push_o),
      .gather_push_o(gather_push_o),
      .r_beat_o(r_beat_o),
      .pop_o(rd_pop_o),
      .busy_o(rd_busy)
  );

  jg_mem_wr #(
      .Cfg(Cfg),
      .NumCls(NumWrCls),
      .NumRdCls(NumRdCls),
      .Chan(Chan)
  ) u_wr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .active_i(b_active_i),
      .req_i(wr_req),
      .sector_i(wr_sector_i),
      .burst_i(wr_burst_i),
      .rd_cand_i(rd_cand_i),
      .rd_sector_i(rd_sector_i),
      .push_o(wr_push_o),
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
      .stt_valid_i(stt_valid_i),
      .stt_data_i(stt_data_i),
      .stt_pop_o(stt_pop_o),
      .lst_valid_i(lst_valid_i),
      .lst_data_i(lst_data_i),
      .lst_pop_o(lst_pop_o),
      .scatter_valid_i(scatter_valid_i),
      .scatter_data_i(scatter_data_i),
      .scatter_pop_o(scatter_pop_o),
      .w_fire_o(w_fire_o),
      .b_fire_o(b_fire_o),
      .b_err_o(b_err_o),
      .b_cls_o(b_cls_o),
      .pop_o(wr_pop_o),
      .busy_o(wr_busy)
  );

  assign busy_o = rd_busy || wr_busy || m_arvalid_o || m_awvalid_o;

`ifndef SYNTHESIS
  // a read never issues against a write of its sector in flight on this channel, nor in the
  // cycle a write of its sector issues, and the other way round
  a_no_rd_wr_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue |-> !rd_hazard[rd_gnt_idx]);
  for (genvar r = 0; r < NumRdCls; r++) begin : g_pair_assert
    a_rd_push_chan :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_push_o[r] |-> sector_chan(
        Cfg.DramChannels, rd_sector_i[r]
    ) == 1'(Chan));
    for (genvar w = 0; w < NumWrCls; w++) begin : g_wr
      a_no_same_cycle_pair :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_push_o[r] && wr_push_o[w] |-> rd_sector_i[r] != wr_sector_i[w]);
    end
  end
  for (genvar w = 0; w < NumWrCls; w++) begin : g_wr_assert
    a_wr_push_chan :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push_o[w] |-> sector_chan(
        Cfg.DramChannels, wr_sector_i[w]
    ) == 1'(Chan));
    a_no_wr_over_rd :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_push_o[w] |-> !wr_hazard[w]);
  end

  // cover points
  cp_read_waits_on_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (rd_cand_i & rd_hazard) != '0);
  cp_write_waits_on_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (wr_cand_i & wr_hazard) != '0);
`endif

endmodule
