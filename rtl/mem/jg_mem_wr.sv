module jg_mem_wr
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned NumCls = 3,
    parameter int unsigned NumRdCls = 3,
    parameter int unsigned Chan = 0,
    localparam int unsigned ChanAddrW = dram_chan_addr_w(Cfg)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       active_i,
    // candidates, one per class
    input  logic       [   NumCls-1:0] req_i,
    input  jg_sector_t                 sector_i       [  NumCls],
    input  addr_beat_t                 burst_i        [  NumCls],
    input  logic       [ NumRdCls-1:0] rd_cand_i,
    input  jg_sector_t                 rd_sector_i    [NumRdCls],
    output logic       [   NumCls-1:0] push_o,
    // AXI4 write channels
    output logic                       m_awvalid_o,
    input  logic                       m_awready_i,
    output logic       [  DramIdW-1:0] m_awid_o,
    output logic       [ChanAddrW-1:0] m_awaddr_o,
    output logic       [          7:0] m_awlen_o,
    output logic       [          2:0] m_awsize_o,
    output logic       [          1:0] m_awburst_o,
    output logic                       m_wvalid_o,
    input  logic                       m_wready_i,
    output logic       [    DataW-1:0] m_wdata_o,
    output logic       [    StrbW-1:0] m_wstrb_o,
    output logic                       m_wlast_o,
    input  logic                       m_bvalid_i,
    output logic                       m_bready_o,
    input  logic       [  DramIdW-1:0] m_bid_i,
    input  logic       [          1:0] m_bresp_i,
    // write beats of the clients
    input  logic                       stt_valid_i,
    input  jg_data_t                   stt_data_i,
    output logic                       stt_pop_o,
    input  logic                       lst_valid_i,
    input  jg_data_t                   lst_data_i,
    output logic                       lst_pop_o,
    input  logic                       scatter_valid_i,
    input  jg_data_t                   scatter_data_i,
    output logic                       scatter_pop_o,
    // write responses
    output logic                       w_fire_o,
    output logic                       b_fire_o,
    output logic                       b_err_o,
    output class_e                     b_cls_o,
    output logic       [   NumCls-1:0] pop_o,
    output logic                       busy_o
);

  localparam int unsigned WrCountW = $clog2(Cfg.DramWrMax + 1);
  localparam int unsigned WorderDepth = 16;
  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [1:0] AxiIncr = 2'b01;

  typedef struct packed {
    class_e     cls;
    logic [1:0] beats_m1;
  } worder_t;

  logic                                    issue;
  logic                                    wr_done;
  logic       [  NumCls-1:0]               wr_wait;
  logic       [  NumCls-1:0]               pick_req;
  logic       [WrCountW-1:0]               wr_out_q;
  logic       [  NumCls-1:0]               gnt;
  logic       [         1:0]               gnt_idx;
  logic                                    aw_in_ready;
  logic       [  NumCls-1:0][NumRdCls-1:0] same_sector;
  addr_beat_t                              pick_burst;
  addr_beat_t                              aw_out;

  always_comb begin
    pick_burst = burst_i[0];
    for (int c = 1; c < NumCls; c++) begin
      if (gnt_idx == 2'(c)) begin
        pick_burst = burst_i[c];
      end
    end
  end

  // A write waits while a read candidate of the same sector is offered, so AR and AW never
  // pick one sector in the same cycle. The compare starts from flops and does not wait for
  // the read pick, which would put both arbiters in one path.
  always_comb begin
    for (int w = 0; w < NumCls; w++) begin
      for (int r = 0; r < NumRdCls; r++) begin
        same_sector[w][r] = (sector_i[w] == rd_sector_i[r]);
      end
      wr_wait[w] = (rd_cand_i & same_sector[w]) != '0;
    end
  end
  assign pick_req = req_i & ~wr_wait;
  assign issue = (|pick_req) && aw_in_ready && (wr_out_q < WrCountW'(Cfg.DramWrMax));

  jg_rr_arb #(
      .N(NumCls)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(pick_req),
      .advance_i(issue),
      .gnt_o(gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign push_o = issue ? gnt : '0;

  // AW, registered; an idle channel holds its last burst, so its flops do not follow the
  // candidates of the other channel
  jg_skid #(
      .T(addr_beat_t)
  ) u_aw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(issue),
      .in_ready_o(aw_in_ready),
      .in_data_i(issue ? pick_burst : aw_out),
      .out_valid_o(m_awvalid_o),
      .out_ready_i(m_awready_i),
      .out_data_o(aw_out)
  );

  assign m_awid_o    = aw_out.id;
  assign m_awaddr_o  = ChanAddrW'(chan_local_addr(Cfg.DramChannels, aw_out.addr));
  assign m_awlen_o   = 8'(aw_out.beats_m1);
  assign m_awsize_o  = AxiSize64;
  assign m_awburst_o = AxiIncr;

  // W follows AW handshakes in order
  logic                                worder_valid;
  logic                                worder_pop;
  worder_t                             worder_head;
  logic                                worder_ready;
  logic    [                      1:0] wbeat_q;
  logic                                w_src_valid;
  logic    [$clog2(WorderDepth+1)-1:0] unused_worder_count;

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
        w_src_valid = stt_valid_i;
        m_wdata_o   = stt_data_i;
      end
      ClsLst: begin
        w_src_valid = lst_valid_i;
        m_wdata_o   = lst_data_i;
      end
      default: begin
        w_src_valid = scatter_valid_i;
        m_wdata_o   = scatter_data_i;
      end
    endcase
  end

  assign m_wvalid_o    = worder_valid && w_src_valid;
  assign m_wstrb_o     = '1;
  assign m_wlast_o     = (wbeat_q == worder_head.beats_m1);
  assign w_fire_o      = m_wvalid_o && m_wready_i;
  assign worder_pop    = w_fire_o && m_wlast_o;

  assign stt_pop_o     = w_fire_o && (worder_head.cls == ClsStt);
  assign lst_pop_o     = w_fire_o && (worder_head.cls == ClsLst);
  assign scatter_pop_o = w_fire_o && (worder_head.cls == ClsScatter);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= '0;
    end else if (w_fire_o) begin
      wbeat_q <= m_wlast_o ? '0 : wbeat_q + 1'b1;
    end
  end

  // B
  assign m_bready_o = active_i;
  assign b_fire_o   = m_bvalid_i && active_i;
  assign b_cls_o    = class_e'(m_bid_i[1:0]);
  assign b_err_o    = (m_bresp_i != 2'b00);
  assign pop_o[0]   = b_fire_o && (b_cls_o == ClsStt);
  assign pop_o[1]   = b_fire_o && (b_cls_o == ClsLst);
  assign pop_o[2]   = b_fire_o && (b_cls_o == ClsScatter);
  assign wr_done    = b_fire_o;

  // outstanding bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_out_q <= '0;
    end else begin
      wr_out_q <= wr_out_q + WrCountW'(issue) - WrCountW'(wr_done);
    end
  end

  assign busy_o = (wr_out_q != '0);

  logic unused_bits;
  assign unused_bits = ^{m_bid_i[DramIdW-1:2], unused_worder_count};

`ifndef SYNTHESIS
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
  a_wr_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_out_q <= WrCountW'(Cfg.DramWrMax));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire_o |-> (b_cls_o != ClsGather) && (wr_out_q != '0));
  a_worder_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o && m_awready_i |-> worder_ready);
  a_w_data_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) worder_valid |-> w_src_valid);
  a_wburst_in_sector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o |-> 32'(aw_out.addr[7:6]) + 32'(aw_out.beats_m1) < 4);
  a_aw_chan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_awvalid_o |-> sector_chan(
      Cfg.DramChannels, aw_out.addr[DramAddrW-1:8]
  ) == 1'(Chan));

  // cover points
  cp_write_loses_same_sector :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (req_i & wr_wait) != '0);
`endif

endmodule
