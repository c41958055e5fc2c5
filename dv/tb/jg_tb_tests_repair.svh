  // requests to granules under ZERO, with what each returned
  bit race_granule[bit [26:0]];
  line_t race_base[bit [32:0]];
  rd_rec race_reads[$];
  wr_rec race_writes[$];
  line_t race_rdata[int unsigned];
  bit [1:0] race_rresp[int unsigned];
  longint race_r_at[int unsigned];
  longint race_b_at[int unsigned];
  longint race_cmd_at = 0;
  longint race_idle_at = 0;

  // taken at the falling edge, so that the read is still outstanding and the edge is the next one
  always @(negedge clk) begin
    if (rst_n && race_granule.size() != 0) begin
      if (s_rvalid && s_rready) begin
        foreach (rd_out[i]) begin
          if (rd_out[i].id == s_rid) begin
            if (race_granule.exists(rd_out[i].addr[36:10])) begin
              race_rdata[rd_out[i].idx] = s_rdata;
              race_rresp[rd_out[i].idx] = s_rresp;
              race_r_at[rd_out[i].idx] = cycle + 1;
            end
            break;
          end
        end
      end
      if (s_bvalid && s_bready && b_out.size() != 0) race_b_at[b_out[0].idx] = cycle + 1;
    end
  end

  function automatic void race_track(bit [26:0] g);
    race_granule[g] = 1;
    unknown_g[g] = 1;
    for (int l = 0; l < 16; l++) race_base[{g, 4'(l)}] = ref_get({g, 4'(l)});
  endfunction

  function automatic void race_read(bit [26:0] g, int l, bit [7:0] id);
    rd_line(g, l, id);
    race_reads.push_back(ar_todo[$]);
  endfunction

  function automatic void race_write(bit [26:0] g, int l, line_t data, bit [63:0] strb, bit [7:0] id);
    race_writes.push_back(wr_line_rec(g, l, data, strb, id));
  endfunction

  function automatic line_t merge(line_t value, line_t data, bit [63:0] strb);
    for (int b = 0; b < 64; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // one request of a line under ZERO, with at twice its handshake cycle, plus one for a write
  typedef struct {
    longint at;
    bit is_write;
    bit [7:0] id;
    line_t data;
    bit [63:0] strb;
    bit [1:0] resp;
    longint done;
  } race_req_t;

  // The requests of a line are taken in handshake order, AR before AW in one cycle, and its writes
  // cut its reads into runs. The zero falls in one run. Every request ahead of that run and every
  // write up to it is before the zero, and every later request is after it. A read of the run
  // itself may be on either side, except that a read after the zero puts after it every later read
  // of its ID and every read accepted in or after the cycle of its R. A request answered by the
  // cycle of the CMD write is before the zero, and one accepted after MNT_BUSY was seen low is
  // after it. A read before the zero returns the line as the writes ahead of it left it, and one
  // after it returns zero with the writes between merged in.
  function automatic bit race_explain(race_req_t reqs[$], line_t base, longint cmd_at, longint idle_at,
                                      output line_t result);
    race_req_t seq[$];
    int run[$];
    int writes;
    seq = reqs;
    seq.sort() with (item.at);
    writes = 0;
    foreach (seq[k]) begin
      run.push_back(writes);
      if (seq[k].is_write) writes++;
    end
    result = '0;

    for (int r = 0; r <= writes; r++) begin
      int members[$];
      bit late[$];
      bit ok;
      bit zeroed;
      line_t earlier;
      line_t value;
      ok = 1;
      zeroed = 0;
      value = base;
      earlier = base;

      // the runs and writes on either side
      foreach (seq[k]) begin
        if (run[k] < r) begin
          if (seq[k].at / 2 > idle_at) ok = 0;
          if (seq[k].is_write) value = merge(value, seq[k].data, seq[k].strb);
          else if (seq[k].resp != RespOkay || seq[k].data != value) ok = 0;
        end else if (run[k] == r && !seq[k].is_write) begin
          earlier = value;
          members.push_back(k);
        end else begin
          if (!zeroed) value = '0;
          zeroed = 1;
          if (seq[k].done <= cmd_at) ok = 0;
          if (seq[k].is_write) value = merge(value, seq[k].data, seq[k].strb);
          else if (seq[k].resp != RespOkay || seq[k].data != value) ok = 0;
        end
      end
      if (!zeroed) value = '0;

      // the fewest reads of the run after the zero, in AR order
      foreach (members[m]) begin
        race_req_t q;
        q = seq[members[m]];
        late.push_back(!(q.resp == RespOkay && q.data == earlier && q.at / 2 <= idle_at));
      end
      foreach (members[i]) begin
        for (int j = i + 1; j < members.size() && late[i]; j++)
          if (seq[members[j]].id == seq[members[i]].id || seq[members[j]].at / 2 >= seq[members[i]].done)
            late[j] = 1;
      end
      foreach (members[m]) begin
        race_req_t q;
        q = seq[members[m]];
        if (late[m] && !(q.resp == RespOkay && q.data == '0 && q.done > cmd_at)) ok = 0;
      end
      if (ok) begin
        result = value;
        return 1;
      end
    end
    return 0;
  endfunction

  // the recorded requests of one line, with the value they leave, or a description when none fits
  function automatic line_t race_check_line(bit [32:0] key, output bit ok, output string text);
    race_req_t reqs[$];
    line_t result;
    foreach (race_reads[i]) begin
      race_req_t q;
      if (race_reads[i].addr[36:6] != key) continue;
      if (!race_rdata.exists(race_reads[i].idx))
        fail($sformatf("read %0d of line %h has no recorded answer", race_reads[i].idx, key));
      q.at = 2 * race_reads[i].ar_cycle;
      q.is_write = 0;
      q.id = race_reads[i].id;
      q.data = race_rdata[race_reads[i].idx];
      q.strb = '0;
      q.resp = race_rresp[race_reads[i].idx];
      q.done = race_r_at[race_reads[i].idx];
      reqs.push_back(q);
    end
    foreach (race_writes[i]) begin
      race_req_t q;
      if (race_writes[i].addr[36:6] != key) continue;
      if (!race_b_at.exists(race_writes[i].idx))
        fail($sformatf("write %0d of line %h has no recorded B", race_writes[i].idx, key));
      q.at = 2 * race_writes[i].aw_cycle + 1;
      q.is_write = 1;
      q.id = race_writes[i].id;
      q.data = race_writes[i].data;
      q.strb = race_writes[i].strb;
      q.resp = RespOkay;
      q.done = race_b_at[race_writes[i].idx];
      reqs.push_back(q);
    end
    ok = race_explain(reqs, race_base[key], race_cmd_at, race_idle_at, result);
    text = "";
    if (!ok) begin
      reqs.sort() with (item.at);
      text = $sformatf("line %h: no point of the ZERO (CMD at %0d, MNT_BUSY seen low at %0d) explains its requests",
                       {key, 6'b0}, race_cmd_at, race_idle_at);
      foreach (reqs[k]) begin
        string what;
        what = reqs[k].resp != RespOkay ? "" : reqs[k].data == '0 ? "zero" :
               reqs[k].data == race_base[key] ? "old contents" : "other data";
        foreach (reqs[j]) if (what == "other data" && reqs[j].is_write && reqs[j].data == reqs[k].data) what = "written data";
        if (reqs[k].is_write)
          text = {text, $sformatf(" | W id %0h at %0d B at %0d", reqs[k].id, reqs[k].at / 2, reqs[k].done)};
        else
          text = {text, $sformatf(" | R id %0h at %0d R at %0d resp %0d %s", reqs[k].id, reqs[k].at / 2,
                                  reqs[k].done, reqs[k].resp, what)};
      end
    end
    return result;
  endfunction

  // Every line of the tracked granules. The model takes the values they settled on, and a granule
  // with a line that no point explains stays unknown until the test zeroes it again.
  function automatic int race_settle(output string first);
    int faults;
    faults = 0;
    first = "";
    foreach (race_granule[g]) begin
      bit good;
      good = 1;
      for (int l = 0; l < 16; l++) begin
        bit ok;
        string text;
        line_t value;
        value = race_check_line({g, 4'(l)}, ok, text);
        if (ok) begin
          ref_line[{g, 4'(l)}] = value;
        end else begin
          if (faults == 0) first = text;
          faults++;
          good = 0;
        end
      end
      if (good) unknown_g.delete(g);
      if (poisoned.exists(g)) poisoned.delete(g);
    end
    race_granule.delete();
    race_base.delete();
    race_reads.delete();
    race_writes.delete();
    race_rdata.delete();
    race_rresp.delete();
    race_r_at.delete();
    race_b_at.delete();
    return faults;
  endfunction

  function automatic void race_finish();
    string text;
    if (race_settle(text) != 0) fail(text);
  endfunction

  // hand-made records of one line with known verdicts, the CMD write at 100 and MNT_BUSY low at 300
  function automatic race_req_t race_req(bit is_write, bit [7:0] id, longint at, longint done, line_t data);
    race_req_t q;
    q.at = 2 * at + longint'(is_write);
    q.is_write = is_write;
    q.id = id;
    q.data = data;
    q.strb = '1;
    q.resp = RespOkay;
    q.done = done;
    return q;
  endfunction

  function automatic void race_expect(string name, race_req_t reqs[$], line_t base, bit want);
    line_t result;
    if (race_explain(reqs, base, 100, 300, result) != want)
      fail($sformatf("line checker %s %s", want ? "refuses" : "accepts", name));
  endfunction

  function automatic void race_self_check();
    line_t old_value;
    line_t new_value;
    old_value = {16{32'h5a5a_0001}};
    new_value = {16{32'h0bad_cafe}};
    race_expect("zero and then old contents on two IDs outstanding together",
                {race_req(0, 1, 110, 140, '0), race_req(0, 2, 115, 130, old_value)}, old_value, 1);
    race_expect("old contents and then zero on one ID",
                {race_req(0, 1, 110, 140, old_value), race_req(0, 1, 115, 141, '0)}, old_value, 1);
    race_expect("zero and then old contents on one ID",
                {race_req(0, 1, 110, 140, '0), race_req(0, 1, 115, 141, old_value)}, old_value, 0);
    race_expect("old contents for a read accepted in the cycle of a zero R",
                {race_req(0, 1, 110, 140, '0), race_req(0, 2, 140, 160, old_value)}, old_value, 0);
    race_expect("old contents for a read accepted in the cycle before a zero R",
                {race_req(0, 1, 110, 140, '0), race_req(0, 2, 139, 160, old_value)}, old_value, 1);
    race_expect("old contents behind a zero R and a same-ID read",
                {race_req(0, 1, 110, 140, '0), race_req(0, 1, 112, 150, '0), race_req(0, 3, 120, 130, old_value),
                 race_req(0, 1, 145, 170, old_value)}, old_value, 0);
    race_expect("old contents after a write that follows a zero read",
                {race_req(0, 1, 110, 150, '0), race_req(1, 0, 120, 130, new_value),
                 race_req(0, 2, 125, 150, old_value)}, old_value, 0);
    race_expect("the written data after a write that follows a zero read",
                {race_req(0, 1, 110, 150, '0), race_req(1, 0, 120, 130, new_value),
                 race_req(0, 2, 125, 150, new_value)}, old_value, 1);
    race_expect("zero for a read answered by the CMD write",
                {race_req(0, 1, 90, 100, '0)}, old_value, 0);
    race_expect("old contents for a read accepted after MNT_BUSY was seen low",
                {race_req(0, 1, 301, 320, old_value)}, old_value, 0);
  endfunction

  // until the CMD write is in its access phase
  task automatic wait_cmd_access();
    do @(negedge clk); while (!(psel && penable && pwrite && paddr == RegCmd));
  endtask

  task automatic wait_dirty(int entries, int claimed, string where);
    bit [31:0] dirty;
    bit [31:0] claims;
    longint start;
    start = cycle;
    do begin
      reg_rd(RegDirtyEntries, dirty);
      reg_rd(RegClaimed, claims);
      if (cycle - start > 20000)
        fail($sformatf("%s: DIRTY_ENTRIES %0d and CLAIMED %0d, expected %0d and %0d", where, dirty, claims,
                       entries, claimed));
    end while (dirty != entries || claims != claimed);
  endtask

  // reads of zero granules far from the test data, just enough to push every entry out once
  task automatic push_out_buffer();
    for (int i = 0; i < Cfg.GbufEntries + 2; i++) rd_line(evict_base + 27'(i), 0, 8'(i));
    evict_base += 27'(Cfg.GbufEntries + 2);
    drain(100000, "reads of other granules");
  endtask

  // g stored as LZ4, with a newer version of its even lines in a dirty tag
  task automatic dirty_tag_over_lz4(bit [26:0] g);
    bit [127:0] entry;
    wr_granule(g, gen_granule(KindText), 8'h21);
    drain();
    run_cmd(OpFlush);
    entry = read_entry(g);
    if (entry[124:123] != 2'd2) fail($sformatf("granule %h stored as format %0d, not LZ4", g, entry[124:123]));
    for (int l = 0; l < 16; l += 2) wr_line(g, l, gen_line(3), '1, 8'h22);
    drain();
    push_out_buffer();
    wait_dirty(0, 4, $sformatf("granule %h after reads of other granules", g));
  endtask

  task automatic test_zero_fill_race();
    bit mnt_err;
    bit [26:0] g;
    race_self_check();
    setup(64);
    for (int trial = 0; trial < 6; trial++) begin
      g = 27'(8 + 4 * trial + rnd() % 4);
      dirty_tag_over_lz4(g);

      // a read of line 9 and a full write of line 7, handshakes in the cycle after the CMD write
      race_track(g);
      reg_wr(RegRangeBase, 32'(g));
      reg_wr(RegRangeCount, 1);
      fork
        reg_wr(RegCmd, {29'b0, OpZero});
        begin
          wait_cmd_access();
          race_cmd_at = cycle + 1;
          repeat (trial) @(negedge clk);
          race_read(g, 9, 8'h23);
          race_write(g, 7, gen_line(3), '1, 8'h24);
        end
      join
      wait_mnt(100000, mnt_err);
      if (mnt_err) fail($sformatf("ZERO of granule %h ended with MNT_ERR", g));
      race_idle_at = cycle;
      drain();
      if (race_reads[0].ar_cycle != race_cmd_at + 1 + trial || race_writes[0].aw_cycle != race_cmd_at + 1 + trial)
        $display("trial %0d: AR at %0d and AW at %0d, CMD write at %0d", trial, race_reads[0].ar_cycle,
                 race_writes[0].aw_cycle, race_cmd_at);
      for (int l = 0; l < 16; l++) race_read(g, l, 8'h25);
      drain();
      race_finish();
      for (int l = 0; l < 16; l++)
        if (l != 7 && ref_get({g, 4'(l)}) != '0) fail($sformatf("granule %h line %0d not zero after ZERO", g, l));
    end
    flush_and_check("after the ZERO trials");
    pass($sformatf("cfg %s, 6 trials", CfgName));
  endtask

  // random reads and writes of the zeroed range around the CMD write
  task automatic test_zero_race_random();
    localparam int Range = 8;
    localparam int Rounds = 4;
    bit mnt_err;
    bit [26:0] base;
    int requests;
    int reads;
    int writes;
    race_self_check();
    setup(128);
    requests = 0;
    for (int round = 0; round < Rounds; round++) begin
      base = 27'(16 + 16 * round);

      // stored, then newer versions in tags and in the buffer
      for (int i = 0; i < Range; i++) wr_granule(base + 27'(i), gen_granule(chance(50) ? KindText : KindSmallInt), 8'(i));
      drain();
      run_cmd(OpFlush);
      if (chance(30)) run_cmd(OpInvalidate);
      for (int i = 0; i < Range; i++)
        if (chance(60)) for (int l = 0; l < 16; l++) if (chance(40)) wr_line(base + 27'(i), l, gen_line(3), '1, 8'(i));
      drain();
      push_out_buffer();
      for (int i = 0; i < Range; i++)
        if (chance(40)) wr_line(base + 27'(i), rnd() % 16, gen_line(rnd() % 4), chance(70) ? '1 : rnd_strb(), 8'(i));
      drain();

      for (int i = 0; i < Range; i++) race_track(base + 27'(i));
      reg_wr(RegRangeBase, 32'(base));
      reg_wr(RegRangeCount, Range);
      fork
        begin
          wait_cycles(rnd_range(0, 60));
          reg_wr(RegCmd, {29'b0, OpZero});
          wait_mnt(100000, mnt_err);
          if (mnt_err) fail($sformatf("ZERO of %0d granules from %h ended with MNT_ERR", Range, base));
          race_idle_at = cycle;
        end
        begin
          wait_cmd_access();
          race_cmd_at = cycle + 1;
        end
        for (int k = 0; k < 48; k++) begin
          bit [26:0] g;
          int l;
          g = base + 27'(rnd() % Range);
          l = rnd() % 16;
          if (chance(50)) race_read(g, l, 8'(rnd() % 8));
          else race_write(g, l, gen_line(rnd() % 4), chance(70) ? '1 : rnd_strb(), 8'(8 + rnd() % 8));
          wait_cycles(rnd_range(0, 12));
        end
      join
      drain();
      for (int i = 0; i < Range; i++) for (int l = 0; l < 16; l++) race_read(base + 27'(i), l, 8'(16 + l % 4));
      drain();
      reads = 0;
      writes = 0;
      foreach (race_reads[i]) if (race_reads[i].ar_cycle < race_idle_at) reads++;
      foreach (race_writes[i]) if (race_writes[i].aw_cycle < race_idle_at) writes++;
      requests += reads + writes;
      $display("round %0d: CMD write at %0d, MNT_BUSY seen low at %0d, %0d reads and %0d writes before", round,
               race_cmd_at, race_idle_at, reads, writes);
      race_finish();
    end
    flush_and_check("after the ZERO rounds");
    pass($sformatf("cfg %s, %0d rounds, %0d requests to the ranges before MNT_BUSY was seen low", CfgName,
                   Rounds, requests));
  endtask

  // Reads of other granules and writes to four of them, on other IDs, until the flag drops. The
  // writes stay on four granules to keep the buffer under DIRTY_MAX, because a write-back would
  // hold the round's write far longer than its data lag.
  bit order_traffic = 0;

  task automatic order_traffic_run(bit [26:0] base, int granules);
    while (order_traffic) begin
      if (ar_todo.size() < 2 && chance(60)) begin
        if (chance(20))
          wr_line(base + 27'(rnd() % 4), rnd() % 16, gen_line(rnd() % 4), chance(70) ? '1 : rnd_strb(), 8'(8 + rnd() % 16));
        else
          rd_line(base + 27'(rnd() % granules), rnd() % 16, 8'(8 + rnd() % 16));
      end
      @(posedge clk);
    end
  endtask

  // reads of one line on a few IDs wait for a full write while ZERO of the granule starts
  task automatic test_zero_id_order();
    localparam int Targets = 16;
    localparam int Granules = 64;
    localparam int Rounds = 64;
    int met;
    int one_id;
    int faulty;
    string faults;
    race_self_check();
    setup(Granules);
    met = 0;
    one_id = 0;
    faulty = 0;
    faults = "";
    for (int round = 0; round < Rounds; round++) begin
      bit [26:0] g;
      int l;
      int lag;
      int delay;
      int waited;
      int written_seen;
      int zero_seen;
      bit [7:0] ids[$];
      bit [7:0] main_id;
      bit [1:0] seen[bit [7:0]];
      bit straddled;
      bit mnt_err;
      line_t data;
      wr_rec w;
      string text;
      int line_faults;
      longint b_at;

      g = 27'(round % Targets);
      l = rnd() % 16;
      lag = rnd_range(40, 60);
      delay = round % 8;
      data = gen_line(3);
      if (data == '0) data[0] = 1'b1;

      // the granule is dirty in the buffer in half the rounds
      if (chance(50)) begin
        wr_line(g, (l + 1 + rnd() % 15) % 16, gen_line(3), '1, 8'h30);
        drain();
      end

      // reads of the line on the main ID and two others, interleaved
      main_id = 8'(rnd() % 4);
      for (int k = rnd_range(3, 6); k > 0; k--) ids.push_back(main_id);
      for (int k = rnd_range(1, 3); k > 0; k--) ids.push_back(main_id + 8'd4);
      for (int k = rnd_range(1, 3); k > 0; k--) ids.push_back((main_id + 8'd1) % 4);
      for (int k = ids.size() - 1; k > 0; k--) begin
        int j;
        bit [7:0] id;
        j = rnd() % (k + 1);
        id = ids[j];
        ids[j] = ids[k];
        ids[k] = id;
      end

      race_track(g);
      reg_wr(RegRangeBase, 32'(g));
      reg_wr(RegRangeCount, 1);
      order_traffic = 1;
      fork
        order_traffic_run(27'(Targets), Granules - Targets);
      join_none
      wait_cycles(rnd_range(0, 40));

      // the write's data lags its AW, so that the reads queued behind it wait in the tracker
      w_lag = lag;
      race_write(g, l, data, '1, 8'h0);
      w = race_writes[$];
      while (w.aw_cycle == 0) @(posedge clk);
      w_lag = 0;
      fork
        foreach (ids[k]) begin
          race_read(g, l, ids[k]);
          wait_cycles(rnd_range(0, 3));
        end
        // The CMD write ends 3 to 10 cycles after W's B, where ZERO's first buffer step meets the
        // issue of the reads that waited for W.
        begin
          do @(negedge clk); while (!race_b_at.exists(w.idx));
          repeat (delay) @(negedge clk);
          reg_wr(RegCmd, {29'b0, OpZero});
          wait_mnt(100000, mnt_err);
          if (mnt_err) fail($sformatf("round %0d: ZERO of granule %h ended with MNT_ERR", round, g));
          race_idle_at = cycle;
        end
        begin
          wait_cmd_access();
          race_cmd_at = cycle + 1;
        end
      join
      order_traffic = 0;
      drain();
      for (int k = 0; k < 16; k++) race_read(g, k, 8'(k % 4));
      drain();

      // which side of the zero each read of the line fell on, by ID
      waited = 0;
      written_seen = 0;
      zero_seen = 0;
      foreach (race_reads[i]) begin
        rd_rec r;
        r = race_reads[i];
        if (r.addr[36:6] != {g, 4'(l)} || r.ar_cycle > race_idle_at) continue;
        if (r.ar_cycle < race_b_at[w.idx]) waited++;
        if (!seen.exists(r.id)) seen[r.id] = 2'b00;
        if (race_rdata[r.idx] == data) begin
          written_seen++;
          seen[r.id] |= 2'b01;
        end else if (race_rdata[r.idx] == '0) begin
          zero_seen++;
          seen[r.id] |= 2'b10;
        end
      end
      b_at = race_b_at[w.idx];
      straddled = 0;
      foreach (seen[id]) if (seen[id] == 2'b11) straddled = 1;
      if (written_seen != 0 && zero_seen != 0) met++;
      if (straddled) one_id++;

      line_faults = race_settle(text);
      if (line_faults != 0) begin
        faulty++;
        if (faulty <= 3) faults = {faults, $sformatf(" | round %0d: %s", round, text)};
        zero_range(g, 1);
        model_zero(g);
      end
      $display("round %0d: granule %h line %0d, W at %0d with B at %0d, CMD at B%s%0d, %0d reads of %0d waited, written data %0d and zero %0d, one ID on both sides: %s%s",
               round, g, l, w.aw_cycle, b_at, race_cmd_at >= b_at ? "+" : "", race_cmd_at - b_at, waited, ids.size(),
               written_seen, zero_seen, straddled ? "yes" : "no", line_faults != 0 ? ", ORDER FAULT" : "");
    end

    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds with a line that no point of the ZERO explains, %0d rounds with the zero among the reads and %0d with reads of one ID on both sides, first faults%s",
                     CfgName, faulty, Rounds, met, one_id, faults));
    if (one_id == 0)
      fail($sformatf("cfg %s: no round of %0d had reads of one ID on both sides of the zero (%0d with the zero among the reads)",
                     CfgName, Rounds, met));
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds, %0d with the zero among the reads and %0d with reads of one ID on both sides",
                   CfgName, Rounds, met, one_id));
  endtask

  // traffic on the granules outside a range, so that write-backs of the range start during its ZERO
  task automatic traffic_outside(int count, int granules, bit [26:0] base, int range);
    for (int i = 0; i < count; i++) begin
      bit [26:0] g;
      g = 27'(rnd() % (granules - range));
      if (g >= base) g += 27'(range);
      if (chance(70)) wr_line(g, rnd() % 16, gen_line(rnd() % 4), chance(50) ? '1 : rnd_strb(), 8'(rnd() % 16));
      else rd_line(g, rnd() % 16, 8'(rnd() % 16));
      if (chance(30)) @(posedge clk);
    end
  endtask

  // ZERO after random traffic, while write-backs of the range may still start
  task automatic test_zero_wb_race();
    localparam int Granules = 40;
    localparam int Rounds = 40;
    bit [26:0] base;
    int triggered;
    triggered = 0;
    setup(Granules);
    reg_wr(RegSbaLow, 7992);
    for (int round = 0; round < Rounds; round++) begin
      random_traffic(rnd_range(100, 300), 0, Granules, 16);
      drain();
      base = 27'(rnd() % (Granules - 7));
      if (round % 2 == 0) begin
        zero_range(base, 8);
      end else begin
        // One line of each granule of the range makes them the oldest dirty entries, with fills
        // still to do, and writes to the others push them into write-back. The ZERO starts when
        // DRAM sees the first such fill.
        bit [27:0] sectors[$];
        run_cmd(OpInvalidate);
        for (int g = 0; g < 8; g++) begin
          bit [127:0] entry;
          entry = read_entry(base + 27'(g));
          if (entry[124:123] >= 2'd2) sectors.push_back(entry[27:0]);
          wr_line(base + 27'(g), rnd() % 16, gen_line(3), '1, 8'(g));
        end
        drain();
        reg_wr(RegRangeBase, 32'(base));
        reg_wr(RegRangeCount, 8);
        u_dram.rd_latency = 100;
        fork
          begin
            bit mnt_err;
            bit seen;
            longint start;
            seen = 0;
            start = cycle;
            while (!seen && cycle - start < 3000) begin
              @(posedge clk);
              foreach (sectors[i]) if (dram_ar_sector_taken(sectors[i])) seen = 1;
            end
            if (seen) triggered++;
            reg_wr(RegCmd, {29'b0, OpZero});
            wait_mnt(100000, mnt_err);
            if (mnt_err) fail($sformatf("ZERO of 8 granules from %h ended with MNT_ERR", base));
          end
          traffic_outside(rnd_range(100, 200), Granules, base, 8);
        join
        u_dram.rd_latency = 24;
      end
      for (int g = 0; g < 8; g++) model_zero(base + 27'(g));
      drain();
      $display("round %0d: ZERO of 8 granules from %h done at %0d", round, base, cycle);
      wait_cycles(1000);
      for (int g = 0; g < 8; g++) rd_granule(base + 27'(g), 8'(g));
      drain();
      flush_and_check($sformatf("round %0d, ZERO of 8 granules from %h", round, base));
    end
    pass($sformatf("cfg %s, %0d rounds, %0d ZERO commands started on a fill of the range", CfgName, Rounds,
                   triggered));
  endtask

  // the first read of a free-list sector fails while new granules are written
  task automatic test_sec_list_err();
    bit [31:0] head;
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [35:0] addr;
    int written;
    setup(256, 28'd450);
    for (int g = 0; g < 96; g++) wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
    drain();
    run_cmd(OpFlush);
    zero_range(0, 80);
    for (int g = 0; g < 80; g++) model_zero(27'(g));
    run_cmd(OpFlush);
    reg_rd(RegFreeHead, head);
    if (!head[31]) fail("no free-list sector in DRAM after ZERO of 80 RAW granules and FLUSH");
    u_dram.rd_err_next[head[27:0]] = RespSlverr;

    // RAW granules four at a time, each batch flushed, until the list sector has been read
    written = 0;
    while (u_dram.rd_err_next_taken == 0 && written < 80) begin
      for (int i = 0; i < 4; i++) wr_granule(27'(96 + written + i), gen_granule(KindRandom), 8'(i));
      written += 4;
      drain(100000, "writes of new granules");
      run_cmd(OpFlush, 100000, 1);
    end
    if (u_dram.rd_err_next_taken == 0) fail($sformatf("list sector %h never read", head[27:0]));
    wait_cycles(2000);
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, low);
    reg_rd(RegErrAddrHi, high);
    addr = {high[3:0], low};
    if (status[3:0] != 4'd6 || addr[35:8] != head[27:0])
      fail($sformatf("ERR_STATUS %08h ERR_ADDR %h after the failed read of list sector %h, expected code 6", status,
                     addr, head[27:0]));
    reg_wr(RegErrStatus, 32'h8000_000f);
    drain();
    flush_and_check($sformatf("after %0d granules written over a failed list read", written));
    pass($sformatf("cfg %s, list sector %h refused once, %0d granules written", CfgName, head[27:0], written));
  endtask

  // ZERO over a table line that DRAM refuses, and a granule of the next line that it reads
  task automatic test_zero_table_fail();
    bit [26:0] g;
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] free_before;
    bit [31:0] free_after;
    bit [36:0] addr;
    bit seen_code7;
    bit irq_with_code7;
    bit mnt_err;
    int reports;
    int table_reports;
    bit kept;
    g = 27'h4f;
    setup(128);
    wr_granule(g, gen_granule(KindRandom), 8'h1);
    wr_granule(g + 1, gen_granule(KindRandom), 8'h2);
    drain();
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);
    if (table_sector(g) == table_sector(g + 1)) fail("granules share a table sector");
    reg_rd(RegFreeCount, free_before);
    reg_wr(RegIrqEnable, 32'h4);
    reg_wr(RegIrqStatus, 32'hf);
    reg_wr(RegErrStatus, 32'h8000_000f);

    // slow reads keep each report apart from the next
    u_dram.rd_latency = 200;
    u_dram.rd_err[table_sector(g)] = RespSlverr;
    reg_wr(RegRangeBase, 32'(g));
    reg_wr(RegRangeCount, 2);
    reg_wr(RegCmd, {29'b0, OpZero});
    seen_code7 = 0;
    irq_with_code7 = 0;
    reports = 0;
    table_reports = 0;
    kept = 0;
    do begin
      bit irq_level;
      reg_rd(RegIrqStatus, value);
      irq_level = irq;
      if (value[2] && !kept) begin
        reg_rd(RegErrStatus, status);
        reg_rd(RegErrAddrLo, low);
        reg_rd(RegErrAddrHi, high);
        addr = {high[4:0], low};
        if (status[3:0] == 4'd5) table_reports++;
        // Code 7 follows the fourth failed read within a few cycles, so a clear after that
        // report could wipe it. The register is left as it is from then on.
        if (table_reports < 4 || status[3:0] == 4'd7) begin
          reg_wr(RegErrStatus, 32'h8000_000f);
          reg_wr(RegIrqStatus, 32'h4);
        end else begin
          kept = 1;
        end
        reports++;
        $display("ERR_STATUS %08h ERR_ADDR %h", status, addr);
        if (status[3:0] == 4'd7) begin
          if (addr != {g, 10'b0}) fail($sformatf("code 7 with ERR_ADDR %h, expected %h", addr, {g, 10'b0}));
          seen_code7 = 1;
          irq_with_code7 = irq_level;
        end else if (status[3:0] == 4'd5) begin
          if (addr[35:8] != table_sector(g))
            fail($sformatf("code 5 with ERR_ADDR %h, expected the table line at %h", addr, {table_line(g), 6'b0}));
        end else if (status[3:0] != 0) begin
          fail($sformatf("code %0d with ERR_ADDR %h during ZERO over a refused table line", status[3:0], addr));
        end
      end
      reg_rd(RegStatus, value);
      if (cycle > watchdog - 10000) fail("ZERO over a refused table line never ended");
    end while (value[0]);
    mnt_err = value[2];
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, low);
    reg_rd(RegErrAddrHi, high);
    if (status[3:0] == 4'd7 && {high[4:0], low} == {g, 10'b0}) begin
      seen_code7 = 1;
      reg_rd(RegIrqStatus, value);
      irq_with_code7 = value[2] && irq;
    end else if (!seen_code7 && table_reports == 4 && status == 32'h8000_0005) begin
      // the fourth table report was kept, so code 7 can only show as MORE behind it
      seen_code7 = 1;
      reg_rd(RegIrqStatus, value);
      irq_with_code7 = value[2] && irq;
      $display("code 7 shown as MORE behind the fourth code 5");
    end
    u_dram.rd_err.delete();
    u_dram.rd_latency = 24;
    if (!seen_code7) fail($sformatf("no code 7 for granule %h after %0d reports", g, reports));
    if (!irq_with_code7) fail("code 7 recorded without IRQ_STATUS.ERR on irq_o");
    if (!mnt_err) fail("ZERO that could not read a table entry ended without MNT_ERR");

    // the refused granule keeps its sectors, the other returns its four
    model_zero(g + 1);
    reg_rd(RegFreeCount, free_after);
    if (free_after != free_before + 4)
      fail($sformatf("FREE_COUNT %0d before ZERO and %0d after, expected %0d", free_before, free_after, free_before + 4));
    rd_granule(g, 8'h3);
    rd_granule(g + 1, 8'h4);
    drain();
    flush_and_check("after ZERO over a refused table line");
    pass($sformatf("cfg %s, %0d error reports during ZERO", CfgName, reports));
  endtask

  // APB read whose setup phase is sampled at a given edge
  task automatic reg_rd_at(longint setup_edge, bit [11:0] addr, output bit [31:0] data);
    while (apb_lock) @(posedge clk);
    apb_lock = 1;
    @(negedge clk);
    if (cycle >= setup_edge) fail($sformatf("APB read of %03h for edge %0d started at %0d", addr, setup_edge, cycle));
    while (cycle < setup_edge - 1) @(negedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= 0;
    paddr <= addr;
    @(negedge clk);
    penable <= 1;
    @(posedge clk);
    if (!pready) fail($sformatf("APB read of %03h took a wait state", addr));
    data = prdata;
    psel <= 0;
    penable <= 0;
    apb_lock = 0;
  endtask

  // compressed-cache hits, then CLK_STATUS read 64 cycles after the last R handshake
  task automatic test_idle_after_hits();
    localparam int Granules = 48;
    localparam int Rounds = 48;
    bit [26:0] grans[$];
    bit [31:0] value;
    int unsigned hits0;
    int unsigned hits1;
    setup(64);
    for (int g = 0; g < Granules; g++) grans.push_back(27'(g));
    store_in_dram(grans, KindText);
    foreach (grans[i]) begin
      bit [127:0] entry;
      entry = read_entry(grans[i]);
      if (entry[124:123] != 2'd2) fail($sformatf("granule %h stored as format %0d, not LZ4", grans[i], entry[124:123]));
    end
    foreach (grans[i]) rd_line(grans[i], rnd() % 16, 8'(i));
    drain();

    stat(RegStatTagHits, hits0);
    for (int round = 0; round < Rounds; round++) begin
      // later rounds sweep more often
      if (round == Rounds / 2) reg_wr(RegGenPeriod, 34);
      for (int i = 0; i < 34; i++) rd_line(27'(rnd() % Granules), rnd() % 16, 8'(rnd() % 16));
      drain(50000, "reads of the stored granules");
      reg_rd_at(last_r_cycle + 64, RegClkStatus, value);
      if (value[6:0] != 0)
        fail($sformatf("round %0d: CLK_STATUS %02h with its setup phase 64 cycles after the last R handshake", round,
                       value[6:0]));
    end
    stat(RegStatTagHits, hits1);
    if (hits1 - hits0 < Rounds * 4) fail($sformatf("only %0d compressed-cache hits in %0d rounds", hits1 - hits0, Rounds));
    pass($sformatf("cfg %s, %0d rounds, %0d compressed-cache hits", CfgName, Rounds, hits1 - hits0));
  endtask

  // engine clock and chip enables, sampled as the power monitor samples them
  bit [26:0] idle_grans[$];
  int idle_style[bit [26:0]];
  longint idle_engine_at = 0;
  longint idle_macro_at = 0;
  longint unsigned idle_macro_count = 0;
  int unsigned idle_dcmp_cycles = 0;
  int unsigned idle_cmp_cycles = 0;
  int unsigned idle_gen_cycles = 0;

  always @(negedge clk) begin
    if (engine_en != 0) idle_engine_at = cycle;
    if (engine_en[3:0] != 0) idle_dcmp_cycles++;
    if (engine_en[5:4] != 0) idle_cmp_cycles++;
    if (engine_en[6]) idle_gen_cycles++;
    // the macro monitors count at the rising edge, so a new count belongs to the cycle before it
    if (macro_enable_cycles != idle_macro_count) idle_macro_at = cycle - 1;
    idle_macro_count = macro_enable_cycles;
  end

  // random traffic at one SBA_LOW value, then CLK_STATUS and the enables after its last response
  task automatic idle_phase(bit [12:0] sba_low, output bit ok, output string figures);
    localparam int Requests = 1500;
    localparam int Watch = 1024;
    bit [31:0] period;
    bit [31:0] at_limit;
    bit [31:0] value;
    longint last;
    longint polled_zero;
    longint engine_quiet;
    longint macro_quiet;
    longint macro_start;
    period = rnd_range(1, 8);
    reg_wr(RegSbaLow, 32'(sba_low));
    reg_wr(RegGenPeriod, period);
    rready_pct = rnd_range(50, 100);
    bready_pct = rnd_range(50, 100);
    ar_gap_pct = rnd_range(0, 25);
    aw_gap_pct = rnd_range(0, 25);
    w_gap_pct = rnd_range(0, 25);
    w_lag = rnd_range(0, 4);
    dram_backpressure(rnd_range(60, 100), rnd_range(20, 40), rnd_range(0, 30));
    idle_dcmp_cycles = 0;
    idle_cmp_cycles = 0;
    idle_gen_cycles = 0;
    macro_start = macro_enable_cycles;

    for (int i = 0; i < Requests; i++) begin
      bit [26:0] g;
      g = idle_grans[rnd() % idle_grans.size()];
      if (!idle_style.exists(g) || chance(5)) idle_style[g] = rnd() % 4;
      if (chance(55)) rd_line(g, rnd() % 16, 8'(rnd() % 16));
      else wr_line(g, rnd() % 16, gen_line(idle_style[g]), chance(50) ? '1 : rnd_strb(), 8'(rnd() % 16));
      while (aw_todo.size() + ar_todo.size() > 200) @(posedge clk);
    end
    drain(400000, $sformatf("traffic at SBA_LOW %0d", sba_low));
    if (idle_dcmp_cycles == 0 || idle_cmp_cycles == 0 || macro_enable_cycles == macro_start)
      fail($sformatf("SBA_LOW %0d: traffic left decoders (%0d cycles), encoders (%0d) or RAM macros idle", sba_low,
                     idle_dcmp_cycles, idle_cmp_cycles));

    // access phase of the read 64 cycles after the last response, then reads every other cycle
    last = last_rsp_cycle;
    reg_rd_at(last + 63, RegClkStatus, at_limit);
    polled_zero = at_limit[6:0] == 0 ? 64 : -1;
    for (int at = 66; polled_zero < 0 && at <= Watch; at += 2) begin
      reg_rd_at(last + at - 1, RegClkStatus, value);
      if (value[6:0] == 0) polled_zero = at;
    end
    while (cycle < last + Watch) @(posedge clk);
    if (pending() != 0) fail($sformatf("SBA_LOW %0d: requests issued during the idle stretch", sba_low));

    engine_quiet = idle_engine_at + 1 - last;
    macro_quiet = idle_macro_at + 1 - last;
    if (engine_quiet < 0) engine_quiet = 0;
    if (macro_quiet < 0) macro_quiet = 0;
    ok = at_limit[6:0] == 0 && engine_quiet <= QuietCycles && macro_quiet <= QuietCycles;
    figures = $sformatf("SBA_LOW %0d GEN_PERIOD %0d: CLK_STATUS %02h at +64, %s, engine enables low from +%0d, chip enables from +%0d, replacement engine on %0d cycles",
                        sba_low, period, at_limit[6:0],
                        polled_zero < 0 ? $sformatf("not 0 by +%0d", Watch) : $sformatf("first 0 at +%0d", polled_zero),
                        engine_quiet, macro_quiet, idle_gen_cycles);
    $display("%s %s", ok ? "idle" : "idle FAULT", figures);
  endtask

  // the idle rule after traffic at SBA_LOW values up to the whole sub-block pool
  task automatic test_idle_sba_low();
    int ranges[5][2] = '{'{27'h0, 14}, '{27'h3fa, 12}, '{27'h12345, 10}, '{27'h2a0000, 16}, '{27'h7fffff8, 8}};
    bit [12:0] values[$];
    string figures;
    string all;
    string faults;
    int faulty;
`ifdef JG_GATE
    fail("the engine clock enables are not visible in a netlist");
`endif
    if (macro_models == 0) fail("no RAM macro model carries a power monitor");

    // the first range through the common setup, the others formatted after it
    setup(ranges[0][1], 28'd20000);
    for (int r = 1; r < 5; r++) format_range(27'(ranges[r][0]), ranges[r][1]);
    foreach (ranges[r]) for (int k = 0; k < ranges[r][1]; k++) idle_grans.push_back(27'(ranges[r][0] + k));
    if (idle_grans.size() != 60) fail($sformatf("%0d granules in the ranges", idle_grans.size()));

    // the reset value of 64 is left to the other tests, and the full pool of 8,192 is written as
    // 8,191 because SBA_LOW holds 13 bits
    values = '{13'h1fff, 13'(Cfg.SubBlocks / 2), 13'(Cfg.SubBlocks - 40),
               Cfg.SubBlocks > 13'h1fff ? 13'h1fff : 13'(Cfg.SubBlocks)};

    // each phase is judged here, because the power monitor would stop at the first fault
    power_checks = 1'b0;
    faults = "";
    all = "";
    faulty = 0;
    foreach (values[i]) begin
      bit ok;
      idle_phase(values[i], ok, figures);
      all = {all, " | ", figures};
      if (!ok) begin
        faulty++;
        faults = {faults, " | ", figures};
      end
    end
    if (faulty != 0) fail($sformatf("cfg %s, %0d of %0d phases broke the idle rule%s", CfgName, faulty, values.size(), faults));

    power_checks = 1'b1;
    host_backpressure(100);
    flush_and_check("after the traffic phases");
    pass($sformatf("cfg %s, %0d phases%s", CfgName, values.size(), all));
  endtask

  // a read that finds every buffer entry dirty or filling, with CLK_STATUS 64 cycles after the last response
  localparam int StarveFills = Cfg.GbufEntries - Cfg.DirtyMax;
  bit [27:0] starve_spare = '0;

  function automatic bit [27:0] starve_sectors();
    if (starve_spare < cfg_data_last + 1) starve_spare = cfg_data_last + 1;
    starve_spare += 4;
    return starve_spare - 4;
  endfunction

  // the entry of the interface specification, 1F b 01 00 FF FF FF EA 50 and the five tail bytes
  function automatic void place_trivial(bit [26:0] g, granule_t value);
    bit [7:0] head[9] = '{8'h1f, 8'h00, 8'h01, 8'h00, 8'hff, 8'hff, 8'hff, 8'hea, 8'h50};
    bit [127:0] entry;
    entry = '0;
    head[1] = value[7:0];
    foreach (head[k]) entry[8*k+:8] = head[k];
    for (int k = 0; k < 5; k++) entry[8*(9+k)+:8] = value[8*(1019+k)+:8];
    entry[122:112] = 11'd14;
    entry[124:123] = 2'd1;
    write_entry(g, entry);
    for (int l = 0; l < 16; l++) ref_line[{g, 4'(l)}] = value[512*l+:512];
  endfunction

  // a fill may still end after the read that it answered
  task automatic wait_status_idle(string where);
    bit [31:0] value;
    longint start;
    start = cycle;
    do begin
      reg_rd(RegStatus, value);
      if (cycle - start > 20000) fail($sformatf("%s: STATUS.IDLE low for 20000 cycles", where));
    end while (!value[1]);
  endtask

  // Fill kinds: text blocks that the decoders expand, zero entries behind table-line misses, and
  // text blocks whose first sector DRAM refuses. The short read's granule is an LZ4 block held in
  // the compressed cache, a TRIVIAL entry or a zero entry, with its table line cached.
  task automatic starve_round(int round, int fill_kind, int short_kind, int offset, output bit ok,
                              output bit starved, output string figures);
    localparam int Latency = 150;
    localparam int Watch = 512;
    string fill_names[3] = '{"decoded", "expanded", "refused"};
    string short_names[3] = '{"LZ4", "TRIVIAL", "ZERO"};
    int frees_at[3] = '{80, 20, 5};
    bit [26:0] base;
    bit [26:0] short_g;
    bit [27:0] watch;
    bit [31:0] dirty;
    bit [31:0] at_limit;
    bit [31:0] value;
    bit [31:0] status;
    int unsigned writebacks0;
    int unsigned writebacks1;
    int unsigned evictions0;
    int unsigned evictions1;
    int unsigned gbuf_hits0;
    int unsigned gbuf_hits1;
    int saved_latency;
    int saved_jitter;
    int delay;
    longint seen_at;
    longint last;
    longint polled_zero;
    longint engine_quiet;
    longint macro_quiet;
    rd_rec short_read;
    granule_t text[$];
    bit seen;

    // Every dirty entry the buffer allows, with text rewritten in full. The writes go line by line
    // across the granules, so that a write which makes an entry dirty again is followed by one to a
    // dirty entry and brings no write-back for DIRTY_MAX.
    base = 27'h20_0000 + 27'(32 * round);
    short_g = base + 27'd16;
    for (int k = 0; k < Cfg.DirtyMax; k++) text.push_back(gen_granule(KindText));
    for (int l = 0; l < 16; l++)
      for (int k = 0; k < Cfg.DirtyMax; k++)
        wr_line(27'((k + round) % Cfg.DirtyMax), l, text[k][512*l+:512], '1, 8'(k));
    drain(100000, $sformatf("round %0d: writes of the dirty granules", round));

    // the short read's granule is read once and pushed out by zero granules of its table line
    case (short_kind)
      0: place_granule(short_g, gen_granule(KindText), starve_sectors());
      1: place_trivial(short_g, gen_granule(KindTrivial));
      default: ;
    endcase
    rd_line(short_g, rnd() % 16, 8'h20);
    drain(50000, $sformatf("round %0d: first read of granule %h", round, short_g));
    wait_status_idle($sformatf("round %0d: after the first read of granule %h", round, short_g));
    for (int i = 0; i < StarveFills; i++) rd_line(short_g + 27'(1 + i), rnd() % 16, 8'(i));
    drain(50000, $sformatf("round %0d: reads of zero granules", round));
    wait_status_idle($sformatf("round %0d: after the reads of zero granules", round));
    reg_rd(RegDirtyEntries, dirty);

    for (int i = 0; i < StarveFills; i++) begin
      if (fill_kind != 1) place_granule(base + 27'(i), gen_granule(KindText), starve_sectors());
      if (fill_kind == 2) begin
        u_dram.rd_err[first_sector(base + 27'(i))] = RespSlverr;
        poisoned[base + 27'(i)] = 1;
      end
    end
    watch = fill_kind == 1 ? table_sector(base) : first_sector(base);
    stat(RegStatWritebacks, writebacks0);
    stat(RegStatEvictions, evictions0);
    stat(RegStatGbufHits, gbuf_hits0);

    // fills that take every other entry, then the short read timed from the first fill's last DRAM read
    saved_latency = u_dram.rd_latency;
    saved_jitter = u_dram.jitter;
    u_dram.rd_latency = Latency;
    u_dram.jitter = 0;
    for (int i = 0; i < StarveFills; i++) rd_line(base + 27'(i), rnd() % 16, 8'(i));
    seen = 0;
    seen_at = cycle;
    while (!seen) begin
      @(posedge clk);
      seen = dram_ar_sector_taken(watch);
      if (!seen && cycle - seen_at > 20000)
        fail($sformatf("round %0d: DRAM never took a read of sector %h", round, watch));
    end
    seen_at = cycle;
    delay = frees_at[fill_kind] + 10 - offset;
    wait_cycles(Latency + delay);
    rd_line(short_g, rnd() % 16, 8'h20);
    short_read = ar_todo[$];
    drain(100000, $sformatf("round %0d: reads beside the fills", round));

    // access phase of the read 64 cycles after the last response, then reads every other cycle
    last = last_rsp_cycle;
    reg_rd_at(last + 63, RegClkStatus, at_limit);
    polled_zero = at_limit[6:0] == 0 ? 64 : -1;
    for (int at = 66; polled_zero < 0 && at <= Watch; at += 2) begin
      reg_rd_at(last + at - 1, RegClkStatus, value);
      if (value[6:0] == 0) polled_zero = at;
    end
    while (cycle < last + Watch) @(posedge clk);
    if (pending() != 0) fail($sformatf("round %0d: requests issued during the idle stretch", round));
    engine_quiet = idle_engine_at + 1 - last;
    macro_quiet = idle_macro_at + 1 - last;
    if (engine_quiet < 0) engine_quiet = 0;
    if (macro_quiet < 0) macro_quiet = 0;

    stat(RegStatWritebacks, writebacks1);
    stat(RegStatEvictions, evictions1);
    stat(RegStatGbufHits, gbuf_hits1);
    u_dram.rd_latency = saved_latency;
    u_dram.jitter = saved_jitter;
    u_dram.rd_err.delete();
    for (int i = 0; i < StarveFills; i++) if (poisoned.exists(base + 27'(i))) poisoned.delete(base + 27'(i));

    // refused gathers record code 1 for one of the fills, and nothing else records an error
    reg_rd(RegErrStatus, status);
    if (fill_kind == 2) begin
      bit [31:0] low;
      bit [31:0] high;
      bit [36:0] addr;
      reg_rd(RegErrAddrLo, low);
      reg_rd(RegErrAddrHi, high);
      addr = {high[4:0], low};
      if (status[3:0] != 4'd1 || addr[9:0] != 0 || addr[36:10] < base || addr[36:10] >= base + 27'(StarveFills))
        fail($sformatf("round %0d: ERR_STATUS %08h ERR_ADDR %h after refused gathers of granules %h to %h",
                       round, status, addr, base, base + 27'(StarveFills - 1)));
    end else if (status != 0) begin
      fail($sformatf("round %0d: ERR_STATUS %08h with no error injected", round, status));
    end
    reg_wr(RegErrStatus, 32'h8000_000f);

    starved = writebacks1 != writebacks0;
    ok = at_limit[6:0] == 0 && engine_quiet <= QuietCycles && macro_quiet <= QuietCycles;
    figures = $sformatf("round %0d: %0d dirty entries, %0d fills %s, %s read of granule %h with its AR %0d cycles after the first fill's DRAM data (an entry expected free about %0d cycles after it), answered after %0d cycles%s, write-backs %0d, evictions %0d, last response at %0d: CLK_STATUS %02h at +64, %s, engine enables low from +%0d, chip enables from +%0d",
                        round, dirty, StarveFills, fill_names[fill_kind], short_names[short_kind], short_g,
                        short_read.ar_cycle - seen_at - Latency, frees_at[fill_kind],
                        short_read.first_cycle - short_read.ar_cycle, gbuf_hits1 != gbuf_hits0 ? " with a buffer hit" : "",
                        writebacks1 - writebacks0, evictions1 - evictions0, last, at_limit[6:0],
                        polled_zero < 0 ? $sformatf("not 0 by +%0d", Watch) : $sformatf("first 0 at +%0d", polled_zero),
                        engine_quiet, macro_quiet);
    $display("%s %s", ok ? "idle" : "idle FAULT", figures);
  endtask

  // the idle rule after a read that waits for a free buffer entry
  task automatic test_idle_after_starved_read();
    localparam int Rounds = 54;
    string figures;
    string faults;
    int faulty;
    int starved_rounds;
    int starved_faulty;
`ifdef JG_GATE
    fail("the engine clock enables are not visible in a netlist");
`endif
    if (macro_models == 0) fail("no RAM macro model carries a power monitor");
    setup(Cfg.DirtyMax);

    // each round is judged here, because the power monitor would stop at the first fault
    power_checks = 1'b0;
    faults = "";
    faulty = 0;
    starved_rounds = 0;
    starved_faulty = 0;
    for (int round = 0; round < Rounds; round++) begin
      bit ok;
      bit starved;
      starve_round(round, round % 3, (round / 3) % 3, 18 * (round / 9) + rnd() % 18, ok, starved, figures);
      if (starved) starved_rounds++;
      if (!ok) begin
        faulty++;
        if (starved) starved_faulty++;
        if (faulty <= 4) faults = {faults, " | ", figures};
      end
    end
    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds broke the idle rule (expected CLK_STATUS 00 at +64 and every enable low from +64), %0d of them and %0d rounds in all with a read that waited for a write-back, first faults%s",
                     CfgName, faulty, Rounds, starved_faulty, starved_rounds, faults));
    if (starved_rounds == 0) fail($sformatf("cfg %s: no read of %0d rounds waited for a write-back", CfgName, Rounds));

    power_checks = 1'b1;
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds, %0d with a read that waited for a write-back", CfgName, Rounds, starved_rounds));
  endtask

  // a claim is granted while AVAILABLE is above WM_CRIT, and a write waits at WM_CRIT = AVAILABLE
  task automatic crit_round(int below, output longint latency);
    bit [31:0] value;
    bit [31:0] available;
    longint start;
    wr_rec w;
    do_reset();
    setup(16, 28'd200);
    for (int g = 0; g < 4; g++) wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
    drain();
    run_cmd(OpFlush);
    reg_rd(RegClaimed, value);
    if (value != 0) fail($sformatf("CLAIMED %0d after FLUSH", value));
    reg_rd(RegAvailable, available);
    if (available != 184) fail($sformatf("AVAILABLE %0d with 4 RAW granules in 200 sectors, expected 184", available));
    reg_wr(RegWmCrit, available - below);
    reg_wr(RegIrqStatus, 32'hf);

    // full line to an absent granule
    w = wr_line_rec(27'd10, 3, gen_line(3), '1, 8'h5);
    start = cycle;
    while (!write_answered(w) && cycle - start < 20000) @(posedge clk);
    latency = cycle - start;
    reg_rd(RegIrqStatus, value);
    if (below > 0) begin
      if (!write_answered(w))
        fail($sformatf("AVAILABLE %0d, WM_CRIT %0d: no B within 20000 cycles", available, available - below));
      if (latency > held_write_bound())
        fail($sformatf("AVAILABLE %0d, WM_CRIT %0d: B after %0d cycles, bound %0d", available, available - below,
                       latency, held_write_bound()));
      if (value[1]) fail($sformatf("AVAILABLE %0d, WM_CRIT %0d: CRIT set for a granted claim", available,
                                   available - below));
    end else begin
      if (write_answered(w)) fail($sformatf("AVAILABLE and WM_CRIT %0d: write answered after %0d cycles", available, latency));
      if (!value[1]) fail($sformatf("AVAILABLE and WM_CRIT %0d: write waits with CRIT clear", available));
      reg_wr(RegIrqStatus, 32'h2);
      wait_cycles(4000);
      reg_rd(RegIrqStatus, value);
      if (value[1]) fail("CRIT set again while the same write keeps waiting");
      if (write_answered(w)) fail("write answered with nothing freed");

      // one sector above the watermark releases it
      reg_wr(RegWmCrit, available - 1);
      start = cycle;
      while (!write_answered(w) && cycle - start < 20000) @(posedge clk);
      latency = cycle - start;
      if (!write_answered(w) || latency > held_write_bound())
        fail($sformatf("WM_CRIT lowered to %0d: B after %0d cycles, bound %0d", available - 1, latency,
                       held_write_bound()));
    end
    reg_rd(RegClaimed, value);
    if (value != 4) fail($sformatf("CLAIMED %0d with one dirty granule", value));
    rd_line(27'd10, 3, 8'h6);
    flush_and_check($sformatf("WM_CRIT %0d below AVAILABLE", below));
  endtask

  task automatic test_claim_crit_edge();
    int below[4] = '{1, 2, 3, 0};
    longint latency;
    string figures;
    figures = "";
    foreach (below[i]) begin
      crit_round(below[i], latency);
      figures = {figures, $sformatf(" WM_CRIT AVAILABLE-%0d: B after %0d cycles.", below[i], latency)};
    end
    pass($sformatf("cfg %s,%s", CfgName, figures));
  endtask

  task automatic run_repair_test(string bare, output bit found);
    found = 1'b1;
    case (bare)
      "zero_fill_race", "zero_race_random", "zero_wb_race", "sec_list_err", "zero_table_fail", "idle_after_hits",
      "claim_crit_edge", "idle_sba_low", "idle_after_starved_read": do_reset();
      "zero_id_order": do_reset();
      default: found = 1'b0;
    endcase
    case (bare)
      "zero_fill_race": fork test_zero_fill_race(); join
      "zero_race_random": fork test_zero_race_random(); join
      "zero_id_order": fork test_zero_id_order(); join
      "zero_wb_race": fork test_zero_wb_race(); join
      "sec_list_err": fork test_sec_list_err(); join
      "zero_table_fail": fork test_zero_table_fail(); join
      "idle_after_hits": fork test_idle_after_hits(); join
      "claim_crit_edge": fork test_claim_crit_edge(); join
      "idle_sba_low": fork test_idle_sba_low(); join
      "idle_after_starved_read": fork test_idle_after_starved_read(); join
      default: ;
    endcase
  endtask
