module jg_host_trk_harness
  import jg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       s_awvalid_i,
    input logic [1:0] aw_line_i,
    input logic       s_bready_i,
    input logic       s_arvalid_i,
    input logic       ar_id_i,
    input logic [1:0] ar_line_i,
    input logic       s_rready_i,
    input logic       rd_req_ready_i,
    input logic       rd_rsp_valid_i,
    input logic [1:0] rd_rsp_slot_i,
    input logic       wr_req_ready_i,
    input logic       wr_rsp_valid_i,
    input logic [1:0] wr_rsp_slot_i
);

  localparam jg_cfg_t Cfg = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: 4,
      WrOutstanding: 4,
      TagSets: 8,
      TagWays: 4,
      ChainMax: 4,
      SttSets: 8,
      SttWays: 4,
      SttMissMax: 8,
      SubBlocks: 256,
      NumDcmp: 1,
      NumCmp: 1,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 64,
      SecRetDepth: 64
  };
  localparam int unsigned LineAddrW = GranuleW + LineIdxW;
  localparam int unsigned BufferBound = 4;
  localparam int unsigned RdSlots = Cfg.RdOutstanding;
  localparam int unsigned WrSlots = Cfg.WrOutstanding;

  logic                       s_awready;
  logic                       s_wvalid;
  logic                       s_wready;
  logic                       s_bvalid;
  logic         [HostIdW-1:0] s_bid;
  logic         [        1:0] s_bresp;
  logic                       s_arready;
  logic                       s_rvalid;
  logic         [HostIdW-1:0] s_rid;
  logic         [  DataW-1:0] s_rdata;
  logic         [        1:0] s_rresp;
  logic                       s_rlast;
  logic                       rd_idle;
  logic                       wr_idle;
  logic                       rd_req_valid;
  jg_rd_req_t                 rd_req;
  logic                       rd_rsp_ready;
  logic                       wr_req_valid;
  jg_wr_req_t                 wr_req;
  jg_stat_evt_t               stat;
  logic                       started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  m_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // well-formed single-line requests to four lines, two read IDs, the AW ID set by the checker
  logic       [  HostIdW-1:0] s_awid_i;
  logic       [HostAddrW-1:0] s_awaddr_i;
  logic       [  HostIdW-1:0] s_arid_i;
  logic       [HostAddrW-1:0] s_araddr_i;
  jg_rd_rsp_t                 rd_rsp_i;
  jg_wr_rsp_t                 wr_rsp_i;

  assign s_awaddr_i = HostAddrW'({aw_line_i, 6'd0});
  assign s_araddr_i = HostAddrW'({ar_line_i, 6'd0});
  assign s_arid_i   = HostIdW'(ar_id_i);

  logic [3:0] aw_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
    end else if (s_awvalid_i && s_awready) begin
      aw_count_q <= aw_count_q + 1'b1;
    end
  end

  assign s_awid_i = HostIdW'(aw_count_q);

  // handshakes held until taken, stalls of one cycle at most
  logic ar_wait_q;
  logic aw_wait_q;
  logic r_stall_q;
  logic b_stall_q;
  logic rd_stall_q;
  logic wr_stall_q;
  logic arid_q;
  logic [1:0] araddr_q;
  logic [1:0] awaddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q  <= 1'b0;
      aw_wait_q  <= 1'b0;
      r_stall_q  <= 1'b0;
      b_stall_q  <= 1'b0;
      rd_stall_q <= 1'b0;
      wr_stall_q <= 1'b0;
      arid_q     <= '0;
      araddr_q   <= '0;
      awaddr_q   <= '0;
    end else begin
      ar_wait_q  <= s_arvalid_i && !s_arready;
      aw_wait_q  <= s_awvalid_i && !s_awready;
      r_stall_q  <= s_rvalid && !s_rready_i;
      b_stall_q  <= s_bvalid && !s_bready_i;
      rd_stall_q <= rd_req_valid && !rd_req_ready_i;
      wr_stall_q <= wr_req_valid && !wr_req_ready_i;
      arid_q     <= ar_id_i;
      araddr_q   <= ar_line_i;
      awaddr_q   <= aw_line_i;
    end
  end

  m_ar_kept :
  assume property (@(posedge clk_i) !rst_ni || !ar_wait_q ||
    (s_arvalid_i && (ar_id_i == arid_q) && (ar_line_i == araddr_q)));
  m_aw_kept :
  assume property (@(posedge clk_i) !rst_ni || !aw_wait_q ||
    (s_awvalid_i && (aw_line_i == awaddr_q)));
  m_r_taken :
  assume property (@(posedge clk_i) !rst_ni || !r_stall_q || s_rready_i);
  m_b_taken :
  assume property (@(posedge clk_i) !rst_ni || !b_stall_q || s_bready_i);
  m_rd_req_taken :
  assume property (@(posedge clk_i) !rst_ni || !rd_stall_q || rd_req_ready_i);
  m_wr_req_taken :
  assume property (@(posedge clk_i) !rst_ni || !wr_stall_q || wr_req_ready_i);

  // W follows its AW and is offered at once
  logic [2:0] w_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q <= '0;
    end else begin
      w_owed_q <= w_owed_q + 3'(s_awvalid_i && s_awready) - 3'(s_wvalid && s_wready);
    end
  end

  assign s_wvalid = (w_owed_q != '0);

  // buffer model: answers every request within BufferBound cycles, read data is the line
  logic [RdSlots-1:0] rd_pend_q;
  logic [LineAddrW-1:0] rd_line_q[RdSlots];
  logic [2:0] rd_age_q[RdSlots];
  logic [WrSlots-1:0] wr_pend_q;
  logic [2:0] wr_age_q[WrSlots];
  logic rd_rsp_legal;
  logic wr_rsp_legal;
  logic buffer_in_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= '0;
      wr_pend_q <= '0;
      for (int i = 0; i < RdSlots; i++) begin
        rd_line_q[i] <= '0;
        rd_age_q[i]  <= '0;
      end
      for (int i = 0; i < WrSlots; i++) begin
        wr_age_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < RdSlots; i++) begin
        if (rd_pend_q[i]) rd_age_q[i] <= rd_age_q[i] + 1'b1;
      end
      for (int i = 0; i < WrSlots; i++) begin
        if (wr_pend_q[i]) wr_age_q[i] <= wr_age_q[i] + 1'b1;
      end
      if (rd_rsp_valid_i) begin
        rd_pend_q[2'(rd_rsp_i.slot)] <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready_i) begin
        rd_pend_q[2'(rd_req.slot)] <= 1'b1;
        rd_line_q[2'(rd_req.slot)] <= {rd_req.granule, rd_req.line};
        rd_age_q[2'(rd_req.slot)]  <= '0;
      end
      if (wr_rsp_valid_i) begin
        wr_pend_q[2'(wr_rsp_i.slot)] <= 1'b0;
      end
      if (wr_req_valid && wr_req_ready_i) begin
        wr_pend_q[2'(wr_req.slot)] <= 1'b1;
        wr_age_q[2'(wr_req.slot)]  <= '0;
      end
    end
  end

  always_comb begin
    buffer_in_time = 1'b1;
    for (int i = 0; i < RdSlots; i++) begin
      if (rd_pend_q[i] && (rd_age_q[i] >= 3'(BufferBound))) buffer_in_time = 1'b0;
    end
    for (int i = 0; i < WrSlots; i++) begin
      if (wr_pend_q[i] && (wr_age_q[i] >= 3'(BufferBound))) buffer_in_time = 1'b0;
    end
  end

  always_comb begin
    rd_rsp_i      = '0;
    rd_rsp_i.slot = RdSlotW'(rd_rsp_slot_i);
    rd_rsp_i.data = DataW'(rd_line_q[rd_rsp_slot_i]);
    wr_rsp_i      = '0;
    wr_rsp_i.slot = WrSlotW'(wr_rsp_slot_i);
  end

  assign rd_rsp_legal = rd_pend_q[rd_rsp_slot_i];
  assign wr_rsp_legal = wr_pend_q[wr_rsp_slot_i];

  m_rd_rsp_legal :
  assume property (@(posedge clk_i) !rst_ni || !rd_rsp_valid_i || rd_rsp_legal);
  m_wr_rsp_legal :
  assume property (@(posedge clk_i) !rst_ni || !wr_rsp_valid_i || wr_rsp_legal);
  m_buffer_in_time :
  assume property (@(posedge clk_i) !rst_ni || buffer_in_time);

`ifndef FORMAL_PROGRESS
  a_rd_rsp_ready :
  assert property (@(posedge clk_i) !rst_ni || rd_rsp_ready);
`endif

  jg_host_trk #(
      .Cfg(Cfg)
  ) u_trk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_awvalid_i(s_awvalid_i),
      .s_awready_o(s_awready),
      .s_awid_i(s_awid_i),
      .s_awaddr_i(s_awaddr_i),
      .s_awlen_i(8'd0),
      .s_awsize_i(3'd6),
      .s_awburst_i(2'b01),
      .s_wvalid_i(s_wvalid),
      .s_wready_o(s_wready),
      .s_wdata_i('0),
      .s_wstrb_i('1),
      .s_wlast_i(1'b1),
      .s_bvalid_o(s_bvalid),
      .s_bready_i(s_bready_i),
      .s_bid_o(s_bid),
      .s_bresp_o(s_bresp),
      .s_arvalid_i(s_arvalid_i),
      .s_arready_o(s_arready),
      .s_arid_i(s_arid_i),
      .s_araddr_i(s_araddr_i),
      .s_arlen_i(8'd0),
      .s_arsize_i(3'd6),
      .s_arburst_i(2'b01),
      .s_rvalid_o(s_rvalid),
      .s_rready_i(s_rready_i),
      .s_rid_o(s_rid),
      .s_rdata_o(s_rdata),
      .s_rresp_o(s_rresp),
      .s_rlast_o(s_rlast),
      .enable_i(1'b1),
      .hold_i(1'b0),
      .park_i(1'b0),
      .rd_idle_o(rd_idle),
      .wr_idle_o(wr_idle),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o(rd_req),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i(rd_rsp_i),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o(wr_req),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i(wr_rsp_i),
      .stat_o(stat)
  );

`ifdef COVER
  // reachability: a read issued after a write to its line, and R and B in one cycle
  logic                 wrote_q;
  logic [LineAddrW-1:0] wrote_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrote_q      <= 1'b0;
      wrote_line_q <= '0;
    end else if (wr_req_valid && wr_req_ready_i) begin
      wrote_q      <= 1'b1;
      wrote_line_q <= {wr_req.granule, wr_req.line};
    end
  end

  c_read_after_write :
  cover property (@(posedge clk_i) rst_ni && rd_req_valid && wrote_q &&
    ({rd_req.granule, rd_req.line} == wrote_line_q));
  c_r_and_b :
  cover property (@(posedge clk_i) rst_ni && s_rvalid && s_rready_i && s_bvalid && s_bready_i);

`endif

  jg_host_trk_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_awvalid_i(s_awvalid_i),
      .s_awready_o(s_awready),
      .s_awid_i(s_awid_i),
      .s_awaddr_i(s_awaddr_i),
      .s_bvalid_o(s_bvalid),
      .s_bready_i(s_bready_i),
      .s_bid_o(s_bid),
      .s_arvalid_i(s_arvalid_i),
      .s_arready_o(s_arready),
      .s_arid_i(s_arid_i),
      .s_araddr_i(s_araddr_i),
      .s_rvalid_o(s_rvalid),
      .s_rready_i(s_rready_i),
      .s_rid_o(s_rid),
      .s_rdata_o(s_rdata),
      .s_rlast_o(s_rlast),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o(rd_req),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i(rd_rsp_i),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o(wr_req),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i(wr_rsp_i)
  );

endmodule
