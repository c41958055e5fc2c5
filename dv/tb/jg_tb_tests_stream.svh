  // sequences of one LZ4 block, with the literal bytes kept in a pool
  int sequence_literals_at[$];
  int sequence_literal_count[$];
  int sequence_literal_claim[$];
  int sequence_offset[$];
  int sequence_match[$];
  int sequence_token_at[$];
  int sequence_offset_at[$];
  int sequence_match_at[$];
  bit [7:0] literal_pool[$];
  granule_t encoded_block;
  int encoded_length = 0;

  function automatic void sequences_clear();
    sequence_literals_at.delete();
    sequence_literal_count.delete();
    sequence_literal_claim.delete();
    sequence_offset.delete();
    sequence_match.delete();
    literal_pool.delete();
  endfunction

  // a match length of 0 marks the last sequence
  function automatic void sequence_insert(int at, bit [7:0] literals[$], int offset, int match);
    sequence_literals_at.insert(at, literal_pool.size());
    sequence_literal_count.insert(at, literals.size());
    sequence_literal_claim.insert(at, literals.size());
    sequence_offset.insert(at, offset);
    sequence_match.insert(at, match);
    foreach (literals[i]) literal_pool.push_back(literals[i]);
  endfunction

  function automatic void sequence_set_literals(int at, bit [7:0] literals[$]);
    sequence_literals_at[at] = literal_pool.size();
    sequence_literal_count[at] = literals.size();
    sequence_literal_claim[at] = literals.size();
    foreach (literals[i]) literal_pool.push_back(literals[i]);
  endfunction

  // splits a well-formed block of the library, and returns 0 when it does not parse to its end
  function automatic bit sequences_parse(granule_t block, int length);
    int pos;
    int count;
    int match;
    int offset;
    bit [7:0] token;
    bit [7:0] extension;
    bit [7:0] literals[$];
    sequences_clear();
    pos = 0;
    while (pos < length) begin
      token = block[8*pos+:8];
      pos++;
      count = token[7:4];
      if (count == 15) begin
        do begin
          if (pos >= length) return 0;
          extension = block[8*pos+:8];
          pos++;
          count += extension;
        end while (extension == 8'hff);
      end
      if (pos + count > length) return 0;
      literals.delete();
      for (int i = 0; i < count; i++) literals.push_back(block[8*(pos+i)+:8]);
      pos += count;
      if (pos == length) begin
        sequence_insert(sequence_match.size(), literals, 0, 0);
        return 1;
      end
      if (pos + 2 > length) return 0;
      offset = int'(block[8*pos+:8]) | (int'(block[8*(pos+1)+:8]) << 8);
      pos += 2;
      match = token[3:0];
      if (match == 15) begin
        do begin
          if (pos >= length) return 0;
          extension = block[8*pos+:8];
          pos++;
          match += extension;
        end while (extension == 8'hff);
      end
      sequence_insert(sequence_match.size(), literals, offset, match + 4);
    end
    return 0;
  endfunction

  function automatic void encoded_byte(bit [7:0] value);
    if (encoded_length < 1024) encoded_block[8*encoded_length+:8] = value;
    encoded_length++;
  endfunction

  function automatic void encoded_count(int rest);
    while (rest >= 255) begin
      encoded_byte(8'hff);
      rest -= 255;
    end
    encoded_byte(8'(rest));
  endfunction

  // writes the sequences with each literal count as claimed, and the output position of each match
  function automatic void sequences_encode();
    int out;
    encoded_block = '0;
    encoded_length = 0;
    out = 0;
    sequence_token_at.delete();
    sequence_offset_at.delete();
    sequence_match_at.delete();
    foreach (sequence_match[i]) begin
      int claim;
      int rest;
      claim = sequence_literal_claim[i];
      rest = sequence_match[i] - 4;
      sequence_token_at.push_back(encoded_length);
      encoded_byte({4'(claim >= 15 ? 15 : claim),
                    4'(sequence_match[i] == 0 ? 0 : (rest >= 15 ? 15 : rest))});
      if (claim >= 15) encoded_count(claim - 15);
      for (int k = 0; k < sequence_literal_count[i]; k++)
        encoded_byte(literal_pool[sequence_literals_at[i] + k]);
      out += sequence_literal_count[i];
      sequence_match_at.push_back(out);
      sequence_offset_at.push_back(encoded_length);
      if (sequence_match[i] == 0) continue;
      encoded_byte(8'(sequence_offset[i]));
      encoded_byte(8'(sequence_offset[i] >> 8));
      if (rest >= 15) encoded_count(rest - 15);
      out += sequence_match[i];
    end
  endfunction

  // Decodes a block under the rules of the read path and returns the rule it breaks, or "" when
  // it is well formed. fault_at is the output byte reached when the fault is found.
  function automatic string block_fault(granule_t block, int length, output granule_t out,
                                        output int fault_at);
    int pos;
    int op;
    int count;
    int offset;
    bit [7:0] token;
    bit [7:0] extension;
    out = '0;
    pos = 0;
    op = 0;
    fault_at = 0;
    if (length < 1 || length > 1024) return "block length";
    forever begin
      fault_at = op;
      if (pos >= length) return "input overrun";
      token = block[8*pos+:8];
      pos++;
      count = token[7:4];
      if (count == 15) begin
        do begin
          if (pos >= length) return "input overrun";
          extension = block[8*pos+:8];
          pos++;
          count += extension;
        end while (extension == 8'hff);
      end
      if (pos + count > length) return "input overrun";
      if (op + count > 1024) return "output too long";
      for (int i = 0; i < count; i++) out[8*(op+i)+:8] = block[8*(pos+i)+:8];
      op += count;
      pos += count;
      fault_at = op;
      if (pos == length) return op == 1024 ? "" : "output too short";
      if (op == 1024) return "input underrun";
      if (op > 1012) return "last match";
      if (pos + 2 > length) return "input overrun";
      offset = int'(block[8*pos+:8]) | (int'(block[8*(pos+1)+:8]) << 8);
      pos += 2;
      if (offset == 0 || offset > op) return "offset";
      count = token[3:0];
      if (count == 15) begin
        do begin
          if (pos >= length) return "input overrun";
          extension = block[8*pos+:8];
          pos++;
          count += extension;
        end while (extension == 8'hff);
      end
      count += 4;
      if (op + count > 1019) return "last literals";
      for (int i = 0; i < count; i++) out[8*(op+i)+:8] = out[8*(op+i-offset)+:8];
      op += count;
    end
  endfunction

  localparam int FaultKinds = 9;
  localparam int FaultOffsetZero = 0;
  localparam int FaultOffsetFar = 1;
  localparam int FaultShort = 2;
  localparam int FaultLong = 3;
  localparam int FaultLateMatch = 4;
  localparam int FaultFewLiterals = 5;
  localparam int FaultTruncated = 6;
  localparam int FaultClaim = 7;
  localparam int FaultTrailing = 8;
  // faults found after this many output bytes count as late
  localparam int LateFault = 768;

  string fault_names[FaultKinds] = '{"offset 0", "offset past the output", "short output",
                                     "long output", "last match after byte 1012",
                                     "fewer than 5 last literals", "truncated last sequence",
                                     "literal count past the end", "trailing bytes"};
  string fault_rules[FaultKinds] = '{"offset", "offset", "output too short", "output too long",
                                     "last match", "last literals", "input overrun",
                                     "input overrun", "input underrun"};

  // Builds a block of the given fault from the library's block of value, and returns 0 when that
  // block has no sequence of the shape that the fault needs.
  function automatic bit malformed_block(int fault, granule_t value, output granule_t block,
                                         output int length, output int fault_at);
    granule_t base_block;
    granule_t out;
    int base_length;
    int count;
    int last;
    int match_at;
    int match_end;
    int pick[$];
    bit [7:0] literals[$];
    string rule;
    block = '0;
    length = 0;
    fault_at = 0;
    base_length = jg_lz4_compress(value, base_block);
    if (base_length < 1 || base_length > 1000) return 0;
    if (!sequences_parse(base_block, base_length))
      fail($sformatf("library block of %0d bytes does not parse", base_length));
    sequences_encode();
    if (encoded_length != base_length || encoded_block != base_block)
      fail("library block is not written back the same from its sequences");
    if (sequence_match.size() < 4) return 0;

    last = sequence_match.size() - 1;
    match_at = sequence_match_at[last - 1];
    match_end = match_at + sequence_match[last - 1];
    count = sequence_literal_count[last];
    for (int i = last - 3; i < last; i++) if (sequence_match_at[i] >= LateFault) pick.push_back(i);

    case (fault)
      FaultOffsetZero, FaultOffsetFar: begin
        int i;
        if (pick.size() == 0) return 0;
        i = pick[rnd() % pick.size()];
        sequence_offset[i] = fault == FaultOffsetZero ? 0 : sequence_match_at[i] + 1 + rnd() % 64;
      end
      FaultShort: begin
        if (count >= 6) begin
          int cut;
          cut = rnd_range(1, count - 5 < 3 ? count - 5 : 3);
          sequence_literal_count[last] -= cut;
          sequence_literal_claim[last] -= cut;
        end else if (sequence_match[last - 1] >= 5) begin
          sequence_match[last - 1]--;
        end else begin
          return 0;
        end
      end
      FaultLong: begin
        int extra;
        extra = rnd_range(1, 3);
        if (match_end + extra <= 1019 && chance(50)) begin
          sequence_match[last - 1] += extra;
        end else begin
          for (int k = 0; k < count; k++) literals.push_back(literal_pool[sequence_literals_at[last] + k]);
          repeat (extra) literals.push_back(8'(rnd()));
          sequence_set_literals(last, literals);
        end
      end
      FaultLateMatch: begin
        int start;
        start = 1013 + rnd() % 3;
        if (match_end > start) begin
          if (start - match_at < 4) return 0;
          sequence_match[last - 1] = start - match_at;
          literals.delete();
          sequence_insert(last, literals, 0, 4);
          last++;
        end else begin
          for (int b = match_end; b < start; b++) literals.push_back(value[8*b+:8]);
          sequence_set_literals(last, literals);
          sequence_match[last] = 4;
          literals.delete();
          sequence_insert(last + 1, literals, 0, 0);
          last++;
        end
        sequence_offset[last - 1] = rnd_range(1, start);
        literals.delete();
        for (int b = start + 4; b < 1024; b++) literals.push_back(value[8*b+:8]);
        sequence_set_literals(last, literals);
      end
      FaultFewLiterals: begin
        int keep;
        keep = rnd_range(1, 4);
        sequence_match[last - 1] += count - keep;
        sequence_literals_at[last] += count - keep;
        sequence_literal_count[last] = keep;
        sequence_literal_claim[last] = keep;
      end
      FaultClaim: sequence_literal_claim[last] += rnd_range(1, 40);
      default: ;
    endcase

    sequences_encode();
    block = encoded_block;
    length = encoded_length;
    if (fault == FaultTruncated) begin
      case (rnd() % 3)
        0: length -= rnd_range(1, count);
        1: length = sequence_token_at[last] + 1 + (count >= 15 ? (count - 15) / 255 + 1 : 0);
        default: length = sequence_offset_at[last - 1] + 1;
      endcase
      for (int k = length; k < 1024; k++) block[8*k+:8] = 8'h00;
    end
    if (fault == FaultTrailing) begin
      int extra;
      extra = rnd_range(1, 16);
      for (int k = 0; k < extra; k++) block[8*(length+k)+:8] = 8'(rnd());
      length += extra;
    end
    if (length > 1024) return 0;

    // the fault must be the intended one, late in the block, and the library must refuse it
    rule = block_fault(block, length, out, fault_at);
    if (rule != fault_rules[fault])
      fail($sformatf("%s block breaks rule '%s' at output byte %0d", fault_names[fault], rule, fault_at));
    if (fault_at < LateFault) return 0;
    if (fault != FaultOffsetZero && jg_lz4_decompress(block, length, out) == 1024)
      fail($sformatf("library accepts the %s block of %0d bytes", fault_names[fault], length));
    return 1;
  endfunction

  // granules of the stream, placed in DRAM behind their own sectors
  localparam int StreamGranules = 96;
  localparam bit [26:0] StreamBase = 27'h1_8000;
  bit stream_malformed_g[bit [26:0]];
  bit stream_decoded_g[bit [26:0]];
  bit [27:0] stream_first_sector[bit [26:0]];
  int stream_fault_count[FaultKinds];
  int stream_fault_earliest = 1024;

  // DRAM sectors read, and host reads answered SLVERR
  bit stream_watch = 1'b0;
  bit stream_sector_read[bit [27:0]];
  int unsigned stream_slverr_beats = 0;

  always @(posedge clk) begin
    if (rst_n && stream_watch) begin
      for (int c = 0; c < Channels; c++) begin
        bit [35:0] addr;
        addr = ar_global_addr(c);
        if (m_arvalid[c] && m_arready[c]) stream_sector_read[addr[35:8]] = 1'b1;
      end
      if (s_rvalid && s_rready && s_rresp == RespSlverr) stream_slverr_beats++;
    end
  end

  task automatic stream_place();
    kind_e good_kinds[6] = '{KindText, KindSmallInt, KindPointer, KindFloat, KindRuns, KindSparse};
    kind_e base_kinds[5] = '{KindText, KindSmallInt, KindPointer, KindFloat, KindRuns};
    int slots[$];
    bit [27:0] spare;

    // 27 malformed blocks, three of each fault, among 54 LZ4 blocks, 6 RAW, 5 TRIVIAL and 4 ZERO
    for (int i = 0; i < StreamGranules; i++) slots.push_back(i);
    for (int i = StreamGranules - 1; i > 0; i--) begin
      int j;
      int slot;
      j = rnd() % (i + 1);
      slot = slots[i];
      slots[i] = slots[j];
      slots[j] = slot;
    end
    spare = cfg_data_last + 1;
    foreach (slots[i]) begin
      bit [26:0] g;
      int slot;
      g = StreamBase + 27'(i);
      slot = slots[i];
      if (slot < 3 * FaultKinds) begin
        int fault;
        int tries;
        int length;
        int fault_at;
        granule_t block;
        fault = slot % FaultKinds;
        tries = 0;
        while (!malformed_block(fault, gen_granule(base_kinds[(slot / FaultKinds + fault) % 5]), block,
                                length, fault_at)) begin
          tries++;
          if (tries > 50) fail($sformatf("no granule gives a late %s block", fault_names[fault]));
        end
        place_block(spare, block, length);
        write_entry(g, make_entry(2'd2, length, spare));
        stream_malformed_g[g] = 1'b1;
        stream_decoded_g[g] = 1'b1;
        stream_fault_count[fault]++;
        if (fault_at < stream_fault_earliest) stream_fault_earliest = fault_at;
        poisoned[g] = 1'b1;
      end else if (slot < 3 * FaultKinds + 54) begin
        granule_t value;
        granule_t block;
        granule_t out;
        int length;
        int fault_at;
        value = gen_granule(good_kinds[slot % 6]);
        length = jg_lz4_compress(value, block);
        if (block_fault(block, length, out, fault_at) != "" || out != value)
          fail($sformatf("library block of %0d bytes for granule %h breaks a rule of the read path",
                         length, g));
        place_granule(g, value, spare);
        stream_decoded_g[g] = 1'b1;
      end else if (slot < 3 * FaultKinds + 60) begin
        place_granule(g, gen_granule(KindRandom), spare);
        stream_decoded_g[g] = 1'b1;
      end else if (slot < 3 * FaultKinds + 65) begin
        place_trivial(g, gen_granule(KindTrivial));
      end else begin
        write_entry(g, '0);
      end
      if (stream_decoded_g.exists(g)) stream_first_sector[g] = spare;
      spare += 4;
    end
  endtask

  // ERR_STATUS may only name a malformed granule with code 2
  bit stream_polling = 1'b0;
  bit stream_poll_running = 1'b0;
  int unsigned stream_reports = 0;
  int unsigned stream_reports_more = 0;

  task automatic stream_error_report(string where);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [36:0] addr;
    reg_rd(RegErrStatus, status);
    if (status == 0) return;
    reg_rd(RegErrAddrLo, low);
    reg_rd(RegErrAddrHi, high);
    reg_wr(RegErrStatus, 32'h8000_000f);
    addr = {high[4:0], low};
    if (status[3:0] != 4'd2 || status[30:4] != 0)
      fail($sformatf("%s: ERR_STATUS %08h with ERR_ADDR %h, expected code 2", where, status, addr));
    if (addr[9:0] != 0 || !stream_malformed_g.exists(addr[36:10]))
      fail($sformatf("%s: code 2 with ERR_ADDR %h, which is no malformed granule", where, addr));
    stream_reports++;
    if (status[31]) stream_reports_more++;
  endtask

  task automatic stream_error_poll(string where);
    while (stream_polling) begin
      wait_cycles(rnd_range(64, 256));
      stream_error_report(where);
    end
  endtask

  // every line of each granule in turn, an AR offered every cycle with at most 64 outstanding
  task automatic stream_reads(int passes, bit one_id, bit from_dram, string what, output real rate);
    int unsigned beats0;
    int unsigned dram0;
    int unsigned hits0;
    int unsigned misses0;
    int unsigned reports0;
    int unsigned more0;
    int unsigned hits;
    int unsigned misses;
    int unsigned malformed;
    int unsigned decoded;
    int reads;
    bit [31:0] irq_status;

    check_idle({"before the ", what});
    reg_wr(RegErrStatus, 32'h8000_000f);
    reg_wr(RegIrqStatus, 32'h4);
    stat(RegStatTagHits, hits0);
    stat(RegStatTagMisses, misses0);
    dram0 = u_dram.rd_beats;
    beats0 = r_beats;
    reports0 = stream_reports;
    more0 = stream_reports_more;
    stream_slverr_beats = 0;
    stream_sector_read.delete();
    stream_watch = 1'b1;
    first_ar_cycle = -1;
    rd_out_max = 0;
    ar_limit = 64;
    reads = 0;
    for (int pass = 0; pass < passes; pass++)
      for (int i = 0; i < StreamGranules; i++)
        for (int l = 0; l < 16; l++) begin
          rd_line(StreamBase + 27'(i), l, one_id ? 8'h0 : 8'(reads % 64));
          reads++;
        end
    stream_polling = 1'b1;
    stream_poll_running = 1'b1;
    fork
      begin
        stream_error_poll(what);
        stream_poll_running = 1'b0;
      end
    join_none
    drain(400000, what);
    stream_polling = 1'b0;
    wait (!stream_poll_running);
    ar_limit = 0;
    stream_watch = 1'b0;
    rate = real'(r_beats - beats0) / real'(last_r_cycle - first_ar_cycle + 1);
    wait_cycles(100);
    stream_error_report(what);

    malformed = stream_malformed_g.size();
    decoded = stream_decoded_g.size();
    if (r_beats - beats0 != reads)
      fail($sformatf("%s: %0d R beats for %0d reads", what, r_beats - beats0, reads));
    if (rd_out_max != 64)
      fail($sformatf("%s: at most %0d reads outstanding, expected 64", what, rd_out_max));
    if (stream_slverr_beats != 16 * passes * malformed)
      fail($sformatf("%s: %0d reads answered SLVERR, expected %0d", what, stream_slverr_beats,
                     16 * passes * malformed));

    // errors recorded, each a code 2 of a malformed granule
    if (stream_reports == reports0) fail($sformatf("%s: ERR_STATUS never showed code 2", what));
    reg_rd(RegIrqStatus, irq_status);
    if (!irq_status[2]) fail($sformatf("%s: IRQ_STATUS.ERR clear after code 2", what));

    // every decoded granule filled from the compressed cache, or from DRAM
    stat(RegStatTagHits, hits);
    stat(RegStatTagMisses, misses);
    if (!from_dram) begin
      if (u_dram.rd_beats != dram0)
        fail($sformatf("%s: %0d DRAM read beats with every block on chip", what, u_dram.rd_beats - dram0));
      if (hits - hits0 < passes * decoded)
        fail($sformatf("%s: %0d compressed-cache hits, expected at least %0d", what, hits - hits0,
                       passes * decoded));
    end else begin
      if (misses - misses0 < decoded)
        fail($sformatf("%s: %0d compressed-cache misses, expected at least %0d", what, misses - misses0,
                       decoded));
      foreach (stream_first_sector[g])
        if (!stream_sector_read.exists(stream_first_sector[g]))
          fail($sformatf("%s: granule %h was not read from DRAM", what, g));
    end
    $display("%s: %0d reads, %.3f beats per cycle, %0d compressed-cache hits, %0d misses, %0d error reports (%0d with MORE)",
             what, reads, rate, hits - hits0, misses - misses0, stream_reports - reports0,
             stream_reports_more - more0);
  endtask

  task automatic test_stream_malformed();
    real rates[4];
    bit [31:0] irq_status;
    setup(64);
    stream_place();
    foreach (stream_fault_count[f])
      if (stream_fault_count[f] != 3) fail($sformatf("%0d blocks of %s", stream_fault_count[f], fault_names[f]));

    // one read of each granule takes its block into the compressed cache
    stream_reports = 0;
    stream_reports_more = 0;
    for (int i = 0; i < StreamGranules; i++) rd_line(StreamBase + 27'(i), 0, 8'(i % 64));
    drain(100000, "first reads");
    wait_cycles(100);
    stream_error_report("first reads");
    if (stream_reports == 0 || stream_reports_more == 0)
      fail($sformatf("first reads: %0d reports of code 2, %0d with MORE, after %0d failed fills", stream_reports,
                     stream_reports_more, stream_malformed_g.size()));
    reg_rd(RegIrqStatus, irq_status);
    if (!irq_status[2]) fail("first reads: IRQ_STATUS.ERR clear after code 2");

    // The first reads leave granules in the buffer whose fills ended last, and a stream would
    // then read them without a decode. Reads of other granules push them out.
    evict_buffer();

    // blocks on chip, then from DRAM after INVALIDATE
    stream_reads(2, 1, 0, "one-ID stream from the compressed cache", rates[0]);
    stream_reads(2, 0, 0, "many-ID stream from the compressed cache", rates[1]);
    run_cmd(OpInvalidate);
    stream_reads(1, 1, 1, "one-ID stream from DRAM", rates[2]);
    run_cmd(OpInvalidate);
    stream_reads(1, 0, 1, "many-ID stream from DRAM", rates[3]);

    pass($sformatf("cfg %s, %0d malformed of %0d granules, faults found from output byte %0d on, beats per cycle %.3f %.3f from the cache and %.3f %.3f from DRAM (one ID, many IDs), %0d error reports",
                   CfgName, stream_malformed_g.size(), StreamGranules, stream_fault_earliest, rates[0], rates[1],
                   rates[2], rates[3], stream_reports));
  endtask
