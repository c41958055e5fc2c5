  // errors that the block reported, taken from ERR_STATUS on each interrupt
  bit err_watch = 0;
  bit slverr_watch = 0;
  bit err_write_line[bit [29:0]];
  bit err_read_line[bit [29:0]];
  bit err_poisoned[bit [26:0]];
  bit err_set_refused[int];
  bit err_lost[bit [29:0]];
  int unsigned err_reports = 0;
  int unsigned err_more = 0;
  int unsigned err_empty = 0;

  // ERR_STATUS keeps one address. A report with MORE covers every line that DRAM refused from
  // ErrLag cycles before the report could first have been recorded, and an interrupt that finds
  // ERR_STATUS empty covers the lines refused around the previous read and clear, because a
  // report recorded between them is cleared unseen. Times are DRAM model cycles.
  localparam longint ErrLag = 300;
  longint err_read_at = 0;
  longint err_cleared_at = 0;
  longint err_cleared_cycle = 0;

  function automatic void err_cover_lost(longint since, longint last);
    foreach (u_dram.refusal_line[i])
      if (u_dram.refusal_cycle[i] >= since - ErrLag && u_dram.refusal_cycle[i] <= last)
        err_lost[u_dram.refusal_line[i]] = 1;
  endfunction

  function automatic int err_set(bit [29:0] line);
    return int'((line - table_line(0)) % Cfg.SttSets);
  endfunction

  // A failed table write leaves the updated data readable, unless it was the third in a row or
  // the line may have been served without caching, which needs a set whose four lines all hold
  // refused writes. A failed second read of a line, a hidden report and code 9 allow SLVERR too.
  function automatic bit err_reported(bit [26:0] g);
    bit [29:0] line;
    line = table_line(g);
    if (err_read_line.exists(line) || err_lost.exists(line)) return 1;
    return err_write_line.exists(line) && (u_dram.refused_thrice.exists(line) ||
                                           err_set_refused.exists(err_set(line)));
  endfunction

  always @(posedge clk) begin
    if (slverr_watch) begin
      int held[int];
      held.delete();
      foreach (u_dram.refused_run[line]) begin
        if (u_dram.refused_run[line] != 0) begin
          int set;
          set = err_set(line);
          held[set] = held.exists(set) ? held[set] + 1 : 1;
          if (held[set] >= 4) err_set_refused[set] = 1;
        end
      end
    end
  end

  // code 9 makes every read fail until FORMAT, from the report's window on
  bit err_fatal = 0;
  longint err_fatal_from = 0;
  int unsigned err_codes[int];

  task automatic err_record(bit [3:0] code, bit [36:0] addr);
    bit [29:0] line;
    err_reports++;
    line = addr[35:6];
    if (err_codes.exists(code)) err_codes[code]++;
    else err_codes[code] = 1;
    case (code)
      4'd4, 4'd5: begin
        if (addr[36] || !u_dram.in_table(addr[35:0]))
          fail($sformatf("ERR_STATUS code %0d with address %h outside the table region", code, addr));
        if (!u_dram.refused_line.exists(line))
          fail($sformatf("ERR_STATUS code %0d with table line %h, which DRAM never refused", code, addr));
        if (code == 4'd4) err_write_line[line] = 1;
        else err_read_line[line] = 1;
      end
      4'd3: begin
        if (!u_dram.refused_line.exists(table_line(addr[36:10])))
          fail($sformatf("ERR_STATUS code 3 for granule %h, whose table line DRAM never refused",
                         addr[36:10]));
        err_poisoned[addr[36:10]] = 1;
      end
      4'd9: begin
        if (addr[36] || !u_dram.in_table(addr[35:0]))
          fail($sformatf("ERR_STATUS code 9 with address %h outside the table region", addr));
        if (!err_fatal) err_fatal_from = err_cleared_cycle - ErrLag;
        err_fatal = 1;
      end
      default:
        fail($sformatf("ERR_STATUS code %0d at %h with only table lines refused", code, addr));
    endcase
  endtask

  // A report that is present without the interrupt must show in IRQ_STATUS and on irq_o, because
  // every clear of IRQ_STATUS.ERR comes before the ERR_STATUS read that it belongs to.
  task automatic err_monitor();
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] irq_status;
    bit woke;
    longint quiet_at;
    longint read_at;
    while (err_watch) begin
      quiet_at = -1;
      for (int i = 0; i < 200 && !irq && err_watch; i++) begin
        quiet_at = u_dram.cycle;
        @(posedge clk);
      end
      woke = irq;
      if (woke) reg_wr(RegIrqStatus, 32'h4);
      read_at = u_dram.cycle;
      reg_rd(RegErrStatus, status);
      if (status[3:0] == 0) begin
        if (woke) begin
          err_empty++;
          err_cover_lost(err_read_at, err_cleared_at + 8);
        end
        continue;
      end
      reg_rd(RegErrAddrLo, low);
      reg_rd(RegErrAddrHi, high);
      if (status[31]) err_cover_lost(quiet_at >= 0 ? quiet_at : err_cleared_at, u_dram.cycle);
      err_read_at = read_at;
      err_cleared_at = u_dram.cycle;
      err_cleared_cycle = cycle;
      reg_wr(RegErrStatus, 32'h8000_000f);
      if (!woke) begin
        reg_rd(RegIrqStatus, irq_status);
        if (!irq_status[2]) fail($sformatf("ERR_STATUS code %0d with IRQ_STATUS.ERR clear", status[3:0]));
        if (!irq) fail("irq_o low with IRQ_STATUS.ERR set and enabled");
      end
      if (status[31]) err_more++;
      err_record(status[3:0], {high[4:0], low});
    end
  endtask

  // commands under refusals leave the register bus free between polls for the error monitor
  task automatic err_cmd(bit [2:0] op);
    bit [31:0] status;
    longint start;
    reg_wr(RegCmd, {29'b0, op});
    start = cycle;
    do begin
      wait_cycles(16);
      reg_rd(RegStatus, status);
      if (cycle - start > 400000) fail($sformatf("command %0d still busy after 400000 cycles", op));
    end while (status[0]);
  endtask

  // granules that were answered SLVERR, taken at the falling edge before the handshake is processed
  longint slverr_at[bit [26:0]];
  line_t pre_write[int unsigned];

  function automatic void note_slverr(bit [26:0] g);
    if (!slverr_at.exists(g)) slverr_at[g] = cycle;
  endfunction

  // A partial write that gets SLVERR is not merged. Its bytes that no later write of the line
  // covers go back to their value before it, in the model, in the snapshots of later reads and in
  // the saved line of later writes.
  function automatic void undo_write(wr_rec w);
    bit [32:0] key;
    bit [63:0] mask;
    line_t value;
    key = w.addr[36:6];
    mask = w.strb;
    foreach (rd_out[i]) begin
      bit [63:0] open;
      if (rd_out[i].addr[36:6] != key || rd_out[i].ar_cycle <= w.aw_cycle) continue;
      open = mask;
      foreach (b_out[j])
        if (j > 0 && b_out[j].addr[36:6] == key && b_out[j].aw_cycle < rd_out[i].ar_cycle)
          open &= ~b_out[j].strb;
      for (int b = 0; b < 64; b++) if (open[b]) rd_out[i].snap[8*b+:8] = pre_write[w.idx][8*b+:8];
    end
    foreach (b_out[j]) begin
      if (j == 0 || b_out[j].addr[36:6] != key) continue;
      if (pre_write.exists(b_out[j].idx)) begin
        value = pre_write[b_out[j].idx];
        for (int b = 0; b < 64; b++) if (mask[b]) value[8*b+:8] = pre_write[w.idx][8*b+:8];
        pre_write[b_out[j].idx] = value;
      end
      mask &= ~b_out[j].strb;
    end
    value = ref_get(key);
    for (int b = 0; b < 64; b++) if (mask[b]) value[8*b+:8] = pre_write[w.idx][8*b+:8];
    ref_line[key] = value;
  endfunction

  always @(negedge clk) begin
    if (slverr_watch && rst_n) begin
      if (s_awvalid && s_awready && aw_cur != null) pre_write[aw_cur.idx] = ref_get(aw_cur.addr[36:6]);
      if (s_rvalid && s_rready && s_rresp == RespSlverr) begin
        foreach (rd_out[i]) begin
          if (rd_out[i].id == s_rid) begin
            if (rd_out[i].exp_resp == RespOkay) note_slverr(rd_out[i].addr[36:10]);
            break;
          end
        end
      end
      if (s_bvalid && s_bready && s_bresp == RespSlverr && b_out.size() > 0 && b_out[0].applied) begin
        if (b_out[0].strb == '1)
          fail($sformatf("full-strobe write %0d to %h answered SLVERR", b_out[0].idx, b_out[0].addr));
        note_slverr(b_out[0].addr[36:10]);
        if (pre_write.exists(b_out[0].idx)) undo_write(b_out[0]);
      end
    end
  end

  // every SLVERR and every code 3 must belong to a granule for which the reports allow SLVERR
  function automatic void check_slverr_reported(string where);
    foreach (err_poisoned[g])
      if (!err_reported(g) && !err_fatal)
        fail($sformatf("%s: ERR_STATUS code 3 for granule %h, and no error that poisons its table line %h was reported",
                       where, g, {table_line(g), 6'b0}));
    foreach (slverr_at[g])
      if (!err_reported(g) && !(err_fatal && slverr_at[g] >= err_fatal_from))
        fail($sformatf("%s: granule %h answered SLVERR at cycle %0d, and no error that allows it names its table line %h%s",
                       where, g, slverr_at[g], {table_line(g), 6'b0},
                       err_write_line.exists(table_line(g)) ? " except failed writes that leave its data readable" : ""));
  endfunction

  // granules of a few table-cache sets, more lines per set than the set has ways
  localparam int ErrSets = 4;
  localparam int ErrLinesPerSet = 8;

  function automatic bit [26:0] err_granule(int index);
    int set;
    int line;
    set = (index / 4) % ErrSets;
    line = index / (4 * ErrSets);
    return 27'h100 + 27'(4 * set + index % 4) + 27'(line * 4 * Cfg.SttSets);
  endfunction

  task automatic err_traffic(int count, int granules);
    int style[bit [26:0]];
    for (int i = 0; i < count; i++) begin
      bit [26:0] g;
      g = err_granule(rnd() % granules);
      if (!style.exists(g) || chance(5)) style[g] = rnd() % 4;
      if (chance(50)) wr_line(g, rnd() % 16, gen_line(style[g]), chance(60) ? '1 : rnd_strb(), 8'(rnd() % 32));
      else rd_line(g, rnd() % 16, 8'(rnd() % 32));
      while (aw_todo.size() + ar_todo.size() > 100) @(posedge clk);
    end
  endtask

  // random traffic, FLUSH, ZERO and INVALIDATE while DRAM refuses one table burst in eight
  task automatic test_stt_err_random();
    int granules;
    int unsigned refused_granules;
    int unsigned allowed_granules;
    string codes;
    granules = 4 * ErrSets * ErrLinesPerSet;
    setup(64);
    for (int line = 0; line < ErrLinesPerSet; line++) format_range(err_granule(4 * ErrSets * line), 4 * ErrSets);
    reg_wr(RegIrqEnable, 32'h4);
    watchdog = cycle + 4000000;
    dram_backpressure(90, 24, 8);
    host_backpressure(90);
    for (int i = 0; i < granules; i++) wr_granule(err_granule(i), gen_mixed(), 8'(i));
    drain(400000, "first contents");
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);

    // refusals on
    for (int i = 0; i < granules; i++) resp_any_g[err_granule(i)] = 1;
    err_watch = 1;
    slverr_watch = 1;
    fork
      err_monitor();
    join_none
    u_dram.refuse_low = {cfg_stt_base, 31'b0};
    u_dram.refuse_high = {cfg_stt_base, 31'h7fff_ffff};
    u_dram.refuse_from = u_dram.cycle;
    u_dram.refuse_until = u_dram.cycle + 400000;
    u_dram.refuse_one_in = 8;
    for (int round = 0; round < 6; round++) begin
      bit [26:0] g;
      fork
        err_traffic(300, granules);
        begin
          wait_cycles(500 + rnd() % 1000);
          err_cmd(OpFlush);
        end
      join
      drain(400000, $sformatf("traffic of round %0d", round));
      g = err_granule(rnd() % granules);
      reg_wr(RegRangeBase, 32'(g));
      reg_wr(RegRangeCount, 1);
      err_cmd(OpZero);
      model_zero(g);
      rd_granule(g, 8'h40);
      err_cmd(OpInvalidate);
      for (int i = 0; i < 8; i++) rd_granule(err_granule(rnd() % granules), 8'(i));
      drain(400000, $sformatf("reads of round %0d", round));
    end

    // refusals off, then the retained lines go to DRAM
    u_dram.refuse_one_in = 0;
    drain(400000, "traffic after the refusals");
    err_cmd(OpFlush);
    wait_cycles(2000);
    check_slverr_reported("under refusals");

    // granules for which no report allows SLVERR must read back exactly
    refused_granules = 0;
    allowed_granules = 0;
    for (int i = 0; i < granules; i++) begin
      bit [26:0] g;
      g = err_granule(i);
      if (u_dram.refused_line.exists(table_line(g))) refused_granules++;
      if (err_reported(g)) begin
        allowed_granules++;
        poison_any[g] = 1;
      end else begin
        resp_any_g.delete(g);
      end
    end
    err_cmd(OpInvalidate);
    if (err_fatal) begin
      for (int line = 0; line < ErrLinesPerSet; line++) format_range(err_granule(4 * ErrSets * line), 4 * ErrSets);
      for (int i = 0; i < granules; i++) begin
        model_zero(err_granule(i));
        resp_any_g.delete(err_granule(i));
      end
    end
    for (int i = 0; i < granules; i++) rd_granule(err_granule(i), 8'(i));
    drain(400000, "reads after the refusals");
    check_slverr_reported("after the refusals");
    $display("stt_err_random: %0d reads and %0d writes refused, %0d reports (%0d with MORE, %0d lines covered by MORE or a lost report), SLVERR allowed for %0d of %0d granules",
             u_dram.rd_refused, u_dram.wr_refused, err_reports, err_more, err_lost.size(), allowed_granules, granules);
    if (u_dram.rd_refused == 0 || u_dram.wr_refused == 0) fail("DRAM refused no table read or no table write");
    if (err_reports == 0) fail("no error reported with table bursts refused");
    err_watch = 0;
    slverr_watch = 0;
    wait_cycles(300);
    reg_wr(RegErrStatus, 32'h8000_000f);
    flush_and_check("after the refusals");
    codes = "";
    foreach (err_codes[code]) codes = {codes, $sformatf(" %0d:%0d", code, err_codes[code])};
    pass($sformatf("cfg %s refused %0d reads %0d writes, %0d reports (codes%s), %0d with MORE, SLVERR allowed for %0d of %0d granules, %0d on refused lines, %0d answered SLVERR%s",
                   CfgName, u_dram.rd_refused, u_dram.wr_refused, err_reports, codes, err_more, allowed_granules,
                   granules, refused_granules, slverr_at.size(), err_fatal ? ", code 9 cleared by FORMAT" : ""));
  endtask

  // A write whose claim fits may wait for one write-back: its compression at 8 bytes per cycle
  // (128 cycles), its store through the 110-cycle on-chip budget, the eviction of 16 beats that the
  // store may cause, and that eviction's table update (two line reads and two line writes, as for
  // a table miss), with one more write response, doubled for arbitration.
  function automatic int held_write_bound();
    return 2 * (110 + 128 + 16 + 2 * (u_dram.rd_latency + u_dram.jitter) +
                3 * (u_dram.wr_latency + u_dram.jitter));
  endfunction

  task automatic irq_expect(bit [1:0] want, string where);
    bit [31:0] value;
    reg_rd(RegIrqStatus, value);
    if (value[1:0] != want)
      fail($sformatf("%s: IRQ_STATUS LOW %0d CRIT %0d, expected %0d and %0d", where, value[0], value[1],
                     want[0], want[1]));
    if (irq != (want != 0)) fail($sformatf("%s: irq_o %0d with IRQ_STATUS %02h", where, irq, value[3:0]));
  endtask

  function automatic int writes_pending();
    return b_out.size() + aw_todo.size() + (aw_cur != null) + w_todo.size();
  endfunction

  // writes held on sectors are released in steps of one granule's sectors
  task automatic test_held_write_progress();
    localparam int Stored = 64;
    localparam int Fresh = 24;
    localparam bit [26:0] FreshBase = 27'd200;
    bit [31:0] value;
    int start_avail;
    int crit;
    int wm_low;
    int bound;
    int zeroed;
    int releases;
    int low_proved;
    longint worst;
    longint start;
    int unsigned done;
    setup(512, 28'd400, 300, 0);
    reg_wr(RegIrqEnable, 32'h3);
    watchdog = cycle + 4000000;
    bound = held_write_bound();
    irq_expect(2'b00, "after FORMAT");

    // stored RAW granules take AVAILABLE below WM_LOW without a refused claim
    for (int g = 0; g < Stored; g++) wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
    drain(1000000, "stored granules");
    run_cmd(OpFlush);
    irq_expect(2'b01, "AVAILABLE fallen below WM_LOW");
    reg_rd(RegAvailable, value);
    start_avail = int'(value);

    // LOW is set when a raised WM_LOW passes AVAILABLE, and only then
    wm_low = start_avail - 8;
    reg_wr(RegWmLow, wm_low);
    reg_wr(RegIrqStatus, 32'h3);
    wait_cycles(300);
    irq_expect(2'b00, "WM_LOW below AVAILABLE");
    wm_low = start_avail + 2;
    reg_wr(RegWmLow, wm_low);
    wait_cycles(20);
    irq_expect(2'b01, "WM_LOW raised above AVAILABLE");
    reg_wr(RegIrqStatus, 32'h1);
    wait_cycles(500);
    irq_expect(2'b00, "AVAILABLE still below WM_LOW");

    // every new claim refused
    crit = start_avail - 3;
    reg_wr(RegWmCrit, crit);
    wait_cycles(300);
    irq_expect(2'b00, "WM_CRIT raised with no write");
    done = wr_done;
    for (int f = 0; f < Fresh; f++) wr_granule(FreshBase + 27'(f), gen_granule(KindRandom), 8'(f % 8));
    wait_cycles(3000);
    if (wr_done != done) fail($sformatf("%0d writes to absent granules answered with AVAILABLE %0d and WM_CRIT %0d",
                                        wr_done - done, start_avail, crit));
    irq_expect(2'b10, "write held");

    // reads of stored granules pass the held writes
    for (int g = 1; g < Stored; g += 9) rd_line(27'(g), g % 16, 8'h70);
    start = cycle;
    while (rd_out.size() + ar_todo.size() + (ar_cur != null) != 0) begin
      @(posedge clk);
      if (cycle - start > bound) fail($sformatf("reads held for %0d cycles beside writes held on sectors", bound));
    end

    // one granule's sectors at a time
    zeroed = 0;
    releases = 0;
    low_proved = 0;
    worst = 0;
    while (writes_pending() != 0) begin
      int avail_mid;
      reg_rd(RegAvailable, value);
      if (int'(value) >= crit + 4) begin
        done = wr_done;
        if (writes_pending() == 0) continue;
        start = cycle;
        while (wr_done == done && cycle - start <= bound) @(posedge clk);
        if (wr_done == done)
          fail($sformatf("no write answered in %0d cycles with AVAILABLE %0d and WM_CRIT %0d", bound, value, crit));
        if (cycle - start > worst) worst = cycle - start;
        releases++;
        continue;
      end
      reg_wr(RegIrqStatus, 32'h1);
      if (zeroed < Stored) begin
        zero_range(27'(zeroed), 1);
        model_zero(27'(zeroed));
        zeroed++;
      end else begin
        crit -= 4;
        reg_wr(RegWmCrit, crit);
      end
      reg_rd(RegAvailable, value);
      avail_mid = int'(value);
      // writes to a granule that is already dirty need no claim and may all be answered by now
      done = wr_done;
      if (avail_mid < crit + 4 || writes_pending() == 0) continue;
      start = cycle;
      while (wr_done == done && cycle - start <= bound) @(posedge clk);
      if (wr_done == done)
        fail($sformatf("no write answered in %0d cycles after AVAILABLE rose to %0d with WM_CRIT %0d", bound,
                       avail_mid, crit));
      if (cycle - start > worst) worst = cycle - start;
      releases++;
      wait_cycles(100);
      reg_rd(RegAvailable, value);
      if (avail_mid >= wm_low && int'(value) < wm_low) begin
        bit [31:0] irq_status;
        reg_rd(RegIrqStatus, irq_status);
        if (!irq_status[0]) fail($sformatf("LOW clear after AVAILABLE went from %0d to %0d with WM_LOW %0d",
                                           avail_mid, value, wm_low));
        low_proved++;
      end
    end
    if (low_proved == 0) fail("AVAILABLE never seen to cross WM_LOW downwards during the releases");

    // every byte, then no CRIT without a refused claim
    for (int f = 0; f < Fresh; f++) rd_granule(FreshBase + 27'(f), 8'(f % 8));
    for (int g = zeroed; g < Stored; g += 5) rd_granule(27'(g), 8'h71);
    drain(400000, "reads of the released writes");
    reg_wr(RegWmCrit, 0);
    run_cmd(OpFlush);
    reg_wr(RegWmLow, 0);
    reg_wr(RegIrqStatus, 32'h3);
    for (int f = Fresh; f < Fresh + 4; f++) wr_granule(FreshBase + 27'(f), gen_granule(KindRandom), 8'(f % 8));
    drain(400000, "writes with WM_CRIT 0");
    irq_expect(2'b00, "writes with WM_CRIT 0");
    flush_and_check("after the held writes");
    pass($sformatf("cfg %s %0d granules zeroed, %0d releases, worst %0d cycles (bound %0d), LOW crossing seen %0d times",
                   CfgName, zeroed, releases, worst, bound, low_proved));
  endtask
