  // lz4 block under construction and the bytes it decodes to
  granule_t lz_block;
  int lz_length = 0;
  granule_t lz_out;
  int lz_out_length = 0;

  function automatic void lz_begin();
    lz_block = '0;
    lz_length = 0;
    lz_out = '0;
    lz_out_length = 0;
  endfunction

  function automatic void lz_byte(bit [7:0] value);
    lz_block[8*lz_length+:8] = value;
    lz_length++;
  endfunction

  function automatic void lz_count(int rest);
    while (rest >= 255) begin
      lz_byte(8'hff);
      rest -= 255;
    end
    lz_byte(8'(rest));
  endfunction

  function automatic void lz_emit(bit [7:0] value);
    if (lz_out_length < 1024) lz_out[8*lz_out_length+:8] = value;
    lz_out_length++;
  endfunction

  // one sequence, where a match length of 0 makes it the last one
  function automatic void lz_sequence(bit [7:0] literals[$], int offset, int match_length);
    int literal_count;
    int rest;
    literal_count = literals.size();
    rest = match_length - 4;
    lz_byte({4'(literal_count >= 15 ? 15 : literal_count), 4'(match_length == 0 ? 0 : (rest >= 15 ? 15 : rest))});
    if (literal_count >= 15) lz_count(literal_count - 15);
    foreach (literals[i]) begin
      lz_byte(literals[i]);
      lz_emit(literals[i]);
    end
    if (match_length == 0) return;
    lz_byte(8'(offset));
    lz_byte(8'(offset >> 8));
    if (rest >= 15) lz_count(rest - 15);
    for (int i = 0; i < match_length; i++) lz_emit(lz_out[8*(lz_out_length-offset)+:8]);
  endfunction

  function automatic void lz_random(ref bit [7:0] bytes[$], input int count);
    for (int i = 0; i < count; i++) bytes.push_back(8'(rnd()));
  endfunction

  // the library must decode the block to exactly the bytes that were built
  function automatic void lz_expect_valid(string what);
    granule_t got;
    int decoded;
    if (lz_out_length != 1024) fail($sformatf("%s: built to %0d bytes", what, lz_out_length));
    decoded = jg_lz4_decompress(lz_block, lz_length, got);
    if (decoded != 1024) fail($sformatf("%s: library decodes %0d bytes to %0d", what, lz_length, decoded));
    if (got != lz_out) fail($sformatf("%s: library output differs from the built granule", what));
  endfunction

  function automatic void lz_expect_refused(string what);
    granule_t got;
    int decoded;
    decoded = jg_lz4_decompress(lz_block, lz_length, got);
    if (decoded == 1024) fail($sformatf("%s: library accepts the block of %0d bytes", what, lz_length));
  endfunction

  // literals whose bytes 60 to 90 of the block are FF, then a long match
  function automatic void lz_shape_a();
    bit [7:0] literals[$];
    lz_begin();
    lz_random(literals, 100);
    for (int i = 58; i <= 88; i++) literals[i] = 8'hff;
    lz_sequence(literals, rnd_range(1, 100), 919);
    literals.delete();
    lz_random(literals, 5);
    lz_sequence(literals, 0, 0);
  endfunction

  // match-length extension FF FF y at bytes 62 to 64
  function automatic void lz_shape_match_ext();
    bit [7:0] literals[$];
    int y;
    lz_begin();
    y = rnd_range(150, 254);
    lz_random(literals, 58);
    lz_sequence(literals, rnd_range(1, 58), 529 + y);
    literals.delete();
    lz_random(literals, 437 - y);
    lz_sequence(literals, 0, 0);
  endfunction

  // token at byte 62 with literal-length extension FF y at bytes 63 and 64
  function automatic void lz_shape_literal_ext();
    bit [7:0] literals[$];
    int extra;
    int y;
    int leading_match;
    lz_begin();
    extra = rnd_range(0, 100);
    y = rnd_range(0, 100);
    leading_match = 19 + extra;
    lz_random(literals, 57);
    lz_sequence(literals, rnd_range(1, 57), leading_match);
    literals.delete();
    lz_random(literals, 270 + y);
    lz_sequence(literals, rnd_range(1, 300), 692 - leading_match - y);
    literals.delete();
    lz_random(literals, 5);
    lz_sequence(literals, 0, 0);
  endfunction

  // places the block under its own sectors past the data region
  bit [27:0] fill_spare = '0;

  function automatic void lz_place(bit [26:0] g, bit poison = 0);
    if (fill_spare < cfg_data_last + 1) fill_spare = cfg_data_last + 1;
    place_block(fill_spare, lz_block, lz_length);
    write_entry(g, make_entry(2'd2, lz_length, fill_spare, poison));
    fill_spare += 4;
  endfunction

  task automatic fill_err_expect(bit [31:0] want, bit [36:0] addr, string where);
    bit [31:0] status;
    bit [31:0] lo;
    bit [31:0] hi;
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, lo);
    reg_rd(RegErrAddrHi, hi);
    if (status != want) fail($sformatf("%s: ERR_STATUS %08h, expected %08h", where, status, want));
    if (want != 0 && {hi[4:0], lo} != addr)
      fail($sformatf("%s: ERR_ADDR %h, expected %h", where, {hi[4:0], lo}, addr));
    reg_wr(RegErrStatus, 32'h8000_000f);
  endtask

  // granules whose XOR fold lands on one tag set
  function automatic bit [26:0] fill_set_member(int set, int k);
    int bits;
    bit [26:0] g;
    bit [26:0] fold;
    bits = $clog2(Cfg.TagSets);
    g = 27'(k) * 27'(Cfg.TagSets);
    fold = '0;
    for (int i = 0; i < 27; i++) fold[i%bits] ^= g[i];
    return g | (27'(set) ^ fold);
  endfunction

  task automatic test_fill_ext_cross();
    localparam int Granules = 192;
    localparam int Resident = 24;
    localparam bit [26:0] Base = 27'h2_0000;
    int shape_b;
    setup(64);
    watchdog = 2000000;

    // pairs of one shape, so that stale FF bytes meet extension bytes in either bank
    shape_b = 0;
    for (int i = 0; i < Granules; i++) begin
      bit [26:0] g;
      g = Base + 27'(i);
      if (i % 4 < 2) lz_shape_a();
      else if (shape_b++ % 2 == 0) lz_shape_match_ext();
      else lz_shape_literal_ext();
      lz_expect_valid($sformatf("block of granule %h", g));
      lz_place(g);
      model_set_granule(g, lz_out);
    end

    // the buffer holds few of them, so every round decodes most again
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < Granules; i++) rd_line(Base + 27'(i), rnd() % 16, 8'(i % 64));
      drain(400000, $sformatf("reads of placed granules, round %0d", round));
    end
    if (rd_out_max < 32) fail($sformatf("at most %0d reads in flight", rd_out_max));

    // decoded from the compressed cache in the order of the reads
    for (int i = 0; i < Resident; i++) rd_line(Base + 27'(i), 0, 8'(i));
    drain(100000, "reads that install tags");
    for (int round = 0; round < 3; round++) begin
      evict_buffer();
      for (int i = 0; i < Resident; i++) rd_line(Base + 27'(i), rnd() % 16, 8'(i));
      drain(100000, $sformatf("reads of resident granules, round %0d", round));
    end
    fill_err_expect(0, 0, "placed granules");
    pass($sformatf("%0d placed granules, %0d reads in flight", Granules, rd_out_max));
  endtask

  // the same shapes made by the encoder and decoded from the compressed cache
  task automatic test_fill_ext_cross_cache();
    localparam int Full = 10;
    localparam int LineOnly = 26;
    bit [26:0] members[$];
    for (int k = 0; k < Full + LineOnly; k++) members.push_back(fill_set_member(5, k));
    setup((Full + LineOnly) * Cfg.TagSets);
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < Full; k++) begin
        granule_t value;
        value = gen_granule(KindRandom);
        for (int b = 60; b <= 90; b++) value[8*b+:8] = 8'hff;
        wr_granule(members[k], value, 8'(k));
      end
      for (int k = Full; k < Full + LineOnly; k++) begin
        line_t value;
        int literals;
        value = '0;
        literals = rnd_range(57, 59);
        for (int b = 0; b < literals - 1; b++) value[8*b+:8] = 8'(rnd_range(1, 255));
        wr_line(members[k], 0, value, '1, 8'(k));
      end
      for (int k = 0; k < Full; k++) rd_granule(members[k], 8'(k));
      drain(400000, $sformatf("round %0d", round));
    end
    run_cmd(OpFlush);
    foreach (members[k]) rd_granule(members[k], 8'(k));
    drain(400000, "reads after FLUSH");

    // pairs of each shape decoded one behind the other
    for (int round = 0; round < 8; round++) begin
      evict_buffer();
      for (int j = 0; j < LineOnly / 2; j++) begin
        rd_line(members[(2 * j) % Full], rnd() % 16, 8'(4 * j));
        rd_line(members[(2 * j + 1) % Full], rnd() % 16, 8'(4 * j + 1));
        rd_line(members[Full + 2 * j], rnd() % 16, 8'(4 * j + 2));
        rd_line(members[Full + 2 * j + 1], rnd() % 16, 8'(4 * j + 3));
      end
      drain(100000, $sformatf("paired reads, round %0d", round));
    end
    fill_err_expect(0, 0, "cache-resident granules");
    flush_and_check("cache-resident granules");
    pass();
  endtask

  // DRAM reads of one sector, one for each gather
  bit [27:0] fill_watch_sector = '1;
  int unsigned fill_watch_reads = 0;

  always @(posedge clk) if (rst_n && dram_ar_sector_taken(fill_watch_sector)) fill_watch_reads++;

  // a full-strobe write over a stored granule whose fill fails
  task automatic test_fill_fail_keeps_line();
    bit [26:0] grans[$] = '{27'd16, 27'd20};
    bit [26:0] g;
    bit [27:0] sector;
    line_t data;
    setup(256);
    store_in_dram(grans, KindText);
    foreach (grans[i]) begin
      bit [127:0] entry;
      entry = read_entry(grans[i]);
      if (entry[124:123] != 2'd2) fail($sformatf("granule %h stored as format %0d", grans[i], entry[124:123]));
    end

    // one failed fill keeps the written line
    g = grans[0];
    sector = first_sector(g);
    u_dram.rd_err[sector] = RespSlverr;
    data = gen_line(3);
    wr_line(g, 0, data);
    drain(50000, "write of line 0");
    poisoned[g] = 1;
    rd_line(g, 5);
    drain(50000, "read whose gather fails");
    poisoned.delete(g);
    wait_cycles(100);
    check_err(4'd1, {g, 10'b0}, "gather SLVERR");
    u_dram.rd_err.delete();
    run_cmd(OpFlush);
    run_cmd(OpInvalidate);
    rd_line(g, 0);
    drain(50000, "read of the written line");
    rd_granule(g);
    drain(50000, "read of the granule");

    // four failed fills in a row poison the entry
    g = grans[1];
    sector = first_sector(g);
    u_dram.rd_err[sector] = RespSlverr;
    fill_watch_sector = sector;
    fill_watch_reads = 0;
    wr_line(g, 0, gen_line(3));
    drain(50000, "write of line 0");
    for (int l = 5; fill_watch_reads < 4; l++) begin
      int unsigned gathers;
      gathers = fill_watch_reads;
      poisoned[g] = 1;
      rd_line(g, l);
      drain(50000, $sformatf("read of unwritten line %0d", l));
      poisoned.delete(g);
      if (fill_watch_reads == gathers) fail($sformatf("read of unwritten line %0d gathered nothing", l));
      wait_cycles(100);
      check_err(4'd1, {g, 10'b0}, $sformatf("failed fill %0d", fill_watch_reads));
      if (fill_watch_reads < 4) begin
        rd_line(g, 0);
        drain(50000, $sformatf("written line after %0d failed fills", fill_watch_reads));
      end
    end
    // the poisoned entry still answers its written line until it is written back
    rd_line(g, 0);
    drain(50000, "written line after four failed fills");
    poisoned[g] = 1;
    u_dram.rd_err.delete();
    flush_and_check("after the failed fills");
    run_cmd(OpInvalidate);
    rd_granule(grans[0]);
    rd_line(g, 0);
    drain(50000, "reads after INVALIDATE");
    wait_cycles(100);
    check_err(4'd3, {g, 10'b0}, "read of the poisoned granule");
    pass();
  endtask

  // a block that decodes to 1,024 bytes and then goes on
  task automatic test_fill_malformed_late();
    localparam bit [26:0] G = 27'h2_0040;
    bit [7:0] literals[$];
    setup(64);
    lz_begin();
    lz_random(literals, 600);
    lz_sequence(literals, rnd_range(1, 600), 403);
    literals.delete();
    lz_random(literals, 21);
    lz_sequence(literals, 0, 0);
    if (lz_length != 631) fail($sformatf("valid part of %0d bytes, expected 631", lz_length));
    lz_expect_valid("valid part");
    lz_byte(8'h10);
    lz_byte(8'h41);
    lz_expect_refused("block with two more bytes");
    lz_place(G);
    model_set_granule(G, lz_out);

    poisoned[G] = 1;
    rd_line(G, 0, 8'h01);
    rd_line(G, 15, 8'h02);
    drain(50000, "reads of the malformed granule");
    wait_cycles(100);
    check_err(4'd2, {G, 10'b0}, "malformed block");
    rd_line(G, 0, 8'h03);
    drain(50000, "later read of line 0");
    pass();
  endtask

  // one error code for each failed fill, and code 3 for poison only
  task automatic test_fill_err_codes();
    localparam bit [26:0] Short = 27'h2_0080;
    localparam bit [26:0] Marked = 27'h2_0084;
    localparam bit [26:0] Unread = 27'h2_0100;
    bit [26:0] grans[$] = '{27'd24};
    bit [7:0] literals[$];
    setup(256);
    store_in_dram(grans, KindText);
    fill_err_expect(0, 0, "after setup");

    // 1,023 bytes
    lz_begin();
    lz_random(literals, 10);
    lz_sequence(literals, 1, 1000);
    literals.delete();
    lz_random(literals, 13);
    lz_sequence(literals, 0, 0);
    if (lz_out_length != 1023) fail($sformatf("short block built to %0d bytes", lz_out_length));
    lz_place(Short);
    poisoned[Short] = 1;
    rd_line(Short, 15);
    drain(50000, "read of the short block");
    wait_cycles(500);
    fill_err_expect(32'h0000_0002, {Short, 10'b0}, "short block");

    // gather SLVERR
    u_dram.rd_err[first_sector(grans[0])] = RespSlverr;
    poisoned[grans[0]] = 1;
    rd_line(grans[0], 7);
    drain(50000, "read whose gather fails");
    wait_cycles(500);
    fill_err_expect(32'h0000_0001, {grans[0], 10'b0}, "gather SLVERR");
    u_dram.rd_err.delete();
    poisoned.delete(grans[0]);
    rd_granule(grans[0]);
    drain(50000, "read after the gather error");
    wait_cycles(500);
    fill_err_expect(0, 0, "good read after the gather error");

    // a valid block behind a poisoned entry
    lz_shape_a();
    lz_expect_valid("poisoned granule");
    lz_place(Marked, 1);
    poisoned[Marked] = 1;
    rd_line(Marked, 3);
    drain(50000, "read of a poisoned granule");
    wait_cycles(500);
    fill_err_expect(32'h0000_0003, {Marked, 10'b0}, "poisoned granule");

    // table line that fails twice
    lz_shape_a();
    lz_place(Unread);
    u_dram.rd_err[table_sector(Unread)] = RespSlverr;
    poisoned[Unread] = 1;
    rd_line(Unread, 9);
    drain(50000, "read whose table line fails");
    wait_cycles(500);
    fill_err_expect(32'h0000_0005, 37'({table_line(Unread), 6'b0}), "table line read error");
    u_dram.rd_err.delete();
    pass();
  endtask

  // a text-like granule as a block of the lz4 library, under its own sectors past the data region
  function automatic void lz4_place(bit [26:0] g);
    granule_t value;
    granule_t block;
    int length;
    value = gen_granule(KindText);
    length = jg_lz4_compress(value, block);
    if (length < 1 || length > 1024) fail($sformatf("library block of granule %h has %0d bytes", g, length));
    if (fill_spare < cfg_data_last + 1) fill_spare = cfg_data_last + 1;
    place_block(fill_spare, block, length);
    write_entry(g, make_entry(2'd2, length, fill_spare));
    fill_spare += 4;
    model_set_granule(g, value);
  endfunction

  // answers to reads of the watched granule, checked here because line 5 fails and lines 3 and 4 must not
  bit written_watch = 0;
  bit [26:0] written_g = '0;
  int unsigned written_seen = 0;
  int unsigned written_refused = 0;
  int unsigned written_wrong = 0;
  int unsigned failed_seen = 0;
  int unsigned failed_wrong = 0;

  always @(negedge clk) begin
    if (rst_n && written_watch && s_rvalid && s_rready) begin
      foreach (rd_out[i]) begin
        if (rd_out[i].id == s_rid) begin
          if (rd_out[i].addr[36:10] == written_g) begin
            if (rd_out[i].addr[9:6] == 4'd5) begin
              failed_seen++;
              if (s_rresp != RespSlverr || s_rdata != '0) failed_wrong++;
            end else begin
              written_seen++;
              if (s_rresp != RespOkay) written_refused++;
              else if (s_rdata != rd_out[i].snap) written_wrong++;
            end
          end
          break;
        end
      end
    end
  end

  // releases s_rready once its hold is over
  longint rready_hold_until = 0;

  task automatic written_cycle();
    @(posedge clk);
    if (rready_hold_until != 0 && cycle >= rready_hold_until) begin
      rready_pct = 100;
      rready_hold_until = 0;
    end
  endtask

  // queues one read as soon as fewer than 64 are outstanding or waiting
  task automatic written_read(bit [26:0] g, int l);
    while (rd_out.size() + ar_todo.size() + (ar_cur != null) >= 64) written_cycle();
    rd_line(g, l, 8'(rnd() % 16));
  endtask

  // full-strobe writes of lines 3 and 4 of a granule whose fill fails, then reads of them queued
  // behind the read that starts that fill
  task automatic test_fill_fail_written_reads();
    localparam int Rounds = 24;
    localparam bit [26:0] Base = 27'h3_0000;
    string counts;
    int unsigned refused_total;
    int unsigned wrong_total;
    int unsigned written_total;
    setup(64);
    watchdog = 4000000;

    // every block is placed before any read brings a table line of these granules on chip
    for (int i = 0; i < 4 * Rounds; i++) lz4_place(Base + 27'(i));

    counts = "";
    refused_total = 0;
    wrong_total = 0;
    written_total = 0;
    for (int round = 0; round < Rounds; round++) begin
      bit [26:0] g;
      int hold;
      int gap;
      int count;
      int first_line;
      int unsigned handshakes;
      g = Base + 27'(4 * round);
      hold = round % 2 == 1 ? rnd_range(400, 600) : 0;
      gap = rnd_range(0, 160);
      count = rnd_range(250, 350);
      first_line = rnd_range(3, 4);

      // written lines under a failing gather
      u_dram.rd_err[first_sector(g)] = RespSlverr;
      wr_line(g, 3, gen_line(3), '1, 8'(rnd() % 16));
      wr_line(g, 4, gen_line(3), '1, 8'(rnd() % 16));
      drain(50000, $sformatf("round %0d: writes of lines 3 and 4", round));

      written_g = g;
      written_watch = 1;
      written_seen = 0;
      written_refused = 0;
      written_wrong = 0;
      failed_seen = 0;
      failed_wrong = 0;
      unknown_g[g] = 1;
      if (hold != 0) begin
        rready_pct = 0;
        rready_hold_until = cycle + longint'(hold);
      end

      // every line of the other three granules
      handshakes = ar_handshakes;
      for (int k = 1; k < 4; k++)
        for (int l = 0; l < 16; l++) written_read(g + 27'(k), l);
      while (ar_handshakes - handshakes < 48) written_cycle();

      // the read that starts the failing fill, then the written lines
      repeat (gap) written_cycle();
      written_read(g, 5);
      for (int i = 0; i < count; i++) written_read(g, (first_line - 3 + i) % 2 == 0 ? 3 : 4);
      while (rready_hold_until != 0) written_cycle();
      drain(200000, $sformatf("round %0d: reads", round));
      written_watch = 0;
      unknown_g.delete(g);

      if (failed_seen != 1 || failed_wrong != 0)
        fail($sformatf("round %0d: %0d answers to the read of line 5, %0d of them not SLVERR with zero data",
                       round, failed_seen, failed_wrong));
      if (written_seen != count)
        fail($sformatf("round %0d: %0d answers to %0d reads of lines 3 and 4", round, written_seen, count));
      counts = {counts, $sformatf(" %0d", written_refused)};
      refused_total += written_refused;
      wrong_total += written_wrong;
      written_total += count;
      fill_err_expect(32'h0000_0001, {g, 10'b0}, $sformatf("round %0d: failed fill", round));

      // with DRAM good again a read of the granule fills it around the written lines
      u_dram.rd_err.delete();
      rd_granule(g, 8'(rnd() % 16));
      drain(50000, $sformatf("round %0d: reads after the error", round));
      fill_err_expect(0, 0, $sformatf("round %0d: fill after the error", round));
    end
    if (refused_total != 0 || wrong_total != 0)
      fail($sformatf("%0d of %0d reads of written lines refused (by round:%s), %0d with other data",
                     refused_total, written_total, counts, wrong_total));
    pass($sformatf("%0d rounds, %0d reads of written lines, at most %0d reads in flight", Rounds,
                   written_total, rd_out_max));
  endtask

  // Random traffic over granules whose fills fail beside granules that read back. Outside FLUSH no
  // write-back is wanted (fewer granules than dirty entries, sectors to spare), so every failed fill
  // answers at least one request with SLVERR, and a granule can be poisoned only after five such
  // answers while it held host-written lines, the fifth being the first read that finds the poison.
  typedef enum int {
    MixGood,
    MixGatherErr,
    MixMalformed,
    MixPoisoned
  } mix_kind_e;

  bit [26:0] mix_granules[$];
  mix_kind_e mix_kind[bit [26:0]];
  bit [15:0] mix_codes[bit [26:0]];
  bit [15:0] mix_full_ok[bit [26:0]];
  bit [15:0] mix_written[bit [26:0]];
  int unsigned mix_full_open[bit [26:0]];
  bit mix_partial_idx[int unsigned];
  bit [127:0] mix_entry[bit [26:0]];
  int unsigned mix_failures[bit [26:0]];
  int unsigned mix_ok_writes[bit [26:0]];
  longint mix_last_slverr[bit [26:0]];
  bit mix_err_sectors[bit [27:0]];
  bit mix_active[bit [26:0]];
  bit mix_watch = 0;
  bit mix_loose = 0;
  bit mix_trace = 0;

  // answers of one check window
  bit [15:0] mix_window_codes[bit [26:0]];
  int unsigned mix_window_slverr[bit [26:0]];
  int unsigned mix_window_unrecorded = 0;
  bit mix_window_must_err = 0;

  // reads of host-written lines of failing granules, by read index
  bit mix_written_read[int unsigned];

  // figures
  int unsigned mix_requests = 0;
  int unsigned mix_slverr_reads = 0;
  int unsigned mix_slverr_writes = 0;
  int unsigned mix_written_reads = 0;
  int unsigned mix_overlaps = 0;
  int unsigned mix_cures = 0;
  int unsigned mix_partial_written = 0;
  int unsigned mix_poisoned = 0;
  int unsigned mix_windows = 0;
  int unsigned mix_code_seen[int];

  function automatic bit mix_bad(bit [26:0] g);
    return mix_kind[g] != MixGood;
  endfunction

  // A failing granule is written whole once every line has a full-strobe write that has been
  // answered, because a write is answered only after its line is stored.
  function automatic void mix_cure_check(bit [26:0] g);
    if (mix_written[g] == '1 && mix_full_open[g] == 0 && mix_bad(g) && !mix_loose) begin
      mix_kind[g] = MixGood;
      mix_cures++;
    end
  endfunction

  // The rules give no code for a partial-strobe write refused by a poisoned entry, which starts no
  // fill, so such a write needs no record once four failures may have poisoned the entry.
  function automatic void mix_slverr(bit [26:0] g, bit write);
    bit [15:0] codes;
    bit recorded;
    recorded = !write || mix_failures[g] < 4;
    if (mix_written[g] != 0) mix_failures[g]++;
    codes = mix_codes[g];
    if (mix_failures[g] >= 5 || mix_loose) codes[3] = 1'b1;
    mix_window_codes[g] = mix_window_codes.exists(g) ? mix_window_codes[g] | codes : codes;
    if (recorded) mix_window_slverr[g] = mix_window_slverr.exists(g) ? mix_window_slverr[g] + 1 : 1;
    else mix_window_unrecorded++;
    mix_last_slverr[g] = cycle;
  endfunction

  // answers and handshakes of the coming edge, seen before the host model takes them
  always @(negedge clk) begin
    if (mix_watch && rst_n) begin
      if (s_rvalid && s_rready) begin
        foreach (rd_out[i]) begin
          if (rd_out[i].id == s_rid) begin
            bit [26:0] g;
            g = rd_out[i].addr[36:10];
            if (mix_trace) $display("mix_trace %0d R read %0d granule %h resp %0d", cycle + 1, rd_out[i].idx, g, s_rresp);
            if (mix_kind.exists(g)) begin
              if (s_rresp == RespSlverr) begin
                mix_slverr(g, 0);
                mix_slverr_reads++;
              end else if (s_rresp == RespOkay && mix_written_read.exists(rd_out[i].idx)) begin
                mix_written_reads++;
                if (mix_last_slverr.exists(g) && mix_last_slverr[g] > rd_out[i].ar_cycle) mix_overlaps++;
              end
            end
            if (mix_written_read.exists(rd_out[i].idx)) mix_written_read.delete(rd_out[i].idx);
            break;
          end
        end
      end
      if (s_bvalid && s_bready && b_out.size() > 0 && mix_kind.exists(b_out[0].addr[36:10])) begin
        bit [26:0] g;
        g = b_out[0].addr[36:10];
        if (s_bresp == RespSlverr) begin
          mix_slverr(g, 1);
          mix_slverr_writes++;
        end else if (s_bresp == RespOkay && b_out[0].applied) begin
          mix_ok_writes[g]++;
          if (mix_partial_idx.exists(b_out[0].idx)) mix_partial_written++;
        end
        if (mix_partial_idx.exists(b_out[0].idx)) mix_partial_idx.delete(b_out[0].idx);
        if (b_out[0].strb == '1 && b_out[0].applied && mix_full_open[g] > 0) begin
          mix_full_open[g]--;
          mix_cure_check(g);
        end
      end

      // expectations of the requests shown, from the lines written before them
      foreach (mix_granules[i]) begin
        if (poisoned.exists(mix_granules[i])) poisoned.delete(mix_granules[i]);
        if (wr_fail_g.exists(mix_granules[i])) wr_fail_g.delete(mix_granules[i]);
      end
      if (s_arvalid && ar_cur != null && mix_kind.exists(ar_cur.addr[36:10]) && !mix_loose) begin
        bit [26:0] g;
        g = ar_cur.addr[36:10];
        if (mix_written_read.exists(ar_cur.idx)) mix_written_read.delete(ar_cur.idx);
        if (mix_bad(g) && !mix_written[g][ar_cur.addr[9:6]]) poisoned[g] = 1;
        else if (mix_bad(g)) mix_written_read[ar_cur.idx] = 1;
      end
      if (s_awvalid && aw_cur != null && mix_kind.exists(aw_cur.addr[36:10]) && !mix_loose) begin
        bit [26:0] g;
        g = aw_cur.addr[36:10];
        if (mix_bad(g) && aw_cur.strb != '1 && !mix_written[g][aw_cur.addr[9:6]]) wr_fail_g[g] = 1;
        else if (mix_bad(g) && aw_cur.strb != '1 && s_awready) mix_partial_idx[aw_cur.idx] = 1;
      end

      if (mix_trace) begin
        if (s_awvalid && s_awready && aw_cur != null)
          $display("mix_trace %0d AW write %0d granule %h line %0d strobe %h, refused %0d, written %b", cycle + 1,
                   aw_cur.idx, aw_cur.addr[36:10], aw_cur.addr[9:6], aw_cur.strb, wr_fail_g.exists(aw_cur.addr[36:10]),
                   mix_written.exists(aw_cur.addr[36:10]) ? mix_written[aw_cur.addr[36:10]] : 16'h0);
        if (s_arvalid && s_arready && ar_cur != null)
          $display("mix_trace %0d AR read %0d granule %h line %0d id %h, refused %0d", cycle + 1, ar_cur.idx,
                   ar_cur.addr[36:10], ar_cur.addr[9:6], ar_cur.id, poisoned.exists(ar_cur.addr[36:10]));
        if (s_bvalid && s_bready && b_out.size() > 0)
          $display("mix_trace %0d B write %0d granule %h resp %0d", cycle + 1, b_out[0].idx, b_out[0].addr[36:10], s_bresp);
      end

      // a full-strobe write makes its line readable to later reads
      if (s_awvalid && s_awready && aw_cur != null && mix_kind.exists(aw_cur.addr[36:10]) &&
          aw_cur.strb == '1 && model_enable) begin
        bit [26:0] g;
        g = aw_cur.addr[36:10];
        mix_written[g][aw_cur.addr[9:6]] = 1'b1;
        mix_full_open[g]++;
      end
    end
  end

  // a write to a sector mends its DRAM error, because the sector now holds other data
  always @(posedge clk) begin
    if (mix_watch && rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        if (m_awvalid[c] && m_awready[c]) begin
          bit [35:0] addr;
          addr = aw_global_addr(c);
          if (mix_err_sectors.exists(addr[35:8])) begin
            mix_err_sectors.delete(addr[35:8]);
            u_dram.rd_err.delete(addr[35:8]);
          end
        end
      end
    end
  end

  // a granule that the library compresses to 1 to 1,024 bytes, in lz_block
  function automatic granule_t mix_compressible();
    kind_e kinds[4] = '{KindText, KindSmallInt, KindPointer, KindFloat};
    granule_t value;
    for (int tries = 0; tries < 20; tries++) begin
      value = gen_granule(kinds[rnd() % 4]);
      lz_begin();
      lz_length = jg_lz4_compress(value, lz_block);
      if (lz_length >= 1 && lz_length <= 1024) begin
        lz_out = value;
        lz_out_length = 1024;
        lz_expect_valid("compressed granule");
        return value;
      end
    end
    fail("no granule compressed to 1,024 bytes or less");
    return value;
  endfunction

  // trailing bytes, a cut end or one changed byte, which the library must refuse
  function automatic void mix_corrupt();
    granule_t good;
    int good_length;
    granule_t got;
    good = lz_block;
    good_length = lz_length;
    for (int tries = 0; tries < 50; tries++) begin
      int how;
      lz_block = good;
      lz_length = good_length;
      how = rnd() % 3;
      if (how == 0 && good_length <= 1022) begin
        lz_byte(8'h10);
        lz_byte(8'h41);
      end else if (how == 1 && good_length > 1) begin
        lz_length -= rnd_range(1, good_length > 8 ? 8 : good_length - 1);
      end else begin
        int at;
        at = rnd() % good_length;
        lz_block[8*at+:8] = lz_block[8*at+:8] ^ 8'(rnd_range(1, 255));
      end
      if (jg_lz4_decompress(lz_block, lz_length, got) != 1024) return;
    end
    fail("no corrupt block that the library refuses");
  endfunction

  function automatic void mix_place(bit [26:0] g, mix_kind_e kind);
    granule_t value;
    bit [27:0] sector;
    if (fill_spare < cfg_data_last + 1) fill_spare = cfg_data_last + 1;
    sector = fill_spare;
    fill_spare += 4;
    mix_kind[g] = kind;
    mix_codes[g] = '0;
    mix_entry[g] = '0;
    mix_full_ok[g] = '1;
    if (kind == MixGood && chance(30)) begin
      // a ZERO granule, whose entry DRAM already holds
      model_zero(g);
      return;
    end
    value = mix_compressible();
    model_set_granule(g, value);
    if (kind == MixMalformed) begin
      mix_corrupt();
      mix_codes[g][2] = 1'b1;
    end
    place_block(sector, lz_block, lz_length);
    mix_entry[g] = make_entry(2'd2, lz_length, sector);
    write_entry(g, mix_entry[g]);
    if (kind == MixGatherErr) begin
      bit [27:0] bad;
      bad = sector + 28'(rnd() % ((lz_length + 255) / 256));
      u_dram.rd_err[bad] = chance(50) ? RespSlverr : RespDecerr;
      mix_err_sectors[bad] = 1;
      mix_codes[g][1] = 1'b1;
    end
  endfunction

  // granules that may be written in full take mostly full strobes, so that some are written whole
  function automatic bit [63:0] mix_strb(bit [26:0] g, int l);
    bit [63:0] strb;
    if (mix_full_ok[g][l] && chance(mix_full_ok[g] == '1 ? 85 : 50)) return '1;
    do strb = rnd_strb(); while (strb == '1);
    return strb;
  endfunction

  // two requests in three go to the failing granules of the window
  task automatic mix_traffic(int count, int ids);
    bit [26:0] bad[$];
    bit [26:0] good[$];
    for (int i = 0; i < count; i++) begin
      bit [26:0] g;
      int l;
      bit [7:0] id;
      bad.delete();
      good.delete();
      foreach (mix_granules[k]) begin
        if (!mix_bad(mix_granules[k])) good.push_back(mix_granules[k]);
        else if (mix_active.exists(mix_granules[k]) || mix_loose) bad.push_back(mix_granules[k]);
      end
      if (bad.size() > 0 && (good.size() == 0 || chance(65))) g = bad[rnd() % bad.size()];
      else g = good[rnd() % good.size()];
      l = rnd() % 16;
      id = ids <= 1 ? 8'h0 : 8'(rnd() % ids);
      if (mix_bad(g) && mix_written[g] != 0 && mix_written[g] != '1 && !mix_loose && chance(8)) begin
        // a fill that fails under a burst of reads of written lines
        while (mix_written[g][l]) l = rnd() % 16;
        rd_line(g, l, id);
        for (int k = rnd_range(16, 40); k > 0; k--) begin
          do l = rnd() % 16; while (!mix_written[g][l]);
          rd_line(g, l, ids <= 1 ? 8'h0 : 8'(rnd() % ids));
          mix_requests++;
        end
      end else if (chance(45)) begin
        // a granule that may be written whole takes its missing lines first
        if (mix_bad(g) && mix_full_ok[g] == '1 && mix_written[g] != '1 && chance(50))
          while (mix_written[g][l]) l = rnd() % 16;
        wr_line(g, l, gen_line(rnd() % 4), mix_strb(g, l), id);
      end else begin
        rd_line(g, l, id);
      end
      mix_requests++;
      while (aw_todo.size() + ar_todo.size() > 64) @(posedge clk);
    end
  endtask

  // ERR_STATUS after a drained window: no recorded SLVERR and no failed write-back fill leaves it
  // clear, otherwise it names a granule of the window with a code that the granule allows
  task automatic mix_err_check(string where);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] irq_status;
    bit [36:0] addr;
    int unsigned answers;
    wait_cycles(300);
    reg_rd(RegErrStatus, status);
    reg_rd(RegErrAddrLo, low);
    reg_rd(RegErrAddrHi, high);
    reg_rd(RegIrqStatus, irq_status);
    addr = {high[4:0], low};
    answers = 0;
    foreach (mix_window_slverr[g]) answers += mix_window_slverr[g];
    if (mix_trace) begin
      $display("mix_trace %0d %s: ERR_STATUS %08h address %h", cycle, where, status, addr);
      foreach (mix_window_slverr[g])
        $display("mix_trace %0d   granule %h %0d SLVERR answers, codes %b, failures %0d", cycle, g, mix_window_slverr[g],
                 mix_window_codes[g], mix_failures[g]);
    end
    if (irq_status[2] != (status[3:0] != 0))
      fail($sformatf("%s: IRQ_STATUS.ERR %0d with ERR_STATUS %08h", where, irq_status[2], status));
    if (status[3:0] == 0) begin
      if (status != 0) fail($sformatf("%s: ERR_STATUS %08h without a code", where, status));
      if (answers > 0) fail($sformatf("%s: nothing recorded for %0d SLVERR answers to %0d granules", where, answers,
                                      mix_window_slverr.size()));
      if (mix_window_must_err) fail($sformatf("%s: nothing recorded for a write-back that had to fill a failing granule", where));
    end else begin
      if (mix_code_seen.exists(status[3:0])) mix_code_seen[status[3:0]]++;
      else mix_code_seen[status[3:0]] = 1;
      if (addr[9:0] != 0 || !mix_window_codes.exists(addr[36:10]))
        fail($sformatf("%s: ERR_STATUS %08h with address %h, no granule of the window that may fail", where, status, addr));
      if (!mix_window_codes[addr[36:10]][status[3:0]])
        fail($sformatf("%s: ERR_STATUS code %0d for granule %h, which allows codes %b (bit n is code n)", where,
                       status[3:0], addr[36:10], mix_window_codes[addr[36:10]]));
      if (mix_window_slverr.size() > 1 && !status[31])
        fail($sformatf("%s: ERR_STATUS.MORE clear with SLVERR answers to %0d granules", where, mix_window_slverr.size()));
      if (answers == 1 && mix_window_unrecorded == 0 && !mix_window_must_err && status[31])
        fail($sformatf("%s: ERR_STATUS.MORE set with one SLVERR answer", where));
    end
    reg_wr(RegErrStatus, 32'h8000_000f);
    reg_wr(RegIrqStatus, 32'h4);
    mix_window_codes.delete();
    mix_window_slverr.delete();
    mix_window_unrecorded = 0;
    mix_window_must_err = 0;
    mix_windows++;
  endtask

  // a FLUSH writes back every dirty failing granule, and a fill of one that is not yet poisoned fails
  function automatic void mix_flush_window();
    foreach (mix_granules[i]) begin
      bit [26:0] g;
      bit [15:0] codes;
      g = mix_granules[i];
      if (!mix_bad(g) || (mix_written[g] == 0 && !mix_loose)) continue;
      codes = mix_codes[g];
      if (mix_loose) codes[3] = 1'b1;
      mix_window_codes[g] = mix_window_codes.exists(g) ? mix_window_codes[g] | codes : codes;
      if (mix_written[g] != 0 && mix_failures[g] < 4) mix_window_must_err = 1;
    end
  endfunction

  // each window sends its failing traffic to one to four granules, the first two windows of a
  // phase to the malformed and the gather-error granule that are never written, and the next two
  // to the granules that may be written whole
  task automatic mix_windows_of_traffic(int windows, string phase);
    for (int w = 0; w < windows; w++) begin
      int ids;
      mix_active.delete();
      if (w == 0) mix_active[mix_granules[10]] = 1;
      else if (w == 1) mix_active[mix_granules[5]] = 1;
      else if (w == 2) mix_active[mix_granules[6]] = 1;
      else if (w == 3) mix_active[mix_granules[11]] = 1;
      else for (int k = rnd_range(1, 4); k > 0; k--) mix_active[mix_granules[rnd_range(5, mix_granules.size() - 1)]] = 1;
      ids = chance(30) ? 1 : int'(rnd_range(2, 64));
      host_backpressure(rnd_range(60, 100));
      // a slow R channel keeps ready reads of written lines queued while fills fail
      if (chance(40)) rready_pct = rnd_range(5, 30);
      dram_backpressure(rnd_range(50, 100), rnd_range(16, 80), rnd_range(0, 40));
      mix_traffic(w < 2 ? rnd_range(30, 80) : rnd_range(60, 200), ids);
      drain(400000, $sformatf("%s, window %0d", phase, w));
      mix_err_check($sformatf("%s, window %0d", phase, w));
    end
  endtask

  // After a FLUSH with no traffic, DRAM holds every granule. A failing granule with host-written
  // lines must be stored poisoned, or with exactly the written data once all 16 were written, and
  // one that took no write must be left as placed. A loose round only requires one of these.
  task automatic mix_resolve(string where, bit strict);
    foreach (mix_granules[i]) begin
      bit [26:0] g;
      bit [127:0] entry;
      granule_t got;
      string why;
      g = mix_granules[i];
      entry = read_entry(g);
      if (!mix_bad(g)) begin
        if (entry[125]) fail($sformatf("%s: granule %h stored poisoned", where, g));
        why = decode_entry(g, entry, ref_granule(g), 1, got);
        if (why != "") fail($sformatf("%s: granule %h: %s", where, g, why));
      end else if (entry[125] && (entry != mix_entry[g] || mix_ok_writes[g] != 0)) begin
        if (strict && mix_written[g] == 0)
          fail($sformatf("%s: granule %h stored poisoned with no line written", where, g));
        if (mix_kind[g] != MixPoisoned) mix_poisoned++;
        mix_kind[g] = MixPoisoned;
        mix_codes[g] = 16'h0008;
      end else if (entry == mix_entry[g]) begin
        if (mix_ok_writes[g] != 0)
          fail($sformatf("%s: granule %h left as placed after %0d writes answered OKAY", where, g, mix_ok_writes[g]));
      end else begin
        if (strict) fail($sformatf("%s: failing granule %h stored without poison (entry %h)", where, g, entry));
        why = decode_entry(g, entry, ref_granule(g), 1, got);
        if (why != "") fail($sformatf("%s: failing granule %h stored without poison: %s", where, g, why));
        mix_kind[g] = MixGood;
        mix_cures++;
      end
      mix_entry[g] = entry;
      mix_ok_writes[g] = 0;
    end
  endtask

  task automatic test_fill_fail_mix();
    localparam bit [26:0] Base = 27'h3_0000;
    localparam int Count = 16;
    bit [26:0] g;
    int ids;
    bit [31:0] status;
    string codes;
    mix_trace = $test$plusargs("mix_trace");
    setup(64);
    watchdog = cycle + 4000000;
    slverr_watch = 1;

    // five good, five with a gather error, six malformed
    for (int i = 0; i < Count; i++) begin
      g = Base + 27'(i);
      mix_granules.push_back(g);
      mix_place(g, i < 5 ? MixGood : i < 10 ? MixGatherErr : MixMalformed);
      mix_written[g] = '0;
      mix_full_open[g] = 0;
      mix_failures[g] = 0;
      mix_ok_writes[g] = 0;
    end
    // one failing granule of each kind is never written, one of each may be written in full
    foreach (mix_granules[i]) begin
      g = mix_granules[i];
      if (i == 5 || i == 10) mix_full_ok[g] = '0;
      else if (i != 6 && i != 11)
        while ($countones(mix_full_ok[g]) > 12) mix_full_ok[g][rnd() % 16] = 1'b0;
    end
    mix_watch = 1;

    // traffic with no write-back wanted
    mix_windows_of_traffic(12, "first traffic");

    // FLUSH beside traffic, where a failing granule may answer either way
    mix_loose = 1;
    foreach (mix_granules[i]) if (mix_bad(mix_granules[i])) resp_any_g[mix_granules[i]] = 1;
    mix_flush_window();
    host_backpressure(rnd_range(70, 100));
    ids = chance(30) ? 1 : 32;
    fork
      mix_traffic(300, ids);
      begin
        wait_cycles(rnd_range(50, 600));
        run_cmd(OpFlush);
      end
    join
    drain(400000, "traffic beside FLUSH");
    mix_flush_window();
    run_cmd(OpFlush);
    mix_err_check("FLUSH beside traffic");
    mix_resolve("after FLUSH beside traffic", 0);
    resp_any_g.delete();
    mix_loose = 0;

    // the same traffic from DRAM, with poisoned granules among the failing ones
    run_cmd(OpInvalidate);
    foreach (mix_granules[i]) begin
      mix_written[mix_granules[i]] = '0;
      mix_failures[mix_granules[i]] = 0;
    end
    mix_windows_of_traffic(10, "traffic after INVALIDATE");

    // dirty failing granules are poisoned by their write-back, the others stay as placed
    mix_flush_window();
    run_cmd(OpFlush);
    mix_err_check("final FLUSH");
    mix_resolve("after the final FLUSH", 1);
    mix_watch = 0;
    slverr_watch = 0;

    if (mix_slverr_reads == 0 || mix_slverr_writes == 0)
      fail($sformatf("%0d reads and %0d writes answered SLVERR", mix_slverr_reads, mix_slverr_writes));
    if (mix_written_reads == 0 || mix_overlaps == 0)
      fail($sformatf("%0d reads of written lines of failing granules, %0d of them beside a failed fill",
                     mix_written_reads, mix_overlaps));
    if (mix_poisoned == 0) fail("no granule was stored poisoned");
    if (mix_partial_written == 0) fail("no partial-strobe write of a written line of a failing granule");
    if (!mix_code_seen.exists(1) || !mix_code_seen.exists(2))
      fail("ERR_STATUS never showed both code 1 and code 2");
    codes = "";
    foreach (mix_code_seen[code]) codes = {codes, $sformatf(" %0d:%0d", code, mix_code_seen[code])};
    pass($sformatf("cfg %s %0d requests, SLVERR for %0d reads and %0d writes (%0d partial writes of written lines merged), %0d reads of written lines of failing granules (%0d beside a failed fill), %0d written whole, %0d poisoned, first codes of %0d windows%s",
                   CfgName, mix_requests, mix_slverr_reads, mix_slverr_writes, mix_partial_written, mix_written_reads,
                   mix_overlaps, mix_cures, mix_poisoned, mix_windows, codes));
  endtask

  task automatic run_fill_test(string bare, output bit found);
    found = 1'b1;
    case (bare)
      "fill_ext_cross": begin
        do_reset();
        fork test_fill_ext_cross(); join
      end
      "fill_ext_cross_cache": begin
        do_reset();
        fork test_fill_ext_cross_cache(); join
      end
      "fill_fail_keeps_line": begin
        do_reset();
        fork test_fill_fail_keeps_line(); join
      end
      "fill_malformed_late": begin
        do_reset();
        fork test_fill_malformed_late(); join
      end
      "fill_err_codes": begin
        do_reset();
        fork test_fill_err_codes(); join
      end
      "fill_fail_written_reads": begin
        do_reset();
        fork test_fill_fail_written_reads(); join
      end
      "fill_fail_mix": begin
        do_reset();
        fork test_fill_fail_mix(); join
      end
      default: found = 1'b0;
    endcase
  endtask
