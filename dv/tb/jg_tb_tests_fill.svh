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
      default: found = 1'b0;
    endcase
  endtask
