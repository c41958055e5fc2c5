  // errors that the block reported, taken from ERR_STATUS on each interrupt
  bit err_watch = 0;
  bit slverr_watch = 0;
  bit err_trace = 0;
  bit err_granules[bit [26:0]];
  bit err_write_line[bit [29:0]];
  bit err_read_line[bit [29:0]];
  longint err_poisoned[bit [26:0]];
  bit err_lost[bit [29:0]];
  int unsigned err_reports = 0;
  int unsigned err_more = 0;
  int unsigned err_empty = 0;
  int unsigned err_codes[int];

  // code 9 makes every read fail until FORMAT, from the report's window on
  bit err_fatal = 0;
  longint err_fatal_from = 0;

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

  // commands of the test, so that a code 8 can be matched with the command that gave up
  bit [2:0] cmd_op[$];
  longint cmd_start[$];
  longint cmd_end[$];
  bit cmd_err[$];
  bit cmd_must_err[$];

  // table-line answers on the DRAM port, in testbench cycles
  int table_rd_run[bit [29:0]];
  int table_wr_run[bit [29:0]];
  int unsigned table_rd_refusals[bit [29:0]];
  int unsigned table_wr_refusals[bit [29:0]];
  longint table_rd_twice_at[bit [29:0]];
  longint table_wr_refused_at[bit [29:0]];
  longint table_wr_thrice_at[bit [29:0]];
  longint table_bypass_at[bit [29:0]];
  longint table_set_full_at[int];
  bit [29:0] table_rd_second_line[$];
  longint table_rd_second_at[$];

  // A line stays in its set while its last write was refused or its last two reads were. Once
  // four such lines fill a set, a refused write of a line of that set may be the write of a line
  // served without caching, which poisons the entries it carried.
  function automatic void table_set_check(bit [29:0] line);
    int set;
    int held;
    set = err_set(line);
    if (table_set_full_at.exists(set)) return;
    held = 0;
    foreach (table_wr_run[l]) if (err_set(l) == set && table_wr_run[l] != 0) held++;
    foreach (table_rd_run[l])
      if (err_set(l) == set && table_rd_run[l] >= 2 && !(table_wr_run.exists(l) && table_wr_run[l] != 0)) held++;
    if (held >= 4) table_set_full_at[set] = cycle;
  endfunction

  function automatic void table_read_answer(bit [29:0] line, bit refused);
    if (!refused) begin
      table_rd_run[line] = 0;
      return;
    end
    table_rd_run[line] = table_rd_run.exists(line) ? table_rd_run[line] + 1 : 1;
    table_rd_refusals[line] = table_rd_refusals.exists(line) ? table_rd_refusals[line] + 1 : 1;
    if (table_rd_run[line] >= 2) begin
      table_rd_second_line.push_back(line);
      table_rd_second_at.push_back(cycle);
      if (!table_rd_twice_at.exists(line)) table_rd_twice_at[line] = cycle;
    end
    table_set_check(line);
    if (err_trace) $display("err_trace %0d table read refused, line %h, %0d in a row", cycle, {line, 6'b0},
                            table_rd_run[line]);
  endfunction

  function automatic void table_write_answer(bit [29:0] line, bit refused);
    if (!refused) begin
      table_wr_run[line] = 0;
      return;
    end
    table_wr_run[line] = table_wr_run.exists(line) ? table_wr_run[line] + 1 : 1;
    table_wr_refusals[line] = table_wr_refusals.exists(line) ? table_wr_refusals[line] + 1 : 1;
    if (!table_wr_refused_at.exists(line)) table_wr_refused_at[line] = cycle;
    if (table_wr_run[line] >= 3 && !table_wr_thrice_at.exists(line)) table_wr_thrice_at[line] = cycle;
    table_set_check(line);
    if (table_set_full_at.exists(err_set(line)) && !table_bypass_at.exists(line)) table_bypass_at[line] = cycle;
    if (err_trace) $display("err_trace %0d table write refused, line %h, %0d in a row", cycle, {line, 6'b0},
                            table_wr_run[line]);
  endfunction

  // DRAM bursts by channel and ID, so that each answer names its line
  localparam int TrackedIds = 2 * 64;
  bit [35:0] dram_ar_addr[TrackedIds][$];
  bit [35:0] dram_aw_addr[TrackedIds][$];
  int dram_aw_beats[TrackedIds][$];
  int dram_r_beat[TrackedIds];

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < TrackedIds; i++) begin
        dram_ar_addr[i].delete();
        dram_aw_addr[i].delete();
        dram_aw_beats[i].delete();
        dram_r_beat[i] = 0;
      end
    end else begin
      for (int c = 0; c < Channels; c++) begin
        int r_key;
        int b_key;
        r_key = 64 * c + int'(m_rid[c]);
        b_key = 64 * c + int'(m_bid[c]);
        if (m_rvalid[c] && m_rready[c] && dram_ar_addr[r_key].size() > 0) begin
          bit [35:0] addr;
          addr = dram_ar_addr[r_key][0] + 36'(64 * dram_r_beat[r_key]);
          if (slverr_watch && u_dram.in_table(addr))
            table_read_answer(addr[35:6], m_rresp[c] != RespOkay);
          dram_r_beat[r_key]++;
          if (m_rlast[c]) begin
            void'(dram_ar_addr[r_key].pop_front());
            dram_r_beat[r_key] = 0;
          end
        end
        if (m_bvalid[c] && m_bready[c] && dram_aw_addr[b_key].size() > 0) begin
          bit [35:0] addr;
          int beats;
          addr = dram_aw_addr[b_key].pop_front();
          beats = dram_aw_beats[b_key].pop_front();
          if (slverr_watch && u_dram.in_table(addr))
            for (int b = 0; b < beats; b++) table_write_answer(addr[35:6] + 30'(b), m_bresp[c] != RespOkay);
        end
        if (m_arvalid[c] && m_arready[c]) dram_ar_addr[64*c+int'(m_arid[c])].push_back(ar_global_addr(c));
        if (m_awvalid[c] && m_awready[c]) begin
          dram_aw_addr[64*c+int'(m_awid[c])].push_back(aw_global_addr(c));
          dram_aw_beats[64*c+int'(m_awid[c])].push_back(int'(m_awlen[c]) + 1);
        end
      end
    end
  end

  function automatic bit table_read_lost(bit [29:0] line, longint at);
    return table_rd_twice_at.exists(line) && table_rd_twice_at[line] <= at;
  endfunction

  function automatic bit table_write_lost(bit [29:0] line, longint at);
    return (table_wr_thrice_at.exists(line) && table_wr_thrice_at[line] <= at) ||
           (table_bypass_at.exists(line) && table_bypass_at[line] <= at);
  endfunction

  // SLVERR or code 3 at a given cycle needs DRAM answers before it that allow the error, and a
  // report of the line with the matching code, or a report that MORE or a lost report may hide
  function automatic bit err_allowed(bit [26:0] g, longint at);
    bit [29:0] line;
    line = table_line(g);
    if (err_fatal && at >= err_fatal_from) return 1;
    if (table_read_lost(line, at) && (err_read_line.exists(line) || err_lost.exists(line))) return 1;
    return table_write_lost(line, at) && (err_write_line.exists(line) || err_lost.exists(line));
  endfunction

  function automatic string at_text(bit seen, longint at);
    return seen ? $sformatf("at %0d", at) : "never";
  endfunction

  function automatic string err_line_history(bit [29:0] line);
    string text;
    int set;
    set = err_set(line);
    text = $sformatf("line %h: %0d reads and %0d writes refused", {line, 6'b0},
                     table_rd_refusals.exists(line) ? table_rd_refusals[line] : 0,
                     table_wr_refusals.exists(line) ? table_wr_refusals[line] : 0);
    text = {text, ", second read in a row refused ",
            at_text(table_rd_twice_at.exists(line), table_rd_twice_at.exists(line) ? table_rd_twice_at[line] : 0)};
    text = {text, ", third write in a row refused ",
            at_text(table_wr_thrice_at.exists(line), table_wr_thrice_at.exists(line) ? table_wr_thrice_at[line] : 0)};
    text = {text, ", set full ",
            at_text(table_set_full_at.exists(set), table_set_full_at.exists(set) ? table_set_full_at[set] : 0)};
    text = {text, ", write refused in a full set ",
            at_text(table_bypass_at.exists(line), table_bypass_at.exists(line) ? table_bypass_at[line] : 0)};
    return {text, $sformatf(", code 5 seen %0d, code 4 seen %0d, hidden report %0d", err_read_line.exists(line),
                            err_write_line.exists(line), err_lost.exists(line))};
  endfunction

  // FLUSH and INVALIDATE give up on a tag for table errors only when its line failed a second
  // read in a row during the command, and that command must end with MNT_ERR
  function automatic void err_check_give_up(bit [26:0] g, longint from, longint upto);
    bit [29:0] line;
    line = table_line(g);
    if (err_fatal) return;
    for (int i = cmd_op.size() - 1; i >= 0; i--) begin
      longint last;
      bit failed;
      if (cmd_op[i] != OpFlush && cmd_op[i] != OpInvalidate) continue;
      if (cmd_start[i] > upto || (cmd_end[i] >= 0 && cmd_end[i] + 50 < from)) continue;
      last = cmd_end[i] >= 0 && cmd_end[i] < upto ? cmd_end[i] : upto;
      failed = 0;
      foreach (table_rd_second_line[k])
        if (table_rd_second_line[k] == line && table_rd_second_at[k] >= cmd_start[i] && table_rd_second_at[k] <= last)
          failed = 1;
      if (!failed) continue;
      if (cmd_end[i] < 0) cmd_must_err[i] = 1;
      else if (!cmd_err[i]) continue;
      return;
    end
    fail($sformatf("ERR_STATUS code 8 for granule %h, recorded between cycles %0d and %0d, with no FLUSH or INVALIDATE then that failed a second read in a row of its table line and ended with MNT_ERR (%s)",
                   g, from, upto, err_line_history(line)));
  endfunction

  task automatic err_record(bit [3:0] code, bit [36:0] addr, longint from, longint upto);
    bit [29:0] line;
    bit [26:0] g;
    err_reports++;
    line = addr[35:6];
    g = addr[36:10];
    if (err_codes.exists(code)) err_codes[code]++;
    else err_codes[code] = 1;
    if (err_trace) $display("err_trace %0d report code %0d address %h, recorded after %0d", upto, code, addr, from);
    case (code)
      4'd4, 4'd5: begin
        if (addr[36] || !u_dram.in_table(addr[35:0]) || addr[5:0] != 0)
          fail($sformatf("ERR_STATUS code %0d with address %h, which is not a table line", code, addr));
        if (code == 4'd4 && !(table_wr_refused_at.exists(line) && table_wr_refused_at[line] <= upto))
          fail($sformatf("ERR_STATUS code 4 with a table line whose writes DRAM had not refused (%s)",
                         err_line_history(line)));
        if (code == 4'd5 && !table_read_lost(line, upto))
          fail($sformatf("ERR_STATUS code 5 with a table line whose reads DRAM had not refused twice in a row (%s)",
                         err_line_history(line)));
        if (code == 4'd4) err_write_line[line] = 1;
        else err_read_line[line] = 1;
      end
      4'd3, 4'd8: begin
        if (addr[9:0] != 0 || !err_granules.exists(g))
          fail($sformatf("ERR_STATUS code %0d with address %h, which is not a granule of the test", code, addr));
        if (code == 4'd8) err_check_give_up(g, from, upto);
        else if (!err_poisoned.exists(g)) err_poisoned[g] = upto;
      end
      4'd9: begin
        if (addr[36] || !u_dram.in_table(addr[35:0]) || addr[5:0] != 0)
          fail($sformatf("ERR_STATUS code 9 with address %h, which is not a table line", addr));
        if (!err_fatal) err_fatal_from = from;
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
    longint read_cycle;
    longint from;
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
      // The read can wait for the bus behind a command's poll, so its cycle is taken once
      // ERR_STATUS has been sampled.
      read_cycle = cycle;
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
      from = err_cleared_cycle;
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
      err_record(status[3:0], {high[4:0], low}, from, read_cycle);
    end
  endtask

  // commands under refusals leave the register bus free between polls for the error monitor
  task automatic err_cmd(bit [2:0] op);
    bit [31:0] status;
    int index;
    index = cmd_op.size();
    cmd_op.push_back(op);
    cmd_start.push_back(cycle);
    cmd_end.push_back(-1);
    cmd_err.push_back(0);
    cmd_must_err.push_back(0);
    reg_wr(RegCmd, {29'b0, op});
    do begin
      wait_cycles(16);
      reg_rd(RegStatus, status);
      if (cycle - cmd_start[index] > 400000) fail($sformatf("command %0d still busy after 400000 cycles", op));
    end while (status[0]);
    cmd_end[index] = cycle;
    cmd_err[index] = status[2];
    if (cmd_must_err[index] && !status[2])
      fail($sformatf("command %0d gave up on a tag (code 8) and ended without MNT_ERR", op));
    if (err_trace) $display("err_trace %0d command %0d from %0d, MNT_ERR %0d", cycle, op, cmd_start[index], status[2]);
  endtask

  // granules that were answered SLVERR, taken at the falling edge before the handshake is processed
  longint slverr_at[bit [26:0]];
  line_t pre_write[int unsigned];

  function automatic void note_slverr(bit [26:0] g, string what);
    if (err_trace) $display("err_trace %0d SLVERR for %s, granule %h", cycle, what, g);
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
            if (rd_out[i].exp_resp == RespOkay)
              note_slverr(rd_out[i].addr[36:10], $sformatf("read %0d of %h", rd_out[i].idx, rd_out[i].addr));
            break;
          end
        end
      end
      if (s_bvalid && s_bready && s_bresp == RespSlverr && b_out.size() > 0 && b_out[0].applied) begin
        if (b_out[0].strb == '1)
          fail($sformatf("full-strobe write %0d to %h answered SLVERR", b_out[0].idx, b_out[0].addr));
        note_slverr(b_out[0].addr[36:10], $sformatf("write %0d of %h", b_out[0].idx, b_out[0].addr));
        if (pre_write.exists(b_out[0].idx)) undo_write(b_out[0]);
      end
    end
  end

  // every SLVERR and every code 3 must belong to a granule for which DRAM answers and reports allow SLVERR
  function automatic void check_slverr_reported(string where);
    foreach (err_poisoned[g])
      if (!err_allowed(g, err_poisoned[g]))
        fail($sformatf("%s: ERR_STATUS code 3 for granule %h, read at cycle %0d, and no table error allows it (%s)",
                       where, g, err_poisoned[g], err_line_history(table_line(g))));
    foreach (slverr_at[g])
      if (!err_allowed(g, slverr_at[g]))
        fail($sformatf("%s: granule %h answered SLVERR at cycle %0d, and no table error allows it (%s)",
                       where, g, slverr_at[g], err_line_history(table_line(g))));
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
    int unsigned gave_up;
    string codes;
    granules = 4 * ErrSets * ErrLinesPerSet;
    err_trace = $test$plusargs("err_trace");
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
    for (int i = 0; i < granules; i++) begin
      err_granules[err_granule(i)] = 1;
      resp_any_g[err_granule(i)] = 1;
    end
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

    // Refusals off, then the retained lines and tags go to DRAM. The wait lets the answers to
    // bursts refused before the switch arrive, so that the FLUSH meets no DRAM error.
    u_dram.refuse_one_in = 0;
    drain(400000, "traffic after the refusals");
    wait_cycles(1000);
    err_cmd(OpFlush);
    if (cmd_err[cmd_err.size() - 1] && !err_fatal) fail("FLUSH with every DRAM access answered OKAY ended with MNT_ERR");
    wait_cycles(2000);
    check_slverr_reported("under refusals");

    // granules for which nothing allows SLVERR must read back exactly
    refused_granules = 0;
    allowed_granules = 0;
    for (int i = 0; i < granules; i++) begin
      bit [26:0] g;
      g = err_granule(i);
      if (u_dram.refused_line.exists(table_line(g))) refused_granules++;
      if (err_allowed(g, cycle)) begin
        allowed_granules++;
        poison_any[g] = 1;
      end else begin
        resp_any_g.delete(g);
      end
    end
    err_cmd(OpInvalidate);
    if (cmd_err[cmd_err.size() - 1] && !err_fatal) fail("INVALIDATE with every DRAM access answered OKAY ended with MNT_ERR");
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
    gave_up = err_codes.exists(8) ? err_codes[8] : 0;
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
    pass($sformatf("cfg %s refused %0d reads %0d writes, %0d reports (codes%s), %0d with MORE, %0d tags given up, SLVERR allowed for %0d of %0d granules, %0d on refused lines, %0d answered SLVERR%s",
                   CfgName, u_dram.rd_refused, u_dram.wr_refused, err_reports, codes, err_more, gave_up,
                   allowed_granules, granules, refused_granules, slverr_at.size(),
                   err_fatal ? ", code 9 cleared by FORMAT" : ""));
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
    crit = start_avail;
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
      if (int'(value) > crit) begin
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
      if (avail_mid <= crit || writes_pending() == 0) continue;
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
