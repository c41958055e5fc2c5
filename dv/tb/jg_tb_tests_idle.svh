  // entries that fills may take beside the dirty ones
  localparam int IdleFills = Cfg.GbufEntries - Cfg.DirtyMax;
  localparam bit [26:0] IdleZeroBase = 27'd32;

  // CLK_STATUS read with its access phase 64 cycles after the last response and then every other
  // cycle, with the engine clock and chip enables watched to the end of the stretch
  task automatic idle_watch(string where, int watch, output bit ok, output string figures);
    bit [31:0] at_limit;
    bit [31:0] value;
    longint last;
    longint first_zero;
    longint engine_quiet;
    longint macro_quiet;
    int unsigned beats;
    last = last_rsp_cycle;
    beats = u_dram.rd_beats + u_dram.wr_beats;
    reg_rd_at(last + 63, RegClkStatus, at_limit);
    first_zero = at_limit[6:0] == 0 ? 64 : -1;
    for (int at = 66; first_zero < 0 && at <= watch; at += 2) begin
      reg_rd_at(last + at - 1, RegClkStatus, value);
      if (value[6:0] == 0) first_zero = at;
    end
    while (cycle < last + watch) @(posedge clk);
    if (pending() != 0) fail($sformatf("%s: requests issued during the idle stretch", where));
    beats = u_dram.rd_beats + u_dram.wr_beats - beats;

    engine_quiet = idle_engine_at + 1 - last;
    macro_quiet = idle_macro_at + 1 - last;
    if (engine_quiet < 0) engine_quiet = 0;
    if (macro_quiet < 0) macro_quiet = 0;
    ok = at_limit[6:0] == 0 && engine_quiet <= QuietCycles && macro_quiet <= QuietCycles;
    figures = $sformatf("last response at %0d, CLK_STATUS %02h at +64, %s, engine enables low from +%0d, chip enables from +%0d, %0d DRAM beats after it",
                        last, at_limit[6:0],
                        first_zero < 0 ? $sformatf("not 0 by +%0d", watch) : $sformatf("first 0 at +%0d", first_zero),
                        engine_quiet, macro_quiet, beats);
  endtask

  function automatic void idle_preconditions();
`ifdef JG_GATE
    fail("the engine clock enables are not visible in a netlist");
`endif
    if (macro_models == 0) fail("no RAM macro model carries a power monitor");
  endfunction

  function automatic void place_lz4(bit [26:0] g, granule_t value);
    bit [127:0] entry;
    place_granule(g, value, starve_sectors());
    entry = read_entry(g);
    if (entry[124:123] != 2'd2) fail($sformatf("granule %h placed as format %0d, not LZ4", g, entry[124:123]));
  endfunction

  function automatic void idle_note(bit ok, string figures, ref int faulty, ref string faults);
    $display("%s %s", ok ? "idle" : "idle FAULT", figures);
    if (!ok) begin
      faulty++;
      if (faulty <= 4) faults = {faults, " | ", figures};
    end
  endfunction

  // contents of the dirty entries that a starved read makes the buffer write back
  typedef enum int {
    DirtyText,
    DirtyZero,
    DirtyTrivial,
    DirtyHalf
  } dirty_kind_e;

  // Every dirty entry the buffer allows, written line by line across the granules, so that only
  // the first write to a clean entry needs a claim and no write brings a write-back for DIRTY_MAX.
  // Half entries hold lines 0 to 7 of granules placed in DRAM, so their write-back fills first.
  task automatic idle_dirty_entries(int round, dirty_kind_e kind);
    string names[4] = '{"text", "ZERO", "TRIVIAL", "half-written"};
    granule_t values[$];
    bit [26:0] base;
    bit [31:0] dirty;
    base = kind == DirtyHalf ? 27'h30_0000 + 27'(32 * round) : 27'd0;
    for (int k = 0; k < Cfg.DirtyMax; k++) begin
      case (kind)
        DirtyZero: values.push_back('0);
        DirtyTrivial: values.push_back(gen_granule(KindTrivial));
        default: values.push_back(gen_granule(KindText));
      endcase
      if (kind == DirtyHalf) place_lz4(base + 27'(k), gen_granule(KindText));
    end
    for (int l = 0; l < (kind == DirtyHalf ? 8 : 16); l++)
      for (int k = 0; k < Cfg.DirtyMax; k++)
        wr_line(base + 27'((k + round) % Cfg.DirtyMax), l, values[k][512*l+:512], '1, 8'(k));
    drain(200000, $sformatf("round %0d: writes of the %s entries", round, names[kind]));
    reg_rd(RegDirtyEntries, dirty);
    if (dirty != Cfg.DirtyMax)
      fail($sformatf("round %0d: DIRTY_ENTRIES %0d after the writes of the %s entries, expected %0d", round, dirty,
                     names[kind], Cfg.DirtyMax));
  endtask

  // A ZERO granule Z of the formatted range is read, and IdleFills more of the range push it out of
  // the buffer with its table line left on chip. IdleFills LZ4 granules placed in DRAM then take
  // the free entries, and Z is read again delay cycles after the first of their AR handshakes.
  task automatic starved_dram_round(int round, dirty_kind_e kind, int delay, output bit ok, output bit open,
                                    output string figures);
    string names[4] = '{"text", "ZERO", "TRIVIAL", "half-written"};
    bit [26:0] fills;
    bit [26:0] zero_g;
    bit [31:0] status;
    int unsigned writebacks0;
    int unsigned writebacks1;
    int unsigned hits0;
    int unsigned hits1;
    longint start;
    longint first_answer;
    rd_rec reads[$];
    rd_rec late;
    string where;
    string watched;
    where = $sformatf("round %0d", round);
    fills = 27'h20_0000 + 27'(32 * round);
    zero_g = IdleZeroBase + 27'(16 * round);
    idle_dirty_entries(round, kind);

    rd_line(zero_g, rnd() % 16, 8'h20);
    drain(50000, $sformatf("%s: first read of granule %h", where, zero_g));
    wait_status_idle($sformatf("%s: after the first read of granule %h", where, zero_g));
    for (int i = 1; i <= IdleFills; i++) rd_line(zero_g + 27'(i), rnd() % 16, 8'(i));
    drain(50000, $sformatf("%s: reads of the other ZERO granules", where));
    wait_status_idle($sformatf("%s: after the reads of the other ZERO granules", where));

    for (int i = 0; i < IdleFills; i++) place_lz4(fills + 27'(i), gen_granule(KindText));
    stat(RegStatWritebacks, writebacks0);
    stat(RegStatGbufHits, hits0);

    for (int i = 0; i < IdleFills; i++) begin
      rd_line(fills + 27'(i), rnd() % 16, 8'(i));
      reads.push_back(ar_todo[$]);
    end
    start = cycle;
    while (reads[0].ar_cycle == 0) begin
      @(posedge clk);
      if (cycle - start > 20000) fail($sformatf("%s: first fill read never accepted", where));
    end

    // a read queued now is shown at the next edge and taken at the one after
    while (cycle < reads[0].ar_cycle + longint'(delay) - 2) @(posedge clk);
    rd_line(zero_g, rnd() % 16, 8'h20);
    late = ar_todo[$];
    drain(100000, $sformatf("%s: fill reads and the read of granule %h", where, zero_g));
    idle_watch(where, kind == DirtyHalf ? 1536 : 512, ok, watched);

    stat(RegStatWritebacks, writebacks1);
    stat(RegStatGbufHits, hits1);
    if (hits1 != hits0)
      fail($sformatf("%s: %0d buffer hits among the fill reads and the read of granule %h, expected none", where,
                     hits1 - hits0, zero_g));
    reg_rd(RegErrStatus, status);
    if (status != 0) fail($sformatf("%s: ERR_STATUS %08h with no error injected", where, status));
    first_answer = reads[0].first_cycle;
    foreach (reads[i]) if (reads[i].first_cycle < first_answer) first_answer = reads[i].first_cycle;
    open = late.ar_cycle < first_answer;
    figures = $sformatf("%s: %0d %s entries, read of granule %h %0d cycles after the first fill read (%s), answered after %0d cycles, write-backs %0d, %s",
                        where, Cfg.DirtyMax, names[kind], zero_g, late.ar_cycle - reads[0].ar_cycle,
                        open ? "every fill open" : $sformatf("a fill answered %0d cycles before", late.ar_cycle - first_answer),
                        late.first_cycle - late.ar_cycle, writebacks1 - writebacks0, watched);
  endtask

  // rounds of starved_dram_round over the given kinds of dirty entries, with the delay swept
  task automatic starved_kinds(dirty_kind_e kinds[$], int rounds);
    string figures;
    string faults;
    int faulty;
    int open_rounds;
    int sweep;
    idle_preconditions();
    setup(int'(IdleZeroBase) + 16 * rounds);
    u_dram.rd_latency = 150;
    u_dram.jitter = 0;

    // each round is judged here, because the power monitor would stop at the first fault
    power_checks = 1'b0;
    faults = "";
    faulty = 0;
    open_rounds = 0;
    sweep = rounds / kinds.size();
    for (int round = 0; round < rounds; round++) begin
      bit ok;
      bit open;
      starved_dram_round(round, kinds[round % kinds.size()], 200 + 261 * (round / kinds.size()) / (sweep - 1), ok, open,
                         figures);
      if (open) open_rounds++;
      idle_note(ok, figures, faulty, faults);
    end
    if (open_rounds == 0) fail($sformatf("cfg %s: no read of Z arrived while every fill was open", CfgName));
    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds broke the idle rule (expected CLK_STATUS 00 at +64 and every enable low from +64), %0d rounds with the read of Z ahead of every fill answer, first faults%s",
                     CfgName, faulty, rounds, open_rounds, faults));

    power_checks = 1'b1;
    dram_backpressure(100, 24, 8);
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds, %0d with the read of Z ahead of every fill answer", CfgName, rounds, open_rounds));
  endtask

  // the idle rule after a read that finds every buffer entry dirty or filling from DRAM
  task automatic test_idle_starved_read_dram();
    starved_kinds('{DirtyText}, 30);
  endtask

  task automatic test_idle_starved_light();
    starved_kinds('{DirtyZero, DirtyTrivial}, 20);
  endtask

  task automatic test_idle_starved_half();
    starved_kinds('{DirtyHalf}, 10);
  endtask

  // one 8-byte word repeated (a block of about 20 bytes), runs of bytes, or text
  function automatic granule_t tail_granule(int kind);
    granule_t value;
    bit [63:0] word;
    case (kind)
      0: begin
        word = {rnd(), rnd()};
        word[15:8] = ~word[7:0];
        for (int i = 0; i < 128; i++) value[64*i+:64] = word;
      end
      1: value = gen_granule(KindRuns);
      default: value = gen_granule(KindText);
    endcase
    return value;
  endfunction

  // Line 0 is answered once it is stored and the block is accepted, which for a short block comes
  // long before the decoder has copied line 15.
  task automatic decode_tail_round(int round, int kind, int request, output bit ok, output string figures);
    string kind_names[3] = '{"repeated word", "runs", "text"};
    string request_names[4] = '{"read of line 0, compressed-cache hit", "reads of line 0, compressed-cache hits",
                                "read of line 0, compressed-cache miss", "partial write of line 0, compressed-cache hit"};
    bit [26:0] base;
    bit [127:0] entry;
    int count;
    int length;
    int unsigned hits0;
    int unsigned hits1;
    int unsigned misses0;
    int unsigned misses1;
    string where;
    string watched;
    where = $sformatf("round %0d", round);
    count = request == 1 ? 2 * Cfg.NumDcmp : 1;

    // the written granule is stored by FLUSH, so that its later write-back reuses sectors of the data region
    if (request == 3) begin
      base = 27'(round);
      wr_granule(base, tail_granule(kind), 8'h30);
      drain(50000, $sformatf("%s: writes", where));
      run_cmd(OpFlush);
      entry = read_entry(base);
      if (entry[124:123] != 2'd2) fail($sformatf("%s: granule %h stored as format %0d, not LZ4", where, base, entry[124:123]));
    end else begin
      base = 27'h50_0000 + 27'(16 * round);
      for (int i = 0; i < count; i++) place_lz4(base + 27'(i), tail_granule(kind));
      entry = read_entry(base);
    end
    length = int'(entry[122:112]);

    // the compressed cache keeps the granules once the buffer has let them go
    if (request != 2) begin
      for (int i = 0; i < count; i++) rd_line(base + 27'(i), 5, 8'(i));
      drain(50000, $sformatf("%s: first reads", where));
      evict_buffer();
    end
    wait_status_idle($sformatf("%s: before the requests", where));
    stat(RegStatTagHits, hits0);
    stat(RegStatTagMisses, misses0);

    if (request == 3) wr_line(base, 0, gen_line(3), 64'h00ff_ff00_0f0f_f0f0, 8'h31);
    else for (int i = 0; i < count; i++) rd_line(base + 27'(i), 0, 8'(i));
    drain(50000, $sformatf("%s: requests", where));
    idle_watch(where, 512, ok, watched);

    stat(RegStatTagHits, hits1);
    stat(RegStatTagMisses, misses1);
    if (request == 2 ? misses1 - misses0 != count : hits1 - hits0 != count)
      fail($sformatf("%s: %0d compressed-cache hits and %0d misses for %0d requests", where, hits1 - hits0,
                     misses1 - misses0, count));
    if (request == 3) run_cmd(OpFlush);
    figures = $sformatf("%s: %0d %s of %s granules (first block %0d bytes), %s", where, count, request_names[request],
                        kind_names[kind], length, watched);
  endtask

  // the idle rule after reads and a write answered while a decoder still copies
  task automatic test_idle_decode_tail();
    string figures;
    string faults;
    int faulty;
    int rounds;
    idle_preconditions();
    setup(64);

    power_checks = 1'b0;
    faults = "";
    faulty = 0;
    rounds = 0;
    for (int repeat_index = 0; repeat_index < 2; repeat_index++)
      for (int kind = 0; kind < 3; kind++)
        for (int request = 0; request < 4; request++) begin
          bit ok;
          decode_tail_round(rounds, kind, request, ok, figures);
          idle_note(ok, figures, faulty, faults);
          rounds++;
        end
    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds broke the idle rule (expected CLK_STATUS 00 at +64 and every enable low from +64), first faults%s",
                     CfgName, faulty, rounds, faults));

    power_checks = 1'b1;
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds", CfgName, rounds));
  endtask

  // Random granules are stored RAW in eight sub-blocks each, so that written granules fill both
  // the tag store and the sub-block array with dirty tags. Reads that miss then need victims,
  // whose evictions wait on DRAM writes of 400 cycles.
  task automatic test_idle_evict_dirty_tags();
    localparam int Rounds = 12;
    string request_names[3] = '{"reads of two LZ4 granules", "reads of two RAW granules", "reads of four LZ4 granules"};
    int written;
    int evicting_rounds;
    string figures;
    string faults;
    int faulty;
    idle_preconditions();
    written = Cfg.SubBlocks / 8 + Cfg.DirtyMax;
    setup(written + 4 * Rounds);
    for (int g = 0; g < written; g++) begin
      wr_granule(27'(g), gen_granule(KindRandom), 8'(g));
      while (aw_todo.size() > 256) @(posedge clk);
    end
    drain(4000000, "writes that fill the compressed cache");
    u_dram.wr_latency = 400;
    u_dram.rd_latency = 24;
    u_dram.jitter = 0;

    power_checks = 1'b0;
    faults = "";
    faulty = 0;
    evicting_rounds = 0;
    for (int round = 0; round < Rounds; round++) begin
      bit [26:0] base;
      int request;
      int count;
      int unsigned evictions0;
      int unsigned evictions1;
      bit ok;
      string watched;
      string where;
      where = $sformatf("round %0d", round);
      request = round % 3;
      count = request == 2 ? 4 : 2;

      // fresh dirty granules push the older ones into the compressed cache
      for (int k = 0; k < 4; k++) wr_granule(27'(written + 4 * round + k), gen_granule(KindRandom), 8'(k));
      drain(400000, $sformatf("%s: writes", where));
      base = 27'h60_0000 + 27'(16 * round);
      for (int i = 0; i < count; i++)
        if (request == 1) place_granule(base + 27'(i), gen_granule(KindRandom), starve_sectors());
        else place_lz4(base + 27'(i), gen_granule(KindText));
      wait_status_idle($sformatf("%s: before the reads", where));

      stat(RegStatEvictions, evictions0);
      for (int i = 0; i < count; i++) rd_line(base + 27'(i), rnd() % 16, 8'(i));
      drain(100000, $sformatf("%s: reads", where));
      idle_watch(where, 1024, ok, watched);
      stat(RegStatEvictions, evictions1);
      if (evictions1 != evictions0) evicting_rounds++;
      figures = $sformatf("%s: %s, evictions %0d, %s", where, request_names[request], evictions1 - evictions0, watched);
      idle_note(ok, figures, faulty, faults);
    end
    if (evicting_rounds == 0) fail($sformatf("cfg %s: no read of %0d rounds evicted a tag", CfgName, Rounds));
    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds broke the idle rule (expected CLK_STATUS 00 at +64 and every enable low from +64), first faults%s",
                     CfgName, faulty, Rounds, faults));

    power_checks = 1'b1;
    dram_backpressure(100, 24, 8);
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds, %0d with evictions", CfgName, Rounds, evicting_rounds));
  endtask

  // reads alone, with no dirty entry, at DRAM read latencies of 150 to 400 cycles
  task automatic test_idle_slow_dram();
    localparam int Rounds = 16;
    localparam int Stored = 48;
    bit [26:0] grans[$];
    string figures;
    string faults;
    int faulty;
    idle_preconditions();
    setup(256);

    // LZ4 and RAW blocks, TRIVIAL entries and ZERO granules of the formatted range
    for (int g = 0; g < Stored; g++) begin
      bit [26:0] granule;
      granule = 27'h70_0000 + 27'(7 * g);
      case (g % 4)
        0: place_lz4(granule, gen_granule(KindText));
        1: place_lz4(granule, gen_granule(KindSmallInt));
        2: place_granule(granule, gen_granule(KindRandom), starve_sectors());
        default: place_trivial(granule, gen_granule(KindTrivial));
      endcase
      grans.push_back(granule);
    end
    for (int g = 0; g < Stored; g++) grans.push_back(27'(5 * g));

    power_checks = 1'b0;
    faults = "";
    faulty = 0;
    for (int round = 0; round < Rounds; round++) begin
      int reads;
      int ids;
      bit ok;
      string watched;
      string where;
      where = $sformatf("round %0d", round);
      u_dram.rd_latency = rnd_range(150, 400);
      u_dram.wr_latency = rnd_range(75, 200);
      u_dram.jitter = rnd_range(0, 50);
      reg_wr(RegGenPeriod, rnd_range(1, 8));
      ar_gap_pct = rnd_range(0, 80);
      rready_pct = rnd_range(60, 100);
      reads = rnd_range(20, 150);
      ids = rnd_range(1, 64);
      for (int i = 0; i < reads; i++) rd_line(grans[rnd() % grans.size()], rnd() % 16, 8'(rnd() % ids));
      drain(400000, $sformatf("%s: reads", where));
      rready_pct = 100;
      idle_watch(where, 1024, ok, watched);
      figures = $sformatf("%s: %0d reads on %0d IDs at DRAM read latency %0d and jitter %0d, %s", where, reads, ids,
                          u_dram.rd_latency, u_dram.jitter, watched);
      idle_note(ok, figures, faulty, faults);
    end
    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds broke the idle rule (expected CLK_STATUS 00 at +64 and every enable low from +64), first faults%s",
                     CfgName, faulty, Rounds, faults));

    power_checks = 1'b1;
    ar_gap_pct = 0;
    dram_backpressure(100, 24, 8);
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds", CfgName, Rounds));
  endtask

  // Fills that fail: a gather refused on one sector while the other channel answers after 400
  // cycles, a block cut short, a poisoned table entry, and a table line whose reads fail.
  task automatic test_idle_fill_fail();
    localparam int Rounds = 16;
    string fault_names[4] = '{"refused gather", "block cut short", "poisoned entry", "refused table line"};
    bit [3:0] codes[4] = '{4'd1, 4'd2, 4'd3, 4'd5};
    bit [31:0] status;
    string figures;
    string faults;
    int faulty;
    idle_preconditions();
    setup(64);
    u_dram.rd_latency = 150;
    u_dram.jitter = 0;

    power_checks = 1'b0;
    faults = "";
    faulty = 0;
    for (int round = 0; round < Rounds; round++) begin
      bit [26:0] g;
      bit [27:0] sector;
      bit [127:0] entry;
      granule_t value;
      granule_t block;
      granule_t decoded;
      int length;
      int fault;
      bit ok;
      string watched;
      string where;
      where = $sformatf("round %0d", round);
      fault = round % 4;
      g = 27'h68_0000 + 27'(16 * round);
      value = gen_granule(KindText);
      case (fault)
        1: begin
          length = jg_lz4_compress(value, block) - 3;
          if (jg_lz4_decompress(block, length, decoded) == 1024) fail($sformatf("%s: cut block still decodes", where));
          sector = starve_sectors();
          place_block(sector, block, length);
          write_entry(g, make_entry(2'd2, length, sector));
        end
        2: begin
          place_lz4(g, value);
          entry = read_entry(g);
          entry[125] = 1'b1;
          write_entry(g, entry);
        end
        default: place_lz4(g, value);
      endcase
      if (fault == 0) begin
        sector = first_sector(g);
        u_dram.rd_err[sector] = RespSlverr;
        u_dram.channel_rd_latency[1 - u_dram.sector_channel(sector)] = 400;
      end
      if (fault == 3) u_dram.rd_err[table_sector(g)] = RespSlverr;
      poisoned[g] = 1;

      rd_line(g, rnd() % 16, 8'h40);
      drain(100000, $sformatf("%s: read of granule %h", where, g));
      idle_watch(where, 1024, ok, watched);
      reg_rd(RegErrStatus, status);
      if (status[3:0] != codes[fault])
        fail($sformatf("%s: ERR_STATUS %08h after the %s, expected code %0d", where, status, fault_names[fault], codes[fault]));
      reg_wr(RegErrStatus, 32'h8000_000f);
      u_dram.rd_err.delete();
      u_dram.channel_rd_latency = '{-1, -1};
      poisoned.delete(g);
      figures = $sformatf("%s: %s, ERR_STATUS code %0d, %s", where, fault_names[fault], status[3:0], watched);
      idle_note(ok, figures, faulty, faults);
    end
    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds broke the idle rule (expected CLK_STATUS 00 at +64 and every enable low from +64), first faults%s",
                     CfgName, faulty, Rounds, faults));

    power_checks = 1'b1;
    dram_backpressure(100, 24, 8);
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds", CfgName, Rounds));
  endtask

  // A ZERO granule of a fifth table line is read while the four lines of its table-cache set are
  // dirty, so the install first writes one of them back and waits for its B.
  task automatic test_idle_table_dirty_set();
    localparam int Rounds = 8;
    bit [26:0] stored[$];
    int writing_rounds;
    string figures;
    string faults;
    int faulty;
    idle_preconditions();
    setup(64);
    for (int round = 0; round < Rounds; round++) begin
      format_range(27'(4 * round), 4);
      for (int k = 1; k <= 5; k++) format_range(table_conflict(27'(4 * round), k) & ~27'h3, 4);
      for (int k = 1; k <= 4; k++) stored.push_back(table_conflict(27'(4 * round), k));
    end
    store_in_dram(stored, KindText);

    power_checks = 1'b0;
    faults = "";
    faulty = 0;
    writing_rounds = 0;
    for (int round = 0; round < Rounds; round++) begin
      bit [26:0] g;
      bit [26:0] member;
      int unsigned table_writes;
      bit ok;
      string watched;
      string where;
      where = $sformatf("round %0d", round);
      g = 27'(4 * round);
      dram_backpressure(100, 24, 8);
      for (int k = 1; k <= 4; k++) begin
        zero_range(table_conflict(g, k), 1);
        model_zero(table_conflict(g, k));
      end
      u_dram.rd_latency = 150;
      u_dram.wr_latency = 300;
      u_dram.jitter = 0;
      wait_status_idle($sformatf("%s: after ZERO", where));

      member = table_conflict(g, 5);
      table_writes = u_dram.wr_beats - u_dram.wr_beats_data;
      rd_line(member, rnd() % 16, 8'h50);
      drain(100000, $sformatf("%s: read of granule %h", where, member));
      table_writes = u_dram.wr_beats - u_dram.wr_beats_data - table_writes;
      idle_watch(where, 1024, ok, watched);
      if (table_writes != 0) writing_rounds++;
      figures = $sformatf("%s: read of granule %h, %0d table-line writes before its answer, %s", where, member,
                          table_writes, watched);
      idle_note(ok, figures, faulty, faults);
    end
    if (writing_rounds == 0) fail($sformatf("cfg %s: no read of %0d rounds wrote a table line back", CfgName, Rounds));
    if (faulty != 0)
      fail($sformatf("cfg %s, %0d of %0d rounds broke the idle rule (expected CLK_STATUS 00 at +64 and every enable low from +64), first faults%s",
                     CfgName, faulty, Rounds, faults));

    power_checks = 1'b1;
    dram_backpressure(100, 24, 8);
    flush_and_check("after the rounds");
    pass($sformatf("cfg %s, %0d rounds, %0d with a table line written back for the read", CfgName, Rounds, writing_rounds));
  endtask
