module tb_cmp #(
    parameter int unsigned Engines = 2
);

  import jg_pkg::*;

  `include "jg_lz4_dpi.svh"

  localparam int unsigned Entries = 32;
  localparam int unsigned RateLimit = 128;
  localparam real RatioLimit = 1.10;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned HalfPeriod = 2;

  // inputs change and handshakes are sampled while the clock is low, away from the rising edge,
  // so that both simulators see the same transfers
  localparam int unsigned Settle = 1;

  function automatic jg_cfg_t tb_cfg();
    jg_cfg_t cfg;
    cfg        = JgCfgFull;
    cfg.NumCmp = Engines;
    return cfg;
  endfunction

  localparam jg_cfg_t TbCfg = tb_cfg();

  typedef bit [8*GranuleBytes-1:0] granule_t;

  // clock and reset
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // unit under test
  logic                            cg_force;
  logic                            job_valid;
  logic                            job_ready;
  jg_wb_job_t                      job;
  logic                            gbuf_rd_valid;
  logic                            gbuf_rd_ready;
  jg_gbuf_rd_req_t                 gbuf_rd;
  logic                            gbuf_rsp_valid;
  jg_gbuf_rd_rsp_t                 gbuf_rsp;
  logic                            ins_valid;
  logic                            ins_ready;
  jg_ins_req_t                     ins;
  logic                            obuf_rd_valid;
  logic                            obuf_rd_ready;
  jg_obuf_rd_req_t                 obuf_rd;
  logic                            obuf_rsp_valid;
  jg_data_t                        obuf_rsp_data;
  logic                            release_valid;
  logic            [CmpEngIdW-1:0] release_eng;
  logic            [  Engines-1:0] clk_en;

  jg_cmp #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cg_force_i         (cg_force),
      .job_valid_i        (job_valid),
      .job_ready_o        (job_ready),
      .job_i              (job),
      .gbuf_rd_valid_o    (gbuf_rd_valid),
      .gbuf_rd_ready_i    (gbuf_rd_ready),
      .gbuf_rd_o          (gbuf_rd),
      .gbuf_rd_rsp_valid_i(gbuf_rsp_valid),
      .gbuf_rd_rsp_i      (gbuf_rsp),
      .ins_valid_o        (ins_valid),
      .ins_ready_i        (ins_ready),
      .ins_o              (ins),
      .obuf_rd_valid_i    (obuf_rd_valid),
      .obuf_rd_ready_o    (obuf_rd_ready),
      .obuf_rd_i          (obuf_rd),
      .obuf_rsp_valid_o   (obuf_rsp_valid),
      .obuf_rsp_data_o    (obuf_rsp_data),
      .release_valid_i    (release_valid),
      .release_eng_i      (release_eng),
      .clk_en_o           (clk_en)
  );

  // corpus
  granule_t corpus[$];
  string    corpus_class[$];

  function automatic byte unsigned byte_of(granule_t g, int i);
    return g[8*i+:8];
  endfunction

  function automatic void add(string name, granule_t g);
    corpus.push_back(g);
    corpus_class.push_back(name);
  endfunction

  function automatic granule_t make_random();
    granule_t g;
    for (int i = 0; i < GranuleBytes / 4; i++) begin
      g[32*i+:32] = $urandom();
    end
    return g;
  endfunction

  function automatic granule_t make_trivial(bit [7:0] fill, bit random_tail);
    granule_t g;
    for (int i = 0; i < GranuleBytes; i++) begin
      g[8*i+:8] = (random_tail && i >= GranuleBytes - 5) ? 8'($urandom_range(255)) : fill;
    end
    return g;
  endfunction

  // random bytes first, then zeros, so the stored size brackets the raw limit
  function automatic granule_t make_prefix(int length);
    granule_t g = make_random();
    for (int i = length; i < GranuleBytes; i++) begin
      g[8*i+:8] = 8'h00;
    end
    return g;
  endfunction

  // cases of the testbench itself: the raw decision and matches near the block end
  function automatic void add_edge_cases();
    granule_t g;
    for (int length = 700; length <= 820; length += 10) begin
      add("edge", make_prefix(length));
    end
    g = make_trivial(8'h5a, 1'b0);
    g[8*1000+:8] = 8'h00;
    add("edge", g);
    g = make_trivial(8'h00, 1'b0);
    g[8*1018+:8] = 8'h01;
    add("edge", g);
    g = make_trivial(8'h00, 1'b1);
    add("edge", g);
    g = make_random();
    for (int i = 200; i < GranuleBytes; i++) g[8*i+:8] = g[8*(i-16)+:8];
    add("edge", g);
    g = make_random();
    for (int i = 1000; i < GranuleBytes; i++) g[8*i+:8] = g[8*(i-500)+:8];
    add("edge", g);
  endfunction

  // shapes that load the packer
  function automatic void add_shapes();
    granule_t g;
    for (int length = 100; length <= 760; length += 55) begin
      g = make_random();
      for (int i = 0; i < GranuleBytes - length; i++) g[8*i+:8] = 8'h00;
      add("shape", g);
    end
    for (int gap = 1; gap <= 12; gap += 1) begin
      g = make_random();
      for (int i = 0; i < GranuleBytes; i++) begin
        if ((i % (4 + gap)) < 4 && i >= 64) g[8*i+:8] = g[8*(i-64)+:8];
      end
      add("shape", g);
    end
    for (int run = 16; run <= 240; run += 56) begin
      g = make_random();
      for (int i = 0; i < GranuleBytes; i++) begin
        if ((i % (2 * run)) >= run) g[8*i+:8] = 8'h00;
      end
      add("shape", g);
    end
    add("shape", make_trivial(8'h00, 1'b0));
    add("shape", make_trivial(8'h33, 1'b1));
  endfunction

  function automatic bit load_corpus(string path);
    int fd;
    string line;
    string name;
    bit [8*GranuleBytes-1:0] value;
    granule_t g;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %h", name, value) != 2) begin
        $error("corpus line not parsed: %s", line);
        continue;
      end
      for (int i = 0; i < GranuleBytes; i++) g[8*i+:8] = value[8*(GranuleBytes-1-i)+:8];
      add(name, g);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // independent classification
  function automatic bit is_zero(granule_t g);
    return g == '0;
  endfunction

  function automatic bit is_trivial(granule_t g);
    for (int i = 1; i < GranuleBytes - 5; i++) begin
      if (g[8*i+:8] != g[7:0]) return 1'b0;
    end
    return !is_zero(g);
  endfunction

  // block check: sequence rules and decoded bytes, without the library
  function automatic string check_block(bit [7:0] blk[], int len, granule_t g);
    int ip = 0;
    int op = 0;
    forever begin
      int token;
      int lit;
      int ml;
      int off;
      if (ip >= len) return "block ends inside a sequence";
      token = blk[ip];
      ip++;
      lit = token >> 4;
      if (lit == 15) begin
        int b;
        do begin
          if (ip >= len) return "literal length runs past the block";
          b = blk[ip];
          ip++;
          lit += b;
        end while (b == 255);
      end
      if (ip + lit > len || op + lit > GranuleBytes) return "literals run past the block";
      for (int i = 0; i < lit; i++) begin
        if (blk[ip+i] != byte_of(g, op + i)) return $sformatf("literal mismatch at %0d", op + i);
      end
      ip += lit;
      op += lit;
      if (ip == len) begin
        if (op != GranuleBytes) return $sformatf("block decodes to %0d bytes", op);
        if (lit < 5) return "fewer than 5 final literals";
        return "";
      end
      if (ip + 2 > len) return "offset past the block";
      off = blk[ip] | (int'(blk[ip+1]) << 8);
      ip += 2;
      if (off == 0 || off > op) return $sformatf("bad offset %0d at %0d", off, op);
      ml = token & 15;
      if (ml == 15) begin
        int b;
        do begin
          if (ip >= len) return "match length runs past the block";
          b = blk[ip];
          ip++;
          ml += b;
        end while (b == 255);
      end
      ml += 4;
      if (op > GranuleBytes - 12) return $sformatf("match starts at %0d, within 12 of the end", op);
      if (op + ml > GranuleBytes - 5)
        return $sformatf("match at %0d runs into the last 5 bytes", op);
      for (int i = 0; i < ml; i++) begin
        if (byte_of(g, op + i) != byte_of(g, op + i - off))
          return $sformatf("match mismatch at %0d", op + i);
      end
      op += ml;
    end
  endfunction

  // jobs in flight, indexed by buffer entry
  typedef struct {
    bit              busy;
    int              index;
    jg_wb_job_t      job;
    longint unsigned offered;
  } slot_t;

  slot_t           slots             [Entries];
  granule_t        gbuf_mem          [Entries];

  longint unsigned class_stored      [string];
  longint unsigned class_library     [string];
  int unsigned     errors;
  int unsigned     checked;
  longint unsigned stored_total;
  longint unsigned library_total;
  longint unsigned last_insert_cycle;
  int unsigned     raw_count;
  int unsigned     raw_bound_misses;
  bit              checking;
  int unsigned     lz4_count;

  function automatic void fail(string why);
    errors++;
    $error("%s", why);
  endfunction

  // backpressure knobs
  int unsigned rd_ready_pct;
  int unsigned rsp_delay_max;
  int unsigned ins_ready_pct;
  int unsigned release_delay_max;
  bit          count_stored;

  // granule buffer model: random ready, in-order responses after a random delay of 2 or more
  typedef struct {
    longint unsigned due;
    jg_gbuf_rd_rsp_t rsp;
  } pending_rsp_t;

  pending_rsp_t    rsp_queue[$];
  longint unsigned last_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      gbuf_rd_ready  <= 1'b0;
      gbuf_rsp_valid <= 1'b0;
      rsp_queue.delete();
      last_due = 0;
    end else begin
      if (gbuf_rd_valid && gbuf_rd_ready) begin
        pending_rsp_t p;
        p.rsp.eng  = gbuf_rd.eng;
        p.rsp.data = gbuf_mem[gbuf_rd.entry][DataW*gbuf_rd.line+:DataW];
        p.due      = cycle + 2 + $urandom_range(rsp_delay_max);
        if (p.due <= last_due) p.due = last_due + 1;
        last_due = p.due;
        if (!slots[gbuf_rd.entry].busy) fail($sformatf("read of idle entry %0d", gbuf_rd.entry));
        rsp_queue.push_back(p);
      end
      gbuf_rd_ready <= ($urandom_range(99) < rd_ready_pct);
      if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle + 1) begin
        gbuf_rsp_valid <= 1'b1;
        gbuf_rsp       <= rsp_queue[0].rsp;
        void'(rsp_queue.pop_front());
      end else begin
        gbuf_rsp_valid <= 1'b0;
        gbuf_rsp       <= 'x;
      end
    end
  end

  // a granule counts only when its job was offered before the previous insert of its engine,
  // which then had a job waiting
  longint unsigned eng_last_insert[Engines];
  bit              eng_seen       [Engines];
  longint unsigned worst_gap;
  int              worst_index;
  int unsigned     gap_count;
  int unsigned     gaps_over;
  bit              measure_gaps;

  always @(posedge clk) begin
    if (rst_n && ins_valid && ins_ready && ins.eng < Engines &&
        slots[ins.entry].job.kind == WbCompress) begin
      if (measure_gaps && eng_seen[ins.eng] &&
          slots[ins.entry].offered <= eng_last_insert[ins.eng]) begin
        longint unsigned gap;
        gap = cycle - eng_last_insert[ins.eng];
        gap_count++;
        if (gap > RateLimit) gaps_over++;
        if (gap > worst_gap) begin
          worst_gap   = gap;
          worst_index = slots[ins.entry].index;
        end
      end
      eng_seen[ins.eng]        = 1'b1;
      eng_last_insert[ins.eng] = cycle;
    end
  end

  // output buffer responses
  jg_data_t obuf_words[$];

  always @(posedge clk) begin
    if (rst_n && obuf_rsp_valid) obuf_words.push_back(obuf_rsp_data);
  end

  // insert sink: reads the stored bytes, checks them, then releases the buffer
  task automatic check_insert(jg_ins_req_t req);
    slot_t             s;
    granule_t          g;
    bit       [   7:0] blk        [];
    int                words;
    int                lib_len;
    bit       [8191:0] lib_out;
    bit       [8191:0] packed_blk;
    bit       [8191:0] decoded;
    string             why;
    int                stored;
    int                lib_stored;
    bit                accepted;

    s = slots[req.entry];
    if (!s.busy) begin
      fail($sformatf("insert for idle entry %0d", req.entry));
      return;
    end
    g = gbuf_mem[req.entry];
    if (req.granule != s.job.granule) fail("granule not passed through");
    if (req.poison != s.job.poison) fail("poison not passed through");
    if (req.claim != s.job.claim) fail("claim not passed through");

    if (s.job.kind != WbCompress) begin
      if (req.fmt != ((s.job.kind == WbZero) ? FmtZero : FmtTrivial))
        fail("passed job changed format");
      if (req.length != ((s.job.kind == WbZero) ? 0 : 14)) fail("passed job length wrong");
      if (req.triv != s.job.triv) fail("trivial bytes not passed through");
    end else begin
      if (req.eng >= Engines) fail($sformatf("engine %0d out of range", req.eng));
      lib_len = jg_lz4_compress(g, lib_out);
      if (is_zero(g)) begin
        if (req.fmt != FmtZero || req.length != 0)
          fail($sformatf("zero granule %0d reported as %s", s.index, req.fmt.name()));
      end else if (is_trivial(g)) begin
        if (req.fmt != FmtTrivial || req.length != 14)
          fail($sformatf("trivial granule %0d reported as %s", s.index, req.fmt.name()));
        if (req.triv.fill != g[7:0] || req.triv.tail != g[8*GranuleBytes-1-:40])
          fail("trivial bytes wrong");
      end else if (req.fmt == FmtZero || req.fmt == FmtTrivial) begin
        fail($sformatf("granule %0d reported as %s", s.index, req.fmt.name()));
      end
      if (req.fmt == FmtLz4 || req.fmt == FmtRaw) begin
        words = (req.length + LineBytes - 1) / LineBytes;
        obuf_words.delete();
        for (int w = 0; w < words; w++) begin
          obuf_rd_valid = 1'b1;
          obuf_rd.eng   = req.eng;
          obuf_rd.word  = ObufWordW'(w);
          do begin
            #(Settle);
            accepted = obuf_rd_ready;
            @(negedge clk);
          end while (!accepted);
        end
        obuf_rd_valid = 1'b0;
        while (obuf_words.size() < words) @(negedge clk);
        blk = new[words * LineBytes];
        for (int w = 0; w < words; w++) begin
          for (int b = 0; b < LineBytes; b++) blk[LineBytes*w+b] = obuf_words[w][8*b+:8];
        end
        for (int i = req.length; i < words * LineBytes; i++) begin
          if (blk[i] != 0) begin
            fail($sformatf("byte %0d past the length is not zero", i));
            break;
          end
        end
      end
      if (req.fmt == FmtLz4) begin
        lz4_count++;
        if (req.length > MaxLz4Stored || req.length == 0)
          fail($sformatf("lz4 length %0d", req.length));
        packed_blk = '0;
        for (int i = 0; i < req.length; i++) packed_blk[8*i+:8] = blk[i];
        if (jg_lz4_decompress(
                packed_blk, int'(req.length), decoded
            ) != GranuleBytes || decoded != g) begin
          fail($sformatf("library does not decode granule %0d (%s)", s.index, corpus_class[s.index]
               ));
        end
        why = check_block(blk, req.length, g);
        if (why != "") fail($sformatf("granule %0d (%s): %s", s.index, corpus_class[s.index], why));
      end else if (req.fmt == FmtRaw) begin
        raw_count++;
        if (req.length != GranuleBytes) fail("raw length not 1024");
        for (int i = 0; i < GranuleBytes; i++) begin
          if (blk[i] != byte_of(g, i)) begin
            fail($sformatf("raw byte %0d wrong", i));
            break;
          end
        end
        // the library's length only bounds the decision from below
        if (lib_len * RatioLimit < MaxLz4Stored) begin
          raw_bound_misses++;
          $display("note: granule %0d (%s) stored raw, library needs %0d bytes", s.index,
                   corpus_class[s.index], lib_len);
        end
      end
      if (count_stored) begin
        stored = (req.fmt == FmtRaw) ? GranuleBytes : req.length;
        lib_stored = is_zero(g) ? 0 :
            is_trivial(g) ? 14 : (lib_len > MaxLz4Stored) ? GranuleBytes : lib_len;
        stored_total += stored;
        library_total += lib_stored;
        class_stored[corpus_class[s.index]] += stored;
        class_library[corpus_class[s.index]] += lib_stored;
      end
    end
    checked++;
  endtask

  // insert sink, with the checks and releases in order in the background
  jg_ins_req_t ins_queue[$];

  initial begin
    ins_ready = 1'b0;
    wait (rst_n);
    forever begin
      @(negedge clk);
      ins_ready = ($urandom_range(99) < ins_ready_pct);
      #(Settle);
      if (ins_valid && ins_ready) begin
        ins_queue.push_back(ins);
        last_insert_cycle = cycle;
      end
    end
  end

  initial begin
    obuf_rd_valid = 1'b0;
    obuf_rd       = '0;
    release_valid = 1'b0;
    release_eng   = '0;
    forever begin
      jg_ins_req_t req;
      int delay;
      while (ins_queue.size() == 0) @(negedge clk);
      checking = 1'b1;
      req = ins_queue.pop_front();
      @(negedge clk);
      check_insert(req);
      if (req.fmt == FmtLz4 || req.fmt == FmtRaw) begin
        delay = $urandom_range(release_delay_max);
        repeat (delay) @(negedge clk);
        release_valid = 1'b1;
        release_eng   = req.eng;
        @(negedge clk);
        release_valid = 1'b0;
      end
      slots[req.entry].busy = 1'b0;
      checking = 1'b0;
    end
  end

  // job driver
  task automatic send(int index, jg_wb_kind_e kind);
    int entry;
    bit accepted;
    jg_wb_job_t j;
    entry = -1;
    while (entry < 0) begin
      for (int e = 0; e < Entries; e++) begin
        if (!slots[e].busy) begin
          entry = e;
          break;
        end
      end
      if (entry < 0) @(posedge clk);
    end
    gbuf_mem[entry] = corpus[index];
    j.entry   = GbufIdxW'(entry);
    j.granule = GranuleW'($urandom());
    j.kind    = kind;
    j.triv    = {$urandom(), 8'($urandom_range(255))};
    j.poison  = $urandom_range(1);
    j.claim   = $urandom_range(1);
    slots[entry].busy  = 1'b1;
    slots[entry].index = index;
    slots[entry].job   = j;
    @(negedge clk);
    slots[entry].offered = cycle;
    job_valid            = 1'b1;
    job                  = j;
    do begin
      #(Settle);
      accepted = job_ready;
      @(negedge clk);
    end while (!accepted);
    job_valid = 1'b0;
    job       = 'x;
  endtask

  task automatic drain(string name);
    longint unsigned start = cycle;
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      foreach (slots[e]) busy |= slots[e].busy;
      if (cycle - start > WatchdogCycles) begin
        fail($sformatf("%s: watchdog, jobs still in flight", name));
        $display("FAIL %s watchdog after %0d cycles", name, WatchdogCycles);
        $fatal(1);
      end
    end while (busy);
  endtask

  task automatic report(string name, string figures, int unsigned errors_before);
    if (errors == errors_before) $display("PASS %s %s", name, figures);
    else begin
      $display("FAIL %s %0d errors %s", name, errors - errors_before, figures);
    end
  endtask

  task automatic set_traffic(bit stress);
    rd_ready_pct      = stress ? 60 : 100;
    rsp_delay_max     = stress ? 12 : 0;
    ins_ready_pct     = stress ? 50 : 100;
    release_delay_max = stress ? 20 : 0;
  endtask

  task automatic send_mixed(int index);
    jg_wb_kind_e kind;
    kind = WbCompress;
    if (is_zero(corpus[index]) && $urandom_range(1)) kind = WbZero;
    if (is_trivial(corpus[index]) && $urandom_range(1)) kind = WbTrivial;
    send(index, kind);
    if ($urandom_range(3) == 0) repeat ($urandom_range(40)) @(posedge clk);
  endtask

  // back to back with no backpressure; returns cycles per granule per engine
  task automatic stream(int first, int count, output real per_granule);
    longint unsigned start;
    set_traffic(1'b0);
    @(negedge clk);
    foreach (eng_seen[e]) eng_seen[e] = 1'b0;
    start = cycle;
    for (int i = first; i < first + count; i++) send(i, WbCompress);
    drain("stream");
    per_granule = real'(last_insert_cycle - start) * Engines / count;
  endtask

  task automatic stream_list(int order[$]);
    set_traffic(1'b0);
    @(negedge clk);
    foreach (eng_seen[e]) eng_seen[e] = 1'b0;
    foreach (order[i]) send(order[i], WbCompress);
    drain("stream");
  endtask

  task automatic test_backpressure(string name);
    int unsigned errors_before = errors;
    int unsigned checked_before = checked;
    set_traffic(1'b1);
    for (int i = 0; i < corpus.size(); i++) send_mixed(i);
    drain(name);

    // every engine clock stops once idle
    repeat (8) @(posedge clk);
    if (clk_en != '0) fail($sformatf("clock enables %b while idle", clk_en));
    cg_force <= 1'b1;
    repeat (2) @(posedge clk);
    if (clk_en != '1) fail("forced clock enables not high");
    cg_force <= 1'b0;
    @(posedge clk);
    report(name, $sformatf("granules=%0d", checked - checked_before), errors_before);
  endtask

  task automatic test_rate(string name);
    int unsigned errors_before = errors;
    real per_granule;
    real class_figure;
    string worst_class;
    int first;
    worst_gap    = 0;
    worst_index  = -1;
    gap_count    = 0;
    gaps_over    = 0;
    measure_gaps = 1'b1;
    stream(0, corpus.size(), per_granule);

    // each class on its own
    first = 0;
    while (first < corpus.size()) begin
      int count = 1;
      while (first + count < corpus.size() && corpus_class[first+count] == corpus_class[first])
      count++;
      stream(first, count, class_figure);
      $display("class %s run_average=%0.1f", corpus_class[first], class_figure);
      first += count;
    end

    // the corpus backwards and shuffled
    begin
      int order[$];
      for (int i = corpus.size() - 1; i >= 0; i--) order.push_back(i);
      stream_list(order);
      order.shuffle();
      stream_list(order);
    end
    measure_gaps = 1'b0;
    worst_class  = (worst_index < 0) ? "none" : corpus_class[worst_index];
    if (gap_count == 0) fail("no granule measured with a job waiting");
    if (gaps_over != 0)
      fail($sformatf(
           "%0d granules over %0d cycles, worst %0d (granule %0d, %s)",
           gaps_over,
           RateLimit,
           worst_gap,
           worst_index,
           worst_class
           ));
    report(name, $sformatf(
           "worst_cycles_per_granule=%0d worst_granule=%0d:%s measured=%0d over=%0d corpus_average=%0.1f",
           worst_gap,
           worst_index,
           worst_class,
           gap_count,
           gaps_over,
           per_granule
           ), errors_before);
  endtask

  task automatic test_ratio(string name);
    int unsigned errors_before = errors;
    real per_granule;
    real ratio;
    count_stored  = 1'b1;
    stored_total  = 0;
    library_total = 0;
    lz4_count     = 0;
    raw_count     = 0;
    stream(0, corpus.size(), per_granule);
    count_stored = 1'b0;
    foreach (class_stored[key]) begin
      $display("class %s stored=%0d library=%0d", key, class_stored[key], class_library[key]);
    end
    ratio = (library_total == 0) ? 0.0 : real'(stored_total) / real'(library_total);
    if (library_total == 0 || ratio > RatioLimit) fail($sformatf("stored ratio %0.3f", ratio));
    report(name, $sformatf(
           "stored=%0d library=%0d ratio=%0.4f lz4=%0d raw=%0d",
           stored_total,
           library_total,
           ratio,
           lz4_count,
           raw_count
           ), errors_before);
  endtask

  task automatic test_raw_bound(string name);
    int unsigned errors_before = errors;
    real per_granule;
    raw_bound_misses = 0;
    stream(0, corpus.size(), per_granule);
    if (raw_bound_misses != 0)
      fail($sformatf("%0d granules stored raw below the bound", raw_bound_misses));
    report(name, $sformatf("bound=%0d misses=%0d", int'(MaxLz4Stored / RatioLimit), raw_bound_misses
           ), errors_before);
  endtask

  // slow line reads and held-off inserts
  task automatic test_stalls(string name);
    int unsigned errors_before = errors;
    int unsigned checked_before = checked;
    rd_ready_pct      = 15;
    rsp_delay_max     = 30;
    ins_ready_pct     = 0;
    release_delay_max = 40;
    fork
      begin
        repeat (3000) @(posedge clk);
        ins_ready_pct = 3;
      end
    join_none
    for (int i = 0; i < corpus.size(); i++) begin
      if (corpus_class[i] inside {"zero", "trivial", "random", "limit", "edge"}) begin
        send(i, WbCompress);
      end
    end
    drain(name);
    report(name, $sformatf("granules=%0d", checked - checked_before), errors_before);
  endtask

  // reset with jobs, reads and inserts in flight, then a job in the first cycle after it
  task automatic test_reset(string name);
    int unsigned errors_before = errors;
    int unsigned checked_before;
    set_traffic(1'b1);
    for (int i = 0; i < 24; i++) send_mixed(i % corpus.size());
    ins_ready_pct = 0;
    repeat (2) @(negedge clk);
    while (ins_queue.size() != 0 || checking) @(negedge clk);
    repeat ($urandom_range(30)) @(negedge clk);
    rst_n     = 1'b0;
    job_valid = 1'b1;
    job       = '0;
    repeat (3) begin
      #(Settle);
      if (job_ready || ins_valid || gbuf_rd_valid || obuf_rsp_valid || obuf_rd_ready) begin
        fail("a port is active in reset");
      end
      @(negedge clk);
    end
    job_valid = 1'b0;
    foreach (slots[e]) slots[e].busy = 1'b0;
    rst_n = 1'b1;
    set_traffic(1'b1);
    checked_before = checked;
    for (int i = 0; i < corpus.size(); i += 3) send_mixed(i);
    drain(name);
    report(name, $sformatf("granules_after_reset=%0d", checked - checked_before), errors_before);
  endtask

  initial begin
    string path;
    string tag;
    string test;

    rst_n        = 1'b0;
    cg_force     = 1'b0;
    job_valid    = 1'b0;
    job          = '0;
    errors       = 0;
    checked      = 0;
    checking     = 1'b0;
    count_stored = 1'b0;
    measure_gaps = 1'b0;
    foreach (slots[e]) slots[e].busy = 1'b0;
    tag = $sformatf("e%0d", Engines);
    if (!$value$plusargs("test=%s", test)) test = "all";

    if (!$value$plusargs("corpus=%s", path)) path = "dv/tests/cases/corpus_granules.hex";
    if (!load_corpus(path)) begin
      $display("FAIL %s cannot read the corpus %s", test, path);
      $fatal(1);
    end
    add_edge_cases();
    add_shapes();
    $display("corpus: %0d granules, %0d engines", corpus.size(), Engines);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test)
      "cmp_backpressure": test_backpressure(test);
      "cmp_rate": test_rate(test);
      "cmp_ratio": test_ratio(test);
      "cmp_raw_bound": test_raw_bound(test);
      "cmp_reset": test_reset(test);
      "cmp_stalls": test_stalls(test);
      "all": begin
        test_backpressure("cmp_backpressure");
        test_rate("cmp_rate");
        test_ratio("cmp_ratio");
        test_raw_bound("cmp_raw_bound");
        test_reset("cmp_reset");
        test_stalls("cmp_stalls");
      end
      default: begin
        $display("FAIL %s unknown test", test);
        $fatal(1);
      end
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

  // whole-run watchdog
  initial begin
    #(2 * HalfPeriod * WatchdogCycles);
    $display("FAIL cmp_watchdog_e%0d no progress after %0d cycles", Engines, WatchdogCycles);
    foreach (slots[e])
    if (slots[e].busy)
      $display("entry %0d busy index %0d kind %s", e, slots[e].index, slots[e].job.kind.name());
    $display("job_valid %0d job_ready %0d ins_valid %0d ins_ready %0d clk_en %b", job_valid,
             job_ready, ins_valid, ins_ready, clk_en);
    $fatal(1);
  end

endmodule
