  // address map of the DRAM channels
  function automatic int map_channel(bit [35:0] addr);
    if (Cfg.DramChannels == 1) return 0;
    return int'(addr[8] ^ addr[13] ^ addr[18] ^ addr[23] ^ addr[28] ^ addr[33]);
  endfunction

  function automatic bit [35:0] map_local(bit [35:0] addr);
    if (Cfg.DramChannels == 1) return addr;
    return {1'b0, addr[35:9], addr[7:0]};
  endfunction

  function automatic bit [35:0] map_global(int c, bit [35:0] local_address);
    bit [35:0] addr;
    if (Cfg.DramChannels == 1) return local_address;
    addr = {local_address[34:8], 1'b0, local_address[7:0]};
    addr[8] = 1'(c) ^ addr[13] ^ addr[18] ^ addr[23] ^ addr[28] ^ addr[33];
    return addr;
  endfunction

  function automatic int sector_chan(bit [27:0] sector);
    return map_channel({sector, 8'b0});
  endfunction

  // bursts seen at the DRAM ports, by channel
  typedef struct {
    bit [5:0]  id;
    bit [35:0] addr;
    longint    at;
  } chan_burst_t;

  chan_burst_t chan_wr_open[2][$];
  chan_burst_t chan_rd_open[2][$];
  int chan_rd_open_beats[2][$];
  bit [35:0] chan_watch_local = '1;
  int unsigned chan_watch_rd[2];
  int unsigned chan_watch_wr[2];

  // data-region write errors, and whether an older write on the other channel was still open
  int unsigned chan_data_wr_errs = 0;
  int unsigned chan_errs_overtaking = 0;
  bit [27:0] chan_err_sectors[$];
  bit [27:0] chan_ok_after_err[$];
  bit chan_clear_wr_err_on_error = 0;

  function automatic bit chan_covers(bit [35:0] start, bit [7:0] len, bit [35:0] line);
    return line[35:6] >= start[35:6] && line[35:6] <= start[35:6] + 30'(len);
  endfunction

  function automatic int chan_find(ref chan_burst_t q[$], input bit [5:0] id);
    for (int i = 0; i < q.size(); i++) if (q[i].id == id) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 2; c++) begin
        chan_wr_open[c].delete();
        chan_rd_open[c].delete();
        chan_rd_open_beats[c].delete();
      end
    end else begin
      for (int c = 0; c < Cfg.DramChannels; c++) begin
        if (u_dram.arvalid[c] && u_dram.arready[c]) begin
          chan_burst_t t;
          t.id = u_dram.arid[c];
          t.addr = map_global(c, 36'(u_dram.araddr[c]));
          t.at = cycle;
          chan_rd_open[c].push_back(t);
          chan_rd_open_beats[c].push_back(int'(u_dram.arlen[c]) + 1);
          if (chan_covers(36'(u_dram.araddr[c]), u_dram.arlen[c], chan_watch_local)) chan_watch_rd[c]++;
        end
        if (u_dram.awvalid[c] && u_dram.awready[c]) begin
          chan_burst_t t;
          t.id = u_dram.awid[c];
          t.addr = map_global(c, 36'(u_dram.awaddr[c]));
          t.at = cycle;
          chan_wr_open[c].push_back(t);
          if (chan_covers(36'(u_dram.awaddr[c]), u_dram.awlen[c], chan_watch_local)) chan_watch_wr[c]++;
        end
        if (u_dram.rvalid[c] && u_dram.rready[c]) begin
          int k;
          k = chan_find(chan_rd_open[c], u_dram.rid[c]);
          if (k >= 0) begin
            chan_rd_open_beats[c][k]--;
            if (chan_rd_open_beats[c][k] == 0) begin
              chan_rd_open[c].delete(k);
              chan_rd_open_beats[c].delete(k);
            end
          end
        end
        if (u_dram.bvalid[c] && u_dram.bready[c]) begin
          int k;
          k = chan_find(chan_wr_open[c], u_dram.bid[c]);
          if (k >= 0) begin
            chan_burst_t t;
            t = chan_wr_open[c][k];
            chan_wr_open[c].delete(k);
            if (u_dram.in_data(t.addr)) begin
              if (u_dram.bresp[c] != RespOkay) begin
                bit older;
                older = 0;
                for (int o = 0; o < Cfg.DramChannels; o++)
                  if (o != c)
                    for (int i = 0; i < chan_wr_open[o].size(); i++)
                      if (u_dram.in_data(chan_wr_open[o][i].addr) && chan_wr_open[o][i].at < t.at) older = 1;
                chan_data_wr_errs++;
                if (older) chan_errs_overtaking++;
                $display("write error on channel %0d, sector %h, AW at %0d, older write open on the other channel %0d",
                         c, t.addr[35:8], t.at, older);
                chan_err_sectors.push_back(t.addr[35:8]);
                if (chan_clear_wr_err_on_error && older) u_dram.wr_err.delete();
                else if (chan_clear_wr_err_on_error && u_dram.wr_err.exists(t.addr[35:8]))
                  u_dram.wr_err.delete(t.addr[35:8]);
              end else begin
                foreach (chan_err_sectors[i])
                  if (chan_err_sectors[i] == t.addr[35:8]) chan_ok_after_err.push_back(t.addr[35:8]);
              end
            end
          end
        end
      end
    end
  end

  function automatic int chan_reads_open(int c);
    return chan_rd_open[c].size();
  endfunction

  function automatic int chan_writes_open(int c);
    return chan_wr_open[c].size();
  endfunction

  function automatic void chan_pass(string figures);
    pass(figures.len() == 0 ? $sformatf("cycles %0d", cycle) : $sformatf("%s, cycles %0d", figures, cycle));
  endfunction

  task automatic need_two_channels();
    if (Cfg.DramChannels != 2) fail($sformatf("needs two DRAM channels, the build has %0d", Cfg.DramChannels));
  endtask

  // random requests with at most depth of them queued or outstanding at the host port
  task automatic chan_traffic(int count, bit [26:0] base, int granules, int ids, int write_pct, int depth);
    int style[bit [26:0]];
    for (int i = 0; i < count; i++) begin
      bit [26:0] g;
      int l;
      bit [7:0] id;
      while (pending() >= depth) @(posedge clk);
      g = base + 27'(rnd() % granules);
      l = rnd() % 16;
      id = ids <= 1 ? 8'h0 : 8'(rnd() % ids);
      if (!style.exists(g) || chance(5)) style[g] = rnd() % 4;
      if (chance(write_pct)) wr_line(g, l, gen_line(style[g]), chance(60) ? '1 : rnd_strb(), id);
      else rd_line(g, l, id);
    end
  endtask

  // readies of each channel drawn afresh every period cycles
  bit chan_shake = 0;

  task automatic chan_shake_readies(int period);
    while (chan_shake) begin
      for (int c = 0; c < Cfg.DramChannels; c++) begin
        u_dram.channel_ar_ready_pct[c] = rnd_range(20, 100);
        u_dram.channel_aw_ready_pct[c] = rnd_range(20, 100);
        u_dram.channel_w_ready_pct[c] = chance(30) ? rnd_range(2, 20) : rnd_range(20, 100);
        u_dram.channel_rd_latency[c] = rnd_range(12, 80);
        u_dram.channel_wr_latency[c] = rnd_range(4, 60);
        u_dram.channel_r_hold[c] = chance(15);
        u_dram.channel_b_hold[c] = chance(15);
      end
      wait_cycles(period);
    end
    for (int c = 0; c < Cfg.DramChannels; c++) begin
      u_dram.channel_r_hold[c] = 0;
      u_dram.channel_b_hold[c] = 0;
    end
  endtask

  function automatic void chan_defaults();
    for (int c = 0; c < 2; c++) begin
      u_dram.channel_rd_latency[c] = -1;
      u_dram.channel_wr_latency[c] = -1;
      u_dram.channel_jitter[c] = -1;
      u_dram.channel_ar_ready_pct[c] = -1;
      u_dram.channel_aw_ready_pct[c] = -1;
      u_dram.channel_w_ready_pct[c] = -1;
      u_dram.channel_r_gap[c] = 0;
      u_dram.channel_r_hold[c] = 0;
      u_dram.channel_b_hold[c] = 0;
      u_dram.channel_stall_from[c] = 0;
      u_dram.channel_stall_until[c] = 0;
    end
  endfunction

  // share of channel 0 in percent
  function automatic real chan_share(int unsigned beats0, int unsigned beats1);
    if (beats0 + beats1 == 0) return 0.0;
    return 100.0 * real'(beats0) / real'(beats0 + beats1);
  endfunction

  localparam bit [11:0] ChanRegDram1RdBeats = 12'h0A8;
  localparam bit [11:0] ChanRegDram1WrBeats = 12'h0AC;

  // counters of the model and of the block start together, with the block idle
  task automatic chan_counts_clear();
    reg_wr(RegStatClear, 32'h1);
    u_dram.clear_channel_counts();
  endtask

  task automatic chan_balance(string where, output string figures);
    real rd;
    real wr;
    int unsigned rd0;
    int unsigned rd1;
    int unsigned wr0;
    int unsigned wr1;
    int unsigned stat_rd;
    int unsigned stat_wr;
    int unsigned stat_rd1;
    int unsigned stat_wr1;
    rd0 = u_dram.channel_rd_beats[0];
    rd1 = u_dram.channel_rd_beats[1];
    wr0 = u_dram.channel_wr_beats[0];
    wr1 = u_dram.channel_wr_beats[1];
    rd = chan_share(rd0, rd1);
    wr = chan_share(wr0, wr1);
    $display("BALANCE %s read_beats %0d %0d read_share0 %.1f write_beats %0d %0d write_share0 %.1f %s", where, rd0,
             rd1, rd, wr0, wr1, wr, $sformatf("data_read %0d %0d data_write %0d %0d table_read %0d %0d table_write %0d %0d",
             u_dram.channel_rd_beats_data[0], u_dram.channel_rd_beats_data[1], u_dram.channel_wr_beats_data[0],
             u_dram.channel_wr_beats_data[1], u_dram.channel_rd_beats_table[0], u_dram.channel_rd_beats_table[1],
             u_dram.channel_wr_beats_table[0], u_dram.channel_wr_beats_table[1]));

    // the statistics registers count the same beats
    stat(RegStatDramRdBeats, stat_rd);
    stat(RegStatDramWrBeats, stat_wr);
    stat(ChanRegDram1RdBeats, stat_rd1);
    stat(ChanRegDram1WrBeats, stat_wr1);
    if (stat_rd != rd0 + rd1 || stat_rd1 != rd1)
      fail($sformatf("%s: STAT_DRAM_RD_BEATS %0d and STAT_DRAM1_RD_BEATS %0d, the ports carried %0d and %0d", where,
                     stat_rd, stat_rd1, rd0 + rd1, rd1));
    if (stat_wr != wr0 + wr1 || stat_wr1 != wr1)
      fail($sformatf("%s: STAT_DRAM_WR_BEATS %0d and STAT_DRAM1_WR_BEATS %0d, the ports carried %0d and %0d", where,
                     stat_wr, stat_wr1, wr0 + wr1, wr1));

    if (rd0 + rd1 == 0 || wr0 + wr1 == 0)
      fail($sformatf("%s: %0d read and %0d write beats, nothing to balance", where, rd0 + rd1, wr0 + wr1));
    if (rd < 45.0 || rd > 55.0)
      fail($sformatf("%s: channel 0 carries %.1f%% of %0d read beats, bounds 45%% to 55%%", where, rd, rd0 + rd1));
    if (wr < 45.0 || wr > 55.0)
      fail($sformatf("%s: channel 0 carries %.1f%% of %0d write beats, bounds 45%% to 55%%", where, wr, wr0 + wr1));
    figures = $sformatf("read %0d/%0d (%.1f%%) write %0d/%0d (%.1f%%)", rd0, rd1, rd, wr0, wr1, wr);
  endtask

  // tests

  // The younger of two scatters on different channels gets its B first, with SLVERR. Each
  // granule's sector is known from a first flush, because a rewrite of the same size reuses it.
  task automatic test_dr16_scatter_order();
    localparam int Count = 8;
    bit [26:0] grans[$];
    bit [26:0] slow_grans[$];
    bit [26:0] fast_grans[$];
    int slow;
    int fast;
    bit [31:0] status;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [27:0] err_sector;
    bit listed;
    need_two_channels();
    watchdog = 300000;
    setup(256);
    for (int i = 0; i < 2 * Count; i++) grans.push_back(27'(32 + 3 * i));
    foreach (grans[i]) wr_granule(grans[i], gen_sparse(), 8'(i));
    drain();
    run_cmd(OpFlush);
    foreach (grans[i]) begin
      bit [127:0] entry;
      entry = read_entry(grans[i]);
      if (sectors_for(jg_fmt_e'(entry[124:123]), entry[122:112]) != 1)
        fail($sformatf("sparse granule %h takes %0d sectors", grans[i],
                       sectors_for(jg_fmt_e'(entry[124:123]), entry[122:112])));
    end

    for (slow = 0; slow < 2; slow++) begin
      int unsigned errs0;
      int unsigned overtaking0;
      fast = 1 - slow;
      slow_grans.delete();
      fast_grans.delete();
      foreach (grans[i]) begin
        if (sector_chan(first_sector(grans[i])) == slow) slow_grans.push_back(grans[i]);
        else fast_grans.push_back(grans[i]);
      end
      if (slow_grans.size() == 0 || fast_grans.size() == 0)
        fail($sformatf("the sectors of all %0d granules lie on one channel", grans.size()));

      // slow OKAY on one channel, fast SLVERR on the other, the slow granules written first
      u_dram.channel_jitter[slow] = 0;
      u_dram.channel_jitter[fast] = 0;
      u_dram.channel_wr_latency[slow] = 1500;
      u_dram.channel_wr_latency[fast] = 2;
      foreach (fast_grans[i]) u_dram.wr_err[first_sector(fast_grans[i])] = RespSlverr;
      chan_clear_wr_err_on_error = 1;
      errs0 = chan_data_wr_errs;
      overtaking0 = chan_errs_overtaking;
      for (int i = 0; i < Count; i++) begin
        if (i < slow_grans.size()) wr_granule(slow_grans[i], gen_sparse(), 8'(2 * i));
        if (i < fast_grans.size()) wr_granule(fast_grans[i], gen_sparse(), 8'(2 * i + 1));
      end
      drain();
      reg_wr(RegCmd, {29'b0, OpFlush});
      wait_mnt(400000, status[2]);
      chan_clear_wr_err_on_error = 0;
      u_dram.wr_err.delete();
      chan_defaults();
      if (chan_data_wr_errs == errs0) fail($sformatf("round %0d: no scatter on channel %0d failed", slow, fast));
      if (chan_errs_overtaking == overtaking0)
        fail($sformatf("round %0d: no failed scatter overtook an older scatter on channel %0d", slow, slow));

      // the first error names a failed sector
      reg_rd(RegErrStatus, status);
      reg_rd(RegErrAddrLo, lo);
      reg_rd(RegErrAddrHi, hi);
      err_sector = {hi[3:0], lo[31:8]};
      if (status[3:0] != 4'd4) fail($sformatf("round %0d: ERR_STATUS.CODE %0d, expected 4", slow, status[3:0]));
      listed = 0;
      foreach (chan_err_sectors[i]) if (chan_err_sectors[i] == err_sector) listed = 1;
      if (!listed) fail($sformatf("round %0d: ERR_ADDR %h names no failed sector", slow, {hi[4:0], lo}));
      reg_wr(RegErrStatus, 32'h8000_000f);

      // reads from chip, then from DRAM once everything is written again
      foreach (grans[i]) rd_granule(grans[i], 8'(i));
      drain(200000, "reads after the failed scatter");
      run_cmd(OpFlush);
      run_cmd(OpInvalidate);
      foreach (grans[i]) rd_granule(grans[i], 8'(i + 16));
      flush_and_check($sformatf("round %0d", slow));
    end

    // every failed sector was written again with OKAY, or its granule moved
    foreach (chan_err_sectors[i]) begin
      bit again;
      bit held;
      again = 0;
      foreach (chan_ok_after_err[j]) if (chan_ok_after_err[j] == chan_err_sectors[i]) again = 1;
      held = 0;
      foreach (grans[g]) if (first_sector(grans[g]) == chan_err_sectors[i]) held = 1;
      if (held && !again) fail($sformatf("sector %h failed and was never written again", chan_err_sectors[i]));
    end
    chan_pass($sformatf("%0d scatter errors, %0d of them ahead of an older scatter on the other channel",
                   chan_data_wr_errs, chan_errs_overtaking));
  endtask

  // independent random readies, latencies and response holds on each channel, with FLUSH
  // commands between the requests so that table lines of both channels are written under them
  task automatic test_dr17_wready();
    int granules;
    need_two_channels();
    watchdog = 1500000;
    granules = Cfg.TagSets == 512 ? 384 : 96;
    setup(1024);

    // FLUSH writes table lines of both channels while one channel takes no W beat. Isolation of
    // the channels is not required, so the other channel's progress is only reported.
    for (int held = 0; held < 2; held++) begin
      bit [31:0] status;
      int unsigned beats0;
      for (int g = 0; g < 64; g++) wr_line(27'(g * 5), g % 16, gen_line(1 + g % 3), '1, 8'(g));
      drain();
      beats0 = u_dram.channel_wr_beats[1 - held];
      u_dram.channel_w_ready_pct[held] = 0;
      reg_wr(RegCmd, {29'b0, OpFlush});
      wait_cycles(3000);
      $display("%0d write beats on channel %0d while channel %0d held W", u_dram.channel_wr_beats[1 - held] - beats0,
               1 - held, held);
      u_dram.channel_w_ready_pct[held] = -1;
      wait_mnt(400000, status[2]);
      if (status[2]) fail("FLUSH ended with MNT_ERR");
    end
    run_cmd(OpInvalidate);
    for (int g = 0; g < 64; g++) rd_line(27'(g * 5), g % 16, 8'(g));
    drain(100000, "reads after FLUSH with W held");

    // random readies and latencies on each channel
    host_backpressure(90);
    chan_shake = 1;
    fork
      chan_shake_readies(700);
    join_none
    for (int round = 0; round < 4; round++) begin
      fork
        random_traffic(1000, 0, granules, 64, 60);
        begin
          wait_cycles(rnd_range(500, 3000));
          run_cmd(OpFlush);
        end
      join
    end
    random_traffic(1000, 0, granules, 1, 50);
    drain(1000000);
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);
    for (int g = 0; g < granules; g += 5) rd_line(27'(g), rnd() % 16, 8'(g));
    drain(1000000);
    chan_shake = 0;
    wait_cycles(800);
    chan_defaults();
    host_backpressure(100);
    flush_and_check("final");
    chan_pass($sformatf("reads %0d writes %0d, both channels writing in %0d cycles", rd_done, wr_done,
                   u_dram.w_both_cycles));
  endtask

  // the bound of one transaction, as for a write that waits for one write-back
  function automatic int stall_bound();
    return 2 * (110 + 128 + 16 + 2 * (u_dram.rd_latency + u_dram.jitter) + 3 * (u_dram.wr_latency + u_dram.jitter));
  endfunction

  task automatic test_dr18_stall();
    localparam int Depth = 8;
    localparam int Stall = 6000;
    int granules;
    int stalled;
    longint worst;
    int bound;
    need_two_channels();
    watchdog = 1000000;
    granules = Cfg.TagSets == 512 ? 512 : 128;
    setup(1024);
    dram_backpressure(90, 24, 8);
    bound = stall_bound();
    worst = 0;
    stalled = int'(rnd() % 2);
    for (int round = 0; round < 2; round++) begin
      longint stall_end;
      int backlog_bound;
      rd_rec reads[$];
      wr_rec writes[$];
      if (round == 1) stalled = 1 - stalled;
      fork
        chan_traffic(2500, 0, granules, 64, 50, Depth);
        begin
          wait_cycles(rnd_range(1000, 3000));
          u_dram.channel_stall_from[stalled] = u_dram.cycle;
          u_dram.channel_stall_until[stalled] = u_dram.cycle + Stall;
          wait_cycles(Stall);
          stall_end = cycle;
          reads = rd_out;
          writes = b_out;
          if (reads.size() + writes.size() == 0)
            fail($sformatf("no transaction open at the end of the stall of channel %0d", stalled));

          // B responses leave in AW order and R beats of one ID in AR order, so the backlog is
          // allowed the bound once for each transaction in it
          backlog_bound = (reads.size() + writes.size()) * bound;
          $display("stall of channel %0d ends with %0d reads and %0d writes open, bound %0d cycles", stalled,
                   reads.size(), writes.size(), backlog_bound);
          while (reads.size() + writes.size() > 0) begin
            @(posedge clk);
            for (int i = reads.size() - 1; i >= 0; i--) begin
              bit open;
              open = 0;
              foreach (rd_out[k]) if (rd_out[k] == reads[i]) open = 1;
              if (!open) reads.delete(i);
            end
            for (int i = writes.size() - 1; i >= 0; i--) begin
              bit open;
              open = 0;
              foreach (b_out[k]) if (b_out[k] == writes[i]) open = 1;
              if (!open) writes.delete(i);
            end
            if (cycle - stall_end > worst) worst = cycle - stall_end;
            if (cycle - stall_end > backlog_bound)
              fail($sformatf("%0d reads and %0d writes open when the stall of channel %0d ended, after %0d cycles",
                             reads.size(), writes.size(), stalled, backlog_bound));
          end
        end
      join
      drain(400000, "traffic after the stall");
    end
    flush_and_check("final");
    chan_pass($sformatf("stalls of %0d cycles, open transactions done %0d cycles after the stall, %0d for each", Stall,
                        worst, bound));
  endtask

  // Fills wait on a stalled channel while reads of buffer-resident granules, on other IDs,
  // complete. Sparse granules take one sector, so each fill needs the stalled channel.
  task automatic test_dr18_buffer_hits();
    localparam int Stall = 5000;
    bit [26:0] stored[$];
    bit [26:0] waiting[$];
    bit [26:0] resident[$];
    int stalled;
    longint stall_start;
    longint stall_end;
    longint worst;
    int hits;
    need_two_channels();
    watchdog = 200000;
    setup(512);
    for (int i = 0; i < 24; i++) stored.push_back(27'(64 + 5 * i));
    store_in_dram(stored, KindZero);
    stalled = sector_chan(first_sector(stored[0]));
    foreach (stored[i])
      if (waiting.size() < 3 && sector_chan(first_sector(stored[i])) == stalled) waiting.push_back(stored[i]);
    if (waiting.size() < 3) fail($sformatf("only %0d stored granules lie on channel %0d", waiting.size(), stalled));

    // resident granules: four written by the host, two filled by reads
    for (int i = 0; i < 4; i++) begin
      resident.push_back(27'(300 + i));
      wr_granule(27'(300 + i), gen_granule(KindText), 8'h30);
    end
    foreach (stored[i]) begin
      bit wait_on;
      wait_on = 0;
      foreach (waiting[j]) if (waiting[j] == stored[i]) wait_on = 1;
      if (!wait_on && resident.size() < 6) begin
        resident.push_back(stored[i]);
        rd_granule(stored[i], 8'h31);
      end
    end
    drain();

    // fills on the stalled channel, then reads of resident granules on other IDs
    stall_start = cycle;
    u_dram.channel_stall_from[stalled] = u_dram.cycle;
    u_dram.channel_stall_until[stalled] = u_dram.cycle + Stall;
    foreach (waiting[i]) rd_line(waiting[i], 5, 8'(1 + i));
    wait_cycles(300);
    if (rd_out.size() < waiting.size())
      fail($sformatf("only %0d of %0d reads of granules on the stalled channel still open", rd_out.size(),
                     waiting.size()));
    worst = 0;
    hits = 0;
    foreach (resident[i]) begin
      for (int l = 0; l < 16; l += 3) begin
        int unsigned done0;
        longint start;
        done0 = rd_done;
        start = cycle;
        rd_line(resident[i], l, 8'(16 + 4 * i + l % 4));
        while (rd_done == done0) begin
          @(posedge clk);
          if (cycle - stall_start >= Stall)
            fail($sformatf("read of resident granule %h line %0d not answered during the stall", resident[i], l));
        end
        if (cycle - start > worst) worst = cycle - start;
        hits++;
      end
    end
    stall_end = stall_start + Stall;
    if (rd_out.size() != waiting.size())
      fail($sformatf("%0d reads open at the end of the resident reads, expected the %0d on the stalled channel",
                     rd_out.size(), waiting.size()));
    while (cycle < stall_end) @(posedge clk);
    drain(stall_bound(), "reads of the stalled channel after the stall");
    flush_and_check("final");
    chan_pass($sformatf("%0d resident reads during the stall, worst %0d cycles", hits, worst));
  endtask

  // RAW granules placed in DRAM, read with 64 in flight while each channel returns at most one
  // R beat every four cycles. The rate is compared between builds from the printed lines.
  task automatic test_dr19_bw_compare(int latency);
    localparam int Granules = 192;
    localparam bit [26:0] Base = 27'h1_0000;
    bit [27:0] place;
    int unsigned data0;
    int unsigned beats0;
    real rate;
    watchdog = 200000;
    void'($value$plusargs("dram_rd_latency=%d", latency));
    setup(64);
    dram_backpressure(100, latency, 8);
    place = cfg_data_last + 1 - 28'(4 * Granules);
    for (int g = 0; g < Granules; g++) begin
      granule_t value;
      value = gen_granule(KindRandom);
      for (int l = 0; l < 16; l++)
        u_dram.write_beat({place + 28'(4 * g + l / 4), 8'b0} + 36'(64 * (l % 4)), value[512*l+:512]);
      write_entry(Base + 27'(g), make_entry(2'd3, 1024, place + 28'(4 * g)));
      for (int l = 0; l < 16; l++) ref_line[{Base + 27'(g), 4'(l)}] = value[512*l+:512];
    end
    for (int c = 0; c < Cfg.DramChannels; c++) u_dram.channel_r_gap[c] = 4;
    u_dram.clear_channel_counts();
    data0 = u_dram.rd_beats_data;
    beats0 = r_beats;
    first_r_cycle = -1;
    for (int g = 0; g < Granules; g++)
      for (int l = 0; l < 16; l++) rd_line(Base + 27'(g), l, 8'((16 * g + l) % 64));
    drain(1000000, "stream");
    rate = real'(r_beats - beats0) / real'(last_r_cycle - first_r_cycle + 1);
    if (r_beats - beats0 != 16 * Granules)
      fail($sformatf("%0d R beats for %0d reads", r_beats - beats0, 16 * Granules));
    if (u_dram.rd_beats_data - data0 < 16 * Granules)
      fail($sformatf("%0d data beats read from DRAM for %0d RAW granules", u_dram.rd_beats_data - data0, Granules));
    if (rd_out_max < 64) fail($sformatf("at most %0d reads in flight", rd_out_max));
    $display("DR19 channels %0d seed %0d latency %0d r_gap 4 granules %0d beats %0d cycles %0d rate %.4f %s",
             Cfg.DramChannels, seed, latency, Granules, r_beats - beats0, last_r_cycle - first_r_cycle + 1, rate,
             $sformatf("dram_reads_open_max %0d %0d r_both_cycles %0d", u_dram.channel_rd_outstanding_max[0],
                       u_dram.channel_rd_outstanding_max[1], u_dram.r_both_cycles));
    chan_pass($sformatf("channels %0d latency %0d rate %.4f", Cfg.DramChannels, latency, rate));
  endtask

  task automatic test_balance_corpus();
    granule_t corpus[$];
    string classes[$];
    string figures;
    need_two_channels();
    load_corpus(corpus, classes);
    if (corpus.size() == 0) fail("corpus is empty");
    watchdog = 400000;
    setup(1024);
    chan_counts_clear();
    foreach (corpus[i]) wr_granule(27'(i), corpus[i], 8'(i));
    drain();
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);
    foreach (corpus[i]) rd_granule(27'(i), 8'(i));
    drain(2000000, "corpus read back");
    chan_balance("corpus", figures);
    flush_and_check("corpus");
    chan_pass($sformatf("granules %0d %s", corpus.size(), figures));
  endtask

  // granules spread over thousands, so that many table sectors are touched
  task automatic test_balance_random();
    int span;
    string figures;
    bit [26:0] written[$];
    need_two_channels();
    watchdog = 1500000;
    span = Cfg.TagSets == 512 ? 8192 : 2048;
    setup(span);
    dram_backpressure(90, 24, 8);
    chan_counts_clear();
    for (int i = 0; i < 2500; i++) begin
      bit [26:0] g;
      g = 27'(rnd() % span);
      written.push_back(g);
      wr_line(g, rnd() % 16, gen_line(1 + rnd() % 3), '1, 8'(i));
      if (chance(40)) rd_line(27'(rnd() % span), rnd() % 16, 8'(i + 1));
      while (aw_todo.size() + ar_todo.size() > 200) @(posedge clk);
    end
    drain(2000000, "spread writes");
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);
    for (int i = 0; i < written.size(); i += 2) begin
      rd_line(written[i], rnd() % 16, 8'(i));
      while (ar_todo.size() > 200) @(posedge clk);
    end
    drain(2000000, "spread reads");
    chan_balance("random", figures);
    begin
      bit sectors[bit [26:0]];
      foreach (written[i]) sectors[written[i] >> 4] = 1;
      figures = $sformatf("%s table sectors %0d", figures, sectors.num());
    end
    flush_and_check("random");
    chan_pass($sformatf("span %0d %s", span, figures));
  endtask

  // The table line of a trivial granule is written by FLUSH and read once it has left the table
  // cache. Bursts are matched by their port address, so a line sent to the wrong channel shows up
  // there at the same local address. The line that shares it (granule g ^ 16) stays untouched.
  task automatic test_chan_table_line();
    bit [26:0] grans[2];
    need_two_channels();
    watchdog = 300000;
    grans[0] = 27'd40;
    grans[1] = 27'd24;
    table_setup(grans[0]);
    for (int k = 1; k <= TableConflicts; k++) format_range(table_conflict(grans[1], k) & ~27'h3, 4);
    if (map_channel({table_line(grans[0]), 6'b0}) == map_channel({table_line(grans[1]), 6'b0}))
      fail("both granules have their table lines on one channel");
    foreach (grans[i]) begin
      bit [35:0] line;
      int c;
      line = {table_line(grans[i]), 6'b0};
      c = map_channel(line);
      chan_watch_local = map_local(line);
      chan_watch_rd = '{0, 0};
      chan_watch_wr = '{0, 0};
      wr_granule(grans[i], gen_granule(KindTrivial), 8'(i));
      drain();
      run_cmd(OpFlush);
      if (read_entry(grans[i]) == 0) fail($sformatf("FLUSH left no entry of granule %h in DRAM", grans[i]));
      run_cmd(OpInvalidate);
      push_table_line(grans[i], 8'h20);
      drain(100000, "conflicting table lines");
      rd_granule(grans[i], 8'h22);
      drain(100000, "read of the granule");
      $display("table line %h of granule %h: channel %0d local %h, reads %0d/%0d writes %0d/%0d", line, grans[i], c,
               map_local(line), chan_watch_rd[0], chan_watch_rd[1], chan_watch_wr[0], chan_watch_wr[1]);
      if (chan_watch_wr[c] == 0) fail($sformatf("no write of table line %h on channel %0d", line, c));
      if (chan_watch_rd[c] == 0) fail($sformatf("no read of table line %h on channel %0d", line, c));
      if (chan_watch_wr[1-c] != 0 || chan_watch_rd[1-c] != 0)
        fail($sformatf("local address %h of table line %h seen on channel %0d", map_local(line), line, 1 - c));
    end
    chan_watch_local = '1;
    flush_and_check("final");
    chan_pass("");
  endtask

  // one burst of a gather split across the channels fails, and only that fill fails with it
  task automatic test_chan_gather_split_err();
    bit [26:0] grans[$];
    bit [26:0] failing[$];
    bit [26:0] healthy[$];
    bit [27:0] bad[$];
    bit [31:0] status;
    bit [31:0] lo;
    bit [31:0] hi;
    need_two_channels();
    watchdog = 200000;
    setup(256);
    for (int i = 0; i < 10; i++) grans.push_back(27'(16 + 3 * i));
    store_in_dram(grans, KindRandom);

    // one granule whose failing sector is on channel 0, one on channel 1
    foreach (grans[i]) begin
      bit [127:0] entry;
      int on[2];
      entry = read_entry(grans[i]);
      if (entry[124:123] != 2'd3) fail($sformatf("random granule %h stored as format %0d", grans[i], entry[124:123]));
      on = '{0, 0};
      for (int k = 0; k < 4; k++) on[sector_chan(entry[28*k+:28])]++;
      if (on[0] > 0 && on[1] > 0 && failing.size() < 2) begin
        for (int k = 0; k < 4; k++) begin
          if (sector_chan(entry[28*k+:28]) == failing.size()) begin
            bad.push_back(entry[28*k+:28]);
            break;
          end
        end
        failing.push_back(grans[i]);
      end else begin
        healthy.push_back(grans[i]);
      end
    end
    if (failing.size() < 2) fail($sformatf("only %0d granules split across both channels", failing.size()));

    foreach (bad[i]) u_dram.rd_err[bad[i]] = RespSlverr;
    foreach (failing[i]) poisoned[failing[i]] = 1;
    for (int l = 0; l < 16; l++) begin
      foreach (failing[i]) rd_line(failing[i], l, 8'(i));
      foreach (healthy[i]) rd_line(healthy[i], l, 8'(8 + i));
    end
    drain(100000, "reads beside the failed gathers");
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, lo);
    reg_rd(RegErrAddrHi, hi);
    if (status[3:0] != 4'd1) fail($sformatf("ERR_STATUS.CODE %0d, expected 1", status[3:0]));
    if ({hi[4:0], lo} != {failing[0], 10'b0} && {hi[4:0], lo} != {failing[1], 10'b0})
      fail($sformatf("ERR_ADDR %h names neither failed granule", {hi[4:0], lo}));
    reg_wr(RegErrStatus, 32'h8000_000f);

    // the granules read back once DRAM answers again
    u_dram.rd_err.delete();
    foreach (failing[i]) poisoned.delete(failing[i]);
    foreach (grans[i]) rd_granule(grans[i], 8'(i));
    drain(100000, "reads after the error");
    flush_and_check("final");
    chan_pass("");
  endtask

  // reset while both channels have bursts open, requests in the first cycle after it, then traffic
  task automatic test_chan_reset_busy();
    longint release_cycle;
    longint start;
    int unsigned reads0;
    int unsigned writes0;
    need_two_channels();
    watchdog = 600000;
    for (int round = 0; round < 3; round++) begin
      setup(512);
      dram_backpressure(80, 60, 20);
      host_backpressure(90);
      fork
        random_traffic(3000, 0, 256, 32, 60);
      join_none
      wait_cycles(rnd_range(300, 1500));

      // a FLUSH puts writes on the ports as well
      if (round != 0) reg_wr(RegCmd, {29'b0, OpFlush});
      start = cycle;
      while (!(chan_reads_open(0) + chan_writes_open(0) > 0 && chan_reads_open(1) + chan_writes_open(1) > 0 &&
               (round == 0 || chan_writes_open(0) + chan_writes_open(1) > 0))) begin
        @(posedge clk);
        if (cycle - start > 50000) fail("the two channels never had bursts open together");
      end
      $display("reset with %0d/%0d reads and %0d/%0d writes open on the channels", chan_reads_open(0),
               chan_reads_open(1), chan_writes_open(0), chan_writes_open(1));

      // requests shown through reset, so that they are taken in the first cycle after it
      #3 rst_n = 0;
      disable fork;
      drive_in_reset = 1;
      @(posedge clk);
      bfm_abort(0);
      rd_line(9, 0, 8'h3);
      wr_line(9, 1, gen_line(3), '1, 8'h4);
      repeat (8) @(posedge clk);
      rst_n <= 1;
      model_enable = 0;
      release_cycle = cycle;
      reads0 = u_dram.rd_beats;
      writes0 = u_dram.wr_beats;
      @(posedge clk);
      drive_in_reset = 0;
      drain(20000, "requests at reset release");
      $display("AR taken %0d and AW %0d cycles after reset release", last_ar_cycle - release_cycle,
               last_aw_cycle - release_cycle);
      if (u_dram.rd_beats != reads0 || u_dram.wr_beats != writes0)
        fail($sformatf("%0d read and %0d write beats on the DRAM ports after reset with CTRL.ENABLE 0",
                       u_dram.rd_beats - reads0, u_dram.wr_beats - writes0));
      check_reset_values();
      chan_defaults();
      host_backpressure(100);
    end
    setup(512);
    dram_backpressure(80, 30, 20);
    random_traffic(1500, 0, 128, 32);
    flush_and_check("after resets");
    chan_pass("");
  endtask

  task automatic run_chan_test(string bare, output bit found);
    found = 1'b1;
    case (bare)
      "dr16_scatter_order": begin
        do_reset();
        fork test_dr16_scatter_order(); join
      end
      "dr17_wready": begin
        do_reset();
        fork test_dr17_wready(); join
      end
      "dr18_stall": begin
        do_reset();
        fork test_dr18_stall(); join
      end
      "dr18_buffer_hits": begin
        do_reset();
        fork test_dr18_buffer_hits(); join
      end
      "dr19_bw_compare": begin
        do_reset();
        fork test_dr19_bw_compare(24); join
      end
      "dr19_bw_compare_lat100": begin
        do_reset();
        fork test_dr19_bw_compare(100); join
      end
      "balance_corpus": begin
        do_reset();
        fork test_balance_corpus(); join
      end
      "balance_random": begin
        do_reset();
        fork test_balance_random(); join
      end
      "chan_table_line": begin
        do_reset();
        fork test_chan_table_line(); join
      end
      "chan_gather_split_err": begin
        do_reset();
        fork test_chan_gather_split_err(); join
      end
      "chan_reset_busy": begin
        do_reset();
        fork test_chan_reset_busy(); join
      end
      default: found = 1'b0;
    endcase
  endtask
