module jg_host_trk_harness
  import jg_pkg::*;
#(
    parameter int unsigned Outstanding = 2,
    parameter int unsigned LineW = 1,
    parameter int unsigned BufferBound = 4,
    parameter int unsigned RdBound = 26,
    parameter int unsigned WrBound = 26,
    localparam int unsigned SlotIdxW = $clog2(Outstanding)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                s_awvalid_i,
    input logic [   LineW-1:0] aw_line_i,
    input logic                s_bready_i,
    input logic                s_arvalid_i,
    input logic                ar_id_i,
    input logic [   LineW-1:0] ar_line_i,
    input logic                s_rready_i,
    input logic                rd_req_ready_i,
    input logic                rd_rsp_valid_i,
    input logic [SlotIdxW-1:0] rd_rsp_slot_i,
    input logic                wr_req_ready_i,
    input logic                wr_rsp_valid_i,
    input logic [SlotIdxW-1:0] wr_rsp_slot_i
);

  localparam jg_cfg_t Cfg = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: Outstanding,
      WrOutstanding: Outstanding,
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
      SecRetDepth: 64,
      DramChannels: 2
  };
  localparam int unsigned RdSlots = Cfg.RdOutstanding;
  localparam int unsigned WrSlots = Cfg.WrOutstanding;
  localparam int unsigned AgeW = $clog2(BufferBound + 1);
  localparam int unsigned AwIdW = SlotIdxW + 1;
  localparam int unsigned LineAddrW = GranuleW + LineIdxW;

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

  // well-formed single-line requests, two read IDs, AW IDs counted so that outstanding ones differ
  logic       [  HostIdW-1:0] s_awid_i;
  logic       [HostAddrW-1:0] s_awaddr_i;
  logic       [  HostIdW-1:0] s_arid_i;
  logic       [HostAddrW-1:0] s_araddr_i;
  jg_rd_rsp_t                 rd_rsp_i;
  jg_wr_rsp_t                 wr_rsp_i;

  assign s_awaddr_i = HostAddrW'({aw_line_i, 6'd0});
  assign s_araddr_i = HostAddrW'({ar_line_i, 6'd0});
  assign s_arid_i   = HostIdW'(ar_id_i);

  logic [AwIdW-1:0] aw_count_q;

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
  logic [LineW-1:0] araddr_q;
  logic [LineW-1:0] awaddr_q;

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
  logic [  LineW-1:0] rd_line_q[RdSlots];
  logic [   AgeW-1:0] rd_age_q [RdSlots];
  logic [WrSlots-1:0] wr_pend_q;
  logic [   AgeW-1:0] wr_age_q [WrSlots];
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
        rd_pend_q[SlotIdxW'(rd_rsp_i.slot)] <= 1'b0;
      end
      if (rd_req_valid && rd_req_ready_i) begin
        rd_pend_q[SlotIdxW'(rd_req.slot)] <= 1'b1;
        rd_line_q[SlotIdxW'(rd_req.slot)] <= rd_req.line[LineW-1:0];
        rd_age_q[SlotIdxW'(rd_req.slot)]  <= '0;
      end
      if (wr_rsp_valid_i) begin
        wr_pend_q[SlotIdxW'(wr_rsp_i.slot)] <= 1'b0;
      end
      if (wr_req_valid && wr_req_ready_i) begin
        wr_pend_q[SlotIdxW'(wr_req.slot)] <= 1'b1;
        wr_age_q[SlotIdxW'(wr_req.slot)]  <= '0;
      end
    end
  end

  always_comb begin
    buffer_in_time = 1'b1;
    for (int i = 0; i < RdSlots; i++) begin
      if (rd_pend_q[i] && (rd_age_q[i] >= AgeW'(BufferBound))) buffer_in_time = 1'b0;
    end
    for (int i = 0; i < WrSlots; i++) begin
      if (wr_pend_q[i] && (wr_age_q[i] >= AgeW'(BufferBound))) buffer_in_time = 1'b0;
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
      .rd_head_o(),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o(wr_req),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i(wr_rsp_i),
      .stat_o(stat)
  );

  // Every property below holds in each reachable state. The order task proves them, and the
  // progress task assumes them, so that its induction starts only from states like these.
  localparam int unsigned Lines = 2 ** LineW;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatIdLsb = DataW + 3;

  typedef logic [LineW-1:0] line_t;

  function automatic logic fits(logic [LineAddrW-1:0] line);
    return line == LineAddrW'(line[LineW-1:0]);
  endfunction

  // reads in the address stage and in the entries
  logic   [RdSlots-1:0] rd_entry_ok;
  logic   [RdSlots-1:0] rd_link_ok;
  logic   [RdSlots-1:0] rd_queued;
  logic   [RdSlots-1:0] rd_queued_twice;
  logic                 rd_addr_ok;
  line_t                ar_line;
  line_t                rd_entry_line[RdSlots];

  assign ar_line = u_trk.ar_q.line[LineW-1:0];
  assign rd_addr_ok = !u_trk.ar_valid_q || (fits(u_trk.ar_q.line) && !u_trk.ar_q.fake
      && (u_trk.ar_q.len == 8'd0) && u_props.rd_out_q[ar_line] && !u_props.rd_issued_q[ar_line]
      && !u_props.rd_answered_q[ar_line] && (u_props.rd_id_q[ar_line] == u_trk.ar_q.id));

  for (genvar e = 0; e < RdSlots; e++) begin : g_rd_entry
    line_t                  line;
    logic                   here;
    logic                   issued;
    logic                   responded;
    logic                   flags_ok;
    logic                   shadow_ok;
    logic                   buffer_ok;
    logic                   wait_ok;
    logic                   block_ok;
    logic                   prev_ok;
    logic                   ahead_ok;
    logic                   tail_ok;
    logic    [SlotIdxW-1:0] wait_idx;
    logic    [SlotIdxW-1:0] block_idx;
    logic    [SlotIdxW-1:0] prev;
    logic    [SlotIdxW-1:0] ahead;

    assign line = rd_entry_line[e];
    assign rd_entry_line[e] = u_trk.u_rd.line_q[e][LineW-1:0];
    assign here = rd_req_valid && (rd_req.slot == RdSlotW'(e));
    assign issued = u_trk.u_rd.issued_q[e];
    assign responded = u_trk.u_rd.responded_q[e];
    assign wait_idx = u_trk.u_rd.wait_idx_q[e];
    assign block_idx = u_trk.u_rd.blocks_idx_q[e];
    assign prev = u_trk.u_rd.prev_q[e];
    assign ahead = u_trk.u_rd.ahead_idx_q[e];

    assign flags_ok = fits(u_trk.u_rd.line_q[e]) && !u_trk.u_rd.fake_q[e]
        && u_trk.u_rd.single_q[e] && !u_trk.u_rd.err_q[e] && (u_trk.u_rd.len_q[e] == 8'd0)
        && (issued || !responded) && (u_trk.u_rd.late_q[e] || !u_trk.u_rd.wait_q[e])
        && !(issued && u_trk.u_rd.wait_q[e]);
    assign shadow_ok = u_props.rd_out_q[line] && (u_props.rd_id_q[line] == u_trk.u_rd.id_q[e])
        && (u_props.rd_issued_q[line] == (issued && !here))
        && (u_props.rd_answered_q[line] == responded);
    assign buffer_ok = (rd_pend_q[e] == (issued && !responded && !here))
        && (!rd_pend_q[e] || (rd_line_q[e] == line))
        && (!issued || here || (u_props.slot_line_q[e] == line))
        && (!here || (issued && fits({rd_req.granule, rd_req.line})
            && (rd_req.line[LineW-1:0] == line)))
        && (!responded || (u_trk.u_rd.u_slots.g_flops.mem_q[e] == DataW'(line)));
    assign rd_entry_ok[e] = u_trk.u_rd.valid_q[e] ? (flags_ok && shadow_ok && buffer_ok)
        : !(rd_pend_q[e] || here);

    // a read waits on an older write of its line and blocks only younger ones
    assign wait_ok = !u_trk.u_rd.wait_q[e] || (u_trk.u_wr.valid_q[wait_idx]
        && (u_trk.u_wr.line_q[wait_idx] == u_trk.u_rd.line_q[e])
        && u_props.rd_after_wr_q[line][wait_idx]);
    assign block_ok = !u_trk.u_rd.blocks_q[e] || responded || (u_trk.u_wr.valid_q[block_idx]
        && !u_trk.u_wr.issued_q[block_idx]
        && (u_trk.u_wr.line_q[block_idx] == u_trk.u_rd.line_q[e])
        && !u_props.rd_after_wr_q[line][block_idx]);
    assign prev_ok = !u_trk.u_rd.has_prev_q[e] || u_trk.u_rd.recheck_q[e]
        || (u_trk.u_rd.valid_q[prev] && (prev != SlotIdxW'(e))
            && (u_trk.u_rd.id_q[prev] == u_trk.u_rd.id_q[e])
            && u_props.rd_before_q[line][rd_entry_line[prev]]);
    // a read held for an older read of its ID behind the same write, which has not yet been
    // taken for the buffer
    assign ahead_ok = !u_trk.u_rd.ahead_q[e] || (u_trk.u_rd.late_q[e]
        && u_trk.u_rd.valid_q[ahead] && (ahead != SlotIdxW'(e)) && u_trk.u_rd.late_q[ahead]
        && (u_trk.u_rd.id_q[ahead] == u_trk.u_rd.id_q[e])
        && (u_trk.u_rd.line_q[ahead] == u_trk.u_rd.line_q[e])
        && (!u_trk.u_rd.issued_q[ahead]
            || (u_trk.u_rd.issue_taken && (u_trk.u_rd.issue_taken_idx == ahead))));
    always_comb begin
      tail_ok = 1'b1;
      for (int f = 0; f < RdSlots; f++) begin
        if ((f != e) && u_trk.u_rd.valid_q[f] && u_trk.u_rd.id_tail_q[e]
            && u_trk.u_rd.id_tail_q[f] && (u_trk.u_rd.id_q[f] == u_trk.u_rd.id_q[e])) begin
          tail_ok = 1'b0;
        end
      end
    end

    // the in-order issue queue holds the entries that neither issued nor waited
    always_comb begin
      rd_queued[e]       = 1'b0;
      rd_queued_twice[e] = 1'b0;
      for (int i = 0; i < RdSlots; i++) begin
        if ((32'(i) < 32'(u_trk.u_rd.u_issue.u_order.count_q))
            && (u_trk.u_rd.u_issue.u_order.mem_q[
                SlotIdxW'(u_trk.u_rd.u_issue.u_order.rd_ptr_q + SlotIdxW'(i))] == SlotIdxW'(e)))
        begin
          rd_queued_twice[e] = rd_queued[e];
          rd_queued[e]       = 1'b1;
        end
      end
    end

    assign rd_link_ok[e] = !u_trk.u_rd.valid_q[e]
        || (wait_ok && block_ok && prev_ok && ahead_ok && tail_ok);
  end

  // beats after the entries: the slot read, its output stage and the beat queue
  logic [BeatDepth-1:0] beat_live;
  logic [BeatDepth-1:0] beat_ok;
  line_t                beat_line    [BeatDepth];
  line_t                stage1_line;
  line_t                stage2_line;
  logic                 stage1_ok;
  logic                 stage2_ok;

  assign stage1_line = u_trk.u_rd.u_slots.g_flops.read_q[LineW-1:0];
  assign stage2_line = u_trk.u_rd.slot_rdata[LineW-1:0];
  assign stage1_ok = !u_trk.u_rd.stage1_valid_q || (!u_trk.u_rd.stage1_q.zero
      && u_trk.u_rd.stage1_q.last && u_trk.u_rd.u_slots.read_d1
      && (u_trk.u_rd.u_slots.g_flops.read_q == DataW'(stage1_line))
      && u_props.rd_answered_q[stage1_line]
      && (u_props.rd_id_q[stage1_line] == u_trk.u_rd.stage1_q.id));
  assign stage2_ok = !u_trk.u_rd.stage2_valid_q || (!u_trk.u_rd.stage2_q.zero
      && u_trk.u_rd.stage2_q.last && (u_trk.u_rd.slot_rdata == DataW'(stage2_line))
      && u_props.rd_answered_q[stage2_line]
      && (u_props.rd_id_q[stage2_line] == u_trk.u_rd.stage2_q.id));

  for (genvar i = 0; i < BeatDepth; i++) begin : g_beat
    logic [1:0] slot;
    logic [BeatIdLsb+HostIdW-1:0] beat;

    assign slot = 2'(u_trk.u_rd.u_beats.rd_ptr_q + 2'(i));
    assign beat = u_trk.u_rd.u_beats.mem_q[slot];
    assign beat_live[i] = 32'(i) < 32'(u_trk.u_rd.u_beats.count_q);
    assign beat_line[i] = beat[LineW-1:0];
    assign beat_ok[i] = !beat_live[i] || ((beat[DataW-1:0] == DataW'(beat_line[i]))
        && beat[DataW] && (beat[DataW+2:DataW+1] == 2'b00)
        && (beat[BeatIdLsb+:HostIdW] == u_props.rd_id_q[beat_line[i]])
        && u_props.rd_answered_q[beat_line[i]]);
  end

  // every outstanding read is in exactly one place
  logic rd_lines_exact;

  always_comb begin
    rd_lines_exact = 1'b1;
    for (int l = 0; l < Lines; l++) begin
      int unsigned places;
      places = 32'(u_trk.ar_valid_q && (ar_line == line_t'(l)));
      for (int e = 0; e < RdSlots; e++) begin
        places += 32'(u_trk.u_rd.valid_q[e] && (rd_entry_line[e] == line_t'(l)));
      end
      places += 32'(u_trk.u_rd.stage1_valid_q && (stage1_line == line_t'(l)));
      places += 32'(u_trk.u_rd.stage2_valid_q && (stage2_line == line_t'(l)));
      for (int i = 0; i < BeatDepth; i++) begin
        places += 32'(beat_live[i] && (beat_line[i] == line_t'(l)));
      end
      if (places != 32'(u_props.rd_out_q[l])) rd_lines_exact = 1'b0;

      // a read is in the address stage in the cycle after its AR, and only then
      if (u_props.rd_out_q[l] && ((u_props.rd_age_q[l] == '0)
          != (u_trk.ar_valid_q && (ar_line == line_t'(l))))) begin
        rd_lines_exact = 1'b0;
      end
    end
  end

  logic rd_count_exact;
  logic rd_entries_known;
  logic rd_links_exact;
  logic rd_beats_known;

  assign rd_count_exact = (32'(u_trk.rd_open_q) == 32'($countones(u_props.rd_out_q)))
      && (32'(u_trk.rd_open_q) == 32'(u_trk.ar_valid_q) + 32'(u_trk.u_rd.used_q)
          + 32'(u_trk.u_rd.stage1_valid_q) + 32'(u_trk.u_rd.stage2_valid_q)
          + 32'(u_trk.u_rd.u_beats.count_q))
      && (32'(u_trk.u_rd.used_q) == 32'($countones(u_trk.u_rd.valid_q)))
      && ((32'(u_trk.u_rd.used_q) == RdSlots) || !u_trk.u_rd.valid_q[u_trk.u_rd.free_idx_q]);
  assign rd_entries_known = rd_addr_ok && (rd_entry_ok == '1)
      && (!rd_req_valid || (32'(rd_req.slot) < RdSlots));
  assign rd_links_exact = (rd_link_ok == '1) && (rd_queued_twice == '0)
      && (rd_queued == (u_trk.u_rd.valid_q & ~u_trk.u_rd.issued_q & ~u_trk.u_rd.late_q))
      && ((u_trk.u_rd.u_issue.u_order.count_q == '0)
          || (u_trk.u_rd.u_issue.u_order.head_q
              == u_trk.u_rd.u_issue.u_order.mem_q[u_trk.u_rd.u_issue.u_order.rd_ptr_q]));
  assign rd_beats_known = stage1_ok && stage2_ok && (beat_ok == '1) && !u_trk.u_rd.burst_q
      && ((u_trk.u_rd.u_beats.count_q == '0)
          || (u_trk.u_rd.u_beats.head_q == u_trk.u_rd.u_beats.mem_q[u_trk.u_rd.u_beats.rd_ptr_q]));

  // writes, which sit in the same ring positions as in the checker
  logic [WrSlots-1:0] wr_entry_ok;
  logic [WrSlots-1:0] wr_link_ok;
  logic [WrSlots-1:0] wr_unissued;
  logic [WrSlots-1:0] wr_age_ok;
  int unsigned        wr_issued;

  always_comb begin
    wr_issued = 0;
    for (int e = 0; e < WrSlots; e++) begin
      wr_issued += 32'(u_trk.u_wr.valid_q[e] && u_trk.u_wr.issued_q[e]);
    end
  end

  for (genvar e = 0; e < WrSlots; e++) begin : g_wr_entry
    int unsigned            offset;
    logic                   here;
    logic                   issued;
    logic                   responded;
    logic                   entry_ok;
    logic    [SlotIdxW-1:0] prev;

    assign offset = 32'(SlotIdxW'(SlotIdxW'(e) - u_trk.u_wr.head_q));
    assign here = wr_req_valid && (wr_req.slot == WrSlotW'(e));
    assign issued = u_trk.u_wr.issued_q[e];
    assign responded = u_trk.u_wr.responded_q[e];
    assign prev = u_trk.u_wr.prev_q[e];

    assign entry_ok = fits(u_trk.u_wr.line_q[e]) && !u_trk.u_wr.fake_q[e] && !u_trk.u_wr.err_q[e]
        && (u_trk.u_wr.len_q[e] == 8'd0) && u_props.wr_out_q[e]
        && (u_props.wr_line_q[e] == u_trk.u_wr.line_q[e][LineW-1:0])
        && (u_props.wr_id_q[e] == u_trk.u_wr.id_q[e]) && (issued == (offset < wr_issued))
        && (u_props.wr_answered_q[e] == responded) && (issued || !responded)
        && (responded || !u_trk.u_wr.cleared_q[e])
        && (wr_pend_q[e] == (issued && !responded && !here))
        && (!issued || here || (u_props.slot_ring_q[e] == SlotIdxW'(e)));
    assign wr_entry_ok[e] = (u_trk.u_wr.valid_q[e] == (offset < 32'(u_trk.u_wr.used_q)))
        && (u_trk.u_wr.valid_q[e] ? entry_ok : !(wr_pend_q[e] || here));
    assign wr_unissued[e] = u_trk.u_wr.valid_q[e] && !issued;

    // a write waits only on an older write of its line that has not cleared
    assign wr_link_ok[e] = !u_trk.u_wr.valid_q[e] || !u_trk.u_wr.has_prev_q[e]
        || (u_trk.u_wr.valid_q[prev] && (prev != SlotIdxW'(e))
            && (u_trk.u_wr.line_q[prev] == u_trk.u_wr.line_q[e])
            && !u_trk.u_wr.cleared_q[prev] && !u_trk.u_wr.cleared_q[e]
            && (32'(SlotIdxW'(prev - u_trk.u_wr.head_q)) < offset));

    // a write is in the address stage in the cycle after its AW, and only then
    assign wr_age_ok[e] = !u_props.wr_out_q[e] || ((u_props.wr_age_q[e] == '0)
        == (u_trk.aw_valid_q && (u_trk.u_wr.tail_q == SlotIdxW'(e))));
  end

  logic wr_count_exact;
  logic wr_entries_known;
  logic wr_links_exact;

  assign wr_count_exact = (32'(u_trk.wr_open_q) == 32'($countones(u_props.wr_out_q)))
      && (32'(u_trk.wr_open_q) == 32'(u_trk.aw_valid_q) + 32'(u_trk.u_wr.used_q)
          + 32'(s_bvalid))
      && (32'(u_trk.u_wr.used_q) == 32'($countones(u_trk.u_wr.valid_q)))
      && (SlotIdxW'(u_trk.u_wr.tail_q + SlotIdxW'(u_trk.aw_valid_q)) == u_props.wr_tail_q)
      && (SlotIdxW'(u_trk.u_wr.head_q - SlotIdxW'(s_bvalid)) == u_props.wr_head_q)
      && (SlotIdxW'(u_trk.u_wr.tail_q - u_trk.u_wr.head_q) == SlotIdxW'(u_trk.u_wr.used_q))
      && (SlotIdxW'(u_trk.u_wr.head_q + SlotIdxW'(wr_issued)) == u_trk.u_wr.issue_q)
      && (32'(w_owed_q) + 32'(u_trk.u_wr.u_wdata.count_q)
          == 32'(u_trk.aw_valid_q) + 32'($countones(wr_unissued)));
  assign wr_entries_known = (wr_entry_ok == '1) && (wr_age_ok == '1)
      && (u_trk.u_wr.drain_q == '0)
      && (!u_trk.aw_valid_q || (fits(u_trk.aw_q.line) && !u_trk.aw_q.fake
          && (u_trk.aw_q.len == 8'd0) && u_props.wr_out_q[u_trk.u_wr.tail_q]
          && (u_props.wr_line_q[u_trk.u_wr.tail_q] == u_trk.aw_q.line[LineW-1:0])
          && (u_props.wr_id_q[u_trk.u_wr.tail_q] == u_trk.aw_q.id)))
      && (!s_bvalid || (u_props.wr_out_q[u_props.wr_head_q]
          && (u_props.wr_id_q[u_props.wr_head_q] == s_bid) && (s_bresp == 2'b00)))
      && (wr_req_valid ? ((32'(wr_req.slot) < WrSlots) && fits({wr_req.granule, wr_req.line})
          && u_trk.u_wr.valid_q[SlotIdxW'(wr_req.slot)]
          && (wr_req.line == u_trk.u_wr.line_q[SlotIdxW'(wr_req.slot)][LineIdxW-1:0])
          && (SlotIdxW'(wr_req.slot) == u_props.wr_issue_q)
          && (u_trk.u_wr.issue_q == SlotIdxW'(u_props.wr_issue_q + 1'b1)))
          : (u_trk.u_wr.issue_q == u_props.wr_issue_q));
  assign wr_links_exact = wr_link_ok == '1;

  // the three queues keep their flags and pointers in step with their counts
  logic fifos_sound;

  assign fifos_sound = (32'(u_trk.u_rd.u_beats.count_q) <= BeatDepth)
      && (u_trk.u_rd.u_beats.room_q == (32'(u_trk.u_rd.u_beats.count_q) != BeatDepth))
      && (u_trk.u_rd.u_beats.filled_q == (u_trk.u_rd.u_beats.count_q != '0))
      && (u_trk.u_rd.u_beats.wr_ptr_q
          == 2'(u_trk.u_rd.u_beats.rd_ptr_q + 2'(u_trk.u_rd.u_beats.count_q)))
      && (32'(u_trk.u_rd.u_issue.u_order.count_q) <= RdSlots)
      && (u_trk.u_rd.u_issue.u_order.room_q
          == (32'(u_trk.u_rd.u_issue.u_order.count_q) != RdSlots))
      && (u_trk.u_rd.u_issue.u_order.filled_q == (u_trk.u_rd.u_issue.u_order.count_q != '0))
      && (u_trk.u_rd.u_issue.u_order.wr_ptr_q
          == SlotIdxW'(u_trk.u_rd.u_issue.u_order.rd_ptr_q
              + SlotIdxW'(u_trk.u_rd.u_issue.u_order.count_q)))
      && (32'(u_trk.u_wr.u_wdata.count_q) <= 4)
      && (u_trk.u_wr.u_wdata.room_q == (32'(u_trk.u_wr.u_wdata.count_q) != 4))
      && (u_trk.u_wr.u_wdata.filled_q == (u_trk.u_wr.u_wdata.count_q != '0))
      && (u_trk.u_wr.u_wdata.wr_ptr_q
          == 2'(u_trk.u_wr.u_wdata.rd_ptr_q + 2'(u_trk.u_wr.u_wdata.count_q)));

`ifdef FORMAL
`ifdef FORMAL_PROGRESS
  m_rd_count_exact :
  assume property (@(posedge clk_i) !rst_ni || rd_count_exact);
  m_rd_lines_exact :
  assume property (@(posedge clk_i) !rst_ni || rd_lines_exact);
  m_rd_entries_known :
  assume property (@(posedge clk_i) !rst_ni || rd_entries_known);
  m_rd_links_exact :
  assume property (@(posedge clk_i) !rst_ni || rd_links_exact);
  m_rd_beats_known :
  assume property (@(posedge clk_i) !rst_ni || rd_beats_known);
  m_wr_count_exact :
  assume property (@(posedge clk_i) !rst_ni || wr_count_exact);
  m_wr_entries_known :
  assume property (@(posedge clk_i) !rst_ni || wr_entries_known);
  m_wr_links_exact :
  assume property (@(posedge clk_i) !rst_ni || wr_links_exact);
  m_fifos_sound :
  assume property (@(posedge clk_i) !rst_ni || fifos_sound);
`else
  a_rd_count_exact :
  assert property (@(posedge clk_i) !rst_ni || rd_count_exact);
  a_rd_lines_exact :
  assert property (@(posedge clk_i) !rst_ni || rd_lines_exact);
  a_rd_entries_known :
  assert property (@(posedge clk_i) !rst_ni || rd_entries_known);
  a_rd_links_exact :
  assert property (@(posedge clk_i) !rst_ni || rd_links_exact);
  a_rd_beats_known :
  assert property (@(posedge clk_i) !rst_ni || rd_beats_known);
  a_wr_count_exact :
  assert property (@(posedge clk_i) !rst_ni || wr_count_exact);
  a_wr_entries_known :
  assert property (@(posedge clk_i) !rst_ni || wr_entries_known);
  a_wr_links_exact :
  assert property (@(posedge clk_i) !rst_ni || wr_links_exact);
  a_fifos_sound :
  assert property (@(posedge clk_i) !rst_ni || fifos_sound);
`endif
`else
  a_rd_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count_exact);
  a_rd_lines_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_lines_exact);
  a_rd_entries_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_entries_known);
  a_rd_links_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_links_exact);
  a_rd_beats_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_beats_known);
  a_wr_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_count_exact);
  a_wr_entries_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_entries_known);
  a_wr_links_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_links_exact);
  a_fifos_sound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifos_sound);
`endif

`ifdef COVER
  // reachability: a read issued after a write to its line, and R and B in one cycle
  logic             wrote_q;
  logic [LineW-1:0] wrote_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrote_q      <= 1'b0;
      wrote_line_q <= '0;
    end else if (wr_req_valid && wr_req_ready_i) begin
      wrote_q      <= 1'b1;
      wrote_line_q <= wr_req.line[LineW-1:0];
    end
  end

  c_read_after_write :
  cover property (@(posedge clk_i) rst_ni && rd_req_valid && wrote_q &&
    (rd_req.line[LineW-1:0] == wrote_line_q));
  c_r_and_b :
  cover property (@(posedge clk_i) rst_ni && s_rvalid && s_rready_i && s_bvalid && s_bready_i);

`endif

  jg_host_trk_props #(
      .Cfg(Cfg),
      .LineW(LineW),
      .RdBound(RdBound),
      .WrBound(WrBound)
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
