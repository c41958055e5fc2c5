module tb;
  import jg_pkg::*;

  localparam jg_cfg_t Cfg = JgCfgSmall;
  localparam int unsigned NumLines = 64;
  localparam int unsigned NumGranules = 4 * NumLines;
  localparam int unsigned NumOps = 6000;
  localparam int unsigned NumIds = 1 << SttReqIdW;
  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [4:0] SttBase = 5'd3;

  typedef logic [DramAddrW-1:0] addr_t;

  logic         clk;
  logic         rst_n;

  jg_regs_t     regs;
  logic         req_valid;
  logic         req_ready;
  jg_stt_req_t  req;
  logic         rsp_valid;
  logic         rsp_ready;
  jg_stt_rsp_t  rsp;
  logic         mreq_valid;
  logic         mreq_ready;
  jg_mreq_t     mreq;
  logic         mw_valid;
  logic         mw_ready;
  jg_mwdata_t   mw;
  logic         mr_valid;
  logic         mr_ready;
  jg_mrdata_t   mr;
  logic         mb_valid;
  logic         mb_err;
  logic         mnt_valid;
  logic         mnt_ready;
  jg_mnt_req_t  mnt;
  logic         mnt_done;
  logic         busy;
  jg_stat_evt_t stat;
  logic         err_valid;
  jg_err_t      err;

  jg_stt #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .regs_i(regs),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i(req),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o(rsp),
      .mreq_valid_o(mreq_valid),
      .mreq_ready_i(mreq_ready),
      .mreq_o(mreq),
      .mw_valid_o(mw_valid),
      .mw_ready_i(mw_ready),
      .mw_o(mw),
      .mr_valid_i(mr_valid),
      .mr_ready_o(mr_ready),
      .mr_i(mr),
      .mb_valid_i(mb_valid),
      .mb_err_i(mb_err),
      .mnt_valid_i(mnt_valid),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt),
      .mnt_done_o(mnt_done),
      .busy_o(busy),
      .stat_o(stat),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;
  int unsigned misses;
  int unsigned err_events;
  int unsigned lost_events;
  jg_err_t     last_err;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("FAIL stt watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DRAM model: requests are served in order, as the DRAM master does for one client
  jg_data_t dram       [addr_t];
  bit       bad_line   [addr_t];
  int       bad_reads  [addr_t];
  int       bad_writes [addr_t];
  int       line_writes[addr_t];
  int       line_reads [addr_t];
  typedef struct {
    logic  we;
    addr_t addr;
  } dreq_t;
  dreq_t       dreq_q  [$];
  jg_mrdata_t  rd_q    [$];
  int unsigned rd_due_q[$];
  int unsigned b_due_q [$];
  bit          b_hold;
  bit          b_err_q [$];

  function automatic jg_data_t dram_line(addr_t addr);
    return dram.exists(addr) ? dram[addr] : '0;
  endfunction

  function automatic addr_t granule_line_addr(jg_granule_t g);
    return {SttBase, g[GranuleW-1:2], 6'h00};
  endfunction

`ifdef TB_TRACE
  always @(negedge clk) begin
    if (dut.u_lookup.s3_valid_q && (dut.u_lookup.s3_op_q.granule[GranuleW-1:2] == `TB_TRACE)) begin
      $display("%0d s2 g %0d kind %0d replay %0d hit %0b way %0d mshr %0b/%0d alloc %0b park %0b",
               cycle, dut.u_lookup.s3_op_q.granule, dut.u_lookup.s3_op_q.kind,
               dut.u_lookup.s3_op_q.replay, dut.u_lookup.hit, dut.u_lookup.hit_way, dut.mshr_match,
               dut.mshr_match_idx, dut.mshr_alloc, dut.park);
    end
    if ((cycle > 20) && (cycle < 45))
      $display("%0d neg: valid %0b ready %0b g %0d", cycle, req_valid, req_ready, req.granule);
    if (req_valid && req_ready && (req.granule[GranuleW-1:2] == `TB_TRACE)) begin
      $display("%0d s0 sees req g %0d", cycle, req.granule);
    end
  end
`endif

  always @(posedge clk) begin
    if (!rst_n) begin
      dreq_q.delete();
      rd_q.delete();
      rd_due_q.delete();
      b_due_q.delete();
      b_err_q.delete();
    end else begin
      if (mreq_valid && mreq_ready) begin
        if (mreq.beats_m1 != 2'd0) begin
          $display("FAIL stt line request with %0d beats", mreq.beats_m1 + 1);
          errors++;
        end
        dreq_q.push_back('{we: mreq.we, addr: mreq.addr});
`ifdef TB_TRACE
        if (mreq.addr[30:6] == `TB_TRACE) $display("%0d mreq we %0d", cycle, mreq.we);
`endif
      end
      if (dreq_q.size() != 0) begin
        if (!dreq_q[0].we) begin
          jg_mrdata_t beat;
          if (line_reads.exists(dreq_q[0].addr)) line_reads[dreq_q[0].addr]++;
          else line_reads[dreq_q[0].addr] = 1;
          beat.data = dram_line(dreq_q[0].addr);
          beat.last = 1'b1;
          beat.err  = bad_line.exists(dreq_q[0].addr);
          if (bad_reads.exists(dreq_q[0].addr) && (bad_reads[dreq_q[0].addr] > 0)) begin
            beat.err = 1'b1;
            bad_reads[dreq_q[0].addr]--;
          end
          if (beat.err) begin
            beat.data = {16{32'hdead_beef}};
          end
          rd_q.push_back(beat);
          rd_due_q.push_back(cycle + 10 + $urandom_range(0, 40));
          void'(dreq_q.pop_front());
        end else if (mw_valid && mw_ready) begin
          if (line_writes.exists(dreq_q[0].addr)) line_writes[dreq_q[0].addr]++;
          else line_writes[dreq_q[0].addr] = 1;
          if (bad_writes.exists(dreq_q[0].addr) && (bad_writes[dreq_q[0].addr] > 0)) begin
            bad_writes[dreq_q[0].addr]--;
            b_err_q.push_back(1'b1);
          end else begin
            dram[dreq_q[0].addr] = mw.data;
            b_err_q.push_back(1'b0);
          end
          b_due_q.push_back(cycle + 5 + $urandom_range(0, 30));
          void'(dreq_q.pop_front());
        end
      end else if (mw_valid && mw_ready) begin
        $display("FAIL stt write data before its request");
        errors++;
      end
      if (mr_valid && mr_ready) begin
        void'(rd_q.pop_front());
        void'(rd_due_q.pop_front());
      end
      if (mb_valid) begin
        void'(b_due_q.pop_front());
        void'(b_err_q.pop_front());
      end
    end
  end

  logic ready_toss;

  always_comb begin
    mr_valid = (rd_q.size() != 0) && (rd_due_q[0] <= cycle);
    mr       = (rd_q.size() != 0) ? rd_q[0] : '0;
    mb_valid = !b_hold && (b_due_q.size() != 0) && (b_due_q[0] <= cycle);
    mb_err   = mb_valid && b_err_q[0];
    mw_ready = (dreq_q.size() != 0) && dreq_q[0].we && ready_toss;
  end

  always @(posedge clk) begin
    ready_toss <= ($urandom_range(0, 3) != 0);
    mreq_ready <= ($urandom_range(0, 3) != 0);
    rsp_ready  <= ($urandom_range(0, 4) != 0);
  end

  function automatic jg_stt_entry_t poisoned(jg_stt_entry_t e);
    e.poison = 1'b1;
    return e;
  endfunction

  // reference table and outstanding reads
  jg_stt_entry_t ref_table   [NumGranules];
  bit            id_busy     [     NumIds];
  jg_granule_t   id_granule  [     NumIds];
  jg_stt_entry_t id_expect   [     NumIds];
  bit            id_err      [     NumIds];
  int unsigned   reads_done;
  bit            err_allowed;
  int unsigned   err_answers;

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      if (!id_busy[rsp.id]) begin
        $display("FAIL stt response for idle id %0d", rsp.id);
        errors++;
      end else if (rsp.granule != id_granule[rsp.id]) begin
        $display("FAIL stt response id %0d granule %0d, expected %0d", rsp.id, rsp.granule,
                 id_granule[rsp.id]);
        errors++;
      end else if (err_allowed && rsp.err) begin
        err_answers++;
      end else if (err_allowed && (rsp.entry === poisoned(id_expect[rsp.id]))) begin
      end else if (rsp.err != id_err[rsp.id]) begin
        $display("FAIL stt response granule %0d err %0b, expected %0b", rsp.granule, rsp.err,
                 id_err[rsp.id]);
        errors++;
      end else if (!rsp.err && (rsp.entry !== id_expect[rsp.id])) begin
        $display("FAIL stt granule %0d read %h, expected %h", rsp.granule, rsp.entry,
                 id_expect[rsp.id]);
        errors++;
      end
      id_busy[rsp.id] = 1'b0;
      reads_done++;
    end
    if (rst_n && stat.stt_miss) begin
      misses++;
    end
    if (rst_n && err_valid) begin
      err_events++;
      last_err = err;
      if (err.code == ErrSttLost) lost_events++;
    end
  end

  // an install that finds a way of its set waiting for a B response
  // The kind is matched by name because a hierarchical reference to the enum constant in the
  // parameterized lookup crashes Verilator's parameter pass, depending on the source path.
  int unsigned install_blocked;

  always @(posedge clk) begin
    if (rst_n && dut.u_lookup.s3_valid_q && (dut.u_lookup.s3_op_q.kind.name() == "OpInstall")) begin
      for (int w = 0; w < Cfg.SttWays; w++) begin
        if (dut.u_lookup.s3_row[w].valid && dut.u_lookup.s3_row[w].writing) begin
          install_blocked++;
          break;
        end
      end
    end
  end

  // fills served without taking a way, and lines taken by the spare line
  int unsigned bypasses;
  int unsigned spare_takes;

  always @(posedge clk) begin
    if (rst_n && dut.u_lookup.bypass_start) begin
      bypasses++;
    end
    if (rst_n && dut.u_lookup.spare_next.take) begin
      spare_takes++;
    end
  end


  function automatic jg_stt_entry_t random_entry();
    jg_stt_entry_t e;
    e = {$urandom(), $urandom(), $urandom(), $urandom()};
    return e;
  endfunction

  function automatic bit any_id_busy();
    for (int i = 0; i < NumIds; i++) begin
      if (id_busy[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // inputs change and ready is sampled mid-cycle, away from the clock edge
  typedef enum int {
    WaitReq,
    WaitMntReady,
    WaitMntDone
  } wait_e;

  task automatic wait_handshake(wait_e what);
    bit taken;
    do begin
      #1;
      unique case (what)
        WaitReq:      taken = req_ready;
        WaitMntReady: taken = mnt_ready;
        default:      taken = mnt_done;
      endcase
      @(posedge clk);
      #1;
      if (!taken) @(negedge clk);
    end while (!taken);
  endtask

  task automatic send(jg_stt_op_e op, jg_granule_t g, jg_stt_entry_t e, bit expect_err);
    int id;
    id = -1;
    if (op == SttRead) begin
      while (id < 0) begin
        for (int i = 0; i < NumIds; i++) begin
          if (!id_busy[i] && (id < 0)) id = i;
        end
        if (id < 0) @(posedge clk);
      end
      id_busy[id]    = 1'b1;
      id_granule[id] = g;
      id_expect[id]  = ref_table[g];
      id_err[id]     = expect_err;
    end
    @(negedge clk);
    req_valid   = 1'b1;
    req.op      = op;
    req.id      = (id < 0) ? '0 : SttReqIdW'(id);
    req.granule = g;
    req.entry   = e;
    wait_handshake(WaitReq);
    if (op == SttWrite) begin
      ref_table[g] = e;
    end
`ifdef TB_TRACE
    if (g[GranuleW-1:2] == `TB_TRACE)
      $display("%0d send op %0d g %0d id %0d e %h", cycle, op, g, id, e);
`endif
    req_valid = 1'b0;
  endtask

  task automatic wait_reads();
    while (any_id_busy()) @(posedge clk);
  endtask

  task automatic maintenance(jg_unit_op_e op, jg_granule_t g);
    @(negedge clk);
    mnt_valid   = 1'b1;
    mnt.op      = op;
    mnt.granule = g;
    wait_handshake(WaitMntReady);
    mnt_valid = 1'b0;
    @(negedge clk);
    wait_handshake(WaitMntDone);
    @(negedge clk);
  endtask

  // every table line in DRAM against the model
  task automatic check_lines(string name);
    for (int l = 0; l < NumLines; l++) begin
      jg_data_t line;
      line = dram_line(granule_line_addr(jg_granule_t'(4 * l)));
      for (int e = 0; e < 4; e++) begin
        if (line[128*e+:128] !== ref_table[4*l+e]) begin
          $display("FAIL %s granule %0d holds %h, expected %h", name, 4 * l + e, line[128*e+:128],
                   ref_table[4*l+e]);
          errors++;
        end
      end
    end
  endtask

  // an update parked on a line whose read fails twice is kept poisoned beside unknown entries
  task automatic keep_after_failed_fill(jg_granule_t g, jg_granule_t other);
    jg_stt_entry_t e;
    e = random_entry();
    bad_reads[granule_line_addr(g)] = 2;
    send(SttWrite, g, e, 1'b0);
    send(SttRead, other, '0, 1'b1);
    wait_reads();
    ref_table[g] = poisoned(e);
  endtask

  task automatic report(string name, int unsigned start_count);
    if (errors == start_count) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d mismatches", name, errors - start_count);
    end
  endtask

  // A second unit in the layout configuration, with a DRAM model that refuses every write of
  // chosen lines, for the bound on UnitFlush.
  localparam jg_cfg_t LayCfg = JgCfgLayout;
  localparam int unsigned LaySets = LayCfg.SttSets;
  localparam int unsigned LayFlushBudget = 20000;

  logic         lay_req_valid;
  logic         lay_req_ready;
  jg_stt_req_t  lay_req;
  logic         lay_rsp_valid;
  jg_stt_rsp_t  lay_rsp;
  logic         lay_mreq_valid;
  logic         lay_mreq_ready;
  jg_mreq_t     lay_mreq;
  logic         lay_mw_valid;
  logic         lay_mw_ready;
  jg_mwdata_t   lay_mw;
  logic         lay_mr_valid;
  logic         lay_mr_ready;
  jg_mrdata_t   lay_mr;
  logic         lay_mb_valid;
  logic         lay_mb_err;
  logic         lay_mnt_valid;
  logic         lay_mnt_ready;
  jg_mnt_req_t  lay_mnt;
  logic         lay_mnt_done;
  logic         lay_busy;
  jg_stat_evt_t lay_stat;
  logic         lay_err_valid;
  jg_err_t      lay_err;

  jg_stt #(
      .Cfg(LayCfg)
  ) dut_layout (
      .clk_i(clk),
      .rst_ni(rst_n),
      .regs_i(regs),
      .req_valid_i(lay_req_valid),
      .req_ready_o(lay_req_ready),
      .req_i(lay_req),
      .rsp_valid_o(lay_rsp_valid),
      .rsp_ready_i(1'b1),
      .rsp_o(lay_rsp),
      .mreq_valid_o(lay_mreq_valid),
      .mreq_ready_i(lay_mreq_ready),
      .mreq_o(lay_mreq),
      .mw_valid_o(lay_mw_valid),
      .mw_ready_i(lay_mw_ready),
      .mw_o(lay_mw),
      .mr_valid_i(lay_mr_valid),
      .mr_ready_o(lay_mr_ready),
      .mr_i(lay_mr),
      .mb_valid_i(lay_mb_valid),
      .mb_err_i(lay_mb_err),
      .mnt_valid_i(lay_mnt_valid),
      .mnt_ready_o(lay_mnt_ready),
      .mnt_i(lay_mnt),
      .mnt_done_o(lay_mnt_done),
      .busy_o(lay_busy),
      .stat_o(lay_stat),
      .err_valid_o(lay_err_valid),
      .err_o(lay_err)
  );

  // in-order DRAM model of the second unit
  jg_data_t    lay_dram       [addr_t];
  bit          lay_refused    [addr_t];
  int          lay_writes     [addr_t];
  dreq_t       lay_dreq_q     [$];
  jg_mrdata_t  lay_rd_q       [$];
  int unsigned lay_rd_due_q   [$];
  int unsigned lay_b_due_q    [$];
  bit          lay_b_err_q    [$];
  int unsigned lay_err_events;
  int unsigned lay_err_other;
  bit          lay_rsp_seen;
  jg_stt_rsp_t lay_rsp_q;

  assign lay_mreq_ready = 1'b1;

  always_comb begin
    lay_mr_valid = (lay_rd_q.size() != 0) && (lay_rd_due_q[0] <= cycle);
    lay_mr       = (lay_rd_q.size() != 0) ? lay_rd_q[0] : '0;
    lay_mw_ready = (lay_dreq_q.size() != 0) && lay_dreq_q[0].we;
    lay_mb_valid = (lay_b_due_q.size() != 0) && (lay_b_due_q[0] <= cycle);
    lay_mb_err   = lay_mb_valid && lay_b_err_q[0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lay_dreq_q.delete();
      lay_rd_q.delete();
      lay_rd_due_q.delete();
      lay_b_due_q.delete();
      lay_b_err_q.delete();
    end else begin
      if (lay_mreq_valid && lay_mreq_ready) begin
        lay_dreq_q.push_back('{we: lay_mreq.we, addr: lay_mreq.addr});
      end
      if (lay_dreq_q.size() != 0) begin
        if (!lay_dreq_q[0].we) begin
          jg_mrdata_t beat;
          beat.data = lay_dram.exists(lay_dreq_q[0].addr) ? lay_dram[lay_dreq_q[0].addr] : '0;
          beat.last = 1'b1;
          beat.err  = 1'b0;
          lay_rd_q.push_back(beat);
          lay_rd_due_q.push_back(cycle + 20);
          void'(lay_dreq_q.pop_front());
        end else if (lay_mw_valid && lay_mw_ready) begin
          if (lay_writes.exists(lay_dreq_q[0].addr)) lay_writes[lay_dreq_q[0].addr]++;
          else lay_writes[lay_dreq_q[0].addr] = 1;
          if (lay_refused.exists(lay_dreq_q[0].addr)) begin
            lay_b_err_q.push_back(1'b1);
          end else begin
            lay_dram[lay_dreq_q[0].addr] = lay_mw.data;
            lay_b_err_q.push_back(1'b0);
          end
          lay_b_due_q.push_back(cycle + 12);
          void'(lay_dreq_q.pop_front());
        end
      end
      if (lay_mr_valid && lay_mr_ready) begin
        void'(lay_rd_q.pop_front());
        void'(lay_rd_due_q.pop_front());
      end
      if (lay_mb_valid) begin
        void'(lay_b_due_q.pop_front());
        void'(lay_b_err_q.pop_front());
      end
      if (lay_rsp_valid) begin
        lay_rsp_seen <= 1'b1;
        lay_rsp_q    <= lay_rsp;
      end
      // only writes of the refused lines fail here
      if (lay_err_valid) begin
        lay_err_events++;
        if ((lay_err.code != ErrDramWrite) ||
            !lay_refused.exists(addr_t'(lay_err.addr))) begin
          lay_err_other++;
        end
      end
    end
  end

  // ready is sampled mid-cycle, as for the first unit
  task automatic wait_ready(bit mnt_port);
    bit taken;
    do begin
      #1;
      taken = mnt_port ? lay_mnt_ready : lay_req_ready;
      @(posedge clk);
      #1;
      if (!taken) @(negedge clk);
    end while (!taken);
  endtask

  task automatic lay_send(jg_stt_op_e op, jg_granule_t g, jg_stt_entry_t e);
    @(negedge clk);
    lay_req_valid = 1'b1;
    lay_req.op = op;
    lay_req.id = '0;
    lay_req.granule = g;
    lay_req.entry = e;
    lay_rsp_seen = 1'b0;
    wait_ready(1'b0);
    lay_req_valid = 1'b0;
  endtask

  // a maintenance step of the second unit, with a bound on its end
  task automatic lay_step(jg_unit_op_e op, output bit done);
    int unsigned start;
    @(negedge clk);
    lay_mnt_valid = 1'b1;
    lay_mnt.op = op;
    lay_mnt.granule = '0;
    wait_ready(1'b1);
    lay_mnt_valid = 1'b0;
    start = cycle;
    done = 1'b0;
    while (!done && (cycle - start < LayFlushBudget)) begin
      @(posedge clk);
      done = lay_mnt_done;
    end
  endtask

  function automatic addr_t lay_line_addr(int unsigned line);
    return granule_line_addr(jg_granule_t'(4 * line));
  endfunction

  // UnitFlush ends after its second pass while writes keep failing, with each line written at
  // most twice, and the refused updates stay in the unit until DRAM takes them
  task automatic layout_flush_bound();
    int unsigned   start_errors;
    int unsigned   line;
    bit            done;
    jg_stt_entry_t written[7][4];
    start_errors = errors;
    lay_err_events = 0;
    lay_err_other = 0;
    while (!lay_mnt_ready) @(posedge clk);
    for (int k = 0; k < 7; k++) begin
      line = 5 + k * LaySets;
      lay_refused[lay_line_addr(line)] = 1'b1;
      for (int e = 0; e < 4; e++) begin
        written[k][e] = random_entry();
        lay_send(SttWrite, jg_granule_t'(4 * line + e), written[k][e]);
      end
      repeat (200) @(posedge clk);
      lay_writes.delete();
      lay_step(UnitFlush, done);
      if (!done) begin
        $display("FAIL stt_flush_bound UnitFlush with %0d refused lines gave no done in %0d cycles",
                 k + 1, LayFlushBudget);
        errors++;
        break;
      end
      for (int j = 0; j <= k; j++) begin
        addr_t a;
        a = lay_line_addr(5 + j * LaySets);
        if (lay_writes.exists(a) && (lay_writes[a] > 2)) begin
          $display("FAIL stt_flush_bound line %0d written %0d times in one UnitFlush with %0d refused lines",
                   j, lay_writes[a], k + 1);
          errors++;
        end
      end
    end
    if (lay_err_other != 0) begin
      $display("FAIL stt_flush_bound %0d error events other than refused line writes", lay_err_other);
      errors++;
    end

    // every refused update is still held, and reaches DRAM once it takes writes
    if (errors == start_errors) begin
      for (int k = 0; k < 7; k++) begin
        for (int e = 0; e < 4; e++) begin
          line = 5 + k * LaySets;
          lay_send(SttRead, jg_granule_t'(4 * line + e), '0);
          while (!lay_rsp_seen) @(posedge clk);
          if (lay_rsp_q.err || ((lay_rsp_q.entry !== written[k][e]) &&
                                (lay_rsp_q.entry !== poisoned(written[k][e])))) begin
            $display("FAIL stt_flush_bound granule %0d read %h err %0b, expected %h", 4 * line + e,
                     lay_rsp_q.entry, lay_rsp_q.err, written[k][e]);
            errors++;
          end
        end
      end
      lay_refused.delete();
      lay_step(UnitFlush, done);
      if (!done) begin
        $display("FAIL stt_flush_bound UnitFlush with DRAM good gave no done");
        errors++;
      end
      for (int k = 0; k < 7; k++) begin
        jg_data_t data;
        line = 5 + k * LaySets;
        data = lay_dram.exists(lay_line_addr(line)) ? lay_dram[lay_line_addr(line)] : '0;
        for (int e = 0; e < 4; e++) begin
          if ((data[128*e+:128] !== written[k][e]) &&
              (data[128*e+:128] !== poisoned(written[k][e]))) begin
            $display("FAIL stt_flush_bound granule %0d holds %h in DRAM, expected %h", 4 * line + e,
                     data[128*e+:128], written[k][e]);
            errors++;
          end
        end
      end
    end
    $display("stt_flush_bound: %0d error events", lay_err_events);
    report("stt_flush_bound", start_errors);
  endtask

  initial begin
    int unsigned   start_errors;
    jg_granule_t   g;
    jg_stt_entry_t lost_entry;

    errors        = 0;
    err_allowed   = 1'b0;
    err_answers   = 0;
    b_hold        = 1'b0;
    misses        = 0;
    err_events    = 0;
    lost_events   = 0;
    reads_done    = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    req_valid     = 1'b0;
    req           = '0;
    mnt_valid     = 1'b0;
    mnt           = '0;
    lay_req_valid = 1'b0;
    lay_req       = '0;
    lay_mnt_valid = 1'b0;
    lay_mnt       = '0;
    regs          = '0;
    regs.stt_base = SttBase;

    // half the lines start with table contents in DRAM
    for (int l = 0; l < NumLines; l++) begin
      jg_data_t line;
      line = '0;
      if (l % 2 == 0) begin
        for (int e = 0; e < 4; e++) begin
          line[128*e+:128] = random_entry();
        end
        dram[granule_line_addr(jg_granule_t'(4*l))] = line;
      end
      for (int e = 0; e < 4; e++) begin
        ref_table[4*l+e] = line[128*e+:128];
      end
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // random reads and writes over four times the cache size
    start_errors = errors;
    for (int i = 0; i < NumOps; i++) begin
      g = jg_granule_t'($urandom_range(0, NumGranules - 1));
      if ($urandom_range(0, 9) < 6) begin
        send(SttRead, g, '0, 1'b0);
      end else begin
        send(SttWrite, g, random_entry(), 1'b0);
      end
      if ($urandom_range(0, 3) == 0) @(posedge clk);
    end
    wait_reads();
    if (misses == 0) begin
      $display("FAIL stt_random no line misses seen");
      errors++;
    end
    $display("stt_random: %0d ops, %0d reads answered, %0d line misses, %0d cycles", NumOps,
             reads_done, misses, cycle);
    report("stt_random", start_errors);

    // flush: DRAM holds every written entry
    start_errors = errors;
    maintenance(UnitFlush, '0);
    for (int l = 0; l < NumLines; l++) begin
      jg_data_t line;
      line = dram_line(granule_line_addr(jg_granule_t'(4 * l)));
      for (int e = 0; e < 4; e++) begin
        if (line[128*e+:128] !== ref_table[4*l+e]) begin
          $display("FAIL stt_flush_image granule %0d holds %h, expected %h", 4 * l + e,
                   line[128*e+:128], ref_table[4*l+e]);
          errors++;
        end
      end
    end
    if (busy) begin
      $display("FAIL stt_flush_image busy after flush");
      errors++;
    end
    report("stt_flush_image", start_errors);

    // drop, then every granule comes back from DRAM
    start_errors = errors;
    maintenance(UnitDrop, '0);
    misses = 0;
    for (int i = 0; i < NumGranules; i++) begin
      send(SttRead, jg_granule_t'(i), '0, 1'b0);
    end
    wait_reads();
    if (misses < NumLines) begin
      $display("FAIL stt_drop_refetch only %0d misses after drop", misses);
      errors++;
    end
    report("stt_drop_refetch", start_errors);

    // writes that miss, with the flush requested while the last one is still in the pipeline
    start_errors = errors;
    for (int round = 0; round < 8; round++) begin
      maintenance(UnitDrop, '0);
      for (int i = 0; i < 3; i++) begin
        send(SttWrite, jg_granule_t'($urandom_range(0, NumGranules - 1)), random_entry(), 1'b0);
      end
      maintenance(UnitFlush, '0);
      for (int l = 0; l < NumLines; l++) begin
        jg_data_t line;
        line = dram_line(granule_line_addr(jg_granule_t'(4 * l)));
        for (int e = 0; e < 4; e++) begin
          if (line[128*e+:128] !== ref_table[4*l+e]) begin
            $display("FAIL stt_flush_race granule %0d holds %h, expected %h", 4 * l + e,
                     line[128*e+:128], ref_table[4*l+e]);
            errors++;
          end
        end
      end
    end
    report("stt_flush_race", start_errors);

    // writes to a line, then zero it: the line reads as zero from DRAM and cache
    start_errors = errors;
    send(SttWrite, jg_granule_t'(21), random_entry(), 1'b0);
    send(SttRead, jg_granule_t'(21), '0, 1'b0);
    wait_reads();
    maintenance(UnitZero, jg_granule_t'(22));
    for (int e = 20; e < 24; e++) begin
      ref_table[e] = '0;
    end
    if (dram_line(granule_line_addr(jg_granule_t'(20))) != '0) begin
      $display("FAIL stt_zero DRAM line not zero");
      errors++;
    end
    for (int e = 20; e < 24; e++) begin
      send(SttRead, jg_granule_t'(e), '0, 1'b0);
    end
    wait_reads();
    report("stt_zero", start_errors);

    // UnitSpill is acknowledged and touches nothing
    start_errors = errors;
    line_writes.delete();
    misses = 0;
    maintenance(UnitSpill, '0);
    if ((line_writes.size() != 0) || (misses != 0) || busy) begin
      $display("FAIL stt_spill %0d line writes, %0d misses, busy %0b", line_writes.size(), misses,
               busy);
      errors++;
    end
    report("stt_spill", start_errors);

    // a failed line read answers every waiting read with an error, then a retry works
    start_errors = errors;
    err_events = 0;
    bad_line[granule_line_addr(jg_granule_t'(40))] = 1'b1;
    maintenance(UnitDrop, '0);
    send(SttRead, jg_granule_t'(40), '0, 1'b1);
    send(SttRead, jg_granule_t'(41), '0, 1'b1);
    send(SttRead, jg_granule_t'(43), '0, 1'b1);
    wait_reads();
    if ((err_events != 1) || (last_err.code != ErrSttRead) ||
        (last_err.addr != (DramAddrW + 1)'(granule_line_addr(
            jg_granule_t'(40)
        )))) begin
      $display("FAIL stt_read_error %0d error events, code %0d addr %h", err_events, last_err.code,
               last_err.addr);
      errors++;
    end
    bad_line.delete();
    send(SttRead, jg_granule_t'(41), '0, 1'b0);
    wait_reads();
    report("stt_read_error", start_errors);

    // one failed line read is retried, so the writes and reads waiting on it take effect
    start_errors = errors;
    err_events = 0;
    bad_reads[granule_line_addr(jg_granule_t'(48))] = 1;
    maintenance(UnitDrop, '0);
    send(SttWrite, jg_granule_t'(48), random_entry(), 1'b0);
    send(SttRead, jg_granule_t'(49), '0, 1'b0);
    send(SttRead, jg_granule_t'(48), '0, 1'b0);
    wait_reads();
    if (err_events != 0) begin
      $display("FAIL stt_fill_retry %0d error events", err_events);
      errors++;
    end
    if (bad_reads[granule_line_addr(jg_granule_t'(48))] != 0) begin
      $display("FAIL stt_fill_retry the line was not read");
      errors++;
    end
    maintenance(UnitFlush, '0);
    if (dram_line(granule_line_addr(jg_granule_t'(48))) [127:0] != ref_table[48]) begin
      $display("FAIL stt_fill_retry the write did not reach DRAM");
      errors++;
    end
    bad_reads.delete();
    report("stt_fill_retry", start_errors);

    // a line read that fails twice keeps the write waiting on it as a poisoned entry
    start_errors = errors;
    err_events = 0;
    g = jg_granule_t'(52);
    bad_reads[granule_line_addr(g)] = 2;
    maintenance(UnitDrop, '0);
    lost_entry = random_entry();
    send(SttWrite, g, lost_entry, 1'b0);
    send(SttRead, jg_granule_t'(53), '0, 1'b1);
    wait_reads();
    ref_table[g] = poisoned(lost_entry);
    if ((err_events != 1) || (last_err.code != ErrSttRead) ||
        (last_err.addr != (DramAddrW + 1)'(granule_line_addr(
            g
        )))) begin
      $display("FAIL stt_fill_give_up %0d error events, code %0d addr %h", err_events,
               last_err.code, last_err.addr);
      errors++;
    end
    send(SttRead, g, '0, 1'b0);
    send(SttRead, jg_granule_t'(53), '0, 1'b0);
    wait_reads();
    if (bad_reads[granule_line_addr(g)] != 0) begin
      $display("FAIL stt_fill_give_up the line was not read again");
      errors++;
    end
    maintenance(UnitFlush, '0);
    check_lines("stt_fill_give_up");
    send(SttWrite, g, random_entry(), 1'b0);
    send(SttRead, g, '0, 1'b0);
    wait_reads();
    maintenance(UnitFlush, '0);
    check_lines("stt_fill_give_up");
    if (err_events != 1) begin
      $display("FAIL stt_fill_give_up %0d error events in all", err_events);
      errors++;
    end
    bad_reads.delete();
    report("stt_fill_give_up", start_errors);

    // UnitDrop keeps the lines whose updates DRAM refused, poisoned or not
    start_errors = errors;
    err_events   = 0;
    maintenance(UnitDrop, '0);
    g = jg_granule_t'(25);
    lost_entry = random_entry();
    send(SttWrite, g, lost_entry, 1'b0);
    bad_writes[granule_line_addr(g)] = 1000;
    maintenance(UnitFlush, '0);
    maintenance(UnitFlush, '0);
    ref_table[g] = poisoned(lost_entry);
    send(SttWrite, jg_granule_t'(30), random_entry(), 1'b0);
    bad_writes[granule_line_addr(jg_granule_t'(30))] = 1000;
    maintenance(UnitFlush, '0);
    maintenance(UnitDrop, '0);
    for (int e = 24; e < 32; e++) begin
      send(SttRead, jg_granule_t'(e), '0, 1'b0);
    end
    wait_reads();
    bad_writes.delete();
    maintenance(UnitFlush, '0);
    check_lines("stt_drop_keeps_dirty");
    maintenance(UnitDrop, '0);
    for (int e = 24; e < 32; e++) begin
      send(SttRead, jg_granule_t'(e), '0, 1'b0);
    end
    wait_reads();
    if ((err_events != 1) || (last_err.code != ErrDramWrite)) begin
      $display("FAIL stt_drop_keeps_dirty %0d error events, last code %0d", err_events,
               last_err.code);
      errors++;
    end
    report("stt_drop_keeps_dirty", start_errors);

    // a set whose four lines DRAM refuses to write still answers every request, from the spare
    // line and then, once the spare line is refused too, by bypass
    start_errors = errors;
    err_events   = 0;
    maintenance(UnitDrop, '0);
    for (int k = 0; k < 4; k++) begin
      g = jg_granule_t'(4 * (5 + 8 * k) + 1);
      send(SttWrite, g, random_entry(), 1'b0);
      bad_writes[granule_line_addr(g)] = 1000;
    end
    line_writes.delete();
    spare_takes = 0;
    begin
      int unsigned start_cycle;
      start_cycle = cycle;
      for (int k = 4; k < 8; k++) begin
        for (int e = 0; e < 4; e++) begin
          send(SttRead, jg_granule_t'(4 * (5 + 8 * k) + e), '0, 1'b0);
        end
      end
      g = jg_granule_t'(4 * (5 + 8 * 4) + 3);
      send(SttWrite, g, random_entry(), 1'b0);
      send(SttRead, g, '0, 1'b0);
      send(SttWrite, g - 2, random_entry(), 1'b0);
      send(SttRead, g - 1, '0, 1'b0);
      send(SttRead, g - 2, '0, 1'b0);
      for (int k = 0; k < 4; k++) begin
        send(SttRead, jg_granule_t'(4 * (5 + 8 * k) + 1), '0, 1'b0);
      end
      wait_reads();
      if (cycle - start_cycle > 4000) begin
        $display("FAIL stt_stuck_set requests took %0d cycles", cycle - start_cycle);
        errors++;
      end
    end
    if (spare_takes < 4) begin
      $display("FAIL stt_stuck_set %0d lines taken by the spare line, expected 4 or more",
               spare_takes);
      errors++;
    end
    for (int k = 0; k < 4; k++) begin
      jg_granule_t refused;
      refused = jg_granule_t'(4 * (5 + 8 * k) + 1);
      if (line_writes[granule_line_addr(refused)] > 2) begin
        $display("FAIL stt_stuck_set refused line of granule %0d written %0d times", refused,
                 line_writes[granule_line_addr(refused)]);
        errors++;
      end
    end
    if (err_events != 0) begin
      $display("FAIL stt_stuck_set %0d error events", err_events);
      errors++;
    end

    // the spare line is refused as well: the four lines give up, the spare line fails twice
    bad_writes[granule_line_addr(g)] = 1000;
    maintenance(UnitFlush, '0);
    for (int k = 0; k < 4; k++) begin
      jg_granule_t refused;
      refused = jg_granule_t'(4 * (5 + 8 * k) + 1);
      ref_table[refused] = poisoned(ref_table[refused]);
    end
    bypasses = 0;
    begin
      int unsigned start_cycle;
      start_cycle = cycle;
      for (int e = 0; e < 4; e++) begin
        send(SttRead, jg_granule_t'(4 * (5 + 8 * 5) + e), '0, 1'b0);
      end
      g = jg_granule_t'(4 * (5 + 8 * 6) + 2);
      send(SttWrite, g, random_entry(), 1'b0);
      send(SttRead, g, '0, 1'b0);
      send(SttRead, g + 1, '0, 1'b0);
      for (int e = 0; e < 4; e++) begin
        send(SttRead, jg_granule_t'(4 * (5 + 8 * 4) + e), '0, 1'b0);
      end
      wait_reads();
      if (cycle - start_cycle > 4000) begin
        $display("FAIL stt_stuck_set requests beside a refused spare line took %0d cycles",
                 cycle - start_cycle);
        errors++;
      end
    end
    if (bypasses == 0) begin
      $display("FAIL stt_stuck_set no fill was served without a way");
      errors++;
    end
    if (dram_line(
            granule_line_addr(g)
        ) != {ref_table[g+1], ref_table[g], ref_table[g-1], ref_table[g-2]}) begin
      $display("FAIL stt_stuck_set update of granule %0d not written with its line", g);
      errors++;
    end
    if ((err_events != 4) || (last_err.code != ErrDramWrite)) begin
      $display("FAIL stt_stuck_set %0d error events, last code %0d, expected 4 give-ups",
               err_events, last_err.code);
      errors++;
    end
    bad_writes.delete();
    maintenance(UnitFlush, '0);
    check_lines("stt_stuck_set");
    report("stt_stuck_set", start_errors);

    // UnitFlush reads a line again to complete the entries beside a poisoned update
    start_errors = errors;
    err_events   = 0;
    maintenance(UnitDrop, '0);
    g = jg_granule_t'(101);
    bad_reads[granule_line_addr(g)] = 2;
    lost_entry = random_entry();
    send(SttWrite, g, lost_entry, 1'b0);
    send(SttRead, g + 1, '0, 1'b1);
    wait_reads();
    ref_table[g] = poisoned(lost_entry);
    bad_line[granule_line_addr(g)] = 1'b1;
    line_writes.delete();
    maintenance(UnitFlush, '0);
    if (line_writes.exists(granule_line_addr(g))) begin
      $display("FAIL stt_flush_refill line written while it could not be read");
      errors++;
    end
    bad_line.delete();
    maintenance(UnitFlush, '0);
    check_lines("stt_flush_refill");
    if (line_writes[granule_line_addr(g)] != 1) begin
      $display("FAIL stt_flush_refill line written %0d times", line_writes[granule_line_addr(g)]);
      errors++;
    end
    maintenance(UnitDrop, '0);
    for (int e = 100; e < 104; e++) begin
      send(SttRead, jg_granule_t'(e), '0, 1'b0);
    end
    wait_reads();
    if ((err_events < 2) || (last_err.code != ErrSttRead)) begin
      $display("FAIL stt_flush_refill %0d error events, last code %0d", err_events, last_err.code);
      errors++;
    end
    report("stt_flush_refill", start_errors);

    // slots of a stuck set are written only with the whole line known, from a fill of the line
    start_errors = errors;
    maintenance(UnitDrop, '0);
    begin
      jg_granule_t   refused_line  [5];
      jg_granule_t   kept;
      jg_granule_t   unread;
      jg_granule_t   merged;
      jg_stt_entry_t kept_entry;
      jg_stt_entry_t unread_entry;
      jg_stt_entry_t merged_entry;

      // four ways and the spare line of set 6 hold updates that DRAM refuses
      for (int k = 0; k < 5; k++) begin
        refused_line[k] = jg_granule_t'(4 * (6 + 8 * k));
        bad_writes[granule_line_addr(refused_line[k])] = 1000;
      end
      for (int k = 0; k < 4; k++) begin
        send(SttWrite, refused_line[k], random_entry(), 1'b0);
      end
      maintenance(UnitFlush, '0);
      send(SttRead, refused_line[4] + 1, '0, 1'b0);
      send(SttWrite, refused_line[4], random_entry(), 1'b0);
      maintenance(UnitFlush, '0);

      // a slot used and freed by one line keeps its entries when a second line takes it
      g = jg_granule_t'(4 * (6 + 8 * 7) + 2);
      send(SttWrite, g, random_entry(), 1'b0);
      send(SttRead, g, '0, 1'b0);
      wait_reads();
      repeat (200) @(posedge clk);
      unread = jg_granule_t'(4 * (6 + 8 * 6) + 1);
      unread_entry = random_entry();
      bad_reads[granule_line_addr(unread)] = 2;
      send(SttWrite, unread, unread_entry, 1'b0);
      send(SttRead, unread + 1, '0, 1'b1);
      wait_reads();
      ref_table[unread] = poisoned(unread_entry);
      kept = jg_granule_t'(4 * (6 + 8 * 5));
      kept_entry = random_entry();
      bad_writes[granule_line_addr(kept)] = 1;
      send(SttWrite, kept, kept_entry, 1'b0);
      send(SttRead, kept + 3, '0, 1'b0);
      wait_reads();
      repeat (200) @(posedge clk);
      ref_table[kept] = poisoned(kept_entry);

      // while the line cannot be read, its slot is not written
      bad_line[granule_line_addr(unread)] = 1'b1;
      line_writes.delete();
      maintenance(UnitFlush, '0);
      if (line_writes.exists(granule_line_addr(unread))) begin
        $display("FAIL stt_slot_flush slot written while its line could not be read");
        errors++;
      end
      if (dram_line(granule_line_addr(kept))[127:0] !== ref_table[kept]) begin
        $display("FAIL stt_slot_flush refused bypass update not written by UnitFlush");
        errors++;
      end

      // once it can, the fill completes the slot and the next pass writes it
      bad_line.delete();
      line_writes.delete();
      maintenance(UnitFlush, '0);
      if (line_writes[granule_line_addr(unread)] != 1) begin
        $display("FAIL stt_slot_flush completed slot written %0d times",
                 line_writes[granule_line_addr(unread)]);
        errors++;
      end

      // a slot whose line is installed in a way moves its update there
      merged = jg_granule_t'(4 * (6 + 8 * 7) + 3);
      merged_entry = random_entry();
      bad_reads[granule_line_addr(merged)] = 2;
      send(SttWrite, merged, merged_entry, 1'b0);
      send(SttRead, merged - 1, '0, 1'b1);
      wait_reads();
      ref_table[merged] = poisoned(merged_entry);
      bad_writes.delete();
      maintenance(UnitFlush, '0);
      for (int e = 0; e < 4; e++) begin
        send(SttRead, merged - 3 + e, '0, 1'b0);
      end
      wait_reads();
      maintenance(UnitFlush, '0);
      for (int k = 0; k < 5; k++) begin
        for (int e = 0; e < 4; e++) begin
          g = refused_line[k] + e;
          if (dram_line(granule_line_addr(g))[128*e+:128] === poisoned(ref_table[g])) begin
            ref_table[g] = poisoned(ref_table[g]);
          end
        end
      end
    end
    check_lines("stt_slot_flush");
    report("stt_slot_flush", start_errors);

    // a slot with unknown entries is completed by a fill, and its entries move into the spare
    // line or a way once its line can take one
    start_errors = errors;
    lost_events  = 0;
    maintenance(UnitDrop, '0);
    begin
      jg_granule_t refused_line[5];
      jg_granule_t read_line;
      jg_granule_t refill_line;
      jg_granule_t spare_line;
      jg_granule_t way_line;

      // four ways and the spare line of set 7 hold updates that DRAM refuses
      for (int k = 0; k < 5; k++) begin
        refused_line[k] = jg_granule_t'(4 * (7 + 8 * k));
        bad_writes[granule_line_addr(refused_line[k])] = 1000;
      end
      for (int k = 0; k < 4; k++) begin
        send(SttWrite, refused_line[k], random_entry(), 1'b0);
      end
      maintenance(UnitFlush, '0);
      send(SttRead, refused_line[4] + 1, '0, 1'b0);
      send(SttWrite, refused_line[4], random_entry(), 1'b0);
      maintenance(UnitFlush, '0);

      // the fill of a read completes the slot of its line
      read_line = jg_granule_t'(4 * (7 + 8 * 5));
      keep_after_failed_fill(read_line + 1, read_line + 2);
      bypasses = 0;
      send(SttRead, read_line + 3, '0, 1'b0);
      wait_reads();
      if (bypasses != 1) begin
        $display("FAIL stt_slot_fill %0d bypasses for the read beside the slot", bypasses);
        errors++;
      end

      // UnitFlush writes the completed slot as it is and reads the line of an incomplete one
      refill_line = jg_granule_t'(4 * (7 + 8 * 6));
      keep_after_failed_fill(refill_line + 2, refill_line);
      line_reads.delete();
      line_writes.delete();
      bypasses = 0;
      maintenance(UnitFlush, '0);
      if (line_reads.exists(granule_line_addr(read_line))) begin
        $display("FAIL stt_slot_fill completed slot read again by UnitFlush");
        errors++;
      end
      if (!line_reads.exists(granule_line_addr(refill_line)) ||
          (line_reads[granule_line_addr(refill_line)] != 1)) begin
        $display("FAIL stt_slot_fill incomplete slot not read exactly once by UnitFlush");
        errors++;
      end
      if (bypasses == 0) begin
        $display("FAIL stt_slot_fill refill of the incomplete slot not served by bypass");
        errors++;
      end

      // the third refused write of each line poisons its update
      foreach (refused_line[k]) begin
        ref_table[refused_line[k]] = poisoned(ref_table[refused_line[k]]);
      end
      for (int n = 0; n < 2; n++) begin
        g = (n == 0) ? read_line : refill_line;
        if (!line_writes.exists(granule_line_addr(g)) ||
            (line_writes[granule_line_addr(g)] != 1)) begin
          $display("FAIL stt_slot_fill slot of granule %0d not written exactly once", g);
          errors++;
        end
        for (int e = 0; e < 4; e++) begin
          if (dram_line(granule_line_addr(g))[128*e+:128] !== ref_table[g+e]) begin
            $display("FAIL stt_slot_fill granule %0d holds %h, expected %h", g + e,
                     dram_line(granule_line_addr(g))[128*e+:128], ref_table[g+e]);
            errors++;
          end
        end
      end

      // UnitZero frees the spare line and then one way, and each takes a line with held entries
      spare_line = refill_line;
      way_line   = jg_granule_t'(4 * (7 + 8 * 7));
      keep_after_failed_fill(spare_line + 2, spare_line);
      keep_after_failed_fill(way_line + 3, way_line + 1);
      line_writes.delete();
      spare_takes = 0;
      bad_writes.delete(granule_line_addr(refused_line[4]));
      maintenance(UnitZero, refused_line[4]);
      for (int e = 0; e < 4; e++) begin
        ref_table[refused_line[4]+e] = '0;
      end
      send(SttRead, spare_line, '0, 1'b0);
      wait_reads();
      bad_writes.delete(granule_line_addr(refused_line[0]));
      maintenance(UnitZero, refused_line[0]);
      for (int e = 0; e < 4; e++) begin
        ref_table[refused_line[0]+e] = '0;
      end
      send(SttRead, way_line + 1, '0, 1'b0);
      wait_reads();
      if (spare_takes != 1) begin
        $display("FAIL stt_slot_fill %0d lines taken by the spare line, expected 1", spare_takes);
        errors++;
      end
      for (int e = 0; e < 4; e++) begin
        send(SttRead, spare_line + e, '0, 1'b0);
        send(SttRead, way_line + e, '0, 1'b0);
      end
      wait_reads();
      if (line_writes.exists(granule_line_addr(spare_line)) ||
          line_writes.exists(granule_line_addr(way_line))) begin
        $display("FAIL stt_slot_fill held entries written before UnitFlush");
        errors++;
      end

      // DRAM takes writes again, and each line is written once with its poisoned update
      bad_writes.delete();
      line_writes.delete();
      maintenance(UnitFlush, '0);
      for (int n = 0; n < 2; n++) begin
        g = (n == 0) ? spare_line : way_line;
        if (!line_writes.exists(granule_line_addr(g)) ||
            (line_writes[granule_line_addr(g)] != 1)) begin
          $display("FAIL stt_slot_fill line of granule %0d not written exactly once", g);
          errors++;
        end
      end
    end
    check_lines("stt_slot_fill");
    if (lost_events != 0) begin
      $display("FAIL stt_slot_fill %0d updates found no slot", lost_events);
      errors++;
    end
    report("stt_slot_fill", start_errors);

    // random traffic on two sets while four lines of one refuse every write and lines fail reads
    start_errors = errors;
    maintenance(UnitDrop, '0);
    for (int k = 0; k < 4; k++) begin
      bad_writes[granule_line_addr(jg_granule_t'(4*(2+8*k)))] = 1000;
    end
    err_allowed = 1'b1;
    err_answers = 0;
    bypasses    = 0;
    spare_takes = 0;
    lost_events = 0;
    begin
      int unsigned start_cycle;
      start_cycle = cycle;
      for (int i = 0; i < 3000; i++) begin
        int unsigned line;
        line = 8 * $urandom_range(0, 7) + (($urandom_range(0, 1) == 0) ? 2 : 3);
        g = jg_granule_t'(4 * line + $urandom_range(0, 3));
        if ($urandom_range(0, 49) == 0) begin
          bad_reads[granule_line_addr(g)] = $urandom_range(1, 2);
        end
        if ($urandom_range(0, 9) < 6) begin
          send(SttRead, g, '0, 1'b0);
        end else begin
          send(SttWrite, g, random_entry(), 1'b0);
        end
        if ($urandom_range(0, 199) == 0) begin
          maintenance(UnitFlush, '0);
        end
      end
      wait_reads();
      $display("stt_error_stress: %0d cycles, %0d spare takes, %0d bypasses, %0d error answers, %0d updates without a slot",
               cycle - start_cycle, spare_takes, bypasses, err_answers, lost_events);
    end
    if (spare_takes == 0) begin
      $display("FAIL stt_error_stress no line was taken by the spare line");
      errors++;
    end
    err_allowed = 1'b0;
    bad_reads.delete();
    bad_writes.delete();
    maintenance(UnitFlush, '0);
    for (int l = 0; l < NumLines; l++) begin
      jg_data_t line;
      line = dram_line(granule_line_addr(jg_granule_t'(4 * l)));
      for (int e = 0; e < 4; e++) begin
        if (line[128*e+:128] === poisoned(ref_table[4*l+e])) begin
          ref_table[4*l+e] = line[128*e+:128];
        end else if (line[128*e+:128] !== ref_table[4*l+e]) begin
          $display("FAIL stt_error_stress granule %0d holds %h, expected %h", 4 * l + e,
                   line[128*e+:128], ref_table[4*l+e]);
          errors++;
        end
      end
    end
    // an update that found no free slot leaves every read failing until UnitZero
    if (lost_events != 0) begin
      maintenance(UnitZero, '0);
      for (int e = 0; e < 4; e++) begin
        ref_table[e] = '0;
      end
    end
    maintenance(UnitDrop, '0);
    if (busy) begin
      $display("FAIL stt_error_stress busy after UnitFlush and UnitDrop");
      errors++;
    end
    report("stt_error_stress", start_errors);

    // victims whose first write fails stay in their way and are written again
    start_errors = errors;
    err_events   = 0;
    maintenance(UnitDrop, '0);
    for (int k = 0; k < 4; k++) begin
      g = jg_granule_t'(13 + 32 * k);
      send(SttWrite, g, random_entry(), 1'b0);
      bad_writes[granule_line_addr(g)] = 1;
    end
    line_writes.delete();
    for (int k = 4; k < 7; k++) begin
      send(SttRead, jg_granule_t'(13 + 32 * k), '0, 1'b0);
    end
    wait_reads();
    maintenance(UnitFlush, '0);
    for (int k = 0; k < 4; k++) begin
      g = jg_granule_t'(13 + 32 * k);
      if (line_writes[granule_line_addr(g)] != 2) begin
        $display("FAIL stt_victim_retry line of granule %0d written %0d times", g,
                 line_writes[granule_line_addr(g)]);
        errors++;
      end
    end
    check_lines("stt_victim_retry");
    if (err_events != 0) begin
      $display("FAIL stt_victim_retry %0d error events", err_events);
      errors++;
    end
    bad_writes.delete();
    report("stt_victim_retry", start_errors);

    // a line is not evicted while its failing write waits for the B response
    // The B response is held until the five reads of the set are answered, so that their installs
    // meet the line in flight whatever the simulator's scheduling.
    start_errors = errors;
    err_events = 0;
    install_blocked = 0;
    maintenance(UnitDrop, '0);
    g = jg_granule_t'(17);
    send(SttWrite, g, random_entry(), 1'b0);
    bad_writes[granule_line_addr(g)] = 1;
    line_writes.delete();
    b_hold = 1'b1;
    fork
      maintenance(UnitFlush, '0);
      begin
        while (!line_writes.exists(granule_line_addr(g))) @(posedge clk);
        for (int k = 1; k < 6; k++) begin
          send(SttRead, jg_granule_t'(17 + 32 * k), '0, 1'b0);
        end
        wait_reads();
        @(negedge clk);
        b_hold = 1'b0;
      end
    join
    if (install_blocked == 0) begin
      $display("FAIL stt_write_pending_evict no install met the line in flight");
      errors++;
    end
    if (line_writes[granule_line_addr(g)] != 2) begin
      $display("FAIL stt_write_pending_evict line written %0d times",
               line_writes[granule_line_addr(g)]);
      errors++;
    end
    check_lines("stt_write_pending_evict");
    maintenance(UnitDrop, '0);
    send(SttRead, g, '0, 1'b0);
    wait_reads();
    if (err_events != 0) begin
      $display("FAIL stt_write_pending_evict %0d error events", err_events);
      errors++;
    end
    bad_writes.delete();
    report("stt_write_pending_evict", start_errors);

    // three failed writes in a row poison the entries they carried, which then reach DRAM
    start_errors = errors;
    err_events   = 0;
    maintenance(UnitDrop, '0);
    g = jg_granule_t'(9);
    lost_entry = random_entry();
    send(SttWrite, g, lost_entry, 1'b0);
    bad_writes[granule_line_addr(g)] = 1000;
    line_writes.delete();
    maintenance(UnitFlush, '0);
    if (err_events != 0) begin
      $display("FAIL stt_write_poison %0d error events after two failed writes", err_events);
      errors++;
    end
    maintenance(UnitFlush, '0);
    ref_table[g] = poisoned(lost_entry);
    if ((err_events != 1) || (last_err.code != ErrDramWrite) ||
        (last_err.addr != (DramAddrW + 1)'(granule_line_addr(
            g
        )))) begin
      $display("FAIL stt_write_poison %0d error events, code %0d addr %h", err_events,
               last_err.code, last_err.addr);
      errors++;
    end
    if (line_writes[granule_line_addr(g)] != 4) begin
      $display("FAIL stt_write_poison line written %0d times", line_writes[granule_line_addr(g)]);
      errors++;
    end
    send(SttRead, g, '0, 1'b0);
    send(SttRead, g + 1, '0, 1'b0);
    wait_reads();
    bad_writes.delete();
    maintenance(UnitFlush, '0);
    check_lines("stt_write_poison");
    maintenance(UnitDrop, '0);
    send(SttRead, g, '0, 1'b0);
    send(SttRead, g - 1, '0, 1'b0);
    wait_reads();
    report("stt_write_poison", start_errors);

    // a line write that fails leaves the line dirty, and UnitFlush writes it again
    start_errors = errors;
    for (int e = 56; e < 64; e++) begin
      send(SttWrite, jg_granule_t'(e), random_entry(), 1'b0);
    end
    bad_writes[granule_line_addr(jg_granule_t'(56))] = 1;
    line_writes.delete();
    maintenance(UnitFlush, '0);
    for (int l = 14; l < 16; l++) begin
      for (int e = 0; e < 4; e++) begin
        if (dram_line(
                granule_line_addr(jg_granule_t'(4 * l))
            ) [128*e+:128] != ref_table[4*l+e]) begin
          $display("FAIL stt_write_retry granule %0d not in DRAM after UnitFlush", 4 * l + e);
          errors++;
        end
      end
    end
    if (line_writes[granule_line_addr(jg_granule_t'(56))] != 2) begin
      $display("FAIL stt_write_retry %0d writes of the failing line",
               line_writes[granule_line_addr(jg_granule_t'(56))]);
      errors++;
    end
    bad_writes.delete();
    report("stt_write_retry", start_errors);

    // a line that fails every write ends UnitFlush after two attempts and stays dirty
    start_errors = errors;
    g = jg_granule_t'(66);
    send(SttWrite, g, random_entry(), 1'b0);
    bad_writes[granule_line_addr(g)] = 1000;
    line_writes.delete();
    maintenance(UnitFlush, '0);
    if (line_writes[granule_line_addr(g)] != 2) begin
      $display("FAIL stt_write_give_up %0d writes of the failing line",
               line_writes[granule_line_addr(g)]);
      errors++;
    end
    bad_writes.delete();
    maintenance(UnitFlush, '0);
    if (dram_line(granule_line_addr(g)) [128*(g%4)+:128] != ref_table[g]) begin
      $display("FAIL stt_write_give_up granule %0d not in DRAM after the next UnitFlush", g);
      errors++;
    end
    if (busy) begin
      $display("FAIL stt_write_give_up busy after UnitFlush");
      errors++;
    end
    report("stt_write_give_up", start_errors);

    // a reset in the middle of traffic leaves the unit idle and working
    start_errors = errors;
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          g = jg_granule_t'($urandom_range(0, NumGranules - 1));
          send(SttRead, g, '0, 1'b0);
        end
      end
      begin
        repeat (150) @(posedge clk);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n     = 1'b0;
    req_valid = 1'b0;
    @(posedge clk);
    for (int i = 0; i < NumIds; i++) id_busy[i] = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    send(SttRead, jg_granule_t'(7), '0, 1'b0);
    wait_reads();
    if (reads_done == 0) begin
      $display("FAIL stt_reset_traffic no read answered after reset");
      errors++;
    end
    report("stt_reset_traffic", start_errors);

    layout_flush_bound();

    if (errors == 0) begin
      $display("PASS tb_stt");
    end else begin
      $display("FAIL tb_stt %0d errors", errors);
      $fatal(1, "tb_stt failed");
    end
    $finish;
  end

endmodule
