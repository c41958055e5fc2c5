module tb_dcmp;

  import jg_pkg::*;

  parameter int unsigned Engines = 4;

  function automatic jg_cfg_t make_cfg();
    jg_cfg_t cfg;
    cfg = JgCfgFull;
    cfg.NumDcmp = Engines;
    return cfg;
  endfunction

  localparam jg_cfg_t TbCfg = make_cfg();
  localparam int unsigned MaxJobs = 1024;
  localparam int unsigned JobWatchdog = 4000;
  localparam real TargetRate = 16.0;
  localparam int unsigned GranulePeriod = 64;
  localparam int unsigned DrainBudget = 64;
  localparam int unsigned SustainRounds = 4;

  `include "jg_lz4_dpi.svh"

  // clock, reset and the unit
  logic clk;
  logic rst_n;
  logic cg_force;
  logic job_valid;
  logic job_ready;
  jg_dcmp_job_t job;
  logic sba_rd_valid;
  logic sba_rd_ready;
  jg_sba_addr_t sba_rd_addr;
  logic sba_rsp_valid;
  jg_data_t sba_rsp_data;
  logic line_valid;
  logic line_ready;
  jg_line_wr_t line;
  logic done_valid;
  logic done_ready;
  jg_dcmp_done_t done;
  logic [Engines-1:0] clk_en;
  logic [Engines-1:0] accept_valid;
  jg_gbuf_idx_t [Engines-1:0] accept_entry;

  initial clk = 1'b0;
  always #5 clk = !clk;

  jg_dcmp #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cg_force_i(cg_force),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job),
      .sba_rd_valid_o(sba_rd_valid),
      .sba_rd_ready_i(sba_rd_ready),
      .sba_rd_addr_o(sba_rd_addr),
      .sba_rd_rsp_valid_i(sba_rsp_valid),
      .sba_rd_rsp_data_i(sba_rsp_data),
      .line_valid_o(line_valid),
      .line_ready_i(line_ready),
      .line_o(line),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done),
      .accept_valid_o(accept_valid),
      .accept_entry_o(accept_entry),
      .clk_en_o(clk_en)
  );

  // corpus
  typedef struct {
    string       name;
    string       cls;
    bit          bad;
    bit          fuzz;
    bit          lib_ok;
    bit          raw;
    bit          no_reads;
    jg_fmt_e     fmt;
    int          length;
    int          line1_delay;
    bit [8191:0] block;
    bit [8191:0] expect_data;
  } case_t;

  case_t cases[$];
  string test_name;
  bit trace;
  int fuzz_ok;
  int fuzz_lib_only;
  int failures;
  int test_failures;

  function automatic bit [8191:0] hex_to_vec(string hex);
    bit [8191:0] vec;
    vec = '0;
    for (int i = 0; i < hex.len() / 2 && i < 1024; i++) begin
      vec[8*i+:8] = 8'(hex.substr(2 * i, 2 * i + 1).atohex());
    end
    return vec;
  endfunction

  task automatic fail(string test, string reason);
    $display("FAIL %s %s", test, reason);
    test_failures++;
    failures++;
  endtask

  typedef struct {
    string   name;
    jg_fmt_e fmt;
    int      length;
  } job_check_t;

  job_check_t job_checks[$] = '{
      '{"lz4_length_0", FmtLz4, 0},
      '{"lz4_length_1100", FmtLz4, 1100},
      '{"raw_length_1000", FmtRaw, 1000},
      '{"fmt_zero", FmtZero, 1024},
      '{"fmt_trivial", FmtTrivial, 14}
  };

  task automatic load_corpus(string dir);
    int fd;
    string text;
    string cls;
    string hex;
    string name;
    string expect_word;
    int length;
    case_t c;
    case_t empty;
    bit [8191:0] packed_block;
    int rc;

    fd = $fopen({dir, "/corpus_granules.hex"}, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL dcmp_corpus cannot open %s/corpus_granules.hex", dir);
    end
    while ($fgets(
        text, fd
    )) begin
      if (text.len() == 0 || text[0] == "#") continue;
      rc = $sscanf(text, "%s %s", cls, hex);
      if (rc != 2 || hex.len() != 2048) begin
        $fatal(1, "FAIL dcmp_corpus unparsed granule line");
      end
      c = empty;
      c.cls = cls;
      c.expect_data = hex_to_vec(hex);
      length = jg_lz4_compress(c.expect_data, packed_block);
      c.name = $sformatf("%s_%0d", cls, cases.size());
      if (length > 0 && length <= 1024) begin
        c.length = length;
        c.block  = packed_block;
        cases.push_back(c);
      end
      // every granule the library cannot store in 1 KB, and a few others, go as RAW
      if (length <= 0 || length > 1024 || cases.size() % 8 == 0) begin
        c.raw    = 1'b1;
        c.length = 1024;
        c.block  = c.expect_data;
        c.name   = $sformatf("raw_%s_%0d", cls, cases.size());
        cases.push_back(c);
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/corpus_blocks.hex"}, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL dcmp_corpus cannot open %s/corpus_blocks.hex", dir);
    end
    while ($fgets(
        text, fd
    )) begin
      if (text.len() == 0 || text[0] == "#") continue;
      rc = $sscanf(text, "%s %s %d %s", name, expect_word, length, hex);
      if (rc != 4 || hex.len() != 2 * length || !(expect_word inside {"ok", "bad"})) begin
        $fatal(1, "FAIL dcmp_corpus unparsed block line");
      end
      c = empty;
      c.name   = name;
      c.cls    = "block";
      c.bad    = expect_word == "bad";
      c.length = length;
      c.block  = hex_to_vec(hex);
      if (!c.bad) begin
        rc = jg_lz4_decompress(c.block, c.length, c.expect_data);
        if (rc != 1024) begin
          $fatal(1, "FAIL dcmp_corpus library does not decode block %s (%0d)", name, rc);
        end
      end
      cases.push_back(c);
    end
    $fclose(fd);

    // jobs refused on their length or format, with no read
    foreach (job_checks[k]) begin
      c          = empty;
      c.name     = job_checks[k].name;
      c.cls      = "block";
      c.bad      = 1'b1;
      c.no_reads = 1'b1;
      c.fmt      = job_checks[k].fmt;
      c.length   = job_checks[k].length;
      cases.push_back(c);
    end
  endtask

  // corrupted copies of valid blocks, judged by the library
  task automatic add_fuzz(int count, ref int list[$]);
    case_t c;
    int src;
    int rc;
    bit [8191:0] out;
    for (int n = 0; n < count; n++) begin
      do
      src = $urandom_range(cases.size() - 1);
      while (cases[src].raw || cases[src].bad || cases[src].fuzz);
      c = cases[src];
      c.name = $sformatf("fuzz_%0d_%s", n, cases[src].name);
      c.fuzz = 1'b1;
      case ($urandom_range(
          3
      ))
        0: c.length = $urandom_range(c.length, 1);
        1: c.length = $urandom_range(1024, c.length);
        default: begin
          repeat ($urandom_range(3, 1)) begin
              c.block[8*$urandom_range(c.length-1)+:8] = 8'($urandom);
              end
        end
      endcase
      rc = jg_lz4_decompress(c.block, c.length, out);
      c.lib_ok = rc == 1024;
      c.expect_data = out;
      list.push_back(cases.size());
      cases.push_back(c);
    end
  endtask

  // Hand-built blocks whose extension bytes run from line 0 into line 1, and a block whose line 1
  // holds bytes of 255 where their ends lie, to be decoded before them in the same input bank
  function automatic void put(ref bit [8191:0] block, ref int length, input bit [7:0] value);
    block[8*length+:8] = value;
    length++;
  endfunction

  function automatic void put_literals(ref bit [8191:0] block, ref int length, input int count,
                                       input int seed);
    for (int k = 0; k < count; k++) put(block, length, 8'(k * seed + 3));
  endfunction

  function automatic case_t hand_case(string name, bit [8191:0] block, int length, int line1_delay);
    case_t c;
    int rc;
    c.name        = name;
    c.cls         = "stale";
    c.length      = length;
    c.block       = block;
    c.line1_delay = line1_delay;
    rc = jg_lz4_decompress(c.block, c.length, c.expect_data);
    if (rc != 1024) begin
      $fatal(1, "FAIL dcmp_corpus library does not decode block %s (%0d)", name, rc);
    end
    return c;
  endfunction

  localparam int unsigned Line1Delay = 6;

  task automatic add_stale_cases(ref int list_stale[$]);
    bit [8191:0] block;
    int length;

    // 100 literals with bytes 60 to 90 of the block 255, a 919-byte match and 5 literals
    block  = '0;
    length = 0;
    put(block, length, 8'hff);
    put(block, length, 8'd85);
    for (int k = 0; k < 100; k++) put(block, length, (length >= 60 && length <= 90) ? 8'hff : 8'(k));
    put(block, length, 8'd1);
    put(block, length, 8'd0);
    put(block, length, 8'hff);
    put(block, length, 8'hff);
    put(block, length, 8'hff);
    put(block, length, 8'd135);
    put(block, length, 8'h50);
    put_literals(block, length, 5, 7);
    list_stale.push_back(cases.size());
    cases.push_back(hand_case("stale_ff", block, length, 0));

    // 58 literals, then a match of 529 + 10 bytes whose extension FF FF 0A lies at bytes 62 to 64
    block  = '0;
    length = 0;
    put(block, length, 8'hff);
    put(block, length, 8'd43);
    put_literals(block, length, 58, 29);
    put(block, length, 8'd5);
    put(block, length, 8'd0);
    put(block, length, 8'hff);
    put(block, length, 8'hff);
    put(block, length, 8'd10);
    put(block, length, 8'h0f);
    put(block, length, 8'd1);
    put(block, length, 8'd0);
    put(block, length, 8'hff);
    put(block, length, 8'd148);
    put(block, length, 8'h50);
    put_literals(block, length, 5, 13);
    list_stale.push_back(cases.size());
    cases.push_back(hand_case("ext_cross_match", block, length, Line1Delay));

    // a token at byte 62 with 270 literals, extension FF 00 at bytes 63 and 64
    block  = '0;
    length = 0;
    put(block, length, 8'hf0);
    put(block, length, 8'd43);
    put_literals(block, length, 58, 29);
    put(block, length, 8'd5);
    put(block, length, 8'd0);
    put(block, length, 8'hff);
    put(block, length, 8'hff);
    put(block, length, 8'd0);
    put_literals(block, length, 270, 17);
    put(block, length, 8'd1);
    put(block, length, 8'd0);
    put(block, length, 8'hff);
    put(block, length, 8'hff);
    put(block, length, 8'd158);
    put(block, length, 8'h50);
    put_literals(block, length, 5, 13);
    list_stale.push_back(cases.size());
    cases.push_back(hand_case("ext_cross_literals", block, length, Line1Delay));
  endtask

  // 600 literals, a 400-byte match and 24 literals, valid alone and followed by the bytes 10 41,
  // which make the block end in a token whose offset lies past it
  task automatic add_trailing_cases(ref int list_trailing[$]);
    bit [8191:0] block;
    int length;
    case_t c;
    int rc;

    block  = '0;
    length = 0;
    put(block, length, 8'hff);
    put(block, length, 8'hff);
    put(block, length, 8'hff);
    put(block, length, 8'd75);
    put_literals(block, length, 600, 11);
    put(block, length, 8'd37);
    put(block, length, 8'd0);
    put(block, length, 8'hff);
    put(block, length, 8'd126);
    put(block, length, 8'hf0);
    put(block, length, 8'd9);
    put_literals(block, length, 24, 5);
    c = hand_case("trailing_valid", block, length, 0);
    c.cls = "trailing";
    list_trailing.push_back(cases.size());
    cases.push_back(c);

    put(block, length, 8'h10);
    put(block, length, 8'h41);
    c.name   = "trailing_bytes";
    c.length = length;
    c.block  = block;
    c.bad    = 1'b1;
    rc = jg_lz4_decompress(c.block, c.length, c.expect_data);
    if (rc == 1024) begin
      $fatal(1, "FAIL dcmp_corpus library decodes block trailing_bytes");
    end
    list_trailing.push_back(cases.size());
    cases.push_back(c);
  endtask

  // job records
  typedef struct {
    int           case_idx;
    jg_dcmp_job_t job;
    int           lines_seen;
    bit           mismatch;
    bit           finished;
    longint       t_accept;
    longint       t_first_data;
    longint       t_first_line;
    longint       t_last_line;
    longint       t_done;
    longint       t_half[16];
    longint       t_block_accept;
    int           accepts;
  } rec_t;

  rec_t recs[$];
  rec_t empty_rec;
  int entry_owner[32];
  int ptr_owner[8192];
  int free_ptrs[$];
  longint cycle;
  string cur_test;
  int in_flight;

  // knobs
  int sba_ready_pct;
  int line_ready_pct;
  int done_ready_pct;
  int job_gap_pct;
  int sba_lat_min;
  int sba_lat_max;

  always @(posedge clk) cycle <= cycle + 1;

  // sub-block array model with 8192 sub-blocks of 128 B and in-order responses
  bit [1023:0] sba_mem[8192];
  jg_sba_addr_t sba_addr_q[$];
  longint sba_due_q[$];
  longint sba_last_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sba_addr_q.delete();
      sba_due_q.delete();
      sba_rsp_valid <= 1'b0;
      sba_rd_ready  <= 1'b0;
      sba_last_due = 0;
    end else begin
      if (sba_rd_valid && sba_rd_ready) begin
        longint due;
        due = cycle + longint'($urandom_range(sba_lat_max, sba_lat_min));
        if (ptr_owner[sba_rd_addr.ptr] >= 0 && sba_rd_addr.half &&
            recs[ptr_owner[sba_rd_addr.ptr]].job.ptr[0] == sba_rd_addr.ptr) begin
          due += longint'(cases[recs[ptr_owner[sba_rd_addr.ptr]].case_idx].line1_delay);
        end
        if (due <= sba_last_due) due = sba_last_due + 1;
        sba_last_due = due;
        sba_addr_q.push_back(sba_rd_addr);
        sba_due_q.push_back(due);
        if (ptr_owner[sba_rd_addr.ptr] < 0) begin
          fail(cur_test, $sformatf("read of sub-block %0d outside every job", sba_rd_addr.ptr));
        end else begin
          automatic int r = ptr_owner[sba_rd_addr.ptr];
          automatic int half_idx = -1;
          for (int i = 0; i < 8; i++) begin
            if (recs[r].job.ptr[i] == sba_rd_addr.ptr) half_idx = 2 * i + int'(sba_rd_addr.half);
          end
          if (half_idx < 0 || half_idx >= (cases[recs[r].case_idx].length + 63) / 64 ||
              cases[recs[r].case_idx].no_reads) begin
            fail(cur_test, $sformatf("read past the block of %s", cases[recs[r].case_idx].name));
          end
        end
      end
      sba_rsp_valid <= 1'b0;
      if (sba_due_q.size() > 0 && sba_due_q[0] <= cycle + 1) begin
        jg_sba_addr_t a;
        a = sba_addr_q.pop_front();
        void'(sba_due_q.pop_front());
        sba_rsp_valid <= 1'b1;
        sba_rsp_data  <= sba_mem[a.ptr][512*a.half+:512];
        if (ptr_owner[a.ptr] >= 0 && recs[ptr_owner[a.ptr]].t_first_data < 0) begin
          recs[ptr_owner[a.ptr]].t_first_data = cycle + 1;
        end
        if (ptr_owner[a.ptr] >= 0) begin
          automatic int r = ptr_owner[a.ptr];
          for (int i = 0; i < 8; i++) begin
            if (recs[r].job.ptr[i] == a.ptr) recs[r].t_half[2*i+int'(a.half)] = cycle + 1;
          end
        end
      end
      sba_rd_ready <= ($urandom_range(99) < sba_ready_pct);
    end
  end

  // line sink
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ready <= 1'b0;
    end else begin
      if (line_valid && line_ready) begin
        automatic int r = entry_owner[line.entry];
        if (r < 0) begin
          fail(cur_test, $sformatf("line for entry %0d with no job", line.entry));
        end else begin
          automatic int ci = recs[r].case_idx;
          if (int'(line.line) != recs[r].lines_seen) begin
            fail(cur_test, $sformatf("%s line %0d out of order", cases[ci].name, line.line));
          end else if (cases[ci].fuzz) begin
            if (line.data != cases[ci].expect_data[512*line.line+:512]) recs[r].mismatch = 1'b1;
          end else if (!cases[ci].bad && line.data != cases[ci].expect_data[512*line.line+:512]) begin
            fail(cur_test, $sformatf("%s line %0d data mismatch", cases[ci].name, line.line));
          end
          if (recs[r].lines_seen == 0) recs[r].t_first_line = cycle;
          recs[r].t_last_line = cycle;
          recs[r].lines_seen++;
          if (recs[r].lines_seen > 16) begin
            fail(cur_test, $sformatf("%s more than 16 lines", cases[ci].name));
          end
        end
      end
      line_ready <= ($urandom_range(99) < line_ready_pct);
    end
  end

  // Block accepts. An LZ4 block is accepted only after the token of its last sequence, with its
  // extension bytes, has arrived and been checked, and a RAW job within a few cycles of its
  // start. Both come before the last line. The bytes of the last literals do not decide whether
  // the block is valid, so they may still be on their way.
  localparam int unsigned RawAcceptMax = 4;

  // end of the token and literal-length bytes of a block's last sequence, from the block format
  function automatic int last_header_end(bit [8191:0] block, int length);
    int pos;
    int token;
    int lit;
    int b;
    int header_end;
    pos = 0;
    while (pos < length) begin
      token = int'(block[8*pos+:8]);
      pos++;
      lit = token >> 4;
      if (lit == 15) begin
        do begin
          if (pos >= length) return -1;
          b = int'(block[8*pos+:8]);
          pos++;
          lit += b;
        end while (b == 255);
      end
      header_end = pos;
      pos += lit;
      if (pos == length) return header_end;
      if (pos + 2 > length) return -1;
      pos += 2;
      if ((token & 15) == 15) begin
        do begin
          if (pos >= length) return -1;
          b = int'(block[8*pos+:8]);
          pos++;
        end while (b == 255);
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < Engines; e++) begin
        if (accept_valid[e]) begin
          automatic int r = entry_owner[accept_entry[e]];
          if (r < 0) begin
            fail(cur_test, $sformatf("accept for entry %0d with no job", accept_entry[e]));
          end else begin
            automatic int ci = recs[r].case_idx;
            recs[r].accepts++;
            recs[r].t_block_accept = cycle;
            if (trace) $display("TRACE %0d block accept %s", cycle, cases[ci].name);
            if (cases[ci].bad || cases[ci].no_reads) begin
              fail(cur_test, $sformatf("%s malformed, accepted", cases[ci].name));
            end
            if (recs[r].accepts > 1) begin
              fail(cur_test, $sformatf("%s accepted %0d times", cases[ci].name, recs[r].accepts));
            end
            if (cases[ci].raw) begin
              if (cycle - recs[r].t_accept > longint'(RawAcceptMax)) begin
                fail(cur_test, $sformatf("%s RAW accepted %0d cycles after its start",
                                         cases[ci].name, cycle - recs[r].t_accept));
              end
            end else begin
              automatic int header_end = last_header_end(cases[ci].block, cases[ci].length);
              automatic int half = (header_end - 1) / 64;
              if (header_end < 0) begin
                fail(cur_test, $sformatf("%s accepted, no last sequence", cases[ci].name));
              end else if (recs[r].t_half[half] < 0 || cycle <= recs[r].t_half[half]) begin
                fail(cur_test, $sformatf("%s accepted before its last token was checked",
                                         cases[ci].name));
              end
            end
          end
        end
      end
    end
  end

  // completions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid && done_ready) begin
        automatic int r = entry_owner[done.entry];
        if (r < 0) begin
          fail(cur_test, $sformatf("done for entry %0d with no job", done.entry));
        end else begin
          automatic int ci = recs[r].case_idx;
          if (done.tag != recs[r].job.tag) begin
            fail(cur_test, $sformatf("%s done with the wrong tag", cases[ci].name));
          end
          if (cases[ci].fuzz) begin
            if (!done.err && (!cases[ci].lib_ok || recs[r].mismatch || recs[r].lines_seen != 16)) begin
              fail(cur_test, $sformatf(
                   "%s decoded a block the library %s",
                   cases[ci].name,
                   cases[ci].lib_ok ? "decodes otherwise" : "rejects"
                   ));
            end
            if (done.err && cases[ci].lib_ok) begin
              fuzz_lib_only++;
              $display("FUZZ %s err, library decodes: %0d %h", cases[ci].name, cases[ci].length,
                       cases[ci].block);
            end
            if (!done.err) fuzz_ok++;
          end else if (done.err != cases[ci].bad) begin
            fail(cur_test, $sformatf(
                 "%s done err %0d, expected %0d", cases[ci].name, done.err, cases[ci].bad));
          end
          if (!cases[ci].bad && !cases[ci].fuzz && recs[r].lines_seen != 16) begin
            fail(cur_test, $sformatf("%s done after %0d lines", cases[ci].name, recs[r].lines_seen
                 ));
          end
          if (done.err && recs[r].accepts != 0) begin
            fail(cur_test, $sformatf("%s accepted, done with err", cases[ci].name));
          end
          if (!done.err && recs[r].accepts != 1) begin
            fail(cur_test, $sformatf("%s done, accepted %0d times", cases[ci].name,
                                     recs[r].accepts));
          end
          if (!done.err && recs[r].accepts == 1 && recs[r].t_block_accept >= recs[r].t_last_line) begin
            fail(cur_test, $sformatf("%s accepted after its last line", cases[ci].name));
          end
          recs[r].finished = 1'b1;
          if (trace) $display("TRACE %0d done %s err %0d", cycle, cases[ci].name, done.err);
          recs[r].t_done = cycle;
          entry_owner[done.entry] = -1;
          for (int i = 0; i < 8; i++) begin
            if (ptr_owner[recs[r].job.ptr[i]] == r) begin
              ptr_owner[recs[r].job.ptr[i]] = -1;
              free_ptrs.push_back(int'(recs[r].job.ptr[i]));
            end
          end
          in_flight--;
        end
      end
      done_ready <= ($urandom_range(99) < done_ready_pct);
    end
  end

  // job driver
  task automatic send_job(int ci);
    rec_t rec;
    int entry;
    int used;
    int pick;
    bit [8191:0] data;
    longint wait_start;
    bit accepted;

    rec = empty_rec;
    rec.case_idx = ci;
    rec.t_first_data = -1;
    foreach (rec.t_half[h]) rec.t_half[h] = -1;
    rec.t_block_accept = -1;
    rec.accepts = 0;
    do begin
      entry = $urandom_range(31);
    end while (entry_owner[entry] >= 0 && in_flight < 32);
    if (entry_owner[entry] >= 0) begin
      $fatal(1, "FAIL %s no free entry, watchdog (%0d jobs running, %0d sent)", cur_test,
             in_flight, recs.size());
    end
    rec.job.entry = GbufIdxW'(entry);
    rec.job.tag = TagIdxW'($urandom);
    rec.job.fmt = cases[ci].no_reads ? cases[ci].fmt : cases[ci].raw ? FmtRaw : FmtLz4;
    rec.job.length = LenW'(cases[ci].length);
    used = (cases[ci].length + 127) / 128;
    data = cases[ci].block;
    free_ptrs.shuffle();
    for (int i = 0; i < 8; i++) begin
      pick = free_ptrs.pop_front();
      rec.job.ptr[i] = SbPtrW'(pick);
      if (i < used) begin
        sba_mem[pick]   = data[1024*i+:1024];
        ptr_owner[pick] = recs.size();
      end else begin
        // pointers past the block stay unowned, so a read of one is caught
        free_ptrs.push_back(pick);
      end
    end
    entry_owner[entry] = recs.size();
    recs.push_back(rec);
    in_flight++;

    job_valid <= 1'b1;
    job <= rec.job;
    wait_start = cycle;
    // ready is sampled in the middle of the cycle, away from the clock edge
    do begin
      @(negedge clk);
      accepted = job_ready;
      @(posedge clk);
    end while (!accepted && cycle - wait_start < JobWatchdog);
    if (!accepted) begin
      fail(cur_test, $sformatf("%s not accepted, watchdog", cases[ci].name));
    end
    recs[recs.size()-1].t_accept = cycle - 1;
    if (trace) $display("TRACE %0d accept %s entry %0d", cycle, cases[ci].name, entry);
  endtask

  // the valid of an accepted job is dropped only when no job follows at once
  task automatic idle_job();
    job_valid <= 1'b0;
    job <= '0;
    @(posedge clk);
  endtask

  task automatic run_cases(string test, int list[$], bit serial);
    longint start;
    cur_test = test;
    test_failures = 0;
    start = cycle;
    foreach (list[k]) begin
      while ($urandom_range(99) < job_gap_pct) idle_job();
      while (serial && in_flight > 0) begin
        idle_job();
        if (cycle - start > longint'(JobWatchdog) * list.size()) break;
      end
      send_job(list[k]);
    end
    job_valid <= 1'b0;
    job <= '0;
    while (in_flight > 0 && cycle - start <= longint'(JobWatchdog) * (list.size() + 1)) begin
      @(posedge clk);
    end
    if (in_flight > 0) begin
      fail(test, $sformatf("watchdog, %0d jobs still running", in_flight));
    end
    foreach (recs[r]) begin
      if (!recs[r].finished) continue;
      if (recs[r].t_done - recs[r].t_accept > JobWatchdog) begin
        fail(test, $sformatf(
             "%s took %0d cycles", cases[recs[r].case_idx].name, recs[r].t_done - recs[r].t_accept
             ));
      end
    end
  endtask

  task automatic report(string test);
    if (test_failures == 0) begin
      $display("PASS %s", test);
    end else begin
      $display("FAIL %s with %0d errors", test, test_failures);
    end
  endtask

  task automatic clear_records();
    recs.delete();
    foreach (entry_owner[i]) entry_owner[i] = -1;
  endtask

  task automatic set_knobs(int sba_ready, int line_ready_p, int done_ready_p, int gap, int lat_min,
                           int lat_max);
    sba_ready_pct  = sba_ready;
    line_ready_pct = line_ready_p;
    done_ready_pct = done_ready_p;
    job_gap_pct    = gap;
    sba_lat_min    = lat_min;
    sba_lat_max    = lat_max;
  endtask

  // throughput figures of the last serial run
  task automatic measure(string test, string label, bit check_rate);
    string classes[$];
    real rate_sum[string];
    real rate_min[string];
    real line_min[string];
    int count[string];
    int span_max[string];
    int job_max[string];
    int job_span;
    int front_max[string];
    int drain_max[string];
    real rate;
    real line_rate;
    int span;
    string worst_name;
    real worst_rate;

    cur_test   = test;
    worst_rate = 1.0e9;
    foreach (recs[r]) begin
      automatic int ci = recs[r].case_idx;
      automatic string cls = cases[ci].raw ? "raw" : cases[ci].cls;
      if (cases[ci].bad || !recs[r].finished) continue;
      rate      = 1024.0 / real'(recs[r].t_last_line - recs[r].t_first_data + 1);
      line_rate = 960.0 / real'(recs[r].t_last_line - recs[r].t_first_line);
      span      = int'(recs[r].t_last_line - recs[r].t_first_data + 1);
      job_span  = int'(recs[r].t_last_line - recs[r].t_accept + 1);
      if (!count.exists(cls)) begin
        classes.push_back(cls);
        count[cls] = 0;
        rate_sum[cls] = 0.0;
        rate_min[cls] = 1.0e9;
        line_min[cls] = 1.0e9;
        span_max[cls] = 0;
        job_max[cls] = 0;
        front_max[cls] = 0;
        drain_max[cls] = 0;
      end
      count[cls]++;
      rate_sum[cls] += rate;
      if (rate < rate_min[cls]) rate_min[cls] = rate;
      if (line_rate < line_min[cls]) line_min[cls] = line_rate;
      if (span > span_max[cls]) span_max[cls] = span;
      if (job_span > job_max[cls]) job_max[cls] = job_span;
      if (recs[r].t_first_line - recs[r].t_first_data > front_max[cls]) begin
        front_max[cls] = int'(recs[r].t_first_line - recs[r].t_first_data);
      end
      if (recs[r].t_done - recs[r].t_first_line > drain_max[cls]) begin
        drain_max[cls] = int'(recs[r].t_done - recs[r].t_first_line);
      end
      if (rate < worst_rate) begin
        worst_rate = rate;
        worst_name = cases[ci].name;
      end
      if (check_rate) begin
        if (!cases[ci].raw && line_rate < TargetRate) begin
          fail(test, $sformatf("%s %.2f B/cycle from first to last line", cases[ci].name, line_rate
               ));
        end
        if (recs[r].t_done - recs[r].t_first_line > DrainBudget) begin
          fail(test, $sformatf(
               "%s done %0d cycles after the first line",
               cases[ci].name,
               recs[r].t_done - recs[r].t_first_line
               ));
        end
      end
    end
    $display("LATENCY %s engines=%0d: class count mean_from_data min_from_data min_line_to_line %s",
             label, Engines,
             "max_data_to_last max_job_to_last max_data_to_first_line max_first_line_to_done");
    foreach (classes[k]) begin
      automatic string cls = classes[k];
      $display("LATENCY %s %s %0d %.2f %.2f %.2f %0d %0d %0d %0d", label, cls, count[cls],
               rate_sum[cls] / count[cls], rate_min[cls], line_min[cls], span_max[cls],
               job_max[cls], front_max[cls], drain_max[cls]);
    end
    $display("LATENCY %s worst %s %.2f", label, worst_name, worst_rate);
  endtask

  // Sustained rate: every case is queued as back-to-back jobs with every port ready. Between the
  // k-th and the (k + 2 Engines)-th last line every engine turns two granules, so half of that
  // span is one granule period of an engine. Spans that start in the first round are skipped,
  // because that round only fills the engines.
  task automatic sustain(string test, string label, int list[$]);
    int worst;
    string worst_name;
    int copies;
    int span;
    int rep[$];
    longint ends[$];
    longint first;
    longint last;
    longint bytes;
    int sustain_failures;

    cur_test = test;
    worst    = 0;
    sustain_failures = test_failures;
    copies   = int'(SustainRounds) * Engines + Engines;
    foreach (list[k]) begin
      rep.delete();
      repeat (copies) rep.push_back(list[k]);
      clear_records();
      run_cases(test, rep, 1'b0);
      ends.delete();
      foreach (recs[r]) begin
        if (recs[r].finished) ends.push_back(recs[r].t_last_line);
      end
      ends.sort();
      if (ends.size() != copies) begin
        fail(test, $sformatf("%s %0d of %0d jobs ended", cases[list[k]].name, ends.size(), copies));
      end
      for (int j = Engines; j + 2 * Engines < ends.size(); j++) begin
        span = int'(ends[j+2*Engines] - ends[j]);
        if (span > 2 * worst) begin
          worst      = (span + 1) / 2;
          worst_name = cases[list[k]].name;
        end
        if (span > 2 * int'(GranulePeriod)) begin
          fail(test, $sformatf("%s %0d cycles for two granules per engine", cases[list[k]].name,
                               span));
          break;
        end
      end
      sustain_failures += test_failures;
    end
    $display("RATE %s engines=%0d worst %0d cycles per granule per engine (%s), %.2f B/cycle",
             label, Engines, worst, worst_name, 1024.0 * Engines / real'(worst));

    // the whole list queued at once
    clear_records();
    run_cases(test, list, 1'b0);
    first = recs[0].t_accept;
    last  = 0;
    bytes = 0;
    foreach (recs[r]) begin
      if (recs[r].t_last_line > last) last = recs[r].t_last_line;
      if (recs[r].finished) bytes += 1024;
    end
    $display("RATE %s engines=%0d %0d jobs queued, %.2f B/cycle", label, Engines, list.size(),
             real'(bytes) / real'(last - first + 1));
    test_failures += sustain_failures;
  endtask

  // clock enables follow the jobs
  task automatic check_idle_enables(string test);
    repeat (4) @(posedge clk);
    if (clk_en != '0) fail(test, $sformatf("clock enables %b with no job", clk_en));
  endtask

  int list_granules[$];
  int list_raw[$];
  int list_ok[$];
  int list_bad[$];
  int list_all[$];
  int list_review[$];
  int list_fuzz[$];
  int list_one[$];
  int list_stale[$];
  int list_trailing[$];
  string corpus_dir;

  function automatic bit selected(string name);
    return test_name == "" || test_name == name;
  endfunction

  task automatic reset_pulse();
    // the engine clocks run through reset, so every assertion sees it
    cg_force <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    job_valid <= 1'b0;
    job <= '0;
    @(posedge clk);
    if (job_ready || line_valid || done_valid || sba_rd_valid) begin
      fail("dcmp_reset", "a port is open in reset");
    end
    foreach (recs[r]) begin
      if (!recs[r].finished) begin
        for (int i = 0; i < 8; i++) begin
          if (ptr_owner[recs[r].job.ptr[i]] == r) begin
            ptr_owner[recs[r].job.ptr[i]] = -1;
            free_ptrs.push_back(int'(recs[r].job.ptr[i]));
          end
        end
      end
    end
    clear_records();
    in_flight = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    cg_force <= 1'b0;
  endtask

  string dir_tries[$] = '{
      "dv/tests/cases",
      "../dv/tests/cases",
      "../../dv/tests/cases",
      "../../../dv/tests/cases"
  };

  initial begin
    int fd;
    failures = 0;
    cycle = 0;
    in_flight = 0;
    cg_force = 1'b0;
    job_valid = 1'b0;
    job = '0;
    cur_test = "dcmp_setup";
    foreach (ptr_owner[i]) ptr_owner[i] = -1;
    for (int i = 0; i < 8192; i++) free_ptrs.push_back(i);
    foreach (entry_owner[i]) entry_owner[i] = -1;
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("CORPUS_DIR=%s", corpus_dir)) begin
      corpus_dir = dir_tries[0];
      foreach (dir_tries[k]) begin
        fd = $fopen({dir_tries[k], "/corpus_blocks.hex"}, "r");
        if (fd != 0) begin
          $fclose(fd);
          corpus_dir = dir_tries[k];
          break;
        end
      end
    end
    load_corpus(corpus_dir);
    foreach (cases[i]) begin
      if (cases[i].bad) list_bad.push_back(i);
      else if (cases[i].cls == "block") list_ok.push_back(i);
      else if (cases[i].raw) list_raw.push_back(i);
      else list_granules.push_back(i);
      if (cases[i].name == "review_worst") list_review.push_back(i);
      if (cases[i].name == "lit1_match4" || cases[i].name == "lit1_match5" ||
          cases[i].name == "lit0_match4_run")
        list_one.push_back(i);
      list_all.push_back(i);
    end
    if (list_review.size() != 1 || list_one.size() != 3 || list_bad.size() == 0 ||
        list_granules.size() == 0 || list_raw.size() == 0) begin
      $fatal(1, "FAIL dcmp_corpus expected cases missing");
    end
    add_stale_cases(list_stale);
    add_trailing_cases(list_trailing);

    // reset falls after time 0, so every flop sees the edge whatever its start value
    set_knobs(100, 100, 100, 0, 2, 2);
    rst_n = 1'b1;
    cg_force = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cg_force <= 1'b0;
    repeat (2) @(posedge clk);

    // decode, one job at a time with no backpressure
    if (selected("dcmp_granules")) begin
      clear_records();
      run_cases("dcmp_granules", list_granules, 1'b1);
      report("dcmp_granules");
    end
    if (selected("dcmp_raw")) begin
      clear_records();
      run_cases("dcmp_raw", list_raw, 1'b1);
      report("dcmp_raw");
    end
    if (selected("dcmp_blocks_ok")) begin
      clear_records();
      run_cases("dcmp_blocks_ok", list_ok, 1'b1);
      report("dcmp_blocks_ok");
    end
    if (selected("dcmp_blocks_bad")) begin
      clear_records();
      run_cases("dcmp_blocks_bad", list_bad, 1'b1);
      check_idle_enables("dcmp_blocks_bad");
      report("dcmp_blocks_bad");
    end

    // One job at a time goes to the first engine, and its banks alternate, so the third job of
    // each group uses the bank of the first. Line 1 of that job arrives late, and until then the
    // bank holds the first job's bytes of 255 where the extension bytes end.
    if (selected("dcmp_ext_stale")) begin
      int list[$];
      clear_records();
      for (int k = 1; k < list_stale.size(); k++) begin
        list.push_back(list_stale[0]);
        list.push_back(list_granules[0]);
        list.push_back(list_stale[k]);
      end
      run_cases("dcmp_ext_stale", list, 1'b1);
      foreach (recs[r]) begin
        if (recs[r].lines_seen != 16) begin
          fail("dcmp_ext_stale", $sformatf("%s wrote %0d lines", cases[recs[r].case_idx].name,
                                           recs[r].lines_seen));
        end
      end
      report("dcmp_ext_stale");
    end

    // Accepts of valid LZ4 and RAW jobs, refused jobs and blocks that fail after lines were
    // written, with backpressure and late sub-blocks. The checks run on every job of every test.
    if (selected("dcmp_accept")) begin
      int list[$];
      int written_bad;
      clear_records();
      set_knobs(70, 60, 70, 10, 2, 12);
      for (int k = 0; k < 12; k++) list.push_back(list_granules[k]);
      for (int k = 0; k < 6; k++) list.push_back(list_raw[k]);
      foreach (list_bad[k]) list.push_back(list_bad[k]);
      foreach (list_trailing[k]) list.push_back(list_trailing[k]);
      foreach (list_trailing[k]) list.push_back(list_trailing[k]);
      list.shuffle();
      run_cases("dcmp_accept", list, 1'b0);
      written_bad = 0;
      foreach (recs[r]) begin
        if (cases[recs[r].case_idx].bad && recs[r].lines_seen > 0) written_bad++;
      end
      if (written_bad == 0) fail("dcmp_accept", "no malformed block wrote a line before its error");
      set_knobs(100, 100, 100, 0, 2, 2);
      report("dcmp_accept");
    end

    if (selected("dcmp_trailing_bytes")) begin
      clear_records();
      run_cases("dcmp_trailing_bytes", list_trailing, 1'b1);
      report("dcmp_trailing_bytes");
    end

    // latency of every valid case alone, then its sustained rate, with no backpressure
    if (selected("dcmp_review_worst")) begin
      clear_records();
      run_cases("dcmp_review_worst", list_review, 1'b1);
      measure("dcmp_review_worst", "review_worst", 1'b1);
      sustain("dcmp_review_worst", "review_worst", list_review);
      report("dcmp_review_worst");
    end
    if (selected("dcmp_short_sequences")) begin
      clear_records();
      run_cases("dcmp_short_sequences", list_one, 1'b1);
      measure("dcmp_short_sequences", "short_sequences", 1'b1);
      sustain("dcmp_short_sequences", "short_sequences", list_one);
      report("dcmp_short_sequences");
    end
    if (selected("dcmp_rate")) begin
      int rate_failures;
      rate_failures = 0;
      clear_records();
      run_cases("dcmp_rate", list_granules, 1'b1);
      measure("dcmp_rate", "granules", 1'b1);
      rate_failures += test_failures;
      clear_records();
      run_cases("dcmp_rate", list_raw, 1'b1);
      measure("dcmp_rate", "raw", 1'b1);
      rate_failures += test_failures;
      clear_records();
      run_cases("dcmp_rate", list_ok, 1'b1);
      measure("dcmp_rate", "blocks", 1'b1);
      rate_failures += test_failures;
      sustain("dcmp_rate", "granules", list_granules);
      rate_failures += test_failures;
      sustain("dcmp_rate", "raw", list_raw);
      rate_failures += test_failures;
      sustain("dcmp_rate", "blocks", list_ok);
      rate_failures += test_failures;
      test_failures = rate_failures;
      report("dcmp_rate");
    end

    // everything at once, with backpressure on every port
    if (selected("dcmp_random")) begin
      clear_records();
      set_knobs(60, 60, 50, 20, 2, 9);
      list_all.shuffle();
      run_cases("dcmp_random", list_all, 1'b0);
      check_idle_enables("dcmp_random");
      report("dcmp_random");
    end

    // corrupted blocks must end, valid or with err, and never leave the entry
    if (selected("dcmp_fuzz")) begin
      clear_records();
      set_knobs(70, 70, 70, 10, 2, 6);
      fuzz_ok = 0;
      fuzz_lib_only = 0;
      add_fuzz(400, list_fuzz);
      run_cases("dcmp_fuzz", list_fuzz, 1'b0);
      $display("FUZZ %0d blocks, %0d decoded, %0d with err that the library decodes",
               list_fuzz.size(), fuzz_ok, fuzz_lib_only);
      report("dcmp_fuzz");
    end

    if (selected("dcmp_clock_enable")) begin
      cur_test = "dcmp_clock_enable";
      test_failures = 0;
      set_knobs(100, 100, 100, 0, 2, 2);
      check_idle_enables("dcmp_clock_enable");
      clear_records();
      // an engine holds two jobs, so twice as many jobs as engines keep every engine busy
      fork
        run_cases("dcmp_clock_enable", list_granules[0:2*Engines-1], 1'b0);
      join_none
      repeat (12) @(posedge clk);
      if (clk_en != '1)
        fail("dcmp_clock_enable", $sformatf("enables %b with every engine busy", clk_en));
      wait fork;
      check_idle_enables("dcmp_clock_enable");
      cg_force = 1'b1;
      @(posedge clk);
      @(posedge clk);
      if (clk_en != '1) fail("dcmp_clock_enable", "cg_force does not enable every engine");
      cg_force = 1'b0;
      report("dcmp_clock_enable");
    end

    // reset in mid-traffic, then a job in the first cycle after reset
    if (selected("dcmp_reset")) begin
      clear_records();
      cur_test = "dcmp_reset";
      test_failures = 0;
      set_knobs(70, 70, 70, 0, 2, 6);
      fork
        run_cases("dcmp_reset", list_granules[0:7], 1'b0);
      join_none
      repeat (60) @(posedge clk);
      disable fork;
      reset_pulse();
      set_knobs(100, 100, 100, 0, 2, 2);
      run_cases("dcmp_reset", list_granules[0:1], 1'b1);
      report("dcmp_reset");
    end

    if (failures == 0) begin
      $display("PASS dcmp_all");
    end else begin
      $error("FAIL dcmp_all %0d errors", failures);
    end
    $finish;
  end

endmodule
