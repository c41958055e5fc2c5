module jg_ctl_tb;
  import jg_pkg::*;

  localparam int unsigned NumErrSrc = 5;
  localparam int unsigned NumClkEn = JgCfgFull.NumDcmp + JgCfgFull.NumCmp + 1;
  localparam int unsigned NumUnits = 4;

  // unit numbers in the step log
  localparam int UnitGbuf = 0;
  localparam int UnitTag = 1;
  localparam int UnitStt = 2;
  localparam int UnitSec = 3;
  localparam int UnitPool = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic         [         11:0] paddr;
  logic         [         31:0] pwdata;
  logic         [         31:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;
  jg_regs_t                     regs;
  logic                         trk_hold;
  logic                         trk_rd_idle;
  logic                         trk_wr_idle;
  logic                         gbuf_wr_held;
  logic         [   GbufIdxW:0] gbuf_dirty_count;
  logic         [ NumUnits-1:0] mnt_valid;
  logic         [ NumUnits-1:0] mnt_ready;
  jg_mnt_req_t                  mnt              [ NumUnits];
  logic         [ NumUnits-1:0] mnt_done;
  logic                         tag_mnt_err;
  logic                         pool_reset;
  logic         [    SectorW:0] free_count;
  logic         [    SectorW:0] claimed;
  logic         [    SectorW:0] available;
  logic                         claim_hold;
  logic         [         31:0] free_head;
  logic         [  SectorW-1:0] bump;
  logic                         sec_low;
  logic                         sec_crit;
  logic         [NumErrSrc-1:0] err_valid;
  jg_err_t                      err              [NumErrSrc];
  jg_stat_evt_t                 stat;
  logic         [ NumClkEn-1:0] clk_en;
  logic         [          5:0] busy;

  // outputs of the one-channel build
  logic         [         31:0] prdata_one;
  logic                         pready_one;
  logic                         pslverr_one;
  logic                         irq_one;
  jg_regs_t                     regs_one;
  logic                         trk_hold_one;
  logic                         claim_hold_one;
  logic         [ NumUnits-1:0] mnt_valid_one;
  jg_mnt_req_t                  mnt_one          [ NumUnits];
  logic                         pool_reset_one;

  jg_ctl u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .regs_o(regs),
      .trk_hold_o(trk_hold),
      .claim_hold_o(claim_hold),
      .trk_rd_idle_i(trk_rd_idle),
      .trk_wr_idle_i(trk_wr_idle),
      .gbuf_wr_held_i(gbuf_wr_held),
      .gbuf_dirty_count_i(gbuf_dirty_count),
      .gbuf_mnt_valid_o(mnt_valid[UnitGbuf]),
      .gbuf_mnt_ready_i(mnt_ready[UnitGbuf]),
      .gbuf_mnt_o(mnt[UnitGbuf]),
      .gbuf_mnt_done_i(mnt_done[UnitGbuf]),
      .tag_mnt_valid_o(mnt_valid[UnitTag]),
      .tag_mnt_ready_i(mnt_ready[UnitTag]),
      .tag_mnt_o(mnt[UnitTag]),
      .tag_mnt_done_i(mnt_done[UnitTag]),
      .tag_mnt_err_i(tag_mnt_err),
      .stt_mnt_valid_o(mnt_valid[UnitStt]),
      .stt_mnt_ready_i(mnt_ready[UnitStt]),
      .stt_mnt_o(mnt[UnitStt]),
      .stt_mnt_done_i(mnt_done[UnitStt]),
      .sec_mnt_valid_o(mnt_valid[UnitSec]),
      .sec_mnt_ready_i(mnt_ready[UnitSec]),
      .sec_mnt_o(mnt[UnitSec]),
      .sec_mnt_done_i(mnt_done[UnitSec]),
      .sba_pool_reset_o(pool_reset),
      .free_count_i(free_count),
      .claimed_i(claimed),
      .available_i(available),
      .free_head_i(free_head),
      .bump_i(bump),
      .sec_low_i(sec_low),
      .sec_crit_i(sec_crit),
      .err_valid_i(err_valid),
      .err_i(err),
      .stat_i(stat),
      .clk_en_i(clk_en),
      .busy_i(busy)
  );

  // The one-channel build sees the same inputs and must behave alike, except for the DRAM beat
  // counters.
  jg_ctl #(
      .Cfg(JgCfgFullOneChannel)
  ) u_dut_one (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .prdata_o(prdata_one),
      .pready_o(pready_one),
      .pslverr_o(pslverr_one),
      .irq_o(irq_one),
      .regs_o(regs_one),
      .trk_hold_o(trk_hold_one),
      .claim_hold_o(claim_hold_one),
      .trk_rd_idle_i(trk_rd_idle),
      .trk_wr_idle_i(trk_wr_idle),
      .gbuf_wr_held_i(gbuf_wr_held),
      .gbuf_dirty_count_i(gbuf_dirty_count),
      .gbuf_mnt_valid_o(mnt_valid_one[UnitGbuf]),
      .gbuf_mnt_ready_i(mnt_ready[UnitGbuf]),
      .gbuf_mnt_o(mnt_one[UnitGbuf]),
      .gbuf_mnt_done_i(mnt_done[UnitGbuf]),
      .tag_mnt_valid_o(mnt_valid_one[UnitTag]),
      .tag_mnt_ready_i(mnt_ready[UnitTag]),
      .tag_mnt_o(mnt_one[UnitTag]),
      .tag_mnt_done_i(mnt_done[UnitTag]),
      .tag_mnt_err_i(tag_mnt_err),
      .stt_mnt_valid_o(mnt_valid_one[UnitStt]),
      .stt_mnt_ready_i(mnt_ready[UnitStt]),
      .stt_mnt_o(mnt_one[UnitStt]),
      .stt_mnt_done_i(mnt_done[UnitStt]),
      .sec_mnt_valid_o(mnt_valid_one[UnitSec]),
      .sec_mnt_ready_i(mnt_ready[UnitSec]),
      .sec_mnt_o(mnt_one[UnitSec]),
      .sec_mnt_done_i(mnt_done[UnitSec]),
      .sba_pool_reset_o(pool_reset_one),
      .free_count_i(free_count),
      .claimed_i(claimed),
      .available_i(available),
      .free_head_i(free_head),
      .bump_i(bump),
      .sec_low_i(sec_low),
      .sec_crit_i(sec_crit),
      .err_valid_i(err_valid),
      .err_i(err),
      .stat_i(stat),
      .clk_en_i(clk_en),
      .busy_i(busy)
  );

  // register map of the interface specification
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrCmd = 12'h00C;
  localparam logic [11:0] AddrRangeBase = 12'h010;
  localparam logic [11:0] AddrRangeCount = 12'h014;
  localparam logic [11:0] AddrSttBase = 12'h018;
  localparam logic [11:0] AddrDataFirst = 12'h01C;
  localparam logic [11:0] AddrDataLast = 12'h020;
  localparam logic [11:0] AddrWmLow = 12'h024;
  localparam logic [11:0] AddrWmCrit = 12'h028;
  localparam logic [11:0] AddrGenPeriod = 12'h02C;
  localparam logic [11:0] AddrSbaLow = 12'h030;
  localparam logic [11:0] AddrIrqStatus = 12'h040;
  localparam logic [11:0] AddrIrqEnable = 12'h044;
  localparam logic [11:0] AddrErrStatus = 12'h048;
  localparam logic [11:0] AddrErrAddrLo = 12'h04C;
  localparam logic [11:0] AddrErrAddrHi = 12'h050;
  localparam logic [11:0] AddrFreeCount = 12'h060;
  localparam logic [11:0] AddrClaimed = 12'h064;
  localparam logic [11:0] AddrAvailable = 12'h068;
  localparam logic [11:0] AddrDirty = 12'h06C;
  localparam logic [11:0] AddrClkStatus = 12'h070;
  localparam logic [11:0] AddrFreeHead = 12'h074;
  localparam logic [11:0] AddrBump = 12'h078;
  localparam logic [11:0] AddrStat = 12'h080;
  localparam logic [11:0] AddrStatDramRdBeats = 12'h098;
  localparam logic [11:0] AddrStatDramWrBeats = 12'h09C;
  localparam logic [11:0] AddrStatDram1RdBeats = 12'h0A8;
  localparam logic [11:0] AddrStatDram1WrBeats = 12'h0AC;
  localparam logic [11:0] AddrStatClear = 12'h0FC;

  localparam logic [31:0] IrqLow = 32'h1;
  localparam logic [31:0] IrqCrit = 32'h2;
  localparam logic [31:0] IrqErr = 32'h4;
  localparam logic [31:0] IrqMntDone = 32'h8;

  // statistics counters in register order
  localparam int NumStats = 12;
  localparam int StatDramRdBeats = 6;
  localparam int StatDramWrBeats = 7;
  localparam int StatDram1RdBeats = 10;
  localparam int StatDram1WrBeats = 11;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  string       test_name;
  int unsigned seed;
  longint      cycle = 0;
  int          failures = 0;
  int          watchdog = 400000;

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

  // read data of the one-channel build in the last access
  logic [31:0] rdata_one;

  function automatic bit is_beat_counter(logic [11:0] addr);
    return addr inside {AddrStatDramRdBeats, AddrStatDramWrBeats, AddrStatDram1RdBeats,
                        AddrStatDram1WrBeats};
  endfunction

  // APB master, response sampled in the middle of the access cycle
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                     output logic err);
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(posedge clk);
    #1;
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
      @(posedge clk);
      #1;
    end
    rdata     = prdata;
    err       = pslverr;
    rdata_one = prdata_one;
    if (pslverr_one != pslverr) begin
      fail($sformatf(
           "%h: PSLVERR %0d in the one-channel build, %0d with two", addr, pslverr_one, pslverr));
    end
    if (!write && !is_beat_counter(addr) && (rdata_one != rdata)) begin
      fail($sformatf("%h reads %h in the one-channel build, %h with two", addr, rdata_one, rdata));
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit want_err = 1'b0);
    logic [31:0] unused_data;
    logic        err_seen;
    apb(1'b1, addr, data, unused_data, err_seen);
    if (err_seen != want_err) begin
      fail($sformatf("write %h: PSLVERR %0d, expected %0d", addr, err_seen, want_err));
    end
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit want_err = 1'b0);
    logic err_seen;
    apb(1'b0, addr, 32'h0, data, err_seen);
    if (err_seen != want_err) begin
      fail($sformatf("read %h: PSLVERR %0d, expected %0d", addr, err_seen, want_err));
    end
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != (want & mask)) begin
      fail($sformatf("register %h reads %h, expected %h", addr, data, want));
    end
  endtask

  // a beat counter in both builds
  task automatic expect_beats(logic [11:0] addr, logic [31:0] want, logic [31:0] want_one);
    expect_reg(addr, want);
    if (rdata_one != want_one) begin
      fail($sformatf(
           "register %h reads %h in the one-channel build, expected %h", addr, rdata_one, want_one
           ));
    end
  endtask

  // unit models: random ready, done after a random delay, sometimes in the handshake cycle
  typedef struct {
    int          unit;
    jg_unit_op_e op;
    jg_granule_t granule;
  } step_t;

  step_t                      steps             [       $];
  int                         done_due          [NumUnits];
  bit                         done_now          [NumUnits];
  int                         ready_pct = 60;
  int                         done_max = 6;
  bit                         freeze = 1'b0;
  jg_mnt_cmd_e                cur_cmd = MntNone;
  // tag UnitZero that gives up on its granule and reports code 7
  int                         zero_fail_g = -1;
  bit                         zero_fail_sent = 1'b0;
  logic        [NumUnits-1:0] instant;

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit_done
    assign mnt_done[u] = done_now[u] || (instant[u] && mnt_valid[u] && mnt_ready[u]);
  end

  initial begin
    mnt_ready = '0;
    instant   = '0;
    for (int u = 0; u < NumUnits; u++) begin
      done_due[u] = -1;
      done_now[u] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_ready <= '0;
      instant   <= '0;
      for (int u = 0; u < NumUnits; u++) begin
        done_due[u] = -1;
        done_now[u] <= 1'b0;
      end
    end else begin
      if (pool_reset) begin
        step_t s;
        s.unit    = UnitPool;
        s.op      = UnitFlush;
        s.granule = '0;
        steps.push_back(s);
      end
      for (int u = 0; u < NumUnits; u++) begin
        done_now[u] <= 1'b0;
        if (mnt_valid[u] && mnt_ready[u]) begin
          step_t s;
          s.unit    = u;
          s.op      = mnt[u].op;
          s.granule = mnt[u].granule;
          steps.push_back(s);
          if (((cur_cmd == MntInvalidate) || (cur_cmd == MntFormat))
              && !(trk_rd_idle && (trk_wr_idle || gbuf_wr_held))) begin
            fail("a step was sent before the tracker drained");
          end
          if (!instant[u]) begin
            done_due[u] = $urandom_range(1, done_max);
          end
          if ((u == UnitTag) && (mnt[u].op == UnitZero) && (int'(mnt[u].granule) == zero_fail_g))
          begin
            zero_fail_sent = 1'b1;
            fork
              begin
                #1;
                tag_mnt_err  = 1'b1;
                err_valid[1] = 1'b1;
                err[1]       = '{code: jg_err_code_e'(4'd7), addr: {jg_granule_t'(zero_fail_g), 10'b0}};
                @(posedge clk);
                #1;
                tag_mnt_err  = 1'b0;
                err_valid[1] = 1'b0;
              end
            join_none
          end
        end
        if (done_due[u] > 0) begin
          done_due[u]--;
          if (done_due[u] == 0) begin
            done_now[u] <= 1'b1;
            done_due[u] = -1;
          end
        end
        mnt_ready[u] <= !freeze && chance(ready_pct);
        instant[u]   <= chance(15);
      end
    end
  end

  task automatic clear_inputs();
    trk_rd_idle      = 1'b1;
    trk_wr_idle      = 1'b1;
    gbuf_wr_held     = 1'b0;
    gbuf_dirty_count = '0;
    tag_mnt_err      = 1'b0;
    free_count       = '0;
    claimed          = '0;
    available        = '0;
    free_head        = '0;
    bump             = '0;
    sec_low          = 1'b0;
    sec_crit         = 1'b0;
    err_valid        = '0;
    for (int i = 0; i < NumErrSrc; i++) err[i] = '0;
    stat   = '0;
    clk_en = '0;
    busy   = '0;
  endtask

  // expected steps of one command
  function automatic void push_step(ref step_t list[$], input int unit, input jg_unit_op_e op,
                                    input jg_granule_t granule = '0);
    step_t s;
    s.unit    = unit;
    s.op      = op;
    s.granule = granule;
    list.push_back(s);
  endfunction

  function automatic void expected_steps(jg_mnt_cmd_e cmd, int unsigned base, int unsigned count,
                                         bit gave_up, ref step_t list[$]);
    list.delete();
    if (((cmd == MntZero) || (cmd == MntFormat)) && (count == 0)) return;
    if ((cmd == MntFlush) || (cmd == MntInvalidate)) begin
      push_step(list, UnitGbuf, UnitFlush);
      push_step(list, UnitTag, UnitFlush);
      push_step(list, UnitStt, UnitFlush);
      push_step(list, UnitSec, UnitSpill);
    end
    if ((cmd == MntInvalidate) || (cmd == MntFormat)) begin
      push_step(list, UnitGbuf, UnitDrop);
      if (!(gave_up && (cmd == MntInvalidate))) begin
        push_step(list, UnitTag, UnitDrop);
        push_step(list, UnitPool, UnitFlush);
      end
      push_step(list, UnitStt, UnitDrop);
    end
    if (cmd == MntFormat) begin
      longint unsigned first_line;
      longint unsigned last_line;
      push_step(list, UnitSec, UnitDrop);
      first_line = longint'(base) / 4;
      last_line  = (longint'(base) + longint'(count) - 1) / 4;
      for (longint unsigned line = first_line; line <= last_line; line++) begin
        push_step(list, UnitStt, UnitZero, GranuleW'(line * 4));
      end
    end
    if (cmd == MntZero) begin
      for (longint unsigned g = 0; g < count; g++) begin
        push_step(list, UnitGbuf, UnitZero, GranuleW'(longint'(base) + g));
        push_step(list, UnitTag, UnitZero, GranuleW'(longint'(base) + g));
        push_step(list, UnitGbuf, UnitZero, GranuleW'(longint'(base) + g));
      end
    end
  endfunction

  task automatic wait_not_busy(int limit);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      reg_read(AddrStatus, status);
      polls++;
      if (polls > limit) begin
        fail("command did not finish");
        break;
      end
    end while (status[0]);
  endtask

  // one command from the CMD write to MNT_BUSY low, checked against the step table
  task automatic run_command(jg_mnt_cmd_e cmd, int unsigned base, int unsigned count,
                             bit drain_late = 1'b0, bit inject_err = 1'b0);
    step_t        want  [$];
    logic  [31:0] data;
    bit           holds;
    expected_steps(cmd, base, count, inject_err, want);
    holds = (want.size() != 0) && ((cmd == MntInvalidate) || (cmd == MntFormat));
    reg_write(AddrRangeBase, base);
    reg_write(AddrRangeCount, count);
    reg_write(AddrIrqStatus, '1);
    steps.delete();
    zero_fail_sent = 1'b0;
    cur_cmd = cmd;
    freeze  = 1'b1;
    if (drain_late) begin
      trk_rd_idle = 1'b0;
      trk_wr_idle = 1'b0;
    end
    reg_write(AddrCmd, 32'(cmd));

    // while the units are frozen the command cannot end
    if (want.size() != 0) begin
      reg_read(AddrCmd, data);
      if (data != 32'(cmd)) begin
        fail($sformatf("CMD reads %0d while command %0d runs", data, cmd));
      end
      expect_reg(AddrStatus, 32'h1, 32'h1);
      reg_write(AddrCmd, 32'(MntFlush), 1'b1);
      if (inject_err) begin
        @(posedge clk);
        #1;
        tag_mnt_err = 1'b1;
        @(posedge clk);
        #1;
        tag_mnt_err = 1'b0;
      end
      if (holds && !trk_hold) begin
        fail("hold low while INVALIDATE or FORMAT runs");
      end
      if (!holds && trk_hold) begin
        fail("hold high while FLUSH or ZERO runs");
      end
    end
    #1;
    freeze = 1'b0;

    // reads drained alone, then writes drained or held on sectors
    if (drain_late) begin
      repeat (20) @(posedge clk);
      #1;
      trk_rd_idle = 1'b1;
      repeat (20) @(posedge clk);
      if ((steps.size() != 0) && holds) begin
        fail("steps started before the drain condition");
      end
      #1;
      trk_rd_idle = 1'b0;
      if (chance(50)) begin
        gbuf_wr_held = 1'b1;
      end else begin
        trk_wr_idle = 1'b1;
      end
      repeat (20) @(posedge clk);
      if ((steps.size() != 0) && holds) begin
        fail("steps started with reads outstanding");
      end
      #1;
      trk_rd_idle = 1'b1;
    end
    wait_not_busy(100000);
    #1;
    trk_wr_idle  = 1'b1;
    gbuf_wr_held = 1'b0;
    if (trk_hold) begin
      fail("hold still high after the command");
    end
    if (steps.size() != want.size()) begin
      fail($sformatf("command %0d: %0d steps, expected %0d", cmd, steps.size(), want.size()));
    end
    for (int i = 0; i < want.size() && i < steps.size(); i++) begin
      if ((steps[i].unit != want[i].unit) || (steps[i].op != want[i].op)
          || (steps[i].granule != want[i].granule)) begin
        fail($sformatf(
             "command %0d step %0d: unit %0d op %0d granule %h, expected %0d %0d %h",
             cmd,
             i,
             steps[i].unit,
             steps[i].op,
             steps[i].granule,
             want[i].unit,
             want[i].op,
             want[i].granule
             ));
      end
    end
    expect_reg(AddrIrqStatus, IrqMntDone, IrqMntDone);
    expect_reg(AddrStatus, {29'd0, (inject_err || zero_fail_sent) && (want.size() != 0), 2'b10});
    cur_cmd = MntNone;
    expect_reg(AddrCmd, 32'h0);
  endtask

  // hold must be high through every step of INVALIDATE and FORMAT
  always @(posedge clk) begin
    if (rst_n && (mnt_valid != '0 || pool_reset)) begin
      if (((cur_cmd == MntInvalidate) || (cur_cmd == MntFormat)) && !trk_hold) begin
        fail("a step ran without the tracker hold");
      end
    end
    if (!rst_n && (pready || pslverr || irq || mnt_valid != '0 || trk_hold || pool_reset)) begin
      fail("an output is active during reset");
    end
  end

  // both builds drive the same outputs
  always @(negedge clk) begin
    if ((pready_one != pready) || (irq_one != irq) || (regs_one != regs)
        || (trk_hold_one != trk_hold) || (claim_hold_one != claim_hold)
        || (mnt_valid_one != mnt_valid) || (pool_reset_one != pool_reset)) begin
      fail("the one-channel build drives other outputs");
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (mnt_valid[u] && (mnt_one[u] != mnt[u])) begin
        fail($sformatf("the one-channel build sends unit %0d another step", u));
      end
    end
  end

  // tests
  task automatic test_regs();
    rw_reg_t        rw      [$];
    logic    [31:0] data;
    logic    [11:0] unmapped[$];

    expect_reg(AddrId, 32'h4A47_0001);
    expect_reg(AddrStatus, 32'h2);
    rw.push_back('{AddrCtrl, 32'h0, 32'h3});
    rw.push_back('{AddrRangeBase, 32'h0, 32'h07FF_FFFF});
    rw.push_back('{AddrRangeCount, 32'h0, 32'h0FFF_FFFF});
    rw.push_back('{AddrSttBase, 32'h0, 32'h1F});
    rw.push_back('{AddrDataFirst, 32'h0, 32'h0FFF_FFFF});
    rw.push_back('{AddrDataLast, 32'h0, 32'h0FFF_FFFF});
    rw.push_back('{AddrWmLow, 32'h0, 32'h0FFF_FFFF});
    rw.push_back('{AddrWmCrit, 32'h0, 32'h0FFF_FFFF});
    rw.push_back('{AddrGenPeriod, 32'd1024, 32'hFFFF});
    rw.push_back('{AddrSbaLow, 32'd64, 32'h1FFF});
    rw.push_back('{AddrIrqEnable, 32'h0, 32'hF});
    foreach (rw[i]) expect_reg(rw[i].addr, rw[i].reset);
    foreach (rw[i]) begin
      logic [31:0] value;
      value = $urandom();
      reg_write(rw[i].addr, value);
      expect_reg(rw[i].addr, value & rw[i].mask);
      reg_write(rw[i].addr, '1);
      expect_reg(rw[i].addr, rw[i].mask);
    end

    // the unit view follows the registers
    if (!regs.enable || !regs.cg_force || regs.stt_base != 5'h1F || regs.data_first != '1
        || regs.data_last != '1 || regs.wm_low != '1 || regs.wm_crit != '1
        || regs.gen_period != 16'hFFFF || regs.sba_low != '1) begin
      fail("regs_o does not follow the registers");
    end
    reg_write(AddrWmLow, 32'h0123_4567);
    if (regs.wm_low != 28'h123_4567) fail("wm_low not passed on");
    foreach (rw[i]) reg_write(rw[i].addr, 32'h0);

    // read-only registers ignore writes
    reg_write(AddrId, 32'h0);
    expect_reg(AddrId, 32'h4A47_0001);
    reg_write(AddrFreeHead, '1);
    expect_reg(AddrFreeHead, 32'h0);
    expect_reg(AddrBump, 32'h0);
    expect_reg(AddrStatClear, 32'h0);
    for (int i = 0; i < NumStats; i++) begin
      reg_write(AddrStat + 12'(4 * i), '1);
      expect_reg(AddrStat + 12'(4 * i), 32'h0);
    end
    expect_reg(AddrErrStatus, 32'h0);
    expect_reg(AddrErrAddrLo, 32'h0);
    expect_reg(AddrErrAddrHi, 32'h0);
    expect_reg(AddrIrqStatus, 32'h0);

    // unmapped offsets give PSLVERR and read zero
    unmapped = '{
        12'h034,
        12'h038,
        12'h03C,
        12'h054,
        12'h058,
        12'h05C,
        12'h07C,
        12'h0B0,
        12'h0F8,
        12'h100,
        12'h400,
        12'hFFC,
        12'h001,
        12'h006,
        12'h0FD
    };
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, 1'b1);
      if (data != 0) fail($sformatf("unmapped %h reads %h", unmapped[i], data));
      reg_write(unmapped[i], '1, 1'b1);
    end
    expect_reg(AddrCtrl, 32'h0);

    // inputs reported as read
    free_count       = 29'h1234_5678;
    claimed          = 29'h0000_0FF0;
    available        = 29'h1234_4688;
    gbuf_dirty_count = 6'd24;
    clk_en           = 7'b1_10_0101;
    expect_reg(AddrFreeCount, 32'h1234_5678);
    expect_reg(AddrClaimed, 32'h0000_0FF0);
    expect_reg(AddrAvailable, 32'h1234_4688);
    free_head = 32'h8123_4567;
    bump      = 28'h0ab_cdef;
    expect_reg(AddrFreeHead, 32'h8123_4567);
    expect_reg(AddrBump, 32'h0ab_cdef);
    free_head = '0;
    bump      = '0;
    expect_reg(AddrDirty, 32'd24);
    expect_reg(AddrClkStatus, 32'h65);
    clk_en = 7'b0_01_1000;
    expect_reg(AddrClkStatus, 32'h18);

    // IDLE needs the tracker idle, no command and no unit busy
    busy = 6'b000100;
    expect_reg(AddrStatus, 32'h0);
    busy        = '0;
    trk_wr_idle = 1'b0;
    expect_reg(AddrStatus, 32'h0);
    trk_wr_idle = 1'b1;
    trk_rd_idle = 1'b0;
    expect_reg(AddrStatus, 32'h0);
    trk_rd_idle = 1'b1;
    expect_reg(AddrStatus, 32'h2);
  endtask

  task automatic pulse_err(logic [NumErrSrc-1:0] sources, jg_err_code_e code,
                           logic [DramAddrW:0] addr);
    @(posedge clk);
    #1;
    err_valid = sources;
    for (int i = 0; i < NumErrSrc; i++) begin
      err[i].code = jg_err_code_e'(4'(int'(code) + i));
      err[i].addr = addr + (DramAddrW + 1)'(i);
    end
    @(posedge clk);
    #1;
    err_valid = '0;
  endtask

  // expected counter increments of one cycle, in register order
  function automatic void count_stats(jg_stat_evt_t evt, ref int unsigned counts[NumStats],
                                      ref int unsigned counts_one[NumStats]);
    int unsigned add[NumStats];
    add[0]                = evt.host_rd;
    add[1]                = evt.host_wr;
    add[2]                = evt.gbuf_hit;
    add[3]                = evt.tag_hit;
    add[4]                = evt.tag_miss;
    add[5]                = evt.stt_miss;
    add[StatDramRdBeats]  = evt.dram_rd_beat[0] + evt.dram_rd_beat[1];
    add[StatDramWrBeats]  = evt.dram_wr_beat[0] + evt.dram_wr_beat[1];
    add[8]                = evt.writeback;
    add[9]                = evt.eviction;
    add[StatDram1RdBeats] = evt.dram_rd_beat[1];
    add[StatDram1WrBeats] = evt.dram_wr_beat[1];
    for (int i = 0; i < NumStats; i++) begin
      counts[i] += add[i];
      counts_one[i] += add[i];
    end

    // a one-channel build ignores channel 1
    counts_one[StatDramRdBeats] -= evt.dram_rd_beat[1];
    counts_one[StatDramWrBeats] -= evt.dram_wr_beat[1];
    counts_one[StatDram1RdBeats] = 0;
    counts_one[StatDram1WrBeats] = 0;
  endfunction

  task automatic drive_stat(jg_stat_evt_t evt, ref int unsigned counts[NumStats],
                            ref int unsigned counts_one[NumStats]);
    @(posedge clk);
    #1;
    stat = evt;
    count_stats(evt, counts, counts_one);
  endtask

  task automatic expect_stats(int unsigned counts[NumStats], int unsigned counts_one[NumStats]);
    for (int i = 0; i < NumStats; i++) begin
      logic [11:0] addr;
      addr = AddrStat + 12'(4 * i);
      if (is_beat_counter(addr)) begin
        expect_beats(addr, counts[i], counts_one[i]);
      end else begin
        expect_reg(addr, counts[i]);
      end
    end
  endtask

  // counter start values, forced for one cycle so that wrapping can be reached
  logic [31:0] stat_preset       [NumStats];
  logic [31:0] stat_preset_one   [NumStats];
  bit          stat_force = 1'b0;

  for (genvar i = 0; i < NumStats; i++) begin : g_preset
    always @(stat_force) begin
      if (stat_force) begin
        force u_dut.stat_q[i] = stat_preset[i];
        force u_dut_one.stat_q[i] = stat_preset_one[i];
      end else begin
        release u_dut.stat_q[i];
        release u_dut_one.stat_q[i];
      end
    end
  end

  task automatic preset_stats(int unsigned counts[NumStats], int unsigned counts_one[NumStats]);
    @(posedge clk);
    #1;
    for (int i = 0; i < NumStats; i++) begin
      stat_preset[i]     = counts[i];
      stat_preset_one[i] = counts_one[i];
    end
    stat_force = 1'b1;
    @(posedge clk);
    #1;
    stat_force = 1'b0;
  endtask

  task automatic test_events();
    int unsigned         counts    [NumStats];
    int unsigned         counts_one[NumStats];
    jg_stat_evt_t        evt;
    logic         [31:0] data;

    // statistics from random pulses, some cycles apart and some back to back
    for (int i = 0; i < NumStats; i++) begin
      counts[i]     = 0;
      counts_one[i] = 0;
    end
    for (int n = 0; n < 1000; n++) begin
      evt = chance(30) ? '0 : jg_stat_evt_t'($urandom());
      drive_stat(evt, counts, counts_one);
    end

    // both channels in every cycle
    evt              = '0;
    evt.dram_rd_beat = 2'b11;
    evt.dram_wr_beat = 2'b11;
    repeat (40) drive_stat(evt, counts, counts_one);
    evt.dram_wr_beat = 2'b10;
    repeat (7) drive_stat(evt, counts, counts_one);
    drive_stat('0, counts, counts_one);
    expect_stats(counts, counts_one);

    // STAT_CLEAR clears every counter, bit 0 only
    reg_write(AddrStatClear, 32'hFFFF_FFFE);
    expect_stats(counts, counts_one);
    reg_write(AddrStatClear, 32'h1);
    for (int i = 0; i < NumStats; i++) begin
      counts[i]     = 0;
      counts_one[i] = 0;
    end
    expect_stats(counts, counts_one);

    // every counter wraps at 32 bits
    for (int i = 0; i < NumStats; i++) begin
      counts[i]     = 32'hFFFF_FFFF;
      counts_one[i] = 32'hFFFF_FFFF;
    end
    counts_one[StatDram1RdBeats] = 0;
    counts_one[StatDram1WrBeats] = 0;
    preset_stats(counts, counts_one);
    expect_stats(counts, counts_one);
    evt              = '0;
    evt.dram_rd_beat = 2'b11;
    evt.dram_wr_beat = 2'b10;
    evt.host_rd      = 1'b1;
    drive_stat(evt, counts, counts_one);
    drive_stat('0, counts, counts_one);
    expect_stats(counts, counts_one);
    expect_beats(AddrStatDramRdBeats, 32'h1, 32'h0);
    expect_beats(AddrStatDram1RdBeats, 32'h0, 32'h0);
    expect_beats(AddrStatDram1WrBeats, 32'h0, 32'h0);
    reg_write(AddrStatClear, 32'h1);

    // first error with its address, MORE for the rest
    reg_write(AddrIrqEnable, IrqErr);
    if (irq) fail("irq without a pending bit");
    pulse_err(5'b00100, ErrGather, 37'h1F_8765_4321);
    expect_reg(AddrErrStatus, 32'h0000_0003);
    expect_reg(AddrErrAddrLo, 32'h8765_4323);
    expect_reg(AddrErrAddrHi, 32'h1F);
    expect_reg(AddrIrqStatus, IrqErr);
    if (!irq) fail("irq low with ERR pending and enabled");
    pulse_err(5'b00001, ErrDramWrite, 37'h0);
    expect_reg(AddrErrStatus, 32'h8000_0003);
    expect_reg(AddrErrAddrLo, 32'h8765_4323);
    reg_write(AddrErrStatus, 32'h0);
    expect_reg(AddrErrStatus, 32'h8000_0003);
    reg_write(AddrErrStatus, 32'h8000_0000);
    expect_reg(AddrErrStatus, 32'h0);
    pulse_err(5'b10010, ErrGather, 37'h0_0000_1000);
    expect_reg(AddrErrStatus, 32'h8000_0002);
    expect_reg(AddrErrAddrLo, 32'h0000_1001);
    reg_write(AddrErrStatus, 32'h0000_0001);
    expect_reg(AddrErrStatus, 32'h0);
    reg_write(AddrIrqStatus, IrqErr);
    expect_reg(AddrIrqStatus, 32'h0);
    if (irq) fail("irq high after W1C");

    // LOW on the falling crossing only, CRIT on each refusal
    reg_write(AddrIrqEnable, IrqLow | IrqCrit);
    #1;
    sec_low = 1'b1;
    expect_reg(AddrIrqStatus, IrqLow);
    reg_write(AddrIrqStatus, IrqLow);
    expect_reg(AddrIrqStatus, 32'h0);
    repeat (5) @(posedge clk);
    expect_reg(AddrIrqStatus, 32'h0);
    #1;
    sec_low = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    sec_low = 1'b1;
    expect_reg(AddrIrqStatus, IrqLow);
    if (!irq) fail("irq low with LOW pending and enabled");
    reg_write(AddrIrqEnable, IrqCrit);
    if (irq) fail("irq high with LOW disabled");
    @(posedge clk);
    #1;
    sec_crit = 1'b1;
    @(posedge clk);
    #1;
    sec_crit = 1'b0;
    expect_reg(AddrIrqStatus, IrqLow | IrqCrit);
    if (!irq) fail("irq low with CRIT pending and enabled");
    reg_write(AddrIrqStatus, IrqLow | IrqCrit);
    expect_reg(AddrIrqStatus, 32'h0);

    // CRIT raised in the access cycle of the write that clears LOW and CRIT
    #1;
    sec_low = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    sec_low = 1'b1;
    expect_reg(AddrIrqStatus, IrqLow);
    fork
      reg_write(AddrIrqStatus, IrqLow | IrqCrit);
      begin
        repeat (2) @(posedge clk);
        #2;
        if (!(psel && penable && pwrite)) fail("access phase not where the pulse expects it");
        sec_crit = 1'b1;
        @(posedge clk);
        #1;
        sec_crit = 1'b0;
      end
    join
    expect_reg(AddrIrqStatus, IrqCrit);
    if (!irq) fail("irq low with CRIT raised in the cycle of its W1C write");
    reg_write(AddrIrqStatus, IrqCrit);
    expect_reg(AddrIrqStatus, 32'h0);
    data = 0;
  endtask

  task automatic test_sequence();
    reg_write(AddrIrqEnable, IrqMntDone);
    run_command(MntFlush, 0, 0);
    if (!irq) fail("irq low with MNT_DONE pending and enabled");
    run_command(MntInvalidate, 0, 0, 1'b1);
    run_command(MntZero, 27'h7FF_FFFE, 5);
    run_command(MntZero, 100, 0);
    run_command(MntFormat, 6, 7, 1'b1);
    run_command(MntFormat, 8, 4);
    run_command(MntFormat, 3, 1);
    run_command(MntFormat, 5, 0);
    // counts past one byte, so the remaining count borrows into its upper part
    run_command(MntZero, 1000, 300);
    run_command(MntFormat, 2, 1030);
    run_command(MntFlush, 0, 0, 1'b0, 1'b1);
    run_command(MntFlush, 0, 0);
    for (int i = 0; i < 30; i++) begin
      jg_mnt_cmd_e cmd;
      cmd = jg_mnt_cmd_e'($urandom_range(1, 4));
      run_command(cmd, $urandom_range(0, 32'h07FF_FFFF), $urandom_range(0, 12), chance(50), chance(
                  30));
    end

    // op codes outside the table start nothing
    reg_write(AddrCmd, 32'h5);
    expect_reg(AddrStatus, 32'h0, 32'h1);
    reg_write(AddrCmd, 32'h0);
    expect_reg(AddrStatus, 32'h0, 32'h1);
  endtask

  // A tag UnitZero in the middle of the range gives up on its granule: the rest of the range is
  // still zeroed, the command ends with MNT_ERR, and code 7 names the granule.
  task automatic test_zero_err();
    int unsigned base;
    base = 27'h123_4567;
    reg_write(AddrIrqEnable, IrqErr | IrqMntDone);
    zero_fail_g = int'(base) + 2;
    run_command(MntZero, base, 6);
    if (!zero_fail_sent) fail("the failing UnitZero was never sent");
    expect_reg(AddrErrStatus, 32'h0000_0007);
    expect_reg(AddrErrAddrLo, 32'((base + 2) << 10));
    expect_reg(AddrErrAddrHi, 32'((base + 2) >> 22));
    expect_reg(AddrIrqStatus, IrqErr | IrqMntDone);
    if (!irq) fail("irq low with ERR and MNT_DONE pending and enabled");

    // the next command starts with MNT_ERR clear
    zero_fail_g = -1;
    reg_write(AddrErrStatus, 32'h8000_0000);
    run_command(MntZero, base, 3);
    expect_reg(AddrErrStatus, 32'h0);
  endtask

  task automatic test_reset();
    int unsigned         counts    [NumStats];
    int unsigned         counts_one[NumStats];
    jg_stat_evt_t        evt;
    logic         [31:0] data;
    for (int i = 0; i < NumStats; i++) begin
      counts[i]     = 0;
      counts_one[i] = 0;
    end
    evt = '1;
    repeat (3) drive_stat(evt, counts, counts_one);
    drive_stat('0, counts, counts_one);
    expect_stats(counts, counts_one);
    reg_write(AddrCtrl, 32'h3);
    reg_write(AddrIrqEnable, IrqMntDone);
    reg_write(AddrRangeCount, 32'd50);
    reg_write(AddrCmd, 32'(MntZero));
    repeat (30) @(posedge clk);
    #2;
    rst_n = 1'b0;
    clear_inputs();
    psel    = 1'b0;
    penable = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // an access that starts in the first cycle after reset
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = AddrCtrl;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    if (!pready || pslverr || prdata != 32'h0) fail("first access after reset");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    expect_reg(AddrStatus, 32'h2);
    expect_reg(AddrIrqStatus, 32'h0);
    expect_reg(AddrRangeCount, 32'h0);
    expect_reg(AddrGenPeriod, 32'd1024);
    for (int i = 0; i < NumStats; i++) begin
      counts[i]     = 0;
      counts_one[i] = 0;
    end
    expect_stats(counts, counts_one);
    if (trk_hold || irq) fail("hold or irq after reset");
    run_command(MntFlush, 0, 0);
    data = 0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    clear_inputs();
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    case (test_name)
      "regs": test_regs();
      "events": test_events();
      "sequence": test_sequence();
      "reset": test_reset();
      "zero_err": test_zero_err();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (failures == 0) $display("PASS %s", test_name);
    $finish;
  end

  initial begin
    #1;
    while (cycle < watchdog) @(posedge clk);
    fail($sformatf("watchdog at %0d cycles", watchdog));
  end

  a_claim_hold_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) claim_hold |-> trk_hold);

endmodule
