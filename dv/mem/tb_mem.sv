module tb;
  import jg_pkg::*;

  localparam jg_cfg_t Cfg = JgCfgFull;
  localparam int unsigned WatchdogCycles = 200000;
  // sector regions: table lines, list sectors, gather sources, scatter targets, shared
  localparam int unsigned SttBase = 32'h0100;
  localparam int unsigned LstBase = 32'h0200;
  localparam int unsigned GatherBase = 32'h0300;
  localparam int unsigned ScatterBase = 32'h0400;
  localparam int unsigned SharedBase = 32'h0500;
  localparam int unsigned RegionSectors = 64;
  localparam int unsigned NumSubBlocks = 256;
  localparam logic [DramIdW-1:0] LstId = DramIdW'(1);

  typedef logic [DramAddrW-1:0] addr_t;
  typedef logic [DramAddrW-7:0] beat_addr_t;

  logic                         clk;
  logic                         rst_n;

  // AXI
  logic                         awvalid;
  logic                         awready;
  logic         [  DramIdW-1:0] awid;
  logic         [DramAddrW-1:0] awaddr;
  logic         [          7:0] awlen;
  logic         [          2:0] awsize;
  logic         [          1:0] awburst;
  logic                         wvalid;
  logic                         wready;
  logic         [    DataW-1:0] wdata;
  logic         [    StrbW-1:0] wstrb;
  logic                         wlast;
  logic                         bvalid;
  logic                         bready;
  logic         [  DramIdW-1:0] bid;
  logic         [          1:0] bresp;
  logic                         arvalid;
  logic                         arready;
  logic         [  DramIdW-1:0] arid;
  logic         [DramAddrW-1:0] araddr;
  logic         [          7:0] arlen;
  logic         [          2:0] arsize;
  logic         [          1:0] arburst;
  logic                         rvalid;
  logic                         rready;
  logic         [  DramIdW-1:0] rid;
  logic         [    DataW-1:0] rdata;
  logic         [          1:0] rresp;
  logic                         rlast;

  // clients
  logic                         stt_mreq_valid;
  logic                         stt_mreq_ready;
  jg_mreq_t                     stt_mreq;
  logic                         stt_mw_valid;
  logic                         stt_mw_ready;
  jg_mwdata_t                   stt_mw;
  logic                         stt_mr_valid;
  logic                         stt_mr_ready;
  jg_mrdata_t                   stt_mr;
  logic                         stt_mb_valid;
  logic                         stt_mb_err;
  logic                         lst_mreq_valid;
  logic                         lst_mreq_ready;
  jg_mreq_t                     lst_mreq;
  logic                         lst_mw_valid;
  logic                         lst_mw_ready;
  jg_mwdata_t                   lst_mw;
  logic                         lst_mr_valid;
  logic                         lst_mr_ready;
  jg_mrdata_t                   lst_mr;
  logic                         lst_mb_valid;
  logic                         lst_mb_err;
  logic                         gather_valid;
  logic                         gather_ready;
  jg_xfer_req_t                 gather;
  logic                         gather_done_valid;
  jg_xfer_rsp_t                 gather_done;
  logic                         sba_gw_valid;
  logic                         sba_gw_ready;
  jg_sba_wr_t                   sba_gw;
  logic                         scatter_valid;
  logic                         scatter_ready;
  jg_xfer_req_t                 scatter;
  logic                         scatter_done_valid;
  jg_xfer_rsp_t                 scatter_done;
  logic                         sba_sr_valid;
  logic                         sba_sr_ready;
  jg_sba_addr_t                 sba_sr_addr;
  logic                         sba_sr_rsp_valid;
  jg_data_t                     sba_sr_rsp_data;
  logic                         busy;
  jg_stat_evt_t                 stat;
  logic                         err_valid;
  jg_err_t                      err;

  jg_mem #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .m_awvalid_o(awvalid),
      .m_awready_i(awready),
      .m_awid_o(awid),
      .m_awaddr_o(awaddr),
      .m_awlen_o(awlen),
      .m_awsize_o(awsize),
      .m_awburst_o(awburst),
      .m_wvalid_o(wvalid),
      .m_wready_i(wready),
      .m_wdata_o(wdata),
      .m_wstrb_o(wstrb),
      .m_wlast_o(wlast),
      .m_bvalid_i(bvalid),
      .m_bready_o(bready),
      .m_bid_i(bid),
      .m_bresp_i(bresp),
      .m_arvalid_o(arvalid),
      .m_arready_i(arready),
      .m_arid_o(arid),
      .m_araddr_o(araddr),
      .m_arlen_o(arlen),
      .m_arsize_o(arsize),
      .m_arburst_o(arburst),
      .m_rvalid_i(rvalid),
      .m_rready_o(rready),
      .m_rid_i(rid),
      .m_rdata_i(rdata),
      .m_rresp_i(rresp),
      .m_rlast_i(rlast),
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
      .busy_o(busy),
      .stat_o(stat),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_mem watchdog");
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(string msg);
    $display("FAIL %s", msg);
    $error("%s", msg);
    errors++;
  endtask

  // DRAM model
  jg_data_t    dram              [beat_addr_t];
  bit          bad_beat          [beat_addr_t];
  int unsigned rd_inflight_sector[int unsigned];
  int unsigned wr_inflight_sector[int unsigned];
  int unsigned reads_out;
  int unsigned writes_out;
  int unsigned max_reads_out;
  int unsigned max_writes_out;
  int unsigned max_fast;
  int unsigned max_slow;

  typedef struct {
    logic [DramIdW-1:0] id;
    beat_addr_t         first;
    int unsigned        beats;
    int unsigned        sent;
    int unsigned        due;
  } burst_t;

  burst_t      rq      [$];
  burst_t      aw_q    [$];
  burst_t      bq      [$];
  int unsigned w_count;
  bit          w_err;
  logic        r_toss;
  logic        aw_toss;
  logic        w_toss;

  function automatic jg_data_t dram_beat(beat_addr_t a);
    return dram.exists(a) ? dram[a] : {16{32'(a)}};
  endfunction

  int unsigned r_pick;
  int unsigned b_pick;
  bit          ar_hold;

  always @(posedge clk) begin
    r_toss  <= ($urandom_range(0, 3) != 0);
    aw_toss <= ($urandom_range(0, 3) != 0);
    w_toss  <= ($urandom_range(0, 4) != 0);
    arready <= ($urandom_range(0, 3) != 0) && !ar_hold;
    awready <= ($urandom_range(0, 3) != 0);
    if (!rst_n) begin
      rq.delete();
      aw_q.delete();
      bq.delete();
      rd_inflight_sector.delete();
      wr_inflight_sector.delete();
      w_count    = 0;
      w_err      = 0;
      reads_out  = 0;
      writes_out = 0;
    end else begin
      // address checks and hazards
      if (arvalid && arready) begin
        burst_t b;
        if ((arsize != 3'd6) || (arburst != 2'b01) || (arlen > 3) ||
            (araddr[5:0] != 0) || (int'(araddr[7:6]) + int'(arlen) > 3)) begin
          fail($sformatf("tb_mem illegal AR addr %h len %0d", araddr, arlen));
        end
        if (wr_inflight_sector.exists(araddr[DramAddrW-1:8])) begin
          fail($sformatf("tb_mem read of sector %h with a write in flight", araddr[DramAddrW-1:8]));
        end
        rd_inflight_sector[araddr[DramAddrW-1:8]] = rd_inflight_sector.exists(
            araddr[DramAddrW-1:8]) ? rd_inflight_sector[araddr[DramAddrW-1:8]] + 1 : 1;
        b.id = arid;
        b.first = araddr[DramAddrW-1:6];
        b.beats = arlen + 1;
        b.sent = 0;
        b.due = cycle + 8 + $urandom_range(0, 60);
        rq.push_back(b);
        reads_out++;
        if (reads_out > max_reads_out) max_reads_out = reads_out;
      end
      if (awvalid && awready) begin
        burst_t b;
        if ((awsize != 3'd6) || (awburst != 2'b01) || (awlen > 3) ||
            (awaddr[5:0] != 0) || (int'(awaddr[7:6]) + int'(awlen) > 3)) begin
          fail($sformatf("tb_mem illegal AW addr %h len %0d", awaddr, awlen));
        end
        if (rd_inflight_sector.exists(awaddr[DramAddrW-1:8])) begin
          fail($sformatf("tb_mem write of sector %h with a read in flight", awaddr[DramAddrW-1:8]));
        end
        wr_inflight_sector[awaddr[DramAddrW-1:8]] = wr_inflight_sector.exists(
            awaddr[DramAddrW-1:8]) ? wr_inflight_sector[awaddr[DramAddrW-1:8]] + 1 : 1;
        b.id = awid;
        b.first = awaddr[DramAddrW-1:6];
        b.beats = awlen + 1;
        b.sent = 0;
        b.due = 0;
        aw_q.push_back(b);
        writes_out++;
        if (writes_out > max_writes_out) max_writes_out = writes_out;
      end

      // W beats belong to the oldest AW
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          fail("tb_mem W beat with no AW");
        end else begin
          beat_addr_t a;
          a = aw_q[0].first + beat_addr_t'(w_count);
          if (wstrb != '1) fail("tb_mem partial strobe");
          dram[a] = wdata;
          w_err   = w_err || bad_beat.exists(a);
          w_count++;
          if (wlast != (w_count == aw_q[0].beats)) fail("tb_mem WLAST misplaced");
          if (w_count == aw_q[0].beats) begin
            burst_t b;
            b      = aw_q.pop_front();
            b.due  = cycle + 4 + $urandom_range(0, 40);
            b.sent = w_err;
            bq.push_back(b);
            w_count = 0;
            w_err   = 0;
          end
        end
      end

      // R: pick any due burst whose ID has no older burst still open, one beat a cycle
      if (rvalid && rready) begin
        int unsigned k;
        k = r_pick;
        rq[k].sent++;
        if (rq[k].sent == rq[k].beats) begin
          begin
            int unsigned sct;
            sct = rq[k].first[DramAddrW-7:2];
            rd_inflight_sector[sct] = rd_inflight_sector[sct] - 1;
            if (rd_inflight_sector[sct] == 0) rd_inflight_sector.delete(sct);
          end
          rq.delete(k);
          reads_out--;
        end
      end
      if (bvalid && bready) begin
        if (bresp != 2'b00) b_errs_sent++;
        begin
          int unsigned sct;
          sct = bq[b_pick].first[DramAddrW-7:2];
          wr_inflight_sector[sct] = wr_inflight_sector[sct] - 1;
          if (wr_inflight_sector[sct] == 0) wr_inflight_sector.delete(sct);
        end
        bq.delete(b_pick);
        writes_out--;
      end
    end
  end

  always @(negedge clk) begin
    int unsigned cand[$];
    rvalid <= 1'b0;
    bvalid <= 1'b0;
    cand.delete();
    for (int i = 0; i < rq.size(); i++) begin
      bit older;
      older = 1'b0;
      for (int j = 0; j < i; j++) older |= (rq[j].id == rq[i].id);
      if (!older && (rq[i].due <= cycle)) cand.push_back(i);
    end
    if ((cand.size() != 0) && r_toss) begin
      beat_addr_t a;
      r_pick = cand[$urandom_range(0, cand.size()-1)];
      a      = rq[r_pick].first + beat_addr_t'(rq[r_pick].sent);
      rvalid <= 1'b1;
      rid    <= rq[r_pick].id;
      rdata  <= dram_beat(a);
      rresp  <= bad_beat.exists(a) ? 2'b10 : 2'b00;
      rlast  <= (rq[r_pick].sent + 1 == rq[r_pick].beats);
    end
    cand.delete();
    for (int i = 0; i < bq.size(); i++) begin
      bit older;
      older = 1'b0;
      for (int j = 0; j < i; j++) older |= (bq[j].id == bq[i].id);
      if (!older && (bq[i].due <= cycle)) cand.push_back(i);
    end
    if (cand.size() != 0) begin
      b_pick = cand[$urandom_range(0, cand.size()-1)];
      bvalid <= 1'b1;
      bid    <= bq[b_pick].id;
      bresp  <= bq[b_pick].sent ? 2'b10 : 2'b00;
    end
  end

  assign wready = w_toss;

  // sub-block array model
  jg_data_t    sba      [NumSubBlocks*2];
  jg_data_t    sr_pipe_q[             $];
  int unsigned sr_due_q [             $];

  always @(posedge clk) begin
    sba_gw_ready <= ($urandom_range(0, 3) != 0);
    sba_sr_ready <= ($urandom_range(0, 3) != 0);
    if (sba_gw_valid && sba_gw_ready) begin
      sba[{sba_gw.addr.ptr[7:0], sba_gw.addr.half}] = sba_gw.data;
    end
    if (sba_sr_valid && sba_sr_ready) begin
      sr_pipe_q.push_back(sba[{sba_sr_addr.ptr[7:0], sba_sr_addr.half}]);
      sr_due_q.push_back(cycle + 2);
    end
  end

  always @(negedge clk) begin
    sba_sr_rsp_valid <= 1'b0;
    if ((sr_due_q.size() != 0) && (sr_due_q[0] <= cycle)) begin
      sba_sr_rsp_valid <= 1'b1;
      sba_sr_rsp_data  <= sr_pipe_q.pop_front();
      void'(sr_due_q.pop_front());
    end
  end

  // client checkers
  jg_data_t    stt_expect_q [$];
  bit          stt_err_q    [$];
  int unsigned stt_b_expect;
  int unsigned stt_b_seen;
  jg_data_t    lst_expect_q [$];
  bit          lst_err_q    [$];
  int unsigned lst_b_expect;
  int unsigned lst_b_seen;
  int unsigned rd_beats;
  int unsigned wr_beats;
  int unsigned err_events;
  jg_err_t     last_err;
  int unsigned b_errs_sent;

  always @(posedge clk) begin
    stt_mr_ready <= ($urandom_range(0, 3) != 0);
    lst_mr_ready <= ($urandom_range(0, 3) != 0);
    if (rst_n) begin
      if (stt_mr_valid && stt_mr_ready) begin
        if (stt_expect_q.size() == 0) begin
          fail("tb_mem unexpected table line beat");
        end else begin
          jg_data_t e;
          bit       x;
          e = stt_expect_q.pop_front();
          x = stt_err_q.pop_front();
          if (stt_mr.err != x)
            fail($sformatf("tb_mem table beat err %0b, expected %0b", stt_mr.err, x));
          else if (!x && (stt_mr.data !== e)) fail($sformatf("tb_mem table line data %h, expected %h", stt_mr.data[31:0], e[31:0]));
        end
      end
      if (lst_mr_valid && lst_mr_ready) begin
        if (lst_expect_q.size() == 0) begin
          fail("tb_mem unexpected list beat");
        end else begin
          jg_data_t e;
          bit       x;
          e = lst_expect_q.pop_front();
          x = lst_err_q.pop_front();
          if (lst_mr.err != x)
            fail($sformatf("tb_mem list beat err %0b, expected %0b", lst_mr.err, x));
          else if (!x && (lst_mr.data !== e)) fail($sformatf("tb_mem list data %h, expected %h", lst_mr.data[31:0], e[31:0]));
        end
      end
      if (stt_mb_valid) stt_b_seen++;
      if (lst_mb_valid) lst_b_seen++;
      if (stat.dram_rd_beat) rd_beats++;
      if (stat.dram_wr_beat) wr_beats++;
      if (err_valid) begin
        err_events++;
        last_err = err;
      end
    end
  end

  // the reference memory for client traffic, updated in program order
  jg_data_t ref_mem[beat_addr_t];

  function automatic jg_data_t ref_beat(beat_addr_t a);
    return ref_mem.exists(a) ? ref_mem[a] : dram_beat(a);
  endfunction

  function automatic jg_data_t random_data();
    jg_data_t d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  // drivers
  typedef enum int {
    RdySttReq,
    RdyLstReq,
    RdySttW,
    RdyLstW,
    RdyGather,
    RdyScatter
  } rdy_e;

  function automatic logic ready_of(rdy_e which);
    unique case (which)
      RdySttReq: return stt_mreq_ready;
      RdyLstReq: return lst_mreq_ready;
      RdySttW:   return stt_mw_ready;
      RdyLstW:   return lst_mw_ready;
      RdyGather: return gather_ready;
      default:   return scatter_ready;
    endcase
  endfunction

  task automatic wait_ready(rdy_e which);
    bit taken;
    do begin
      #1 taken = ready_of(which);
      @(posedge clk);
      #1;
      if (!taken) @(negedge clk);
    end while (!taken);
  endtask

  mailbox #(jg_data_t) stt_wdata_mb = new();
  mailbox #(jg_data_t) lst_wdata_mb = new();

  task automatic stt_op(bit we, int unsigned line);
    beat_addr_t a;
    a = beat_addr_t'(SttBase * 4 + line);
    @(negedge clk);
    stt_mreq_valid    = 1'b1;
    stt_mreq.we       = we;
    stt_mreq.addr     = {a, 6'h00};
    stt_mreq.beats_m1 = 2'd0;
    if (we) begin
      jg_data_t d;
      d = random_data();
      ref_mem[a] = d;
      stt_wdata_mb.put(d);
      stt_b_expect++;
    end else begin
      stt_expect_q.push_back(ref_beat(a));
      stt_err_q.push_back(bad_beat.exists(a));
    end
    wait_ready(RdySttReq);
    stt_mreq_valid = 1'b0;
  endtask

  task automatic lst_op(bit we, int unsigned sector);
    beat_addr_t a;
    a = beat_addr_t'((LstBase + sector) * 4);
    @(negedge clk);
    lst_mreq_valid    = 1'b1;
    lst_mreq.we       = we;
    lst_mreq.addr     = {a, 6'h00};
    lst_mreq.beats_m1 = 2'd3;
    for (int b = 0; b < 4; b++) begin
      if (we) begin
        jg_data_t d;
        d = random_data();
        ref_mem[a+beat_addr_t'(b)] = d;
        lst_wdata_mb.put(d);
      end else begin
        lst_expect_q.push_back(ref_beat(a + beat_addr_t'(b)));
        lst_err_q.push_back(bad_beat.exists(a + beat_addr_t'(b)));
      end
    end
    if (we) lst_b_expect++;
    wait_ready(RdyLstReq);
    lst_mreq_valid = 1'b0;
  endtask

  // write data follows its request, at a random pace
  initial begin
    stt_mw_valid = 1'b0;
    forever begin
      jg_data_t d;
      stt_wdata_mb.get(d);
      @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      stt_mw_valid = 1'b1;
      stt_mw.data  = d;
      stt_mw.last  = 1'b1;
      wait_ready(RdySttW);
      stt_mw_valid = 1'b0;
    end
  end

  initial begin
    int unsigned n;
    lst_mw_valid = 1'b0;
    n = 0;
    forever begin
      jg_data_t d;
      lst_wdata_mb.get(d);
      @(negedge clk);
      if ($urandom_range(0, 2) == 0) @(negedge clk);
      lst_mw_valid = 1'b1;
      lst_mw.data  = d;
      lst_mw.last  = (n % 4 == 3);
      wait_ready(RdyLstW);
      lst_mw_valid = 1'b0;
      n++;
    end
  end

  // transfers: the job table maps tags to what each job must produce
  typedef struct {
    jg_xfer_req_t req;
    bit           expect_err;
    bit           check;
  } job_t;

  job_t        gather_jobs   [int unsigned];
  job_t        scatter_jobs  [int unsigned];
  int unsigned next_tag;
  int unsigned gathers_done;
  int unsigned scatters_done;
  bit          sb_busy       [NumSubBlocks];
  bit          sector_busy   [int unsigned];

  function automatic jg_xfer_req_t make_xfer(int unsigned base, int unsigned beats);
    jg_xfer_req_t x;
    int unsigned  sb;
    x       = '0;
    x.tag   = jg_tag_idx_t'(next_tag);
    x.beats = BeatCountW'(beats);
    for (int s = 0; s < 4; s++) begin
      x.sector[s] = jg_sector_t'(base + $urandom_range(0, RegionSectors - 1));
    end
    // sub-blocks are not shared between jobs in flight
    for (int p = 0; p < 8; p++) begin
      do sb = $urandom_range(0, NumSubBlocks - 1); while (sb_busy[sb]);
      sb_busy[sb] = 1'b1;
      x.ptr[p] = jg_sb_ptr_t'(sb);
    end
    return x;
  endfunction

  function automatic bit xfer_has_bad(jg_xfer_req_t x);
    for (int b = 0; b < x.beats; b++) begin
      if (bad_beat.exists({x.sector[b/4], 2'(b % 4)})) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic start_gather(int unsigned base, int unsigned beats, bit check);
    jg_xfer_req_t x;
    x = make_xfer(base, beats);
    // distinct sectors inside one job
    for (int s = 1; s < 4; s++) begin
      for (int t = 0; t < s; t++) begin
        if (x.sector[s] == x.sector[t]) x.sector[s] = x.sector[t] + 1'b1;
      end
    end
    gather_jobs[next_tag] = '{req: x, expect_err: xfer_has_bad(x), check: check};
    next_tag = (next_tag + 1) % (1 << TagIdxW);
    @(negedge clk);
    gather_valid = 1'b1;
    gather       = x;
    wait_ready(RdyGather);
    gather_valid = 1'b0;
  endtask

  task automatic start_scatter(int unsigned base, int unsigned beats, bit check);
    jg_xfer_req_t x;
    x = make_xfer(base, beats);
    // a checked scatter owns its sectors until done, so no other job overwrites them
    for (int s = 0; s < 4; s++) begin
      if (check) begin
        int unsigned cand;
        do cand = base + $urandom_range(0, RegionSectors - 1); while (sector_busy.exists(cand));
        sector_busy[cand] = 1'b1;
        x.sector[s] = jg_sector_t'(cand);
      end else begin
        for (int t = 0; t < s; t++) begin
          if (x.sector[s] == x.sector[t]) x.sector[s] = x.sector[t] + 1'b1;
        end
      end
    end
    for (int p = 0; p < 16; p++) sba[{x.ptr[p/2][7:0], 1'(p%2)}] = random_data();
    scatter_jobs[next_tag] = '{req: x, expect_err: xfer_has_bad(x), check: check};
    next_tag = (next_tag + 1) % (1 << TagIdxW);
    @(negedge clk);
    scatter_valid = 1'b1;
    scatter       = x;
    wait_ready(RdyScatter);
    scatter_valid = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && gather_done_valid) begin
      if (!gather_jobs.exists(gather_done.tag)) begin
        fail($sformatf("tb_mem gather done for unknown tag %0d", gather_done.tag));
      end else begin
        job_t j;
        j = gather_jobs[gather_done.tag];
        if (gather_done.err != j.expect_err) begin
          fail($sformatf(
               "tb_mem gather tag %0d err %0b, expected %0b",
               gather_done.tag,
               gather_done.err,
               j.expect_err
               ));
        end else if (j.check && !j.expect_err) begin
          for (int b = 0; b < j.req.beats; b++) begin
            if (sba[{j.req.ptr[b/2][7:0], 1'(b%2)}] !== dram_beat(
                    {j.req.sector[b/4], 2'(b % 4)}
                )) begin
              fail($sformatf("tb_mem gather tag %0d beat %0d data", gather_done.tag, b));
            end
          end
        end
        for (int p = 0; p < 8; p++) sb_busy[j.req.ptr[p][7:0]] = 1'b0;
        gather_jobs.delete(gather_done.tag);
        gathers_done++;
      end
    end
    if (rst_n && scatter_done_valid) begin
      if (!scatter_jobs.exists(scatter_done.tag)) begin
        fail($sformatf("tb_mem scatter done for unknown tag %0d", scatter_done.tag));
      end else begin
        job_t j;
        j = scatter_jobs[scatter_done.tag];
        if (scatter_done.err != j.expect_err) begin
          fail($sformatf(
               "tb_mem scatter tag %0d err %0b, expected %0b",
               scatter_done.tag,
               scatter_done.err,
               j.expect_err
               ));
        end else if (j.check) begin
          for (int b = 0; b < j.req.beats; b++) begin
            if (dram_beat(
                    {j.req.sector[b/4], 2'(b % 4)}
                ) !== sba[{j.req.ptr[b/2][7:0], 1'(b%2)}]) begin
              fail($sformatf("tb_mem scatter tag %0d beat %0d data", scatter_done.tag, b));
            end
          end
        end
        for (int p = 0; p < 8; p++) sb_busy[j.req.ptr[p][7:0]] = 1'b0;
        if (j.check) begin
          for (int sct = 0; sct < 4; sct++) sector_busy.delete(j.req.sector[sct]);
        end
        scatter_jobs.delete(scatter_done.tag);
        scatters_done++;
      end
    end
  end

  task automatic drain();
    while ((stt_expect_q.size() != 0) || (lst_expect_q.size() != 0) ||
           (stt_b_seen != stt_b_expect) || (lst_b_seen != lst_b_expect) ||
           (gather_jobs.size() != 0) || (scatter_jobs.size() != 0) || busy) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic report(string name, int unsigned start_count);
    if (errors == start_count) $display("PASS %s", name);
    else $display("FAIL %s %0d mismatches", name, errors - start_count);
  endtask

  // handshakes on one sector, and the cycles in which a write candidate waits on a read candidate
  int unsigned probe_sector;
  int unsigned probe_ar_cycle;
  int unsigned probe_r_last_cycle;
  int unsigned probe_aw_cycle;
  int unsigned probe_aw_count;
  int unsigned write_waits;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready && (araddr[DramAddrW-1:8] == probe_sector)) probe_ar_cycle = cycle;
      if (rvalid && rready && rlast && (rid == LstId)) probe_r_last_cycle = cycle;
      if (awvalid && awready && (awaddr[DramAddrW-1:8] == probe_sector)) begin
        probe_aw_cycle = cycle;
        probe_aw_count++;
      end
      if ((dut.u_wr.req_i & dut.u_wr.wr_wait) != '0) write_waits++;
    end
  end

  // A table-line write of a sector is offered while a list read of the same sector waits behind
  // a stalled AR channel, so the write loses its turn and follows the read.
  task automatic write_loses_same_sector();
    int unsigned start_errors;
    int unsigned release_cycle;
    int unsigned line;
    beat_addr_t  a;
    jg_data_t    old_data;
    start_errors = errors;

    // gathers fill the AR path while it is held
    probe_sector = LstBase + 7;
    ar_hold = 1'b1;
    for (int i = 0; i < 3; i++) start_gather(GatherBase, 16, 1'b1);
    repeat (20) @(negedge clk);

    // the read, then the write of a line of the same sector
    line = (probe_sector - SttBase) * 4 + 2;
    a = beat_addr_t'(SttBase * 4 + line);
    old_data = ref_beat(a);
    lst_op(1'b0, probe_sector - LstBase);
    stt_op(1'b1, line);
    repeat (40) @(negedge clk);
    if (probe_aw_count != 0) fail("mem_write_loses write of the sector issued while its read waits");
    release_cycle = cycle;
    ar_hold = 1'b0;
    drain();

    if (write_waits == 0) fail("mem_write_loses write never waited on a read candidate");
    if ((probe_ar_cycle < release_cycle) || (probe_aw_count != 1) ||
        (probe_aw_cycle <= probe_ar_cycle) || (probe_aw_cycle <= probe_r_last_cycle)) begin
      fail($sformatf("mem_write_loses AR at %0d, last R at %0d, AW at %0d (%0d), released at %0d",
                     probe_ar_cycle, probe_r_last_cycle, probe_aw_cycle, probe_aw_count,
                     release_cycle));
    end
    if ((dram_beat(a) !== ref_mem[a]) || (dram_beat(a) === old_data)) begin
      fail("mem_write_loses DRAM does not hold the write after the read");
    end
    $display("mem_write_loses: write waited %0d cycles, AR at %0d, last R at %0d, AW at %0d",
             write_waits, probe_ar_cycle, probe_r_last_cycle, probe_aw_cycle);
    report("mem_write_loses", start_errors);
  endtask

  // tests
  initial begin
    string       test_name;
    int unsigned start_errors;
    int unsigned beats_expected_rd;
    int unsigned clean_err_events;

    errors         = 0;
    cycle          = 0;
    next_tag       = 0;
    rd_beats       = 0;
    wr_beats       = 0;
    err_events     = 0;
    b_errs_sent    = 0;
    stt_b_expect   = 0;
    stt_b_seen     = 0;
    lst_b_expect   = 0;
    lst_b_seen     = 0;
    max_reads_out  = 0;
    max_writes_out = 0;
    rst_n          = 1'b0;
    stt_mreq_valid = 1'b0;
    stt_mreq       = '0;
    lst_mreq_valid = 1'b0;
    lst_mreq       = '0;
    gather_valid   = 1'b0;
    gather         = '0;
    scatter_valid  = 1'b0;
    scatter        = '0;
    for (int i = 0; i < NumSubBlocks; i++) sb_busy[i] = 1'b0;
    for (int i = 0; i < 2 * NumSubBlocks; i++) sba[i] = random_data();
    ar_hold            = 1'b0;
    probe_sector       = '1;
    probe_ar_cycle     = 0;
    probe_r_last_cycle = 0;
    probe_aw_cycle     = 0;
    probe_aw_count     = 0;
    write_waits        = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_mem";
    if (test_name == "mem_write_loses") begin
      write_loses_same_sector();
      if (errors != 0) $fatal(1, "mem_write_loses failed");
      $finish;
    end

    // all four classes at once, each on its own region, data checked
    start_errors = errors;
    fork
      for (int i = 0; i < 600; i++)
      stt_op($urandom_range(0, 2) == 0, $urandom_range(0, 4 * RegionSectors - 1));
      for (int i = 0; i < 80; i++)
      lst_op($urandom_range(0, 1), $urandom_range(0, RegionSectors - 1));
      for (int i = 0; i < 150; i++) start_gather(GatherBase, $urandom_range(1, 16), 1'b1);
      for (int i = 0; i < 100; i++) start_scatter(ScatterBase + 0, $urandom_range(1, 16), 1'b1);
    join
    drain();
    $display(
        "tb_mem mixed: %0d gathers, %0d scatters, most reads out %0d, most writes out %0d, %0d cycles",
        gathers_done, scatters_done, max_reads_out, max_writes_out, cycle);
    if ((max_reads_out > Cfg.DramRdMax) || (max_writes_out > Cfg.DramWrMax)) begin
      fail("tb_mem outstanding limit exceeded");
    end
    if ((max_reads_out < 8) || (max_writes_out < 4)) begin
      fail("tb_mem too little overlap to test ordering");
    end
    report("mem_mixed", start_errors);

    // gathers and scatters on the same sectors: the DRAM model checks the sector hazards
    start_errors = errors;
    fork
      for (int i = 0; i < 150; i++) start_gather(SharedBase, $urandom_range(1, 16), 1'b0);
      for (int i = 0; i < 150; i++) start_scatter(SharedBase, $urandom_range(1, 16), 1'b0);
    join
    drain();
    report("mem_hazards", start_errors);

    // error responses: failed beats flag their gather or scatter, and write errors are reported
    start_errors = errors;
    for (int s = 0; s < RegionSectors; s += 3)
    bad_beat[{jg_sector_t'(GatherBase+s), 2'(s%4)}] = 1'b1;
    for (int s = 0; s < RegionSectors; s += 3)
    bad_beat[{jg_sector_t'(ScatterBase+s), 2'(s%4)}] = 1'b1;
    bad_beat[beat_addr_t'(SttBase*4+5)] = 1'b1;
    clean_err_events = err_events;
    err_events = 0;
    b_errs_sent = 0;
    fork
      for (int i = 0; i < 60; i++) start_gather(GatherBase, $urandom_range(1, 16), 1'b1);
      for (int i = 0; i < 60; i++) start_scatter(ScatterBase, $urandom_range(1, 16), 1'b1);
      for (int i = 0; i < 20; i++) stt_op(1'b0, 5);
    join
    drain();
    if ((err_events == 0) || (last_err.code != ErrDramWrite)) begin
      fail($sformatf("tb_mem %0d write errors reported, last code %0d", err_events, last_err.code));
    end
    bad_beat.delete();
    report("mem_errors", start_errors);

    // exactly one error event per failed write response, and none before any failed
    start_errors = errors;
    if (clean_err_events != 0) begin
      fail($sformatf("tb_mem %0d errors reported with no failed response", clean_err_events));
    end
    if (err_events != b_errs_sent) begin
      fail($sformatf(
           "tb_mem %0d write errors for %0d failed write responses", err_events, b_errs_sent));
    end
    if (b_errs_sent == 0) fail("tb_mem no failed write response was sent");
    report("mem_error_count", start_errors);

    // a reset in the middle of traffic, then one more of each class
    start_errors = errors;
    fork
      for (int i = 0; i < 40; i++) start_gather(GatherBase, 16, 1'b1);
      repeat (200) @(negedge clk);
    join_any
    disable fork;
    rst_n = 1'b0;
    gather_valid = 1'b0;
    scatter_valid = 1'b0;
    stt_mreq_valid = 1'b0;
    lst_mreq_valid = 1'b0;
    gather_jobs.delete();
    scatter_jobs.delete();
    sector_busy.delete();
    stt_expect_q.delete();
    lst_expect_q.delete();
    stt_err_q.delete();
    lst_err_q.delete();
    for (int i = 0; i < NumSubBlocks; i++) sb_busy[i] = 1'b0;
    @(negedge clk);
    if (arvalid || awvalid || wvalid || rready || bready) begin
      fail("tb_mem AXI handshake outputs active in reset");
    end
    rst_n = 1'b1;
    start_gather(GatherBase, 9, 1'b1);
    start_scatter(ScatterBase, 7, 1'b1);
    stt_op(1'b0, 3);
    drain();
    report("mem_reset_traffic", start_errors);

    if (errors == 0) begin
      $display("PASS tb_mem");
    end else begin
      $display("FAIL tb_mem %0d errors", errors);
      $fatal(1, "tb_mem failed");
    end
    $finish;
  end

endmodule
