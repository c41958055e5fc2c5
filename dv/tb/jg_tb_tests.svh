  // common steps
  bit passed = 1'b0;

  // a simulator may run on past $finish to the end of the time step, so the verdict is kept
  function automatic void pass(string figures = "");
    if (figures.len() == 0) $display("PASS %s", test_name);
    else $display("PASS %s %s", test_name, figures);
    passed = 1'b1;
    $finish;
  endfunction

  function automatic void dram_backpressure(int ready_pct, int latency, int jitter);
    u_dram.ar_ready_pct = ready_pct;
    u_dram.aw_ready_pct = ready_pct;
    u_dram.w_ready_pct = ready_pct;
    u_dram.rd_latency = latency;
    u_dram.wr_latency = latency / 2;
    u_dram.jitter = jitter;
  endfunction

  function automatic void host_backpressure(int pct);
    rready_pct = pct;
    bready_pct = pct;
    ar_gap_pct = 100 - pct;
    aw_gap_pct = 100 - pct;
    w_gap_pct = 100 - pct;
    w_lag = pct < 100 ? 6 : 0;
  endfunction



  // reads of zero granules far from the test data push clean entries out of the buffer
  bit [26:0] evict_base = 27'h40_0000;
  task automatic evict_buffer();
    for (int i = 0; i < 2 * Cfg.GbufEntries; i++) rd_line(evict_base + 27'(i), 0, 8'(i));
    evict_base += 27'(2 * Cfg.GbufEntries);
    drain(100000, "buffer eviction reads");
  endtask

  task automatic read_latency(bit [26:0] g, int l, output longint latency);
    rd_line(g, l, 8'h11);
    drain(20000, "latency read");
    latency = last_rd_latency;
  endtask

  task automatic random_traffic(int count, bit [26:0] base, int granules, int ids, int write_pct = 50);
    int style[bit [26:0]];
    for (int i = 0; i < count; i++) begin
      bit [26:0] g;
      int l;
      bit [7:0] id;
      g = base + 27'(rnd() % granules);
      l = rnd() % 16;
      id = ids <= 1 ? 8'h0 : 8'(rnd() % ids);
      if (!style.exists(g) || chance(5)) style[g] = rnd() % 4;
      if (chance(write_pct)) wr_line(g, l, gen_line(style[g]), chance(60) ? '1 : rnd_strb(), id);
      else rd_line(g, l, id);
      while (aw_todo.size() + ar_todo.size() > 200) @(posedge clk);
    end
  endtask

  task automatic clk_status(output bit [31:0] value);
    reg_rd(RegClkStatus, value);
  endtask

  task automatic check_err(bit [3:0] code, bit [36:0] addr, string where);
    bit [31:0] status;
    bit [31:0] lo;
    bit [31:0] hi;
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, lo);
    reg_rd(RegErrAddrHi, hi);
    if (status[3:0] != code)
      fail($sformatf("%s: ERR_STATUS.CODE %0d, expected %0d", where, status[3:0], code));
    if ({hi[4:0], lo} != addr)
      fail($sformatf("%s: ERR_ADDR %h, expected %h", where, {hi[4:0], lo}, addr));
    reg_wr(RegErrStatus, 32'h8000_000f);
  endtask

  function automatic bit [27:0] first_sector(bit [26:0] g);
    bit [127:0] entry;
    entry = read_entry(g);
    return entry[27:0];
  endfunction

  // LZ4 block of one literal, one match at offset 1 and five final literals
  function automatic int fill_block(bit [7:0] fill, int match_len, bit [15:0] offset,
                                    output granule_t block);
    int n;
    int rest;
    block = '0;
    n = 0;
    rest = match_len - 4;
    block[8*n+:8] = 8'h10 | 8'(rest >= 15 ? 15 : rest);
    n++;
    block[8*n+:8] = fill;
    n++;
    block[8*n+:8] = offset[7:0];
    n++;
    block[8*n+:8] = offset[15:8];
    n++;
    if (rest >= 15) begin
      rest -= 15;
      while (rest >= 255) begin
        block[8*n+:8] = 8'hff;
        n++;
        rest -= 255;
      end
      block[8*n+:8] = 8'(rest);
      n++;
    end
    block[8*n+:8] = 8'h50;
    n++;
    for (int i = 0; i < 5; i++) begin
      block[8*n+:8] = fill;
      n++;
    end
    return n;
  endfunction

  function automatic void write_list_word(bit [27:0] sector, int w, bit [31:0] word);
    bit [511:0] beat;
    beat = u_dram.read_beat({sector, 8'b0} + 36'(4 * w));
    beat[32*(w%16)+:32] = word;
    u_dram.write_beat({sector, 8'b0} + 36'(4 * w), beat);
  endfunction

  function automatic void place_block(bit [27:0] sector, granule_t block, int length);
    for (int k = 0; k < length; k++) write_sector_byte(sector + 28'(k / 256), k % 256, block[8*k+:8]);
  endfunction

  function automatic bit [127:0] make_entry(bit [1:0] fmt, int length, bit [27:0] sector,
                                            bit poison = 0);
    bit [127:0] entry;
    entry = '0;
    for (int i = 0; i < 4; i++) entry[28*i+:28] = sector + 28'(i);
    if (fmt == 2'd2) for (int i = (length + 255) / 256; i < 4; i++) entry[28*i+:28] = '0;
    entry[122:112] = 11'(length);
    entry[124:123] = fmt;
    entry[125] = poison;
    return entry;
  endfunction

  // granules of one tag set under any fold of 9-bit slices
  function automatic bit [26:0] set_member(bit [26:0] g, int k);
    return g ^ 27'(k) ^ (27'(k) << 9);
  endfunction

  // tests

  task automatic test_smoke();
    line_t data;
    setup(16);
    data = gen_line(3);
    wr_line(5, 3, data);
    rd_line(5, 3);
    rd_line(5, 4);
    drain(20000);
    pass();
  endtask

  task automatic test_uc1_directed();
    granule_t value;
    bit [127:0] entry;
    setup(256);
    dram_backpressure(80, 24, 16);

    // compression
    wr_granule(1, gen_granule(KindText));
    flush_and_check("compression");
    entry = read_entry(1);
    if (entry[124:123] != 2'd2) fail($sformatf("text granule stored as format %0d", entry[124:123]));

    // growth from one sector to four with reads in flight
    wr_granule(2, gen_sparse());
    flush_and_check("one sector");
    entry = read_entry(2);
    if (sectors_for(jg_fmt_e'(entry[124:123]), entry[122:112]) != 1)
      fail($sformatf("sparse granule takes %0d sectors", sectors_for(jg_fmt_e'(entry[124:123]), entry[122:112])));
    run_cmd(OpInvalidate);
    value = gen_granule(KindRandom);
    for (int l = 0; l < 16; l++) begin
      wr_line(2, l, value[512*l+:512], '1, 8'(l));
      rd_line(2, (l + 5) % 16, 8'(l + 1));
      rd_line(2, l, 8'(l + 2));
    end
    flush_and_check("growth");
    entry = read_entry(2);
    if (entry[124:123] != 2'd3) fail($sformatf("random granule stored as format %0d", entry[124:123]));

    // recompression
    run_cmd(OpInvalidate);
    value = gen_granule(KindSmallInt);
    for (int l = 0; l < 16; l++) begin
      wr_line(2, l, value[512*l+:512]);
      rd_line(2, 15 - l, 8'h33);
    end
    flush_and_check("recompression");

    // trivial and back
    wr_granule(3, gen_granule(KindTrivial));
    flush_and_check("trivial");
    entry = read_entry(3);
    if (entry[124:123] != 2'd1) fail($sformatf("trivial granule stored as format %0d", entry[124:123]));
    run_cmd(OpInvalidate);
    wr_line(3, 7, gen_line(3));
    rd_granule(3, 8'h44);
    flush_and_check("trivial to LZ4");
    wr_granule(3, '0);
    rd_granule(3, 8'h45);
    flush_and_check("zero");
    wr_granule(3, gen_granule(KindTrivial));
    drain();
    run_cmd(OpInvalidate);
    rd_granule(3, 8'h46);
    flush_and_check("trivial again");

    // address handshakes of one line in the same cycle
    for (int i = 0; i < 16; i++) begin
      rd_line(4, i % 4, 8'(i));
      wr_line(4, i % 4, gen_line(3), rnd_strb(), 8'(i + 1));
    end
    flush_and_check("same-cycle requests");
    pass();
  endtask

  task automatic test_uc1_random();
    int granules;
    longint start;
    granules = Cfg.TagSets == 512 ? 192 : 96;
    setup(1024);
    dram_backpressure(70, 30, 40);
    host_backpressure(80);

    // all 96 in flight with both response channels stalled
    rready_pct = 0;
    bready_pct = 0;
    for (int i = 0; i < 64; i++) rd_line(27'(i), i % 16, 8'(i));
    for (int i = 0; i < 32; i++) wr_line(27'(100 + i), i % 16, gen_line(3), '1, 8'(i % 7));
    start = cycle;
    while (rd_out.size() < 64 || b_out.size() < 32) begin
      @(posedge clk);
      if (cycle - start > 20000)
        fail($sformatf("only %0d reads and %0d writes accepted with R and B stalled", rd_out.size(),
                       b_out.size()));
    end
    host_backpressure(80);
    drain(100000);

    // random traffic, many IDs and then one
    random_traffic(3000, 0, granules, 64);
    random_traffic(1500, 0, granules / 2, 1);
    drain(2000000);
    flush_and_check("final");
    pass($sformatf("cfg %s reads %0d writes %0d max outstanding %0d/%0d", CfgName, rd_done, wr_done,
                   rd_out_max, wr_out_max));
  endtask

  // corpus file lines: <class> <2048 hex digits>
  task automatic load_corpus(output granule_t corpus[$], output string classes[$]);
    string path;
    int fd;
    string line;
    if (!$value$plusargs("corpus=%s", path)) begin
      if (!$value$plusargs("CORPUS_DIR=%s", path)) fail("no corpus given (+CORPUS_DIR=DIR or +corpus=FILE)");
      path = {path, "/corpus_granules.hex"};
    end
    fd = $fopen(path, "r");
    if (fd == 0) fail({"corpus file not found: ", path});
    while ($fgets(line, fd)) begin
      string cls;
      granule_t value;
      int space;
      int nibbles;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      space = -1;
      for (int c = 0; c < line.len(); c++)
        if (line[c] == " ") begin
          space = c;
          break;
        end
      if (space < 0) fail({"corpus line without class: ", line.substr(0, 40)});
      cls = line.substr(0, space - 1);
      value = '0;
      nibbles = 0;
      for (int c = space + 1; c < line.len(); c++) begin
        bit [3:0] nib;
        byte ch;
        ch = line[c];
        if (ch >= "0" && ch <= "9") nib = 4'(ch - "0");
        else if (ch >= "a" && ch <= "f") nib = 4'(ch - "a" + 10);
        else if (ch >= "A" && ch <= "F") nib = 4'(ch - "A" + 10);
        else if (ch == "\n" || ch == "\r" || ch == " ") continue;
        else fail($sformatf("corpus line %0d: bad character", corpus.size()));
        // first digit of a pair is the high nibble of the byte
        value[4*(nibbles ^ 1)+:4] = nib;
        nibbles++;
      end
      if (nibbles != 2048) fail($sformatf("corpus line %0d has %0d digits", corpus.size(), nibbles));
      corpus.push_back(value);
      classes.push_back(cls);
    end
    $fclose(fd);
  endtask

  task automatic test_uc2_corpus();
    granule_t corpus[$];
    string classes[$];
    longint lib_total;
    longint ours;
    real ratio;
    bit [27:0] spare;
    load_corpus(corpus, classes);
    if (corpus.size() == 0) fail("corpus is empty");
    setup(1024);
    watchdog = 4000000;

    // stored by the block
    foreach (corpus[i]) wr_granule(27'(i), corpus[i], 8'(i));
    flush_and_check("corpus");
    ours = img_stored_bytes;
    lib_total = 0;
    foreach (corpus[i]) begin
      granule_t block;
      int length;
      length = jg_lz4_compress(corpus[i], block);
      if (length <= 0) fail("library compression failed");
      lib_total += length > 768 ? 1024 : length;
    end
    ratio = real'(ours) / real'(lib_total);
    if (ratio > 1.10)
      fail($sformatf("stored %0d bytes, library %0d, ratio %.3f above 1.10", ours, lib_total, ratio));

    // library blocks placed behind hand-written entries, outside the allocator's sectors
    spare = cfg_data_last + 1;
    foreach (corpus[i]) begin
      granule_t block;
      int length;
      bit [26:0] g;
      g = 27'(2048 + i);
      length = jg_lz4_compress(corpus[i], block);
      if (corpus[i] == '0) begin
        write_entry(g, '0);
      end else if (classes[i] == "trivial" && is_trivial(corpus[i])) begin
        bit [127:0] entry;
        jg_triv_t triv;
        triv.fill = corpus[i][7:0];
        triv.tail = corpus[i][8*1019+:40];
        entry = '0;
        entry[111:0] = triv_to_block(triv);
        entry[122:112] = 11'd14;
        entry[124:123] = 2'd1;
        write_entry(g, entry);
      end else if (length <= 1024) begin
        place_block(spare, block, length);
        write_entry(g, make_entry(2'd2, length, spare));
        spare += 4;
      end else begin
        place_block(spare, corpus[i], 1024);
        write_entry(g, make_entry(2'd3, 1024, spare));
        spare += 4;
      end
      for (int l = 0; l < 16; l++) ref_line[{g, 4'(l)}] = corpus[i][512*l+:512];
      rd_granule(g, 8'(i));
    end
    drain(2000000, "placed granules");
    pass($sformatf("granules %0d stored %0d library %0d ratio %.3f", corpus.size(), ours, lib_total,
                   ratio));
  endtask

  task automatic test_lat_gbuf_hit();
    longint latency;
    longint worst;
    setup(64);
    wr_granule(3, gen_granule(KindText));
    drain();
    worst = 0;
    for (int l = 0; l < 16; l += 5) begin
      read_latency(3, l, latency);
      if (latency > worst) worst = latency;
    end
    rd_line(4, 0);
    drain();
    read_latency(4, 9, latency);
    if (latency > worst) worst = latency;
    if (worst > 12) fail($sformatf("buffer hit latency %0d cycles, limit 12", worst));
    pass($sformatf("latency %0d cycles", worst));
  endtask

  task automatic cache_hit_latency(int members, output longint worst, output int hits);
    longint latency;
    int unsigned tag_hits;
    int unsigned count_before;
    setup(8 * 513 + 64);
    for (int k = 0; k < members; k++) wr_granule(set_member(7, k), gen_granule(KindText), 8'(k));
    drain();
    run_cmd(OpFlush);
    evict_buffer();
    worst = 0;
    hits = 0;
    for (int k = 0; k < members; k++) begin
      stat(RegStatTagHits, count_before);
      read_latency(set_member(7, k), 15, latency);
      stat(RegStatTagHits, tag_hits);
      if (tag_hits != count_before) begin
        hits++;
        if (latency > worst) worst = latency;
        if (latency > 110)
          fail($sformatf("cache hit on member %0d took %0d cycles, limit 110", k, latency));
      end
    end
  endtask

  task automatic test_lat_cache_hit();
    longint worst;
    int hits;
    cache_hit_latency(9, worst, hits);
    if (hits < 8) fail($sformatf("only %0d of 9 set members hit the compressed cache", hits));
    pass($sformatf("latency %0d cycles over %0d hits", worst, hits));
  endtask

  task automatic stream(bit [26:0] base, int granules, bit one_id, output real rate);
    int unsigned beats0;
    first_r_cycle = -1;
    beats0 = r_beats;
    for (int g = 0; g < granules; g++)
      for (int l = 0; l < 16; l++) rd_line(base + 27'(g), l, one_id ? 8'h2a : 8'((16 * g + l) % 64));
    drain(400000, "stream");
    rate = real'(r_beats - beats0) / real'(last_r_cycle - first_r_cycle + 1);
  endtask

  task automatic test_bw_stream();
    int granules;
    real many;
    real one;
    granules = Cfg.TagSets == 512 ? 64 : 12;
    setup(256);
    for (int g = 0; g < 2 * granules; g++)
      wr_granule(27'(g), gen_granule(g % 3 == 0 ? KindSmallInt : (g % 3 == 1 ? KindText : KindPointer)));
    drain();
    run_cmd(OpFlush);
    evict_buffer();
    stream(0, granules, 0, many);
    stream(27'(granules), granules, 1, one);
    if (many < 0.75 || one < 0.75)
      fail($sformatf("beats per cycle %.3f on many IDs, %.3f on one, target 0.75", many, one));
    pass($sformatf("beats per cycle %.3f many IDs %.3f one ID", many, one));
  endtask

  // a library block placed behind a hand-written entry, in four sectors from spare
  function automatic void place_granule(bit [26:0] g, granule_t value, bit [27:0] spare);
    granule_t block;
    int length;
    length = jg_lz4_compress(value, block);
    if (length <= 0) fail($sformatf("library compression of granule %h failed", g));
    if (length <= 1024) begin
      place_block(spare, block, length);
      write_entry(g, make_entry(2'd2, length, spare));
    end else begin
      place_block(spare, value, 1024);
      write_entry(g, make_entry(2'd3, 1024, spare));
    end
    for (int l = 0; l < 16; l++) ref_line[{g, 4'(l)}] = value[512*l+:512];
  endfunction

  // each line read twice in a row, an AR offered every cycle with at most 64 reads outstanding
  task automatic stream_two_passes(bit [26:0] base, int granules, bit one_id, string what,
                              output real rate);
    int unsigned beats0;
    int unsigned dram0;
    int unsigned hits0;
    int unsigned misses0;
    int unsigned hits;
    int unsigned misses;
    int reads;
    check_idle({"before the ", what});
    stat(RegStatTagHits, hits0);
    stat(RegStatTagMisses, misses0);
    dram0 = u_dram.rd_beats;
    beats0 = r_beats;
    first_ar_cycle = -1;
    rd_out_max = 0;
    ar_limit = 64;
    reads = 0;
    // two passes over the granules, each line once per pass, so that every pass refills every
    // granule of the 96 from the compressed cache
    for (int pass = 0; pass < 2; pass++)
      for (int g = 0; g < granules; g++)
        for (int l = 0; l < 16; l++) begin
          rd_line(base + 27'(g), l, one_id ? 8'h0 : 8'(reads % 64));
          reads++;
        end
    drain(400000, what);
    ar_limit = 0;
    rate = real'(r_beats - beats0) / real'(last_r_cycle - first_ar_cycle + 1);

    // every granule filled from the compressed cache
    stat(RegStatTagHits, hits);
    stat(RegStatTagMisses, misses);
    if (r_beats - beats0 != reads)
      fail($sformatf("%s: %0d R beats for %0d reads", what, r_beats - beats0, reads));
    if (rd_out_max != 64)
      fail($sformatf("%s: at most %0d reads outstanding, expected 64 (rate %.3f)", what, rd_out_max, rate));
    if (u_dram.rd_beats != dram0)
      fail($sformatf("%s: %0d DRAM read beats with the granules resident (rate %.3f)", what,
                     u_dram.rd_beats - dram0, rate));
    if (misses != misses0 || hits - hits0 != 2 * granules)
      fail($sformatf("%s: %0d compressed-cache hits and %0d misses, expected %0d hits (rate %.3f)",
                     what, hits - hits0, misses - misses0, 2 * granules, rate));
  endtask

  task automatic test_bw_stream_one_id();
    kind_e kinds[6] = '{KindText, KindSmallInt, KindPointer, KindFloat, KindRuns, KindSparse};
    bit [26:0] base;
    int granules;
    int unsigned misses0;
    int unsigned misses;
    real one;
    real many;
    granules = 96;
    base = 27'h800;
    setup(64);
    for (int g = 0; g < granules; g++)
      place_granule(base + 27'(g), gen_granule(kinds[g % 6]), cfg_data_last + 1 + 28'(4 * g));

    // line 0 of each brings the granule into the compressed cache
    stat(RegStatTagMisses, misses0);
    for (int g = 0; g < granules; g++) rd_line(base + 27'(g), 0, 8'(g % 64));
    drain(100000, "first reads");
    stat(RegStatTagMisses, misses);
    if (misses - misses0 != granules)
      fail($sformatf("first reads: %0d compressed-cache misses, expected %0d", misses - misses0, granules));

    stream_two_passes(base, granules, 1, "one-ID stream", one);
    stream_two_passes(base, granules, 0, "many-ID stream", many);
    if (one < 0.75 || many < 0.75)
      fail($sformatf("beats per cycle %.3f on one ID, %.3f on many IDs, target 0.75", one, many));
    pass($sformatf("beats per cycle %.3f one ID %.3f many IDs", one, many));
  endtask

  task automatic check_reset_values();
    bit [31:0] value;
    reg_rd(RegId, value);
    if (value != 32'h4a47_0001) fail($sformatf("ID %08h after reset", value));
    reg_rd(RegCtrl, value);
    if (value != 0) fail($sformatf("CTRL %08h after reset", value));
    reg_rd(RegIrqStatus, value);
    if (value != 0) fail($sformatf("IRQ_STATUS %08h after reset", value));
    reg_rd(RegErrStatus, value);
    if (value != 0) fail($sformatf("ERR_STATUS %08h after reset", value));
    reg_rd(RegStatus, value);
    if (value[0]) fail("MNT_BUSY after reset");
  endtask

  task automatic test_reset_mid_traffic();
    for (int round = 0; round < 3; round++) begin
      setup(512);
      dram_backpressure(80, 30, 20);
      host_backpressure(90);
      fork
        random_traffic(1500, 0, 128, 32);
      join_none
      wait_cycles(rnd_range(300, 3000));
      if (round == 2) begin
        reg_wr(RegCmd, {29'b0, OpFlush});
        wait_cycles(rnd_range(5, 100));
      end

      // asynchronous assertion between clock edges
      #3 rst_n = 0;
      disable fork;
      repeat (10) @(posedge clk);
      rst_n <= 1;
      model_enable = 0;
      bfm_abort(0);
      @(posedge clk);
      check_reset_values();
      rd_line(9, 0);
      wr_line(9, 1, gen_line(3));
      drain(20000, "requests after reset");
    end
    setup(512);
    random_traffic(1500, 0, 128, 32);
    flush_and_check("after resets");
    pass();
  endtask

  task automatic test_reset_first_cycle();
    longint release_cycle;
    longint ar_at;
    longint aw_at;

    // requests shown during reset and in the first cycle after it
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        setup(64);
        wr_granule(1, gen_granule(KindText));
        drain();
      end
      @(posedge clk);
      rst_n <= 0;
      drive_in_reset = 1;
      @(posedge clk);
      bfm_abort(0);
      rd_line(1, 0, 8'h3);
      wr_line(1, 2, gen_line(3), '1, 8'h4);
      repeat (6) @(posedge clk);
      rst_n <= 1;
      model_enable = 0;
      release_cycle = cycle;
      @(posedge clk);
      drive_in_reset = 0;
      drain(20000, "requests at reset release");
      ar_at = last_ar_cycle - release_cycle;
      aw_at = last_aw_cycle - release_cycle;
    end
    setup(64);
    rd_granule(1);
    drain();
    pass($sformatf("AR accepted %0d and AW %0d cycles after release", ar_at, aw_at));
  endtask

  task automatic test_illegal_req();
    granule_t value;
    setup(64);
    value = gen_granule(KindText);
    wr_granule(1, value);
    drain();
    rd_bad({27'd1, 4'd0, 6'd0}, 8'd1, 3'd6, 8'h1);
    wr_bad({27'd1, 4'd0, 6'd0}, 8'd1, 3'd6, 8'h1);
    rd_line(1, 0, 8'h1);
    rd_bad({27'd1, 4'd2, 6'd0}, 8'd3, 3'd6, 8'h2);
    wr_bad({27'd1, 4'd2, 6'd0}, 8'd0, 3'd5, 8'h2);
    rd_bad({27'd1, 4'd3, 6'd0}, 8'd0, 3'd7, 8'h2);
    wr_bad({27'd1, 4'd3, 6'd0}, 8'd0, 3'd0, 8'h3);
    rd_line(1, 3, 8'h2);
    rd_bad({27'd1, 4'd4, 6'd0}, 8'd255, 3'd6, 8'h5);
    wr_bad({27'd1, 4'd4, 6'd0}, 8'd15, 3'd6, 8'h5);
    wr_line(1, 5, gen_line(3), rnd_strb(), 8'h5);
    rd_line(1, 4, 8'h5);
    rd_bad({27'd1, 4'd5, 6'd0}, 8'd7, 3'd4, 8'h6);
    drain();
    rd_granule(1);
    drain();
    pass();
  endtask

  task automatic test_disabled_slverr();
    // not yet enabled after reset
    rd_line(1, 0, 8'h1);
    wr_line(1, 0, gen_line(3), '1, 8'h2);
    drain(20000, "requests before enable");
    setup(64);
    wr_granule(1, gen_granule(KindText));
    drain();
    reg_wr(RegCtrl, 0);
    model_enable = 0;
    rd_line(1, 0, 8'h1);
    wr_line(1, 0, gen_line(3), '1, 8'h2);
    wr_line(2, 0, gen_line(3), rnd_strb(), 8'h2);
    rd_line(1, 0, 8'h3);
    drain(20000, "requests while disabled");
    reg_wr(RegCtrl, 1);
    model_enable = 1;
    rd_granule(1);
    rd_granule(2);
    drain();
    flush_and_check("after re-enable");
    pass();
  endtask

  // granules held in DRAM only
  task automatic store_in_dram(bit [26:0] granules[$], kind_e kind);
    foreach (granules[i]) wr_granule(granules[i], kind == KindZero ? gen_sparse() : gen_granule(kind));
    drain();
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);
  endtask

  task automatic test_err_gather();
    bit [26:0] grans[$] = '{27'd16, 27'd20, 27'd24, 27'd28};
    line_t data;
    setup(256);
    store_in_dram(grans, KindText);

    // read miss with a failing gather
    u_dram.rd_err[first_sector(16)] = RespSlverr;
    poisoned[16] = 1;
    rd_line(16, 3);
    drain(50000, "failed fill");
    check_err(4'd1, {27'd16, 10'b0}, "gather SLVERR");
    u_dram.rd_err.delete();
    poisoned.delete(16);
    rd_granule(16);
    drain(50000, "retry after error");

    // full-strobe write, then a read that starts the failing fill
    u_dram.rd_err[first_sector(20)] = RespSlverr;
    wr_line(20, 2, gen_line(3));
    drain();
    poisoned[20] = 1;
    rd_line(20, 5);
    drain(50000, "read of poisoned entry");

    // partial write under a failing fill is not merged
    u_dram.rd_err[first_sector(24)] = RespSlverr;
    wr_fail_g[24] = 1;
    wr_line(24, 4, gen_line(3), 64'h0000_ffff_0000_ffff);
    drain(50000, "partial write under failed fill");
    wr_fail_g.delete(24);

    // DECERR under a full and a partial write
    u_dram.rd_err[first_sector(28)] = RespDecerr;
    wr_line(28, 0, gen_line(3));
    drain();
    wr_fail_g[28] = 1;
    wr_line(28, 1, gen_line(3), 64'h00ff_00ff_00ff_00ff);
    drain(50000, "partial write under DECERR");
    wr_fail_g.delete(28);
    poisoned[28] = 1;
    rd_line(28, 9);
    drain(50000, "read of poisoned entry");

    // the write-back fills the written granules again, so they are not poisoned
    u_dram.rd_err.delete();
    poisoned.delete(20);
    poisoned.delete(28);
    rd_granule(24);
    flush_and_check("refilled granules");
    rd_line(20, 7);
    rd_line(28, 11);
    drain();

    // zeroing clears it
    zero_range(16, 13);
    for (int g = 16; g <= 28; g++) model_zero(27'(g));
    rd_line(20, 7);
    rd_line(28, 11);
    flush_and_check("after zero");
    pass();
  endtask

  task automatic test_err_malformed();
    bit [26:0] grans[$] = '{27'd32, 27'd36, 27'd40, 27'd44, 27'd48};
    granule_t block;
    int length[5];
    int decoded;
    granule_t out;
    setup(256);
    store_in_dram(grans, KindZero);

    // five blocks that the library rejects or that decode to the wrong size
    foreach (grans[i]) begin
      bit [127:0] entry;
      case (i)
        0: length[i] = fill_block(8'h41, 990, 16'd1, block);
        1: length[i] = fill_block(8'h42, 1100, 16'd1, block);
        2: begin
          // literal run longer than the block
          length[i] = 20;
          block = '0;
          block[7:0] = 8'hf0;
          block[15:8] = 8'hff;
          for (int k = 2; k < 20; k++) block[8*k+:8] = 8'h43;
        end
        3: length[i] = fill_block(8'h44, 1018, 16'd2, block);
        default: length[i] = fill_block(8'h45, 1018, 16'd1, block) - 3;
      endcase
      decoded = jg_lz4_decompress(block, length[i], out);
      if (decoded == 1024) fail($sformatf("malformed block %0d decodes to 1024 bytes in the library", i));
      entry = read_entry(grans[i]);
      if (entry[124:123] != 2'd2 || entry[122:112] > 256)
        fail($sformatf("granule %0d not stored as LZ4 in one sector", i));
      place_block(entry[27:0], block, length[i]);
      entry[122:112] = 11'(length[i]);
      write_entry(grans[i], entry);
      poisoned[grans[i]] = 1;
      unknown_g[grans[i]] = 1;
    end

    foreach (grans[i]) begin
      unknown_g.delete(grans[i]);
      rd_line(grans[i], 15);
      drain(50000, "read of malformed block");
      if (i == 0) check_err(4'd2, {grans[0], 10'b0}, "malformed block");
    end
    rd_granule(1);
    drain();
    zero_range(32, 17);
    foreach (grans[i]) model_zero(grans[i]);
    rd_granule(40);
    flush_and_check("after zero");
    pass();
  endtask

  // LOW and CRIT against AVAILABLE, polled over APB
  bit poll_run = 0;
  int poll_avail[$];
  bit [31:0] poll_irq[$];

  task automatic poll_watermarks();
    bit [31:0] value;
    bit [31:0] irq_status;
    while (poll_run) begin
      reg_rd(RegAvailable, value);
      reg_rd(RegIrqStatus, irq_status);
      poll_avail.push_back(int'(value));
      poll_irq.push_back(irq_status);
    end
  endtask

  task automatic test_uc4_watermarks();
    int sectors;
    int wm_low;
    int wm_crit;
    int low_at;
    int crit_at;
    int unsigned count_before;
    int unsigned count_after;
    int written;
    longint last_progress;
    int unsigned done_before;
    int unsigned last_write[200];
    sectors = 640;
    wm_low = 256;
    wm_crit = 96;
    setup(1024, 28'(sectors), wm_low, wm_crit);
    reg_wr(RegIrqEnable, 32'hf);
    watchdog = cycle + 3000000;
    poll_run = 1;
    fork
      poll_watermarks();
    join_none

    // random granules until writes stall
    written = 0;
    last_progress = cycle;
    done_before = wr_done;
    while (written < 200) begin
      wr_granule(27'(written), gen_granule(KindRandom), 8'(written));
      last_write[written] = wr_seq;
      written++;
      while (aw_todo.size() > 48 && cycle - last_progress < 6000) begin
        @(posedge clk);
        if (wr_done != done_before) begin
          done_before = wr_done;
          last_progress = cycle;
        end
      end
      if (cycle - last_progress >= 6000) break;
    end
    if (written >= 200) fail("writes never stalled on sectors");
    poll_run = 0;
    wait_cycles(20);

    // levels
    low_at = -1;
    crit_at = -1;
    foreach (poll_irq[i]) begin
      if (low_at < 0 && poll_irq[i][0]) low_at = i;
      if (crit_at < 0 && poll_irq[i][1]) crit_at = i;
      if (low_at < 0 && poll_avail[i] < wm_low)
        fail($sformatf("AVAILABLE %0d below WM_LOW with LOW clear", poll_avail[i]));
    end
    if (low_at < 0) fail("LOW never set");
    if (crit_at < 0) fail("CRIT never set");
    if (poll_avail[low_at] >= wm_low && (low_at + 1 >= poll_avail.size() || poll_avail[low_at+1] >= wm_low))
      fail($sformatf("LOW set at AVAILABLE %0d", poll_avail[low_at]));
    if (poll_avail[crit_at] - 4 >= wm_crit &&
        (crit_at + 1 >= poll_avail.size() || poll_avail[crit_at+1] - 4 >= wm_crit))
      fail($sformatf("CRIT set at AVAILABLE %0d", poll_avail[crit_at]));
    if (!irq) fail("irq_o low with LOW and CRIT enabled and set");

    // reads of granules whose writes are answered pass the held writes
    if (last_write[39] > oldest_write()) fail("writes to the first 40 granules still outstanding");
    for (int g = 0; g < written; g += 3) if (last_write[g] <= oldest_write()) rd_line(27'(g), g % 16, 8'h70);
    while (rd_out.size() + ar_todo.size() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > 200000) fail("reads held behind writes waiting for sectors");
    end

    // zeroing a range returns its sectors and releases the writes
    stat(RegFreeCount, count_before);
    zero_range(0, 40);
    for (int g = 0; g < 40; g++) model_zero(27'(g));
    stat(RegFreeCount, count_after);
    if (count_after <= count_before) fail($sformatf("FREE_COUNT %0d before ZERO, %0d after", count_before, count_after));
    drain(1000000, "held writes after ZERO");
    flush_and_check("after ZERO");
    pass($sformatf("LOW at AVAILABLE %0d CRIT at %0d, stalled after %0d granules", poll_avail[low_at],
                   poll_avail[crit_at], written));
  endtask

  task automatic check_idle(string where);
    bit [31:0] value;
    $display("idle check %s from cycle %0d", where, cycle);
    settle(where);
    clk_status(value);
    if (value[6:0] != 0) fail($sformatf("%s: CLK_STATUS %02h with the block idle", where, value[6:0]));
    reg_rd(RegStatus, value);
    if (!value[1]) fail($sformatf("%s: STATUS.IDLE low with the block idle", where));
  endtask

  // idle stretches for the power monitor after each kind of work
  task automatic test_uc5_idle_power();
    bit [31:0] value;
    int unsigned table0;
    longint unsigned enables0;
    if (macro_models == 0) fail("no RAM macro model carries a power monitor");
    power_checks = 1'b1;
    setup(256);
    check_idle("after FORMAT");

    // the monitor and CLK_STATUS see the same engine clocks when they are forced on
    reg_wr(RegCtrl, 32'h3);
    wait_cycles(4);
    clk_status(value);
    if (value[6:0] != engine_present)
      fail($sformatf("CLK_STATUS %02h with CG_FORCE, expected %02h", value[6:0], engine_present));
`ifndef JG_GATE
    if (engine_en != engine_present)
      fail($sformatf("engine clock enables %02h with CG_FORCE, expected %02h", engine_en, engine_present));
`endif
    reg_wr(RegCtrl, 32'h1);
    check_idle("after CG_FORCE");

    // mixed traffic, then each command
    enables0 = macro_enable_cycles;
    dram_backpressure(80, 30, 20);
    random_traffic(1200, 100, 64, 16);
    drain(400000);
    if (macro_enable_cycles == enables0) fail("no RAM macro enabled during traffic");
    check_idle("after mixed traffic");
    wr_granule(5, gen_granule(KindTrivial));
    wr_granule(6, '0);
    wr_granule(7, gen_granule(KindText));
    drain();
    check_idle("after writes");
    run_cmd(OpFlush);
    check_idle("after FLUSH");
    run_cmd(OpInvalidate);
    check_idle("after INVALIDATE");
    rd_granule(7);
    drain();
    check_idle("after a decode");

    // zero and trivial reads move no data and start no decoder
    table0 = u_dram.rd_beats_table;
    light_reads_begin();
    rd_granule(5);
    rd_granule(6);
    rd_granule(9);
    rd_granule(5);
    drain();
    light_reads_end();
    check_idle("after zero and trivial reads");

    zero_range(100, 64);
    for (int g = 100; g < 164; g++) model_zero(27'(g));
    check_idle("after ZERO");
    reg_wr(RegRangeBase, 0);
    reg_wr(RegRangeCount, 256);
    run_cmd(OpFormat);
    model_clear();
    check_idle("after FORMAT of the range");
    rd_granule(7);
    drain();
    check_idle("after a read");
    pass($sformatf("%0d idle cycles checked on %0d RAM macros, table beats %0d during zero and trivial reads",
                   quiet_cycles_checked, macro_models, u_dram.rd_beats_table - table0));
  endtask

  task automatic test_zero_range();
    setup(512);
    dram_backpressure(80, 24, 16);
    for (int g = 0; g < 22; g++) wr_granule(27'(g), gen_mixed());
    drain();
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);
    for (int g = 22; g < 43; g++) wr_granule(27'(g), gen_mixed());
    drain();
    run_cmd(OpFlush);
    for (int g = 43; g < 64; g++) wr_granule(27'(g), gen_mixed());
    drain();

    // ZERO beside traffic on other granules and reads of the range
    for (int g = 10; g < 54; g++) zeroing[27'(g)] = 1;
    fork
      begin
        random_traffic(800, 100, 64, 16);
        for (int g = 10; g < 54; g += 3) rd_line(27'(g), g % 16, 8'h55);
      end
      zero_range(10, 44);
    join
    zeroing.delete();
    for (int g = 10; g < 54; g++) model_zero(27'(g));
    for (int g = 8; g < 56; g++) rd_line(27'(g), (g * 5) % 16, 8'h56);
    flush_and_check("after ZERO");
    pass();
  endtask

  task automatic test_flush_image();
    bit [31:0] status;
    setup(512);
    dram_backpressure(70, 30, 30);
    random_traffic(1500, 0, 96, 32);
    drain();

    // FLUSH with traffic on other granules: the first set must be in DRAM when it ends
    fork
      random_traffic(1500, 256, 96, 32);
      begin
        reg_wr(RegCmd, {29'b0, OpFlush});
        wait_mnt(1000000, status[2]);
        if (status[2]) fail("FLUSH ended with MNT_ERR");
        foreach (touched[g]) begin
          if (g < 96) begin
            granule_t got;
            string why;
            why = decode_entry(g, read_entry(g), ref_granule(g), 1, got);
            if (why != "") fail($sformatf("granule %h at FLUSH end: %s", g, why));
          end
        end
      end
    join
    flush_and_check("final");
    pass();
  endtask

  task automatic test_invalidate_traffic();
    int unsigned held;
    bit [31:0] status;
    int unsigned seen;
    int unsigned hits0;
    int unsigned hits1;
    setup(512);
    dram_backpressure(80, 30, 20);
    random_traffic(1000, 0, 96, 32);
    drain();
    for (int round = 0; round < 4; round++) begin
      fork
        random_traffic(1200, 0, 96, 32);
        begin
          wait_cycles(rnd_range(100, 1500));
          reg_wr(RegCmd, {29'b0, OpInvalidate});
          held = ar_handshakes + aw_handshakes;
          do begin
            seen = ar_handshakes + aw_handshakes;
            reg_rd(RegStatus, status);
            if (status[0] && seen > held + 1)
              fail($sformatf("%0d requests accepted during INVALIDATE", seen - held));
          end while (status[0]);
        end
      join
      drain(1000000);
    end
    run_cmd(OpInvalidate);
    stat(RegStatTagHits, hits0);
    rd_granule(3);
    drain();
    stat(RegStatTagHits, hits1);
    if (hits1 != hits0) fail("compressed-cache hit after INVALIDATE");
    flush_and_check("final");
    pass();
  endtask

  task automatic test_dr01();
    setup(1024);
    for (int g = 0; g < Cfg.GbufEntries; g++) wr_line(27'(g), 0, gen_line(3), '1, 8'(g));
    drain();

    // the oldest read of one ID misses while younger reads of that ID hit every entry
    rready_pct = 0;
    rd_line(500, 0, 8'h5);
    for (int g = 0; g < Cfg.GbufEntries; g++) rd_line(27'(g), 1, 8'h5);
    for (int i = 0; i < 8; i++) rd_line(27'(600 + i), 0, 8'h5);
    wait_cycles(3000);
    rready_pct = 30;
    drain(200000, "one-ID reads over dirty entries");

    // reads chained behind writes on one ID
    rready_pct = 0;
    for (int i = 0; i < 48; i++) begin
      wr_line(27'(300 + i), i % 16, gen_line(3), rnd_strb(), 8'h7);
      rd_line(27'(300 + i), i % 16, 8'h7);
      rd_line(27'(700 + i), 0, 8'h7);
    end
    wait_cycles(3000);
    rready_pct = 30;
    drain(400000, "write chain");
    host_backpressure(100);
    flush_and_check("final");
    pass();
  endtask

  task automatic test_dr02();
    bit [26:0] grans[$] = '{27'd9};
    setup(64);
    store_in_dram(grans, KindText);
    wr_line(9, 3, gen_line(3));
    rd_line(9, 7);
    rd_line(9, 3);
    drain();
    wr_line(13, 5, gen_line(3));
    rd_line(13, 6);
    drain();
    wr_line(17, 0, gen_line(3));
    flush_and_check("partial granules");
    pass();
  endtask

  task automatic test_dr03();
    int members;
    members = 12;
    setup(12 * 513 + 64);
    for (int k = 0; k < members; k++) wr_granule(set_member(7, k), gen_granule(KindText), 8'(k));
    drain();
    run_cmd(OpFlush);
    evict_buffer();
    for (int k = 0; k < members; k++) rd_granule(set_member(7, k), 8'(k));
    drain(200000, "reads of one set");
    for (int k = 0; k < members; k++) wr_line(set_member(7, k), k, gen_line(1), '1, 8'(k));
    for (int k = members - 1; k >= 0; k--) rd_granule(set_member(7, k), 8'(k));
    flush_and_check("one set");
    pass();
  endtask

  task automatic test_dr04();
    int pool;
    pool = Cfg.SubBlocks / 8 + Cfg.SubBlocks / 16 + 16;
    setup(pool + 64);
    watchdog = 20000000;
    dram_backpressure(80, 30, 30);
    for (int g = 0; g < pool; g++) wr_granule(27'(g), chance(70) ? gen_granule(KindRandom) : gen_mixed(), 8'(g));
    drain(4000000, "fill");
    random_traffic(4000, 0, pool, 64, 40);
    random_traffic(3000, 27'(pool / 2), 24, 8, 50);
    flush_and_check("final");
    pass($sformatf("cfg %s pool %0d granules", CfgName, pool));
  endtask

  task automatic test_dr05();
    longint latency;
    int unsigned count_before;
    int unsigned count_after;
    setup(512);
    wr_granule(200, gen_granule(KindText));
    drain();
    run_cmd(OpFlush);
    evict_buffer();
    for (int g = 0; g < Cfg.GbufEntries; g++) wr_line(27'(g), 0, gen_line(3), '1, 8'(g));
    drain();
    stat(RegStatTagHits, count_before);
    read_latency(200, 15, latency);
    stat(RegStatTagHits, count_after);
    if (count_after == count_before) fail("read of granule 200 did not hit the compressed cache");
    if (latency > 110) fail($sformatf("cache hit after 32 writes took %0d cycles, limit 110", latency));
    pass($sformatf("latency %0d cycles", latency));
  endtask

  task automatic test_dr07();
    int count;
    count = Cfg.TagSets * Cfg.TagWays + Cfg.TagSets * Cfg.TagWays / 4 + 64;
    setup(count + 64);
    watchdog = 20000000;
    reg_wr(RegGenPeriod, 0);
    for (int g = 0; g < count; g++) begin
      wr_line(27'(g), g % 16, gen_line(3), '1, 8'(g));
      if (g % 4 == 3) rd_line(27'(g - 2), (g - 2) % 16, 8'(g));
    end
    drain(8000000, "streaming writes");
    for (int g = 0; g < count; g++) rd_line(27'(g), (g + 1) % 16, 8'(g));
    drain(8000000, "streaming reads");
    flush_and_check("final");
    pass($sformatf("%0d granules", count));
  endtask

  task automatic test_dr08();
    bit [26:0] grans[$] = '{27'd64, 27'd68};
    granule_t block;
    int length;
    bit [127:0] entry;
    setup(256);
    store_in_dram(grans, KindZero);

    // malformed block under a full and then a partial write
    length = fill_block(8'h61, 1018, 16'd0, block);
    entry = read_entry(64);
    place_block(entry[27:0], block, length);
    entry[122:112] = 11'(length);
    write_entry(64, entry);
    unknown_g[64] = 1;
    wr_line(64, 0, gen_line(3));
    drain();
    wr_fail_g[64] = 1;
    wr_line(64, 1, gen_line(3), 64'hf0f0_f0f0_f0f0_f0f0);
    drain(50000, "partial write under malformed fill");
    wr_fail_g.delete(64);
    unknown_g.delete(64);
    poisoned[64] = 1;
    rd_line(64, 2);

    // gather error under a partial write alone drops the entry
    u_dram.rd_err[first_sector(68)] = RespSlverr;
    wr_fail_g[68] = 1;
    wr_line(68, 3, gen_line(3), 64'h1);
    drain(50000, "partial write under failed gather");
    wr_fail_g.delete(68);
    u_dram.rd_err.delete();
    rd_granule(68);

    // the write pipeline keeps going
    for (int g = 80; g < 90; g++) wr_line(27'(g), 0, gen_line(3), rnd_strb());
    flush_and_check("poisoned granule");
    zero_range(64, 1);
    model_zero(64);
    rd_granule(64);
    flush_and_check("after zero");
    pass();
  endtask

  task automatic test_dr10();
    bit [31:0] claimed;
    bit [31:0] dirty;
    bit [31:0] free_count;
    bit [31:0] available;
    setup(256, 28'd400, 0, 120);
    for (int round = 0; round < 16; round++) begin
      bit [26:0] g;
      g = 27'(round % 4);
      wr_granule(g, gen_granule(round % 2 ? KindRandom : KindText));
      drain();
      fork
        run_cmd(OpFlush);
        begin
          wait_cycles(rnd_range(0, 60));
          for (int l = 0; l < 16; l += 3) wr_line(g, l, gen_line(rnd() % 4), rnd_strb());
          rd_granule(g);
        end
      join
      drain();
      reg_rd(RegClaimed, claimed);
      reg_rd(RegDirtyEntries, dirty);
      if (claimed[1:0] != 0) fail($sformatf("CLAIMED %0d not a multiple of 4", claimed));
      if (claimed < 4 * dirty) fail($sformatf("CLAIMED %0d with %0d dirty entries", claimed, dirty));
    end
    flush_and_check("final");
    reg_rd(RegFreeCount, free_count);
    reg_rd(RegAvailable, available);
    if (available != free_count)
      fail($sformatf("AVAILABLE %0d, FREE_COUNT %0d with nothing dirty", available, free_count));
    pass();
  endtask

  task automatic test_dr13();
    longint worst;
    int hits;
    cache_hit_latency(10, worst, hits);
    if (hits < 8) fail($sformatf("only %0d of 10 set members hit the compressed cache", hits));
    pass($sformatf("latency %0d cycles over %0d hits", worst, hits));
  endtask

  task automatic test_dr15();
    int pool;
    pool = Cfg.SubBlocks / 8 + 32;
    setup(pool + 64);
    watchdog = 20000000;
    dram_backpressure(70, 40, 40);
    for (int g = 0; g < pool; g++) wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
    drain(4000000, "fill");
    for (int round = 0; round < 8; round++) begin
      bit [26:0] base;
      int unsigned marker;
      base = 27'(rnd() % (pool - 8));
      for (int g = 0; g < 8; g++) wr_line(base + 27'(g), rnd() % 16, gen_line(3));
      marker = wr_seq;
      while (oldest_write() < marker) @(posedge clk);
      for (int g = 0; g < 8; g++) zeroing[base+27'(g)] = 1;
      fork
        begin
          for (int i = 0; i < 600; i++) begin
            bit [26:0] g;
            g = 27'(rnd() % pool);
            if (g >= base && g < base + 8) rd_line(g, rnd() % 16, 8'(i));
            else if (chance(50)) wr_line(g, rnd() % 16, gen_line(3), '1, 8'(i));
            else rd_line(g, rnd() % 16, 8'(i));
          end
        end
        zero_range(base, 8);
      join
      zeroing.delete();
      for (int g = 0; g < 8; g++) model_zero(base + 27'(g));
      drain(1000000);
    end
    flush_and_check("final");
    pass();
  endtask

  // second review case 1: a hit on a granule during its own write-back
  task automatic test_rev2_1();
    bit [127:0] entry;
    setup(512);
    dram_backpressure(60, 40, 30);
    for (int trial = 0; trial < 12; trial++) begin
      bit [26:0] g;
      g = 27'(300 + trial);
      wr_granule(g, gen_granule(KindText));
      drain();
      run_cmd(OpFlush);
      wr_granule(g, gen_granule(trial % 3 == 0 ? KindRandom : KindPointer));
      drain();
      fork
        run_cmd(OpFlush);
        begin
          wait_cycles(rnd_range(0, 40));
          if (trial % 2) wr_granule(g, '0);
          for (int i = 0; i < 2 * Cfg.GbufEntries; i++) rd_line(evict_base + 27'(i), 0, 8'(i));
          evict_base += 27'(2 * Cfg.GbufEntries);
          rd_granule(g, 8'h77);
        end
      join
      drain();
      if (trial % 2) begin
        run_cmd(OpFlush);
        entry = read_entry(g);
        if (entry != 0) fail($sformatf("granule %h zeroed during write-back is stored as format %0d", g, entry[124:123]));
        rd_granule(g);
      end
    end
    flush_and_check("final");
    pass();
  endtask

  // second review case 2: ZERO and INVALIDATE with a write held for a claim
  task automatic test_rev2_2();
    bit [31:0] available;
    bit [31:0] irq_status;
    wr_rec held;
    line_t data;
    setup(512, 28'd400, 0, 0);
    for (int g = 0; g < 60; g++) wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
    drain(1000000);
    run_cmd(OpFlush);

    for (int part = 0; part < 2; part++) begin
      bit [26:0] g;
      g = part == 0 ? 27'd100 : 27'd120;
      if (part == 1) run_cmd(OpFlush);
      reg_rd(RegAvailable, available);
      reg_wr(RegWmCrit, available);
      reg_wr(RegIrqStatus, 32'hf);
      data = gen_line(3);
      held = wr_line_rec(g, 0, data);
      wait_cycles(3000);
      if (b_out.size() == 0) fail($sformatf("write to clean granule %h not held with AVAILABLE %0d", g, available));
      reg_rd(RegIrqStatus, irq_status);
      if (!irq_status[1]) fail("CRIT not set with a write held");
      if (part == 0) begin
        zero_range(g, 4, 100000);
        for (int k = 0; k < 4; k++) model_zero(g + 27'(k));
        ref_line[{g, 4'd0}] = data;
      end else begin
        run_cmd(OpInvalidate, 100000);
      end
      reg_wr(RegWmCrit, 0);
      drain(200000, "held write");
      rd_granule(g);
      drain();
    end
    flush_and_check("final");
    pass();
  endtask

  // second review case 3: a spilled partial list sector and a later refill
  task automatic test_rev2_3();
    int next;
    setup(512, 28'd2048);
    next = 0;
    for (int round = 0; round < 3; round++) begin
      int count;
      count = 30 + 10 * round;
      for (int g = next; g < next + count; g++) wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
      drain(1000000);
      run_cmd(OpFlush);
      zero_range(27'(next), 5 + 3 * round);
      for (int g = next; g < next + 5 + 3 * round; g++) model_zero(27'(g));
      flush_and_check($sformatf("spill %0d", round));
      next += count;
    end
    for (int g = next; g < next + 60; g++) wr_granule(27'(g), gen_mixed(), 8'(g));
    flush_and_check("refill");
    pass();
  endtask

  // second review case 4: growth with a failing write to the old sector
  task automatic test_rev2_4();
    bit [27:0] old_sector;
    bit [31:0] status;
    bit [31:0] free1;
    bit [31:0] free2;
    setup(256, 28'd4096);
    wr_granule(50, gen_sparse());
    drain();
    run_cmd(OpFlush);
    old_sector = first_sector(50);
    wr_granule(50, gen_granule(KindRandom));
    drain();
    u_dram.wr_err[old_sector] = RespSlverr;
    reg_wr(RegCmd, {29'b0, OpFlush});
    wait_mnt(400000, status[2]);
    if (!status[2]) fail("FLUSH with a failing DRAM write ended without MNT_ERR");
    reg_rd(RegErrStatus, status);
    if (status[3:0] != 4'd4 && status[3:0] != 4'd8) fail($sformatf("ERR_STATUS.CODE %0d", status[3:0]));
    reg_rd(RegFreeCount, free1);
    reg_wr(RegCmd, {29'b0, OpFlush});
    wait_mnt(400000, status[2]);
    wait_cycles(5000);
    reg_rd(RegFreeCount, free2);
    if (free2 < free1) fail($sformatf("FREE_COUNT fell from %0d to %0d over a retry", free1, free2));
    u_dram.wr_err.delete();
    reg_wr(RegErrStatus, 32'h8000_000f);
    flush_and_check("after the error");
    pass($sformatf("free %0d then %0d", free1, free2));
  endtask

  // second review case 6: poison after the entry leaves the buffer
  task automatic test_rev2_6();
    bit [26:0] grans[$] = '{27'd60};
    setup(256);
    store_in_dram(grans, KindText);
    u_dram.rd_err[first_sector(60)] = RespSlverr;
    wr_line(60, 0, gen_line(3));
    drain();
    // four failed fills in a row poison the entry
    poisoned[60] = 1;
    for (int n = 0; n < 4; n++) begin
      rd_line(60, 5 + n);
      drain(50000, "read of a failing granule");
    end
    u_dram.rd_err.delete();
    run_cmd(OpFlush);
    evict_buffer();
    rd_line(60, 7);
    drain();
    run_cmd(OpInvalidate);
    rd_line(60, 9);
    flush_and_check("poisoned in DRAM");
    zero_range(60, 1);
    model_zero(60);
    rd_granule(60);
    flush_and_check("after zero");
    pass();
  endtask

  // INVALIDATE with a read queued behind a write held on sectors
  task automatic test_cex_read_behind_held_write();
    bit [31:0] available;
    bit found;
    setup(512, 28'd400, 0, 0);
    watchdog = cycle + 2000000;
    for (int g = 0; g < 60; g++) wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
    drain(1000000);
    run_cmd(OpFlush);

    // hold a write to an absent granule
    reg_rd(RegAvailable, available);
    reg_wr(RegWmCrit, available);
    reg_wr(RegIrqStatus, 32'hf);
    wr_line(140, 6, gen_line(3));
    wait_cycles(3000);
    if (b_out.size() == 0) fail($sformatf("write to absent granule 140 not held with AVAILABLE %0d", available));

    // a read of the same line, and one of a stored granule
    rd_line(140, 6, 8'h21);
    rd_line(30, 2, 8'h22);
    for (int i = 0; i < 2000 && (ar_todo.size() != 0 || ar_cur != null); i++) @(posedge clk);
    if (ar_todo.size() != 0 || ar_cur != null) fail("read of a line under a held write not accepted");

    run_cmd(OpInvalidate, 100000);
    if (b_out.size() == 0) fail("held write answered during INVALIDATE with no claim released");
    found = 0;
    foreach (rd_out[i]) if (rd_out[i].addr[36:10] == 140) found = 1;
    if (!found) fail("read behind the held write answered before the write was stored");

    // releasing the claim lets the write and then the read finish
    reg_wr(RegWmCrit, 0);
    drain(200000, "held write and read");
    rd_granule(140);
    rd_granule(30);
    flush_and_check("final");
    pass();
  endtask

  // a gather fails after the host rewrote every line, under a write-back
  task automatic test_cex_fill_error_after_rewrite();
    bit [26:0] grans[$] = '{27'd72, 27'd76, 27'd80};
    setup(256);
    store_in_dram(grans, KindText);
    u_dram.rd_latency = 400;
    u_dram.jitter = 0;
    foreach (grans[i]) begin
      bit [26:0] g;
      bit [27:0] sector;
      int unsigned errors;
      g = grans[i];
      sector = first_sector(g);
      u_dram.rd_err[sector] = RespSlverr;
      for (int l = 0; l < 15; l++) wr_line(g, l, gen_line(3));
      drain();
      errors = u_dram.rd_errs_sent;

      // FLUSH starts the fill, and the last line lands while the gather is out
      fork
        run_cmd(OpFlush, 400000, 1);
        begin
          do @(posedge clk); while (!dram_ar_sector_taken(sector));
          wr_line(g, 15, gen_line(3));
          drain(5000, "last line under the gather");
          if (u_dram.rd_errs_sent != errors) fail($sformatf("gather of %h failed before line 15 was stored", g));
        end
      join
      drain();
      if (u_dram.rd_errs_sent == errors) fail($sformatf("gather of %h never failed", g));
      u_dram.rd_err.delete();
      reg_wr(RegErrStatus, 32'h8000_000f);
      rd_granule(g);
      drain(50000, "read after the failed fill");
    end

    u_dram.rd_latency = 24;
    u_dram.jitter = 8;
    flush_and_check("rewritten granules");
    evict_buffer();
    run_cmd(OpInvalidate);
    foreach (grans[i]) rd_granule(grans[i], 8'(i));
    drain();
    pass();
  endtask

  // full-line writes to a granule whose poison sits in a cache tag
  task automatic test_cex_poison_then_full_write();
    bit [26:0] grans[$] = '{27'd90};
    setup(256);
    store_in_dram(grans, KindText);

    // four failed fills poison the granule, and the write-back takes the poison into its tag
    u_dram.rd_err[first_sector(90)] = RespSlverr;
    wr_line(90, 0, gen_line(3));
    drain();
    poisoned[90] = 1;
    for (int n = 0; n < 4; n++) begin
      rd_line(90, 5);
      drain(50000, "read of a failing granule");
    end
    if (u_dram.rd_errs_sent == 0) fail("gather of granule 90 never failed");
    u_dram.rd_err.delete();
    run_cmd(OpFlush);
    evict_buffer();
    rd_line(90, 0);
    drain(50000, "read of written line after write-back");
    evict_buffer();

    // the write-allocated entry serves its own line
    wr_line(90, 3, gen_line(3));
    drain();
    poisoned.delete(90);
    rd_line(90, 3);
    drain(50000, "read of the written line");
    poisoned[90] = 1;
    rd_line(90, 7);
    drain(50000, "read of an unwritten line");

    // a line written after the failure reads SLVERR once written back
    wr_line(90, 9, gen_line(3));
    drain();
    poisoned.delete(90);
    rd_line(90, 9);
    drain(50000, "read of a line written after the failure");
    poisoned[90] = 1;
    run_cmd(OpFlush);
    evict_buffer();
    rd_line(90, 9);
    drain(50000, "read of a written-back line");

    // rewriting every line clears the poison
    evict_buffer();
    wr_granule(90, gen_granule(KindText));
    drain();
    poisoned.delete(90);
    rd_granule(90);
    flush_and_check("rewritten granule");
    evict_buffer();
    run_cmd(OpInvalidate);
    rd_granule(90);
    drain();
    pass();
  endtask

  // partial writes that wait for fills while DIRTY_MAX forces write-backs
  task automatic test_cex_partial_merge_before_writeback();
    bit [26:0] grans[$];
    int count;
    count = Cfg.DirtyMax + 16;
    for (int i = 0; i < count; i++) grans.push_back(27'(400 + i));
    setup(1024);
    store_in_dram(grans, KindText);
    watchdog = cycle + 6000000;

    dram_backpressure(90, 200, 40);
    foreach (grans[i]) wr_line(grans[i], i % 16, gen_line(3), rnd_strb(), 8'(i));
    drain(400000, "partial writes under fills");
    foreach (grans[i]) begin
      wr_line(grans[i], (i + 5) % 16, gen_line(2), rnd_strb(), 8'(i));
      if (i % 3 == 0) wr_line(grans[i], (i + 9) % 16, gen_line(1), rnd_strb(), 8'(i + 1));
    end
    drain(400000, "second round");

    dram_backpressure(100, 24, 8);
    foreach (grans[i]) rd_granule(grans[i], 8'(i));
    drain(400000, "reads");
    flush_and_check("partial writes");
    evict_buffer();
    run_cmd(OpInvalidate);
    foreach (grans[i]) rd_granule(grans[i], 8'(i));
    drain(400000, "reads from DRAM");
    pass($sformatf("%0d granules", count));
  endtask

  // back-to-back misses and inserts in one tag set
  task automatic test_cex_tag_same_set_misses();
    bit [26:0] stored[$];
    int unsigned hits_before;
    int unsigned hits_after;
    setup(6 * 513 + 64);
    for (int k = 0; k < 4; k++) stored.push_back(set_member(11, k));
    store_in_dram(stored, KindText);

    // fills of one set, lookups back to back
    foreach (stored[i]) rd_line(stored[i], 0, 8'(i));
    drain(100000, "fills of one set");
    foreach (stored[i]) rd_granule(stored[i], 8'(i));
    drain();

    // inserts of one set, two of them new members
    foreach (stored[i]) wr_line(stored[i], i, gen_line(1), '1, 8'(i));
    for (int k = 4; k < 6; k++) wr_granule(set_member(11, k), gen_granule(KindText), 8'(k));
    flush_and_check("one set");

    // each member must come back from its own tag
    evict_buffer();
    for (int k = 0; k < 6; k++) begin
      stat(RegStatTagHits, hits_before);
      rd_granule(set_member(11, k), 8'(k));
      drain();
      stat(RegStatTagHits, hits_after);
      if (hits_after == hits_before) fail($sformatf("granule %h did not hit the compressed cache", set_member(11, k)));
    end
    pass();
  endtask

  // two AWs to one granule that has no entry, in consecutive cycles
  task automatic test_cex_same_granule_writes();
    bit [26:0] stored[$];
    wr_rec first[$];
    wr_rec second[$];
    bit [31:0] dirty;
    int adjacent;
    for (int i = 0; i < 8; i++) stored.push_back(27'(528 + i));
    setup(1024);
    store_in_dram(stored, KindText);

    // absent granules first, then granules stored in DRAM
    adjacent = 0;
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 8; i++) begin
        bit [26:0] g;
        g = 27'(520 + 8 * round + i);
        first.push_back(wr_line_rec(g, i, gen_line(3), i % 3 == 1 ? rnd_strb() : '1, 8'(i)));
        second.push_back(wr_line_rec(g, i + 8, gen_line(3), i % 3 == 2 ? rnd_strb() : '1, 8'(i + 16)));
      end
      drain();
      reg_rd(RegDirtyEntries, dirty);
      if (dirty > 8 * (round + 1)) fail($sformatf("DIRTY_ENTRIES %0d after writes to %0d granules", dirty, 8 * (round + 1)));
    end
    foreach (first[i]) if (second[i].aw_cycle == first[i].aw_cycle + 1) adjacent++;
    if (adjacent == 0) fail("no pair of writes accepted in consecutive cycles");

    for (int g = 520; g < 536; g++) rd_granule(27'(g), 8'(g));
    drain();
    flush_and_check("pairs of writes");
    evict_buffer();
    for (int g = 520; g < 536; g++) rd_granule(27'(g), 8'(g));
    drain();
    pass($sformatf("%0d of 16 pairs back to back", adjacent));
  endtask

  // write-backs started beside writes in flight to the same entries
  task automatic test_cex_writeback_beside_write();
    setup(512);
    for (int round = 0; round < 8; round++) begin
      bit [26:0] base;
      base = 27'(100 + 8 * round);
      for (int g = 0; g < 8; g++) wr_line(base + 27'(g), 0, gen_line(3), '1, 8'(g));
      drain();
      fork
        run_cmd(OpFlush);
        begin
          wait_cycles(3 * round);
          for (int i = 0; i < 48; i++)
            wr_line(base + 27'(i % 8), 1 + i / 8, gen_line(3), i % 2 ? rnd_strb() : '1, 8'(i));
        end
      join
      drain();
    end

    // the last FLUSH must find every line written beside a write-back
    flush_and_check("final");
    evict_buffer();
    run_cmd(OpInvalidate);
    for (int g = 100; g < 164; g++) rd_granule(27'(g), 8'(g));
    drain();
    pass();
  endtask

  // partial writes to one line back to back, merged in AW order
  task automatic test_cex_partial_same_line();
    bit [26:0] stored[$];
    bit [63:0] masks[4] = '{64'h0000_ffff_ffff_0000, 64'h00ff_ff00_00ff_ff00, 64'h0f0f_0f0f_0f0f_0f0f,
                            64'hffff_0000_0000_ffff};
    wr_rec first[$];
    wr_rec second[$];
    int adjacent;
    for (int i = 0; i < 8; i++) stored.push_back(27'(600 + i));
    setup(1024);
    store_in_dram(stored, KindText);

    // lines resident for the first half, a fill or a zero granule for the rest
    for (int i = 0; i < 4; i++) rd_granule(stored[i], 8'(i));
    drain();
    adjacent = 0;
    for (int i = 0; i < 12; i++) begin
      bit [26:0] g;
      int l;
      g = i < 8 ? stored[i] : 27'(610 + i);
      l = (3 * i) % 16;
      first.push_back(wr_line_rec(g, l, gen_line(3), masks[i % 4], 8'(i)));
      second.push_back(wr_line_rec(g, l, gen_line(3), masks[(i + 1) % 4], 8'(i + 16)));
      if (i % 2) wr_line(g, l, gen_line(3), rnd_strb(), 8'(i + 32));
    end
    drain();
    foreach (first[i]) if (second[i].aw_cycle == first[i].aw_cycle + 1) adjacent++;
    if (adjacent == 0) fail("no pair of partial writes accepted in consecutive cycles");

    for (int i = 0; i < 12; i++) rd_line(first[i].addr[36:10], first[i].addr[9:6], 8'(i));
    drain();
    for (int i = 0; i < 12; i++) rd_granule(first[i].addr[36:10], 8'(i));
    flush_and_check("merged lines");
    evict_buffer();
    for (int i = 0; i < 12; i++) rd_line(first[i].addr[36:10], first[i].addr[9:6], 8'(i));
    drain();
    pass($sformatf("%0d of 12 pairs back to back", adjacent));
  endtask


  // table lines: entry g sits in the DRAM sector of granules g & ~15
  localparam int TableConflicts = 10;

  function automatic bit [27:0] table_sector(bit [26:0] g);
    bit [35:0] addr;
    addr = entry_addr(g);
    return addr[35:8];
  endfunction

  function automatic bit [29:0] table_line(bit [26:0] g);
    bit [35:0] addr;
    addr = entry_addr(g);
    return addr[35:6];
  endfunction

  // granule k of those whose table lines share a table-cache set with the line of g
  function automatic bit [26:0] table_conflict(bit [26:0] g, int k);
    return g + 27'(k * 4 * Cfg.SttSets);
  endfunction

  task automatic format_range(bit [26:0] base, int count);
    reg_wr(RegRangeBase, 32'(base));
    reg_wr(RegRangeCount, count);
    run_cmd(OpFormat);
  endtask

  // formats the granules of the test and the lines that compete with g's line in the table cache
  task automatic table_setup(bit [26:0] g);
    setup(64);
    for (int k = 1; k <= TableConflicts; k++) format_range(table_conflict(g, k) & ~27'h3, 4);
  endtask

  task automatic push_table_line(bit [26:0] g, bit [7:0] id);
    for (int k = 1; k <= TableConflicts; k++) rd_line(table_conflict(g, k), k % 16, id);
  endtask

  task automatic check_table_err(bit [3:0] code, bit [26:0] g, string where);
    bit [31:0] status;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [35:0] addr;
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, lo);
    reg_rd(RegErrAddrHi, hi);
    addr = {hi[3:0], lo};
    if (status[3:0] != code)
      fail($sformatf("%s: ERR_STATUS.CODE %0d, expected %0d", where, status[3:0], code));
    if (addr[35:8] != table_sector(g))
      fail($sformatf("%s: ERR_ADDR %h, expected the table line at %h", where, addr, {table_line(g), 6'b0}));
    reg_wr(RegErrStatus, 32'h8000_000f);
  endtask

  // the granule's table update must stay on chip: reads give the latest data or SLVERR, never
  // the old entry with OKAY, and the final image accounts for every sector
  task automatic table_update_at_risk(bit [26:0] g);
    resp_any_g[g] = 1;
    poison_any[g] = 1;
  endtask

  task automatic table_final_check(bit [26:0] granules[$], string where);
    u_dram.wr_err.delete();
    u_dram.rd_err.delete();
    dram_backpressure(100, 24, 8);
    run_cmd(OpFlush, 400000, 1);
    run_cmd(OpInvalidate, 400000, 1);
    foreach (granules[i]) rd_granule(granules[i], 8'(i));
    drain(100000, where);
    reg_wr(RegErrStatus, 32'h8000_000f);
    flush_and_check(where);
  endtask

  // port activity around a table line, for the timing of the error cases
  bit table_watch = 0;
  longint table_data_aw[$];
  longint table_read_errs[$];
  longint table_data_b[$];

  always @(posedge clk) begin
    if (table_watch) begin
      repeat (dram_b_taken()) table_data_b.push_back(cycle);
      if (dram_aw_data_taken()) table_data_aw.push_back(cycle);
      repeat (dram_r_errors_taken()) table_read_errs.push_back(cycle);
    end
  end

  function automatic int unsigned sector_writes(bit [27:0] sector);
    return u_dram.wr_to_sector.exists(sector) ? u_dram.wr_to_sector[sector] : 0;
  endfunction

  // a dirty table line is written back in place from a set of dirty lines and its DRAM write fails
  task automatic test_stt_wr_err_victim();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] member;
    bit [27:0] sector;
    int unsigned errors;
    int unsigned written;
    longint start;
    g = 27'd20;
    sector = table_sector(g);
    grans.push_back(g);
    for (int k = 1; k <= 4; k++) grans.push_back(table_conflict(g, k));
    table_setup(g);
    store_in_dram(grans, KindText);
    reg_wr(RegErrStatus, 32'h8000_000f);

    // An install writes back in place only a dirty way with fewer than two failed writes. Three
    // lines of the set are zeroed and fail both writes of one FLUSH, so that the line of g,
    // zeroed next into the fourth way, is the only one an install can write back.
    for (int k = 1; k <= 3; k++) begin
      member = table_conflict(g, k);
      u_dram.wr_err[table_sector(member)] = RespSlverr;
      zero_range(member, 1);
      model_zero(member);
    end
    run_cmd(OpFlush, 400000, 1);
    for (int k = 1; k <= 3; k++) u_dram.wr_err.delete(table_sector(table_conflict(g, k)));
    reg_wr(RegErrStatus, 32'h8000_000f);
    errors = u_dram.wr_errs_answered;
    u_dram.wr_err[sector] = RespSlverr;
    zero_range(g, 1);
    model_zero(g);
    table_update_at_risk(g);

    // the install for the ZERO of a fifth line of the set writes back the line of g
    written = sector_writes(sector);
    zero_range(table_conflict(g, 4), 1);
    model_zero(table_conflict(g, 4));
    if (sector_writes(sector) == written) fail("no write of the table line for the install");
    start = cycle;
    while (u_dram.wr_errs_answered == errors && cycle - start < 20000) @(posedge clk);
    if (u_dram.wr_errs_answered == errors) fail("no write of the table line failed");

    // the line must still be in the table cache, so the granule reads as zero or SLVERR
    for (int round = 0; round < 3; round++) begin
      evict_buffer();
      rd_granule(g, 8'h40);
      drain(100000, "reads after the failed victim write");
      push_table_line(g, 8'(round));
      drain(100000, "reads of competing table lines");
    end
    check_table_err(4'd4, g, "victim write error");
    table_final_check(grans, "after the victim write error");
    pass($sformatf("%0d writes of the line, %0d failed", sector_writes(sector) - written,
                   u_dram.wr_errs_answered - errors));
  endtask

  // a table line written by FLUSH is evicted clean before its failing B response
  task automatic test_stt_wr_err_clean_evict();
    bit [26:0] g;
    bit [26:0] grans[$];
    int unsigned errors;
    longint aw_at;
    bit [29:0] line;
    g = 27'd36;
    line = table_line(g);
    grans.push_back(g);
    table_setup(g);
    store_in_dram(grans, KindText);
    zero_range(g, 1);
    model_zero(g);
    table_update_at_risk(g);
    reg_wr(RegErrStatus, 32'h8000_000f);
    errors = u_dram.wr_errs_answered;
    u_dram.wr_err[table_sector(g)] = RespSlverr;
    u_dram.wr_latency = 3000;
    u_dram.jitter = 0;
    aw_at = -1;
    fork
      run_cmd(OpFlush, 400000, 1);
      begin
        do @(posedge clk); while (!dram_aw_line_taken(line));
        aw_at = cycle;
        push_table_line(g, 8'h50);
        drain(20000, "reads of competing table lines");
        if (u_dram.wr_errs_answered != errors)
          fail("the table line write failed before the competing reads were answered");
      end
    join
    if (u_dram.wr_errs_answered == errors) fail("no write of the table line failed");
    u_dram.wr_latency = 12;
    u_dram.jitter = 8;
    check_table_err(4'd4, g, "write error after a clean eviction");

    // the line is gone from the table cache, so these reads go to the table in DRAM
    for (int round = 0; round < 2; round++) begin
      evict_buffer();
      rd_granule(g, 8'h51);
      drain(100000, "reads after the clean eviction");
      push_table_line(g, 8'h52);
      drain(100000, "reads of competing table lines");
    end
    table_final_check(grans, "after the write error on an evicted line");
    pass($sformatf("line written at cycle %0d, %0d table line writes failed", aw_at,
                   u_dram.wr_errs_answered - errors));
  endtask

  // a table entry write waits on a line whose fill fails twice
  task automatic test_stt_fill_err_parked();
    bit [26:0] g;
    bit [26:0] other;
    bit [26:0] grans[$];
    longint scatter_at;
    longint fill_at;
    longint written_at;
    bit [27:0] sector;
    g = 27'd40;
    other = g + 1;
    sector = table_sector(g);
    grans.push_back(g);
    grans.push_back(other);
    table_setup(g);
    store_in_dram(grans, KindText);
    wr_granule(g, gen_granule(KindText));
    drain();
    table_update_at_risk(g);
    reg_wr(RegErrStatus, 32'h8000_000f);

    // FLUSH writes the granule back with slow B responses. While they are out, the table line
    // leaves the table cache and a read of the other granule starts a slow fill of it that fails
    // twice, so that the new entry, sent after the last B, waits on that fill.
    u_dram.wr_latency = 2500;
    u_dram.jitter = 0;
    table_data_aw.delete();
    table_read_errs.delete();
    table_data_b.delete();
    table_watch = 1;
    fill_at = -1;
    fork
      run_cmd(OpFlush, 400000, 1);
      begin
        do @(posedge clk); while (!dram_aw_data_taken());
        scatter_at = cycle;
        push_table_line(g, 8'h60);
        drain(2000, "reads of competing table lines");
        u_dram.rd_err[sector] = RespSlverr;
        u_dram.rd_latency = 1500;

        // the read of the other granule waits on the failing fill, so it must get SLVERR
        poisoned[other] = 1;
        rd_line(other, 0, 8'h61);
        do @(posedge clk); while (!dram_ar_sector_taken(sector));
        fill_at = cycle;
        poisoned.delete(other);
        drain(20000, "read of the failing table line");
      end
    join
    table_watch = 0;
    dram_backpressure(100, 24, 8);
    if (table_read_errs.size() < 2)
      fail($sformatf("%0d failed reads of the table line, expected two", table_read_errs.size()));
    written_at = -1;
    foreach (table_data_b[i]) if (table_data_b[i] < table_read_errs[1]) written_at = table_data_b[i];
    if (written_at < fill_at || written_at + 50 > table_read_errs[1])
      fail($sformatf("last B of the write-back at cycle %0d, outside the fill from %0d to %0d", written_at,
                     fill_at, table_read_errs[1]));
    check_table_err(4'd5, g, "table line read error");

    // the parked update is poisoned, so the granule reads SLVERR from DRAM and is stored poisoned
    resp_any_g.delete(g);
    poison_any.delete(g);
    poisoned[g] = 1;
    table_final_check(grans, "after the parked write");
    pass($sformatf("write-back from %0d, B at %0d, fill from %0d failed at %0d and %0d", scatter_at,
                   written_at, fill_at, table_read_errs[0], table_read_errs[1]));
  endtask

  // FLUSH and INVALIDATE while DRAM refuses every write to the table region
  task automatic test_stt_flush_err_invalidate();
    bit [26:0] grans[$];
    int unsigned errors;
    setup(64);
    for (int i = 0; i < 8; i++) grans.push_back(27'd48 + 27'(i));
    store_in_dram(grans, KindText);

    // new contents of another length or format, so that the old entry cannot pass for them
    foreach (grans[i]) begin
      case (i % 4)
        0: wr_granule(grans[i], gen_granule(KindTrivial));
        1: wr_granule(grans[i], '0);
        2: wr_granule(grans[i], gen_granule(KindPointer));
        default: wr_granule(grans[i], gen_granule(KindRandom));
      endcase
      table_update_at_risk(grans[i]);
    end
    drain(100000, "writes of new contents");
    reg_wr(RegErrStatus, 32'h8000_000f);
    errors = u_dram.wr_errs_table;
    u_dram.wr_err_table = RespSlverr;

    run_cmd(OpFlush, 400000, 1);
    if (u_dram.wr_errs_table == errors) fail("no table line write failed during FLUSH");
    check_table_err(4'd4, grans[0], "FLUSH with table writes refused");

    // INVALIDATE drops every copy that DRAM holds, so the reads after it reach the table
    run_cmd(OpInvalidate, 400000, 1);
    foreach (grans[i]) rd_granule(grans[i], 8'(i));
    drain(100000, "reads after INVALIDATE");

    u_dram.wr_err_table = 0;
    evict_buffer();
    foreach (grans[i]) rd_granule(grans[i], 8'(i));
    drain(100000, "reads after DRAM recovered");
    table_final_check(grans, "after INVALIDATE with table writes refused");
    pass($sformatf("%0d table line writes failed", u_dram.wr_errs_table - errors));
  endtask

  // The bound of one request whose table line misses: the compressed-cache hit budget of 110
  // cycles for the on-chip path, two table line reads and two table line writes (one already in
  // flight in the set and one written back in place), each at the DRAM model's latency and
  // jitter, and twice that for arbitration.
  function automatic int table_miss_bound();
    return 2 * (110 + 2 * (u_dram.rd_latency + u_dram.jitter) + 2 * (u_dram.wr_latency + u_dram.jitter));
  endfunction

  task automatic timed_drain(int bound, string what, inout longint worst);
    longint start;
    start = cycle;
    drain(bound, what);
    if (cycle - start > worst) worst = cycle - start;
  endtask

  // the four lines of the table-cache set of g are made dirty, and two FLUSH steps fail on each
  task automatic refuse_set(bit [26:0] g);
    bit [26:0] member;
    int unsigned errors;
    int unsigned written[4];
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit found;
    reg_wr(RegErrStatus, 32'h8000_000f);
    errors = u_dram.wr_errs_answered;
    for (int k = 0; k < 4; k++) begin
      member = table_conflict(g, k);
      written[k] = sector_writes(table_sector(member));
      u_dram.wr_err[table_sector(member)] = RespSlverr;
      zero_range(member, 1);
      model_zero(member);
      table_update_at_risk(member);
    end
    run_cmd(OpFlush, 400000, 1);
    run_cmd(OpFlush, 400000, 1);
    for (int k = 0; k < 4; k++)
      if (sector_writes(table_sector(table_conflict(g, k))) == written[k])
        fail($sformatf("no write of the table line of granule %h", table_conflict(g, k)));
    if (u_dram.wr_errs_answered == errors) fail("no table line write failed");
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, low);
    reg_rd(RegErrAddrHi, high);
    if (status[3:0] != 4'd4) fail($sformatf("ERR_STATUS.CODE %0d, expected 4", status[3:0]));
    found = 0;
    for (int k = 0; k < 4; k++) if ({high[3:0], low[31:8]} == table_sector(table_conflict(g, k))) found = 1;
    if (!found) fail($sformatf("ERR_ADDR %h is in none of the four table lines", {high[3:0], low}));
    reg_wr(RegErrStatus, 32'h8000_000f);
  endtask

  // every way of one table-cache set holds a line whose DRAM writes fail
  task automatic test_stt_wr_err_full_set();
    bit [26:0] g;
    bit [26:0] spare;
    bit [26:0] grans[$];
    bit [26:0] member;
    int unsigned errors;
    int bound;
    longint spare_worst;
    longint worst;
    line_t data;
    g = 27'd24;
    spare = 27'd40;
    bound = table_miss_bound();
    setup(64);
    for (int k = 1; k <= TableConflicts; k++) begin
      format_range(table_conflict(g, k) & ~27'h3, 4);
      format_range(table_conflict(spare, k) & ~27'h3, 4);
    end
    for (int k = 0; k < 4; k++) begin
      grans.push_back(table_conflict(g, k));
      grans.push_back(table_conflict(spare, k));
    end
    store_in_dram(grans, KindText);

    // the same accesses on a set of four dirty lines that DRAM takes, which the bound must cover
    spare_worst = 0;
    for (int k = 0; k < 4; k++) begin
      zero_range(table_conflict(spare, k), 1);
      model_zero(table_conflict(spare, k));
    end
    for (int k = 4; k < 8; k++) begin
      rd_line(table_conflict(spare, k), k, 8'(k));
      timed_drain(bound, "read in a set of dirty lines", spare_worst);
    end
    run_cmd(OpFlush);
    errors = u_dram.wr_errs_answered;
    refuse_set(g);

    // one request at a time on the set whose ways cannot be written
    worst = 0;
    for (int k = 0; k < 4; k++) begin
      rd_line(table_conflict(g, k), k, 8'(k));
      timed_drain(bound, "read of a granule held in the set", worst);
    end
    for (int k = 4; k < 8; k++) begin
      member = table_conflict(g, k);
      resp_any_g[member] = 1;
      rd_line(member, k, 8'(k));
      timed_drain(bound, $sformatf("read of granule %h", member), worst);
    end
    for (int k = 8; k <= TableConflicts; k++) begin
      member = table_conflict(g, k);
      grans.push_back(member);
      table_update_at_risk(member);
      data = gen_line(3);
      wr_line(member, 2, data, '1, 8'(k));
      timed_drain(bound, $sformatf("write of granule %h", member), worst);
      rd_line(member, 2, 8'(k));
      timed_drain(bound, $sformatf("read of the written line of granule %h", member), worst);
      rd_line(member, 9, 8'(k));
      timed_drain(bound, $sformatf("read of another line of granule %h", member), worst);
    end

    u_dram.wr_err.delete();
    table_final_check(grans, "after write errors on a full set");
    pass($sformatf("bound %0d cycles, worst %0d with DRAM writes failing and %0d without, %0d table line writes failed",
                   bound, worst, spare_worst, u_dram.wr_errs_answered - errors));
  endtask

  // an update of a line that the table cache serves without a way, while DRAM refuses every
  // write to the table region
  task automatic test_stt_wr_err_bypass();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] member;
    int unsigned errors;
    g = 27'd24;
    table_setup(g);
    for (int k = 0; k < 4; k++) grans.push_back(table_conflict(g, k));
    store_in_dram(grans, KindText);
    refuse_set(g);

    // the update reaches the table cache in the write-back of FLUSH
    member = table_conflict(g, 5);
    grans.push_back(member);
    table_update_at_risk(member);
    errors = u_dram.wr_errs_table;
    u_dram.wr_err_table = RespSlverr;
    wr_granule(member, gen_granule(KindTrivial), 8'h50);
    drain(100000, "writes of a granule of the set");
    run_cmd(OpFlush, 400000, 1);
    run_cmd(OpInvalidate, 400000, 1);
    rd_granule(member, 8'h51);
    drain(100000, "reads after INVALIDATE");

    u_dram.wr_err_table = 0;
    u_dram.wr_err.delete();
    evict_buffer();
    rd_granule(member, 8'h52);
    drain(100000, "reads after DRAM recovered");
    table_final_check(grans, "after a refused update of a line outside the cache");
    pass($sformatf("%0d table line writes failed with the region refused", u_dram.wr_errs_table - errors));
  endtask

  // a read of a line that the table cache would serve without a way, while DRAM fails its reads
  task automatic test_stt_rd_err_bypass();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] member;
    int bound;
    longint worst;
    g = 27'd24;
    bound = table_miss_bound();
    table_setup(g);
    for (int k = 0; k < 4; k++) grans.push_back(table_conflict(g, k));
    store_in_dram(grans, KindText);
    refuse_set(g);

    // the table line cannot be read, so the read fails after two attempts
    member = table_conflict(g, 6);
    u_dram.rd_err[table_sector(member)] = RespSlverr;
    poisoned[member] = 1;
    worst = 0;
    rd_line(member, 3, 8'h60);
    timed_drain(bound, $sformatf("read of granule %h, whose table line fails", member), worst);
    poisoned.delete(member);
    check_table_err(4'd5, member, "table line read error in a full set");

    u_dram.rd_err.delete();
    u_dram.wr_err.delete();
    rd_line(member, 3, 8'h61);
    drain(100000, "read after DRAM recovered");
    table_final_check(grans, "after a read error on a line outside the cache");
    pass($sformatf("bound %0d cycles, SLVERR after %0d", bound, worst));
  endtask

  // two updates of lines outside a refused set while DRAM refuses every write to the table
  // region, so that the second finds the spare line refused as well
  task automatic test_stt_wr_err_spare();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] member;
    int unsigned errors;
    g = 27'd24;
    table_setup(g);
    for (int k = 0; k < 4; k++) grans.push_back(table_conflict(g, k));
    store_in_dram(grans, KindText);
    refuse_set(g);

    errors = u_dram.wr_errs_table;
    u_dram.wr_err_table = RespSlverr;
    for (int k = 5; k <= 6; k++) begin
      member = table_conflict(g, k);
      grans.push_back(member);
      table_update_at_risk(member);
      wr_granule(member, gen_granule(KindTrivial), 8'(k));
      drain(100000, "writes of a granule of the set");
      run_cmd(OpFlush, 400000, 1);
      run_cmd(OpFlush, 400000, 1);
    end
    run_cmd(OpInvalidate, 400000, 1);
    for (int k = 5; k <= 6; k++) rd_granule(table_conflict(g, k), 8'h50);
    drain(100000, "reads after INVALIDATE");

    u_dram.wr_err_table = 0;
    u_dram.wr_err.delete();
    evict_buffer();
    for (int k = 5; k <= 6; k++) rd_granule(table_conflict(g, k), 8'h51);
    drain(100000, "reads after DRAM recovered");
    table_final_check(grans, "after refused updates beside a refused spare line");
    pass($sformatf("%0d table line writes failed with the region refused", u_dram.wr_errs_table - errors));
  endtask

  // updates of four lines of a refused set while DRAM refuses every write to the table region:
  // the first fills the spare line, the next two both slots, and the last finds none
  task automatic test_stt_wr_err_slots_full();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] member;
    bit [26:0] stored;
    g = 27'd24;
    stored = 27'd40;
    table_setup(g);
    for (int k = 0; k < 4; k++) grans.push_back(table_conflict(g, k));
    grans.push_back(stored);
    store_in_dram(grans, KindText);
    refuse_set(g);

    u_dram.wr_err_table = RespSlverr;
    for (int k = 5; k <= 7; k++) begin
      member = table_conflict(g, k);
      table_update_at_risk(member);
      wr_granule(member, gen_granule(KindTrivial), 8'(k));
      drain(100000, "writes of a granule of the set");
      run_cmd(OpFlush, 400000, 1);
      run_cmd(OpFlush, 400000, 1);
    end
    member = table_conflict(g, 8);
    table_update_at_risk(member);
    reg_wr(RegErrStatus, 32'h8000_000f);
    wr_granule(member, gen_granule(KindTrivial), 8'h57);
    drain(100000, "writes of a granule of the set");
    run_cmd(OpFlush, 400000, 1);
    check_table_err(4'd9, member, "update that no slot could keep");

    // every read that needs a table entry fails, also of a granule that no error touched
    poisoned[stored] = 1;
    rd_line(stored, 2, 8'h58);
    drain(100000, "read of a stored granule in the fatal state");
    poisoned.delete(stored);

    // FORMAT ends the fatal state
    u_dram.wr_err_table = 0;
    u_dram.wr_err.delete();
    format_range(27'd0, 64);
    for (int i = 0; i < 64; i++) model_zero(27'(i));
    rd_line(g, 1, 8'h59);
    rd_line(stored, 2, 8'h5a);
    drain(100000, "reads after FORMAT");
    pass("code 9 named the line, and reads failed until FORMAT");
  endtask

  // a read of a line of a refused set whose reads fail, once the spare line is refused as well
  task automatic test_stt_rd_err_spare();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] member;
    int bound;
    longint worst;
    g = 27'd24;
    bound = table_miss_bound();
    table_setup(g);
    for (int k = 0; k < 4; k++) grans.push_back(table_conflict(g, k));
    store_in_dram(grans, KindText);
    refuse_set(g);

    // the update of a fifth line of the set fills the spare line, and two FLUSH steps fail on it
    member = table_conflict(g, 5);
    grans.push_back(member);
    table_update_at_risk(member);
    u_dram.wr_err[table_sector(member)] = RespSlverr;
    wr_granule(member, gen_granule(KindTrivial), 8'h55);
    drain(100000, "writes of a granule of the set");
    run_cmd(OpFlush, 400000, 1);
    run_cmd(OpFlush, 400000, 1);
    reg_wr(RegErrStatus, 32'h8000_000f);

    // the table line of a sixth line cannot be read, so the read fails after two attempts
    member = table_conflict(g, 6);
    u_dram.rd_err[table_sector(member)] = RespSlverr;
    poisoned[member] = 1;
    worst = 0;
    rd_line(member, 3, 8'h60);
    timed_drain(bound, $sformatf("read of granule %h, whose table line fails", member), worst);
    poisoned.delete(member);
    check_table_err(4'd5, member, "table line read error beside a refused spare line");

    u_dram.rd_err.delete();
    u_dram.wr_err.delete();
    rd_line(member, 3, 8'h61);
    drain(100000, "read after DRAM recovered");
    table_final_check(grans, "after a read error beside a refused spare line");
    pass($sformatf("bound %0d cycles, SLVERR after %0d", bound, worst));
  endtask

  task automatic run_test(string name);
    string bare;
    bare = name.substr(0, 4) == "test_" ? name.substr(5, name.len() - 1) : name;
    do_reset();
    // Each test runs in a fork of its own, which Verilator compiles as a function of its own, so
    // that the coverage build spreads the tests over many files instead of one huge coroutine.
    case (bare)
      "smoke": fork test_smoke(); join
      "uc1_directed": fork test_uc1_directed(); join
      "uc1_random": fork test_uc1_random(); join
      "uc2_corpus": fork test_uc2_corpus(); join
      "lat_gbuf_hit": fork test_lat_gbuf_hit(); join
      "lat_cache_hit": fork test_lat_cache_hit(); join
      "bw_stream": fork test_bw_stream(); join
      "bw_stream_one_id": fork test_bw_stream_one_id(); join
      "reset_mid_traffic": fork test_reset_mid_traffic(); join
      "reset_first_cycle": fork test_reset_first_cycle(); join
      "illegal_req": fork test_illegal_req(); join
      "disabled_slverr": fork test_disabled_slverr(); join
      "err_gather": fork test_err_gather(); join
      "err_malformed": fork test_err_malformed(); join
      "uc4_watermarks": fork test_uc4_watermarks(); join
      "uc5_idle_power": fork test_uc5_idle_power(); join
      "zero_range": fork test_zero_range(); join
      "flush_image": fork test_flush_image(); join
      "invalidate_traffic": fork test_invalidate_traffic(); join
      "dr01": fork test_dr01(); join
      "dr02": fork test_dr02(); join
      "dr03": fork test_dr03(); join
      "dr04": fork test_dr04(); join
      "dr05": fork test_dr05(); join
      "dr07": fork test_dr07(); join
      "dr08": fork test_dr08(); join
      "dr10": fork test_dr10(); join
      "dr13": fork test_dr13(); join
      "dr15": fork test_dr15(); join
      "rev2_1": fork test_rev2_1(); join
      "rev2_2": fork test_rev2_2(); join
      "rev2_3": fork test_rev2_3(); join
      "rev2_4": fork test_rev2_4(); join
      "rev2_6": fork test_rev2_6(); join
      "cex_read_behind_held_write": fork test_cex_read_behind_held_write(); join
      "cex_fill_error_after_rewrite": fork test_cex_fill_error_after_rewrite(); join
      "cex_poison_then_full_write": fork test_cex_poison_then_full_write(); join
      "cex_partial_merge_before_writeback": fork test_cex_partial_merge_before_writeback(); join
      "cex_tag_same_set_misses": fork test_cex_tag_same_set_misses(); join
      "cex_same_granule_writes": fork test_cex_same_granule_writes(); join
      "cex_writeback_beside_write": fork test_cex_writeback_beside_write(); join
      "cex_partial_same_line": fork test_cex_partial_same_line(); join
      "stt_wr_err_victim": fork test_stt_wr_err_victim(); join
      "stt_wr_err_clean_evict": fork test_stt_wr_err_clean_evict(); join
      "stt_fill_err_parked": fork test_stt_fill_err_parked(); join
      "stt_flush_err_invalidate": fork test_stt_flush_err_invalidate(); join
      "stt_wr_err_full_set": fork test_stt_wr_err_full_set(); join
      "stt_wr_err_bypass": fork test_stt_wr_err_bypass(); join
      "stt_rd_err_bypass": fork test_stt_rd_err_bypass(); join
      "stt_wr_err_spare": fork test_stt_wr_err_spare(); join
      "stt_rd_err_spare": fork test_stt_rd_err_spare(); join
      "stt_err_random": fork test_stt_err_random(); join
      "held_write_progress": fork test_held_write_progress(); join
      "stt_wr_err_slots_full": fork test_stt_wr_err_slots_full(); join
      "stream_malformed": fork test_stream_malformed(); join
      "idle_starved_read_dram": fork test_idle_starved_read_dram(); join
      "idle_starved_light": fork test_idle_starved_light(); join
      "idle_starved_half": fork test_idle_starved_half(); join
      "idle_decode_tail": fork test_idle_decode_tail(); join
      "idle_evict_dirty_tags": fork test_idle_evict_dirty_tags(); join
      "idle_slow_dram": fork test_idle_slow_dram(); join
      "idle_fill_fail": fork test_idle_fill_fail(); join
      "idle_table_dirty_set": fork test_idle_table_dirty_set(); join
      default: begin
        bit found;
        run_maint_test(bare, found);
        if (!found) run_slot_test(bare, found);
        if (!found) fail({"unknown test ", name});
      end
    endcase
    if (!passed) fail("test returned without a verdict");
  endtask
