module jg_host_trk_tb;
  import jg_pkg::*;

  localparam int unsigned LineAddrW = GranuleW + LineIdxW;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int unsigned ErrGranuleBit = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // design under test
  logic                         s_awvalid;
  logic                         s_awready;
  logic         [  HostIdW-1:0] s_awid;
  logic         [HostAddrW-1:0] s_awaddr;
  logic         [          7:0] s_awlen;
  logic         [          2:0] s_awsize;
  logic         [          1:0] s_awburst;
  logic                         s_wvalid;
  logic                         s_wready;
  logic         [    DataW-1:0] s_wdata;
  logic         [    StrbW-1:0] s_wstrb;
  logic                         s_wlast;
  logic                         s_bvalid;
  logic                         s_bready;
  logic         [  HostIdW-1:0] s_bid;
  logic         [          1:0] s_bresp;
  logic                         s_arvalid;
  logic                         s_arready;
  logic         [  HostIdW-1:0] s_arid;
  logic         [HostAddrW-1:0] s_araddr;
  logic         [          7:0] s_arlen;
  logic         [          2:0] s_arsize;
  logic         [          1:0] s_arburst;
  logic                         s_rvalid;
  logic                         s_rready;
  logic         [  HostIdW-1:0] s_rid;
  logic         [    DataW-1:0] s_rdata;
  logic         [          1:0] s_rresp;
  logic                         s_rlast;
  logic                         enable;
  logic                         hold;
  logic                         park;
  logic                         rd_idle;
  logic                         wr_idle;
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  jg_rd_req_t                   rd_req;
  logic                         rd_rsp_valid;
  logic                         rd_rsp_ready;
  jg_rd_rsp_t                   rd_rsp;
  logic [JgCfgFull.RdOutstanding-1:0] rd_head;
  logic                         wr_req_valid;
  logic                         wr_req_ready;
  jg_wr_req_t                   wr_req;
  logic                         wr_rsp_valid;
  jg_wr_rsp_t                   wr_rsp;
  jg_stat_evt_t                 stat;

  jg_host_trk u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_awvalid_i(s_awvalid),
      .s_awready_o(s_awready),
      .s_awid_i(s_awid),
      .s_awaddr_i(s_awaddr),
      .s_awlen_i(s_awlen),
      .s_awsize_i(s_awsize),
      .s_awburst_i(s_awburst),
      .s_wvalid_i(s_wvalid),
      .s_wready_o(s_wready),
      .s_wdata_i(s_wdata),
      .s_wstrb_i(s_wstrb),
      .s_wlast_i(s_wlast),
      .s_bvalid_o(s_bvalid),
      .s_bready_i(s_bready),
      .s_bid_o(s_bid),
      .s_bresp_o(s_bresp),
      .s_arvalid_i(s_arvalid),
      .s_arready_o(s_arready),
      .s_arid_i(s_arid),
      .s_araddr_i(s_araddr),
      .s_arlen_i(s_arlen),
      .s_arsize_i(s_arsize),
      .s_arburst_i(s_arburst),
      .s_rvalid_o(s_rvalid),
      .s_rready_i(s_rready),
      .s_rid_o(s_rid),
      .s_rdata_o(s_rdata),
      .s_rresp_o(s_rresp),
      .s_rlast_o(s_rlast),
      .enable_i(enable),
      .hold_i(hold),
      .park_i(park),
      .rd_idle_o(rd_idle),
      .wr_idle_o(wr_idle),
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
      .stat_o(stat)
  );

  // test knobs
  string       test_name;
  int unsigned seed;
  int          ar_gap_pct = 20;
  int          aw_gap_pct = 20;
  int          w_gap_pct = 20;
  int          r_stall_pct = 20;
  int          b_stall_pct = 20;
  int          rdq_stall_pct = 20;
  int          wrq_stall_pct = 20;
  int          lat_min = 1;
  int          lat_max = 30;
  int          illegal_pct = 5;
  int          num_lines = 8;
  int          num_ids = 4;
  int          err_pct = 5;
  bit          wr_rsp_hold = 1'b0;
  bit          version_reads = 1'b0;
  int          watchdog = 200000;
  longint      cycle = 0;
  int          failures = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    failures++;
    $error("%s", reason);
    $display("FAIL %s %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] data;
    for (int i = 0; i < DataW / 32; i++) begin
      data[32*i+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic logic [DataW-1:0] initial_line(logic [LineAddrW-1:0] line);
    logic [DataW-1:0] data;
    for (int i = 0; i < DataW / 32; i++) begin
      data[32*i+:32] = {line[15:0], 16'(i)} ^ 32'h5a5a_0000;
    end
    return data;
  endfunction

  function automatic logic [DataW-1:0] merge(logic [DataW-1:0] old, logic [DataW-1:0] data,
                                             logic [StrbW-1:0] strb);
    logic [DataW-1:0] result;
    result = old;
    for (int i = 0; i < StrbW; i++) begin
      if (strb[i]) begin
        result[8*i+:8] = data[8*i+:8];
      end
    end
    return result;
  endfunction

  function automatic bit err_line(logic [LineAddrW-1:0] line);
    return line[LineIdxW+ErrGranuleBit];
  endfunction

  // requests waiting to be driven
  typedef struct {
    logic [HostIdW-1:0]   id;
    logic [HostAddrW-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
  } areq_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;
  } wbeat_t;

  // every generated write, in AW order
  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [DataW-1:0]     data;
    logic [StrbW-1:0]     strb;
    bit                   legal;
    bit                   applies;
  } wrec_t;

  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [7:0]           len;
    bit                   fake;
    int                   writes_before;
  } rexp_t;

  typedef struct {
    logic [HostIdW-1:0] id;
    logic [1:0]         resp;
  } bexp_t;

  areq_t  ar_todo         [  $];
  areq_t  aw_todo         [  $];
  wbeat_t w_todo          [  $];
  wrec_t  wrecs           [  $];
  rexp_t  rexp            [256] [$];
  bexp_t  bexp            [  $];
  int     rbeat           [256];
  int     aw_accepted = 0;
  int     ar_accepted = 0;
  int     reads_open = 0;
  int     r_beats = 0;
  int     b_count = 0;
  int     stat_rd = 0;
  int     stat_wr = 0;
  longint last_ar_at = 0;
  longint last_req_at = 0;
  longint last_rsp_at = 0;
  longint last_r_at = 0;

  // generators
  function automatic logic [HostAddrW-1:0] pick_addr();
    logic [LineAddrW-1:0] line;
    int                   pick;
    pick = $urandom_range(num_lines - 1);
    line = {GranuleW'(pick >> 2), LineIdxW'((pick % 4) * 5)};
    if (chance(err_pct)) begin
      line[LineIdxW+ErrGranuleBit] = 1'b1;
    end
    return {line, 6'($urandom_range(63))};
  endfunction

  task automatic gen_read(logic [HostAddrW-1:0] addr, bit illegal);
    areq_t request;
    request.id   = HostIdW'($urandom_range(num_ids - 1));
    request.addr = addr;
    request.len  = 8'd0;
    request.size = 3'd6;
    if (illegal) begin
      if (chance(50)) begin
        request.len = 8'($urandom_range(1, 7));
      end else begin
        request.size = 3'($urandom_range(5));
      end
    end
    ar_todo.push_back(request);
  endtask

  task automatic gen_write(logic [HostAddrW-1:0] addr, bit illegal);
    areq_t  request;
    wbeat_t beat;
    wrec_t  record;
    request.id   = HostIdW'($urandom_range(num_ids - 1));
    request.addr = addr;
    request.len  = 8'd0;
    request.size = 3'd6;
    if (illegal) begin
      if (chance(50)) begin
        request.len = 8'($urandom_range(1, 7));
      end else begin
        request.size = 3'($urandom_range(5));
      end
    end
    record.line = addr[HostAddrW-1:6];
    record.data = random_data();
    record.strb = chance(50) ? '1 : {$urandom(), $urandom()};
    record.legal = !illegal;
    record.applies = 1'b0;
    for (int i = 0; i <= int'(request.len); i++) begin
      beat.data = (i == 0) ? record.data : random_data();
      beat.strb = (i == 0) ? record.strb : '1;
      beat.last = i == int'(request.len);
      w_todo.push_back(beat);
    end
    aw_todo.push_back(request);
    wrecs.push_back(record);
  endtask

  task automatic gen_random(int count);
    for (int i = 0; i < count; i++) begin
      if (chance(50)) begin
        gen_read(pick_addr(), chance(illegal_pct));
      end else begin
        gen_write(pick_addr(), chance(illegal_pct));
      end
    end
  endtask

  // host drivers
  initial begin
    s_arvalid = 1'b0;
    s_arid    = '0;
    s_araddr  = '0;
    s_arlen   = '0;
    s_arsize  = '0;
    s_arburst = 2'b01;
  end

  always @(posedge clk) begin
    if (rst_n && s_arvalid && s_arready) begin
      void'(ar_todo.pop_front());
    end
    if (!rst_n) begin
      s_arvalid <= 1'b0;
    end else if (!s_arvalid || s_arready) begin
      if ((ar_todo.size() != 0) && !chance(ar_gap_pct)) begin
        s_arvalid <= 1'b1;
        s_arid    <= ar_todo[0].id;
        s_araddr  <= ar_todo[0].addr;
        s_arlen   <= ar_todo[0].len;
        s_arsize  <= ar_todo[0].size;
      end else begin
        s_arvalid <= 1'b0;
      end
    end
  end

  initial begin
    s_awvalid = 1'b0;
    s_awid    = '0;
    s_awaddr  = '0;
    s_awlen   = '0;
    s_awsize  = '0;
    s_awburst = 2'b01;
  end

  always @(posedge clk) begin
    if (rst_n && s_awvalid && s_awready) begin
      void'(aw_todo.pop_front());
    end
    if (!rst_n) begin
      s_awvalid <= 1'b0;
    end else if (!s_awvalid || s_awready) begin
      if ((aw_todo.size() != 0) && !chance(aw_gap_pct)) begin
        s_awvalid <= 1'b1;
        s_awid    <= aw_todo[0].id;
        s_awaddr  <= aw_todo[0].addr;
        s_awlen   <= aw_todo[0].len;
        s_awsize  <= aw_todo[0].size;
      end else begin
        s_awvalid <= 1'b0;
      end
    end
  end

  initial begin
    s_wvalid = 1'b0;
    s_wdata  = '0;
    s_wstrb  = '0;
    s_wlast  = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && s_wvalid && s_wready) begin
      void'(w_todo.pop_front());
    end
    if (!rst_n) begin
      s_wvalid <= 1'b0;
    end else if (!s_wvalid || s_wready) begin
      if ((w_todo.size() != 0) && !chance(w_gap_pct)) begin
        s_wvalid <= 1'b1;
        s_wdata  <= w_todo[0].data;
        s_wstrb  <= w_todo[0].strb;
        s_wlast  <= w_todo[0].last;
      end else begin
        s_wvalid <= 1'b0;
      end
    end
  end

  initial begin
    s_rready = 1'b0;
    s_bready = 1'b0;
  end

  always @(posedge clk) begin
    s_rready <= rst_n && !chance(r_stall_pct);
    s_bready <= rst_n && !chance(b_stall_pct);
  end

  // expected read data from every write accepted before the read
  function automatic logic [DataW-1:0] expected_line(rexp_t e);
    logic [DataW-1:0] data;
    data = initial_line(e.line);
    for (int i = 0; i < e.writes_before; i++) begin
      if (wrecs[i].applies && (wrecs[i].line == e.line)) begin
        data = merge(data, wrecs[i].data, wrecs[i].strb);
      end
    end
    return data;
  endfunction

  // With version_reads set, the buffer model changes a line after every read of it, as a ZERO
  // step would. A read then returns the contents written before it (version 0) or the version
  // left by the read issued before it, and a later read of a line on one ID must return a
  // newer version than an earlier one.
  int unsigned version_count = 0;
  int unsigned last_version[logic [HostIdW+LineAddrW-1:0]];
  int          version_checks = 0;

  function automatic logic [DataW-1:0] version_data(logic [LineAddrW-1:0] line,
                                                    int unsigned version);
    return {{(DataW - 96) {1'b0}}, 32'h7e57_0001, 32'(line), 32'(version)};
  endfunction

  task automatic check_version(logic [HostIdW-1:0] id, rexp_t e, logic [DataW-1:0] written);
    int unsigned version;
    if (s_rdata == written) begin
      version = 0;
    end else if ((s_rdata[31:0] != 0) && (s_rdata == version_data(e.line, s_rdata[31:0]))) begin
      version = s_rdata[31:0];
    end else begin
      fail($sformatf("ID %0d line %h: data is neither the written line nor a version", id,
                     e.line));
      return;
    end
    if (last_version.exists({id, e.line})) begin
      version_checks++;
      if (version <= last_version[{id, e.line}]) begin
        fail($sformatf("ID %0d line %h: version %0d after version %0d, reads out of AR order",
                       id, e.line, version, last_version[{id, e.line}]));
      end
    end
    last_version[{id, e.line}] = version;
  endtask

  // host-side scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      if (s_arready || s_awready || s_wready || s_rvalid || s_bvalid || rd_req_valid
          || wr_req_valid) begin
        fail("a ready or valid output is high during reset");
      end
    end else begin
      if (rd_idle && (reads_open != 0) && (bexp.size() == 0)) begin
        fail($sformatf("rd_idle high with %0d reads open and no write open", reads_open));
      end
      if (wr_idle && (bexp.size() != 0)) begin
        fail($sformatf("wr_idle high with %0d writes open", bexp.size()));
      end
      if (hold && (s_arready || s_awready)) begin
        fail("address ready while hold is high");
      end
      if (s_arvalid && s_arready) last_ar_at = cycle;
      if (rd_req_valid && rd_req_ready) last_req_at = cycle;
      if (rd_rsp_valid && rd_rsp_ready) last_rsp_at = cycle;
      if (s_rvalid && s_rready) last_r_at = cycle;
      stat_rd += int'(stat.host_rd);
      stat_wr += int'(stat.host_wr);

      // a read is ordered before a write accepted in the same cycle
      if (s_arvalid && s_arready) begin
        rexp_t e;
        e.line          = s_araddr[HostAddrW-1:6];
        e.len           = s_arlen;
        e.fake          = (s_arlen != 0) || (s_arsize != 3'd6) || !enable;
        e.writes_before = aw_accepted;
        rexp[s_arid].push_back(e);
        ar_accepted++;
        reads_open++;
      end
      if (s_awvalid && s_awready) begin
        bexp_t b;
        bit    fake;
        fake = (s_awlen != 0) || (s_awsize != 3'd6) || !enable;
        if (wrecs[aw_accepted].line != s_awaddr[HostAddrW-1:6]) begin
          fail("write record out of step with AW");
        end
        wrecs[aw_accepted].applies = !fake && !err_line(wrecs[aw_accepted].line);
        b.id = s_awid;
        b.resp = (fake || err_line(wrecs[aw_accepted].line)) ? RespSlverr : RespOkay;
        bexp.push_back(b);
        aw_accepted++;
      end

      if (s_rvalid && s_rready) begin
        rexp_t             e;
        logic  [DataW-1:0] want;
        r_beats++;
        if (rexp[s_rid].size() == 0) begin
          fail($sformatf("R beat for ID %0d with no read open", s_rid));
        end else begin
          e = rexp[s_rid][0];
          if (e.fake) begin
            if ((s_rresp != RespSlverr) || (s_rdata != '0)) begin
              fail($sformatf("ID %0d: SLVERR with zero data expected", s_rid));
            end
            if (s_rlast != (rbeat[s_rid] == int'(e.len))) begin
              fail($sformatf(
                   "ID %0d: rlast wrong on beat %0d of %0d", s_rid, rbeat[s_rid], int'(e.len) + 1));
            end
          end else if (err_line(e.line)) begin
            if ((s_rresp != RespSlverr) || (s_rdata != '0) || !s_rlast) begin
              fail($sformatf("ID %0d: buffer error not returned as SLVERR", s_rid));
            end
          end else begin
            want = expected_line(e);
            if ((s_rresp != RespOkay) || !s_rlast) begin
              fail($sformatf("ID %0d: OKAY single beat expected", s_rid));
            end
            if (version_reads) begin
              check_version(s_rid, e, want);
            end else if (s_rdata != want) begin
              fail($sformatf("ID %0d line %h: data mismatch", s_rid, e.line));
            end
          end
          if (s_rlast) begin
            void'(rexp[s_rid].pop_front());
            rbeat[s_rid] = 0;
            reads_open--;
          end else begin
            rbeat[s_rid]++;
          end
        end
      end

      if (s_bvalid && s_bready) begin
        b_count++;
        if (bexp.size() == 0) begin
          fail("B with no write open");
        end else begin
          if ((s_bid != bexp[0].id) || (s_bresp != bexp[0].resp)) begin
            fail($sformatf(
                 "B out of AW order or wrong: got id %0d resp %0d, want id %0d resp %0d",
                 s_bid,
                 s_bresp,
                 bexp[0].id,
                 bexp[0].resp
                 ));
          end
          void'(bexp.pop_front());
        end
      end

      // counted after every handshake of the cycle
      if (reads_open > int'(JgCfgFull.RdOutstanding)) begin
        fail($sformatf("%0d reads accepted and not answered", reads_open));
      end
      if (bexp.size() > int'(JgCfgFull.WrOutstanding)) begin
        fail($sformatf("%0d writes accepted and not answered", bexp.size()));
      end
    end
  end

  // granule buffer model
  typedef struct {
    logic [RdSlotW-1:0]   slot;
    logic [LineAddrW-1:0] line;
    longint               due;
    logic [DataW-1:0]     data;
    bit                   err;
    bit                   sent;
  } pend_rd_t;

  typedef struct {
    logic [WrSlotW-1:0]   slot;
    logic [LineAddrW-1:0] line;
    longint               due;
    bit                   err;
    bit                   sent;
  } pend_wr_t;

  bit                   held_lines     [logic [LineAddrW-1:0]];
  pend_rd_t             pend_rd        [$];
  pend_wr_t             pend_wr        [$];
  logic     [DataW-1:0] memory         [logic [LineAddrW-1:0]];
  int                   buf_reads = 0;
  int                   buf_writes = 0;

  function automatic logic [DataW-1:0] mem_read(logic [LineAddrW-1:0] line);
    if (memory.exists(line)) begin
      return memory[line];
    end
    return initial_line(line);
  endfunction

  initial begin
    rd_req_ready = 1'b0;
    wr_req_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp       = '0;
    wr_rsp_valid = 1'b0;
    wr_rsp       = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_rd.delete();
      pend_wr.delete();
      memory.delete();
      rd_rsp_valid <= 1'b0;
      wr_rsp_valid <= 1'b0;
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        pend_rd_t p;
        p.slot = rd_req.slot;
        p.line = {rd_req.granule, rd_req.line};
        foreach (pend_wr[i]) begin
          if (pend_wr[i].line == p.line) begin
            fail($sformatf("read of line %h issued while a write to it is pending", p.line));
          end
        end
        foreach (pend_rd[i]) begin
          if (pend_rd[i].slot == p.slot) begin
            fail($sformatf("read slot %0d issued twice", p.slot));
          end
        end
        p.err  = err_line(p.line);
        p.data = p.err ? random_data() : mem_read(p.line);
        if (version_reads && !p.err) begin
          version_count++;
          memory[p.line] = version_data(p.line, version_count);
        end
        p.due  = cycle + longint'($urandom_range(lat_min, lat_max));
        p.sent = 1'b0;
        pend_rd.push_back(p);
        buf_reads++;
      end
      if (wr_req_valid && wr_req_ready) begin
        pend_wr_t p;
        p.slot = wr_req.slot;
        p.line = {wr_req.granule, wr_req.line};
        foreach (pend_rd[i]) begin
          if (pend_rd[i].line == p.line) begin
            fail($sformatf("write of line %h issued while a read of it is pending", p.line));
          end
        end
        p.err = err_line(p.line);
        if (!p.err) begin
          memory[p.line] = merge(mem_read(p.line), wr_req.data, wr_req.strb);
        end
        p.due  = cycle + longint'($urandom_range(lat_min, lat_max));
        p.sent = 1'b0;
        pend_wr.push_back(p);
        buf_writes++;
      end

      // a response ends the hazard only when the tracker takes it
      if (rd_rsp_valid && rd_rsp_ready) begin
        foreach (pend_rd[i]) begin
          if (pend_rd[i].sent && (pend_rd[i].slot == rd_rsp.slot)) begin
            pend_rd.delete(i);
            break;
          end
        end
      end
      if (wr_rsp_valid) begin
        foreach (pend_wr[i]) begin
          if (pend_wr[i].sent && (pend_wr[i].slot == wr_rsp.slot)) begin
            pend_wr.delete(i);
            break;
          end
        end
      end

      // one read and one write response per cycle, in any order
      if (!rd_rsp_valid || rd_rsp_ready) begin
        int pick;
        pick = -1;
        foreach (pend_rd[i]) begin
          if (!pend_rd[i].sent && (pend_rd[i].due <= cycle) && ((pick < 0) || chance(30))) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          rd_rsp_valid <= 1'b1;
          rd_rsp.slot  <= pend_rd[pick].slot;
          rd_rsp.err   <= pend_rd[pick].err;
          rd_rsp.data  <= pend_rd[pick].data;
          pend_rd[pick].sent = 1'b1;
        end else begin
          rd_rsp_valid <= 1'b0;
        end
      end
      begin
        int pick;
        pick = -1;
        foreach (pend_wr[i]) begin
          if (!pend_wr[i].sent && (pend_wr[i].due <= cycle) && !wr_rsp_hold
              && !held_lines.exists(pend_wr[i].line) && ((pick < 0) || chance(
                  30
              ))) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          wr_rsp_valid <= 1'b1;
          wr_rsp.slot  <= pend_wr[pick].slot;
          wr_rsp.err   <= pend_wr[pick].err;
          pend_wr[pick].sent = 1'b1;
        end else begin
          wr_rsp_valid <= 1'b0;
        end
      end
      rd_req_ready <= !chance(rdq_stall_pct);
      wr_req_ready <= !chance(wrq_stall_pct);
    end
  end

  // Reads in ID order for the check of rd_head_o. A read is mapped to its slot by its line when
  // it is issued, so only tests whose open reads have distinct lines set check_head.
  typedef struct {
    logic [LineAddrW-1:0] line;
    bit                   fake;
    int                   slot;
    bit                   responded;
    bit                   head_at_rsp;
  } hrec_t;

  hrec_t horder   [256] [$];
  bit    check_head = 1'b0;
  int    head_marked_checks = 0;
  int    head_first_checks = 0;
  int    head_passed_checks = 0;

  // A read is next when it is not fake, has no response and every older read of its ID has a
  // response or is fake. Only next reads may be marked. The first open read of an ID must be
  // marked, and so must a read whose read ahead was answered while marked.
  task automatic check_heads();
    bit mapped          [int];
    int unissued_next;
    int extra;
    unissued_next = 0;
    for (int id = 0; id < 256; id++) begin
      bit older_done;
      older_done = 1'b1;
      for (int k = 0; k < horder[id].size(); k++) begin
        hrec_t r;
        bit    next;
        r = horder[id][k];
        next = older_done && !r.fake && !r.responded;
        if (next && (r.slot < 0)) unissued_next++;
        if ((r.slot >= 0) && !r.responded) begin
          mapped[r.slot] = 1'b1;
          if (rd_head[r.slot]) begin
            head_marked_checks++;
            if (!next) begin
              fail($sformatf("slot %0d marked while an older read of ID %0d is unanswered",
                             r.slot, id));
            end
          end
          if (next && (k == 0)) begin
            head_first_checks++;
            if (!rd_head[r.slot]) begin
              fail($sformatf("slot %0d not marked as the first open read of ID %0d", r.slot, id));
            end
          end
          if (next && (k > 0) && !horder[id][k-1].fake && horder[id][k-1].head_at_rsp) begin
            head_passed_checks++;
            if (!rd_head[r.slot]) begin
              fail($sformatf("slot %0d not marked after the marked read ahead was answered",
                             r.slot));
            end
          end
        end
        older_done = older_done && (r.fake || r.responded);
      end
    end
    extra = 0;
    for (int s = 0; s < int'(JgCfgFull.RdOutstanding); s++) begin
      if (rd_head[s] && !mapped.exists(s)) extra++;
    end
    if (extra > unissued_next) begin
      fail($sformatf("%0d unissued slots marked, %0d reads next in order unissued", extra,
                     unissued_next));
    end
  endtask

  // the check sees the state of this cycle, then the handshakes of the cycle update the model
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 256; id++) horder[id].delete();
    end else begin
      if (check_head) check_heads();
      if (s_arvalid && s_arready) begin
        hrec_t r;
        r.line        = s_araddr[HostAddrW-1:6];
        r.fake        = (s_arlen != 0) || (s_arsize != 3'd6) || !enable;
        r.slot        = -1;
        r.responded   = 1'b0;
        r.head_at_rsp = 1'b0;
        horder[s_arid].push_back(r);
      end
      if (rd_req_valid && rd_req_ready) begin
        int hits;
        hits = 0;
        for (int id = 0; id < 256; id++) begin
          for (int k = 0; k < horder[id].size(); k++) begin
            if (!horder[id][k].fake && (horder[id][k].slot < 0)
                && (horder[id][k].line == {rd_req.granule, rd_req.line})) begin
              horder[id][k].slot = int'(rd_req.slot);
              hits++;
            end
          end
        end
        if (check_head && (hits != 1)) begin
          fail($sformatf("read of line %h issued with %0d unissued reads of it open",
                         {rd_req.granule, rd_req.line}, hits));
        end
      end
      if (rd_rsp_valid && rd_rsp_ready) begin
        int hits;
        hits = 0;
        for (int id = 0; id < 256; id++) begin
          for (int k = 0; k < horder[id].size(); k++) begin
            if ((horder[id][k].slot == int'(rd_rsp.slot)) && !horder[id][k].responded) begin
              horder[id][k].responded   = 1'b1;
              horder[id][k].head_at_rsp = rd_head[rd_rsp.slot];
              hits++;
            end
          end
        end
        if (check_head && (hits != 1)) begin
          fail($sformatf("response for slot %0d matches %0d open reads", rd_rsp.slot, hits));
        end
      end
      if (s_rvalid && s_rready && s_rlast && (horder[s_rid].size() != 0)) begin
        void'(horder[s_rid].pop_front());
      end
    end
  end

  function automatic bit model_busy();
    return (pend_rd.size() != 0) || (pend_wr.size() != 0);
  endfunction

  task automatic clear_host();
    ar_todo.delete();
    aw_todo.delete();
    w_todo.delete();
    wrecs.delete();
    bexp.delete();
    for (int i = 0; i < 256; i++) begin
      rexp[i].delete();
      rbeat[i] = 0;
    end
    last_version.delete();
    aw_accepted = 0;
    ar_accepted = 0;
    reads_open  = 0;
    stat_rd     = 0;
    stat_wr     = 0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    clear_host();
  endtask

  task automatic release_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic wait_drained(int limit);
    int waited;
    waited = 0;
    while ((ar_todo.size() != 0) || (aw_todo.size() != 0) || (w_todo.size() != 0)
           || (reads_open != 0) || (bexp.size() != 0) || model_busy() || !rd_idle || !wr_idle) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "not drained after %0d cycles: %0d reads, %0d writes open",
             limit,
             reads_open,
             bexp.size()
             ));
        break;
      end
    end
  endtask

  // tests
  task automatic test_random(int count);
    gen_random(count);
    wait_drained(100000);
    if (stat_rd != ar_accepted || stat_wr != aw_accepted) begin
      fail(
          $sformatf(
          "stat pulses %0d/%0d against %0d/%0d accepted", stat_rd, stat_wr, ar_accepted, aw_accepted
          ));
    end
  endtask

  task automatic test_disabled();
    int reads_before;
    int writes_before;
    enable = 1'b0;
    reads_before = buf_reads;
    writes_before = buf_writes;
    err_pct = 0;
    gen_random(300);
    wait_drained(50000);
    if ((buf_reads != reads_before) || (buf_writes != writes_before)) begin
      fail("a request reached the buffer while disabled");
    end
    enable = 1'b1;
    gen_random(300);
    wait_drained(50000);
  endtask

  task automatic test_same_cycle();
    logic [HostAddrW-1:0] addr;
    ar_gap_pct = 0;
    aw_gap_pct = 0;
    w_gap_pct  = 0;
    err_pct    = 0;
    for (int i = 0; i < 200; i++) begin
      addr = pick_addr();
      gen_read(addr, 1'b0);
      gen_write(addr, 1'b0);
      if (chance(50)) begin
        gen_read(addr, 1'b0);
      end else begin
        gen_write(addr, 1'b0);
      end
    end
    wait_drained(50000);
  endtask

  task automatic test_late_w();
    logic [HostAddrW-1:0] addr;
    err_pct   = 0;
    w_gap_pct = 90;
    for (int i = 0; i < 100; i++) begin
      addr = pick_addr();
      gen_write(addr, 1'b0);
      gen_read(addr, 1'b0);
    end
    wait_drained(100000);
  endtask

  task automatic test_hold();
    int accepted;
    hold = 1'b1;
    gen_random(50);
    repeat (200) @(posedge clk);
    if ((ar_accepted != 0) || (aw_accepted != 0)) begin
      fail("requests accepted while hold is high");
    end
    #1;
    hold = 1'b0;
    wait_drained(50000);
    accepted = ar_accepted + aw_accepted;
    if (accepted != 50) begin
      fail($sformatf("%0d of 50 requests accepted after hold", accepted));
    end
  endtask

  // with R and B stalled the host must reach exactly the outstanding limits
  // a read behind an unanswered write counts as idle, and park keeps it from the buffer
  task automatic test_park();
    logic [HostAddrW-1:0] held_addr;
    logic [HostAddrW-1:0] other_addr;
    int                   reads_before;
    err_pct     = 0;
    wr_rsp_hold = 1'b1;
    held_addr   = {GranuleW'(3), LineIdxW'(2), 6'd0};
    other_addr  = {GranuleW'(5), LineIdxW'(7), 6'd0};
    gen_write(held_addr, 1'b0);
    while (aw_accepted == 0) @(posedge clk);
    gen_read(held_addr, 1'b0);
    ar_todo[ar_todo.size()-1].id = HostIdW'(1);
    gen_read(other_addr, 1'b0);
    ar_todo[ar_todo.size()-1].id = HostIdW'(2);
    repeat (300) @(posedge clk);
    if ((reads_open != 1) || (bexp.size() != 1)) begin
      fail($sformatf(
           "%0d reads and %0d writes open behind a held write, expected 1 and 1",
           reads_open,
           bexp.size()
           ));
    end
    if (!rd_idle || wr_idle) begin
      fail($sformatf(
           "rd_idle %0d and wr_idle %0d with only a read behind a held write", rd_idle, wr_idle));
    end

    // the write completes while parked, and its read stays queued
    park         = 1'b1;
    reads_before = buf_reads;
    wr_rsp_hold  = 1'b0;
    repeat (300) @(posedge clk);
    if (bexp.size() != 0) fail("held write not answered while reads are parked");
    if ((buf_reads != reads_before) || (reads_open != 1)) begin
      fail("read issued to the buffer while parked");
    end
    if (rd_idle) fail("rd_idle high with a read ready to issue");
    #1;
    park = 1'b0;
    wait_drained(10000);
  endtask

  task automatic test_limits();
    int reads;
    int writes;
    err_pct     = 0;
    illegal_pct = 0;
    r_stall_pct = 100;
    b_stall_pct = 100;
    num_lines   = 4096;
    reads       = int'(JgCfgFull.RdOutstanding) + 16;
    writes      = int'(JgCfgFull.WrOutstanding) + 8;
    for (int i = 0; i < reads; i++) gen_read(pick_addr(), 1'b0);
    for (int i = 0; i < writes; i++) gen_write(pick_addr(), 1'b0);
    repeat (2000) @(posedge clk);
    if (reads_open != int'(JgCfgFull.RdOutstanding)) begin
      fail($sformatf("%0d reads open with R stalled, limit %0d", reads_open, JgCfgFull.RdOutstanding
           ));
    end
    if (bexp.size() != int'(JgCfgFull.WrOutstanding)) begin
      fail($sformatf(
           "%0d writes open with B stalled, limit %0d", bexp.size(), JgCfgFull.WrOutstanding));
    end
    #1;
    r_stall_pct = 20;
    b_stall_pct = 20;
    wait_drained(50000);
    if ((ar_accepted != reads) || (aw_accepted != writes)) begin
      fail($sformatf(
           "%0d reads and %0d writes accepted of %0d and %0d",
           ar_accepted,
           aw_accepted,
           reads,
           writes
           ));
    end
  endtask

  task automatic test_reset();
    err_pct = 0;
    for (int round = 0; round < 6; round++) begin
      gen_random(400);
      repeat ($urandom_range(50, 400)) @(posedge clk);
      #2;
      apply_reset($urandom_range(1, 5));
      // an AR and an AW waiting in the first cycle after reset
      gen_read(pick_addr(), 1'b0);
      gen_write(pick_addr(), 1'b0);
      ar_gap_pct = 0;
      aw_gap_pct = 0;
      w_gap_pct  = 0;
      @(posedge clk);
      #1;
      rst_n     = 1'b1;
      s_arvalid = 1'b1;
      s_arid    = ar_todo[0].id;
      s_araddr  = ar_todo[0].addr;
      s_arlen   = ar_todo[0].len;
      s_arsize  = ar_todo[0].size;
      s_awvalid = 1'b1;
      s_awid    = aw_todo[0].id;
      s_awaddr  = aw_todo[0].addr;
      s_awlen   = aw_todo[0].len;
      s_awsize  = aw_todo[0].size;
      s_wvalid  = 1'b1;
      s_wdata   = w_todo[0].data;
      s_wstrb   = w_todo[0].strb;
      s_wlast   = w_todo[0].last;
      wait_drained(50000);
      if ((ar_accepted == 0) || (aw_accepted == 0)) begin
        fail("request after reset not accepted");
      end
      ar_gap_pct = 20;
      aw_gap_pct = 20;
      w_gap_pct  = 20;
    end
    gen_random(300);
    wait_drained(50000);
  endtask

  // unloaded latency of the tracker alone, in cycles
  task automatic test_latency();
    err_pct       = 0;
    rdq_stall_pct = 0;
    r_stall_pct   = 0;
    ar_gap_pct    = 0;
    lat_min       = 6;
    lat_max       = 6;
    for (int i = 0; i < 20; i++) begin
      gen_read(pick_addr(), 1'b0);
      wait_drained(1000);
      if ((last_req_at - last_ar_at > 2) || (last_r_at - last_rsp_at > 2)) begin
        fail($sformatf(
             "tracker latency %0d in and %0d out, 2 allowed each",
             last_req_at - last_ar_at,
             last_r_at - last_rsp_at
             ));
      end
    end
    $display("latency: %0d cycles AR to request, %0d cycles response to R",
             last_req_at - last_ar_at, last_r_at - last_rsp_at);
  endtask

  // full-rate streaming: R beats and B responses per cycle
  task automatic test_stream(int ids);
    longint start;
    longint span;
    real    r_rate;
    real    b_rate;
    int     beats_before;
    int     b_before;
    err_pct       = 0;
    illegal_pct   = 0;
    rdq_stall_pct = 0;
    wrq_stall_pct = 0;
    r_stall_pct   = 0;
    b_stall_pct   = 0;
    ar_gap_pct    = 0;
    aw_gap_pct    = 0;
    w_gap_pct     = 0;
    num_ids       = ids;
    num_lines     = 4096;
    lat_min       = 8;
    lat_max       = 40;
    for (int i = 0; i < 2000; i++) gen_read(pick_addr(), 1'b0);
    start        = cycle;
    beats_before = r_beats;
    wait_drained(100000);
    span = cycle - start;
    r_rate = real'(r_beats - beats_before) / real'(span);
    // writes retire in AW order, so the model latency spread must fit 32 entries
    lat_min = 4;
    lat_max = 16;
    for (int i = 0; i < 2000; i++) gen_write(pick_addr(), 1'b0);
    start    = cycle;
    b_before = b_count;
    wait_drained(100000);
    span   = cycle - start;
    b_rate = real'(b_count - b_before) / real'(span);
    $display("stream: %0.3f R beats per cycle, %0.3f B per cycle", r_rate, b_rate);
    if ((r_rate < 0.9) || (b_rate < 0.9)) begin
      fail($sformatf("streaming below 0.9 per cycle: R %0.3f, B %0.3f", r_rate, b_rate));
    end
  endtask

  // reads of distinct lines on three IDs, answered out of order, with malformed reads, buffer
  // errors and writes before and after some of them
  task automatic test_head_order();
    logic [HostAddrW-1:0] addr;
    logic [LineAddrW-1:0] line;
    check_head  = 1'b1;
    num_ids     = 3;
    illegal_pct = 10;
    lat_min     = 1;
    lat_max     = 80;
    r_stall_pct = 10;
    for (int n = 0; n < 6000; n++) begin
      line = {GranuleW'(n >> 4), LineIdxW'(n % 16)};
      if (chance(err_pct)) line[LineIdxW+ErrGranuleBit] = 1'b1;
      addr = {line, 6'd0};
      if (chance(15)) gen_write(addr, 1'b0);
      gen_read(addr, chance(illegal_pct));
      if (chance(10)) gen_write(addr, 1'b0);
    end
    wait_drained(200000);
    repeat (4) @(posedge clk);
    if (rd_head != '0) fail($sformatf("slots %h marked with no read open", rd_head));
    $display("head checks: %0d marked, %0d first open reads, %0d passed on a response",
             head_marked_checks, head_first_checks, head_passed_checks);
    if ((head_marked_checks < 1000) || (head_first_checks < 1000) || (head_passed_checks < 100)) begin
      fail("head checks too rarely reached");
    end
  endtask

  // Reads of one or two lines on ARIDs 5 and 7 wait for full writes of those lines, with reads
  // of other lines on other IDs in between, so that the reads take varied entries. The writes
  // then complete, one line at a time when there are two, and each buffer read changes its line.
  task automatic test_id_order();
    logic [LineAddrW-1:0] lines[2];
    logic [LineAddrW-1:0] line;
    int                   writes;
    int                   reads;
    int                   fillers;
    int                   first;
    err_pct       = 0;
    illegal_pct   = 0;
    version_reads = 1'b1;
    lat_min       = 1;
    lat_max       = 60;
    fillers       = 0;
    for (int round = 0; round < 60; round++) begin
      lines[0] = {GranuleW'(2 * round + 1), LineIdxW'(5)};
      lines[1] = {GranuleW'(2 * round + 2), LineIdxW'(9)};
      writes = (round % 3 == 2) ? 2 : 1;

      // some reads of other lines ahead, still open when the writes arrive
      repeat ($urandom_range(12)) begin
        gen_read({GranuleW'(4096 + fillers), LineIdxW'(0), 6'd0}, 1'b0);
        ar_todo[ar_todo.size()-1].id = HostIdW'($urandom_range(1, 3));
        fillers++;
      end

      // full writes, held until every read of the round is in the tracker
      for (int w = 0; w < writes; w++) begin
        held_lines[lines[w]] = 1'b1;
        gen_write({lines[w], 6'd0}, 1'b0);
        w_todo[w_todo.size()-1].strb = '1;
        wrecs[wrecs.size()-1].strb = '1;
      end
      while (aw_todo.size() != 0) @(posedge clk);

      reads = $urandom_range(4, 10);
      for (int r = 0; r < reads; r++) begin
        line = lines[$urandom_range(writes - 1)];
        gen_read({line, 6'd0}, 1'b0);
        ar_todo[ar_todo.size()-1].id = (r < 3) ? HostIdW'((r == 1) ? 7 : 5)
            : HostIdW'(chance(65) ? 5 : 7);
        if (chance(40)) begin
          gen_read({GranuleW'(4096 + fillers), LineIdxW'(0), 6'd0}, 1'b0);
          ar_todo[ar_todo.size()-1].id = HostIdW'($urandom_range(1, 3));
          fillers++;
        end
      end
      while (ar_todo.size() != 0) @(posedge clk);
      repeat (4) @(posedge clk);

      // release the writes, with reads of the first line after its write has been answered
      first = $urandom_range(writes - 1);
      held_lines.delete(lines[first]);
      if (writes == 2) begin
        repeat ($urandom_range(30, 60)) @(posedge clk);
        repeat ($urandom_range(1, 3)) begin
          gen_read({lines[first], 6'd0}, 1'b0);
          ar_todo[ar_todo.size()-1].id = HostIdW'(5);
        end
        repeat ($urandom_range(0, 20)) @(posedge clk);
        held_lines.delete(lines[1-first]);
      end
      wait_drained(20000);
    end
    $display("id order: %0d reads checked against an earlier read of their ID and line",
             version_checks);
    if (version_checks < 200) fail("too few reads checked against an earlier one");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    enable = 1'b1;
    hold   = 1'b0;
    park   = 1'b0;
    #1;
    apply_reset(5);
    release_reset();
    case (test_name)
      "random": test_random(3000);
      "random_wide": begin
        num_lines = 200;
        num_ids   = 64;
        lat_max   = 80;
        test_random(3000);
      end
      "disabled": test_disabled();
      "same_cycle": test_same_cycle();
      "late_w": test_late_w();
      "hold": test_hold();
      "limits": test_limits();
      "park": test_park();
      "reset": test_reset();
      "latency": test_latency();
      "stream": test_stream(16);
      "stream_one_id": test_stream(1);
      "head_order": test_head_order();
      "id_order": test_id_order();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (failures == 0) begin
      $display("PASS %s reads %0d writes %0d", test_name, ar_accepted, aw_accepted);
    end
    $finish;
  end

  initial begin
    #1;
    while (cycle < watchdog) @(posedge clk);
    fail($sformatf("watchdog at %0d cycles", watchdog));
  end

endmodule
