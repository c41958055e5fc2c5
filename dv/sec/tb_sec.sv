module tb;
  import jg_pkg::*;

  localparam jg_cfg_t Cfg = JgCfgSmall;
  localparam int unsigned DataFirst = 1000;
  localparam int unsigned RegionSize = 700;
  localparam int unsigned DataLast = DataFirst + RegionSize - 1;
  localparam int unsigned WatchdogCycles = 300000;

  typedef logic [DramAddrW-1:0] addr_t;

  logic                    clk;
  logic                    rst_n;

  jg_regs_t                regs;
  logic                    alloc_valid;
  logic                    alloc_ready;
  jg_sector_t              alloc_sector;
  logic                    free_valid;
  logic                    free_ready;
  jg_sector_t              free_sector;
  logic                    claim_valid;
  logic                    claim_ready;
  logic                    claim_rel_gbuf;
  logic                    claim_rel_tag;
  logic                    demand;
  logic                    mreq_valid;
  logic                    mreq_ready;
  jg_mreq_t                mreq;
  logic                    mw_valid;
  logic                    mw_ready;
  jg_mwdata_t              mw;
  logic                    mr_valid;
  logic                    mr_ready;
  jg_mrdata_t              mr;
  logic                    mb_valid;
  logic                    mb_err;
  logic                    mnt_valid;
  logic                    mnt_ready;
  jg_mnt_req_t             mnt;
  logic                    mnt_done;
  logic        [SectorW:0] free_count;
  logic        [SectorW:0] claimed;
  logic        [SectorW:0] available;
  logic        [     31:0] free_head;
  jg_sector_t              bump;
  logic                    low;
  logic                    crit;
  logic                    busy;
  logic                    err_valid;
  jg_err_t                 err;

  jg_sec #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .regs_i(regs),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready),
      .alloc_sector_o(alloc_sector),
      .free_valid_i(free_valid),
      .free_ready_o(free_ready),
      .free_sector_i(free_sector),
      .claim_hold_i(1'b0),
      .claim_valid_i(claim_valid),
      .claim_ready_o(claim_ready),
      .claim_rel_gbuf_i(claim_rel_gbuf),
      .claim_rel_tag_i(claim_rel_tag),
      .demand_o(demand),
      .mreq_valid_o(mreq_valid),
      .mreq_ready_i(mreq_ready),
      .mreq_o(mreq),
      .mw_valid_o(mw_valid),
      .mw_ready_i(mw_ready),
      .mw_o(mw),
      .mr_valid_i(mr_valid),
      .mr_ready_o(mr_ready),
      .mr_i(mr),
      .mb_valid_i(mb_valid),
      .mb_err_i(mb_err),
      .mnt_valid_i(mnt_valid),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt),
      .mnt_done_o(mnt_done),
      .free_count_o(free_count),
      .claimed_o(claimed),
      .available_o(available),
      .free_head_o(free_head),
      .bump_o(bump),
      .low_o(low),
      .crit_o(crit),
      .busy_o(busy),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_sec watchdog");
      $fatal(1, "watchdog");
    end
  end

  // DRAM model for list sectors: in order, four beats per request
  jg_data_t dram    [addr_t];
  bit       bad_addr[addr_t];
  typedef struct {
    logic       we;
    addr_t      addr;
    logic [1:0] beats_m1;
  } dreq_t;
  dreq_t       dreq_q      [$];
  jg_mrdata_t  rd_q        [$];
  int unsigned b_due_q     [$];
  bit          b_err_q     [$];
  bit          fail_writes;
  int unsigned writes_to_fail;
  int unsigned failed_writes;
  int unsigned wbeat;
  logic        ready_toss;
  int unsigned list_reads;
  int unsigned list_writes;

  function automatic jg_data_t dram_line(addr_t addr);
    return dram.exists(addr) ? dram[addr] : {16{32'h0bad_0bad}};
  endfunction

  // random words with random valid bits, for failed reads and refused writes
  function automatic jg_data_t junk_line();
    jg_data_t line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = $urandom;
    return line;
  endfunction

  always @(posedge clk) begin
    ready_toss <= ($urandom_range(0, 3) != 0);
    mreq_ready <= ($urandom_range(0, 3) != 0);
    if (!rst_n) begin
      dreq_q.delete();
      rd_q.delete();
      b_due_q.delete();
      b_err_q.delete();
      wbeat = 0;
    end else begin
      if (mreq_valid && mreq_ready) begin
        dreq_q.push_back('{we: mreq.we, addr: mreq.addr, beats_m1: mreq.beats_m1});
      end
      if (dreq_q.size() != 0) begin
        if (!dreq_q[0].we) begin
          for (int b = 0; b <= dreq_q[0].beats_m1; b++) begin
            jg_mrdata_t beat;
            addr_t      a;
            a         = dreq_q[0].addr + addr_t'(64 * b);
            beat.last = (b == dreq_q[0].beats_m1);
            beat.err  = bad_addr.exists(a);
            beat.data = beat.err ? junk_line() : dram_line(a);
            rd_q.push_back(beat);
          end
          list_reads++;
          void'(dreq_q.pop_front());
        end else if (mw_valid && mw_ready) begin
          dram[dreq_q[0].addr+addr_t'(64*wbeat)] = mw.data;
          if (mw.last != (wbeat == dreq_q[0].beats_m1)) begin
            $error("FAIL tb_sec write last flag at beat %0d", wbeat);
            errors++;
          end
          if (wbeat == dreq_q[0].beats_m1) begin
            bit fail;
            fail = fail_writes || (writes_to_fail != 0);
            // a refused write leaves the lines it was to write unknown
            if (fail) begin
              for (int b = 0; b <= dreq_q[0].beats_m1; b++) begin
                dram[dreq_q[0].addr+addr_t'(64*b)] = junk_line();
              end
              failed_writes++;
              if (writes_to_fail != 0) writes_to_fail--;
            end
            wbeat = 0;
            b_due_q.push_back(cycle + 4 + $urandom_range(0, 20));
            b_err_q.push_back(fail);
            list_writes++;
            void'(dreq_q.pop_front());
          end else begin
            wbeat++;
          end
        end
      end
      if (mr_valid && mr_ready) begin
        void'(rd_q.pop_front());
      end
      if (mb_valid) begin
        void'(b_due_q.pop_front());
        void'(b_err_q.pop_front());
      end
    end
  end

  always_comb begin
    mr_valid = (rd_q.size() != 0) && ready_toss;
    mr       = (rd_q.size() != 0) ? rd_q[0] : '0;
    mb_valid = (b_due_q.size() != 0) && (b_due_q[0] <= cycle);
    mb_err   = mb_valid && b_err_q[0];
    mw_ready = (dreq_q.size() != 0) && dreq_q[0].we && ready_toss;
  end

  // allocation consumer and returns; the model owns every sector handed out
  bit          owned             [int unsigned];
  jg_sector_t  ret_q             [$];
  bit          take_en;
  bit          take_on_write_err;
  bit          take_at_full;
  bit          take_after_spill;
  int unsigned allocs;
  int unsigned frees;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready <= 1'b0;
    end else begin
      if (alloc_valid && alloc_ready) begin
        if ((alloc_sector < DataFirst) || (alloc_sector > DataLast)) begin
          $error("FAIL tb_sec sector %0d outside the data region", alloc_sector);
          errors++;
        end else if (owned.exists(alloc_sector)) begin
          $error("FAIL tb_sec sector %0d allocated twice", alloc_sector);
          errors++;
        end
        owned[alloc_sector] = 1'b1;
        allocs++;
      end
      alloc_ready <= (take_en && ($urandom_range(
          0, 2
      ) != 0)) || (take_on_write_err && mb_valid && mb_err) ||
          (take_at_full && (dut.ret_count_next == Cfg.SecRetDepth) &&
           (dut.ret_count != Cfg.SecRetDepth)) ||
          (take_after_spill && dut.list_spill && dut.mnt_idle);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      if (free_valid && free_ready) begin
        frees++;
      end
      if (!free_valid || free_ready) begin
        if ((ret_q.size() != 0) && ($urandom_range(0, 3) != 0)) begin
          free_valid  <= 1'b1;
          free_sector <= ret_q.pop_front();
        end else begin
          free_valid <= 1'b0;
        end
      end
    end
  end

  // claims: the main thread asks, this process holds valid until the grant
  int unsigned claims_asked;
  int unsigned claims_issued;
  int unsigned claims_granted;

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_valid <= 1'b0;
    end else if (claim_valid && claim_ready) begin
      claim_valid <= 1'b0;
      claims_granted++;
    end else if (!claim_valid && (claims_issued < claims_asked)) begin
      claim_valid <= 1'b1;
      claims_issued++;
    end
  end

  // events
  int unsigned crit_pulses;
  int unsigned err_events;
  jg_err_t     last_err;

  logic [31:0] head_at_err;

  always @(posedge clk) begin
    if (rst_n && crit) crit_pulses++;
    if (rst_n && err_valid) begin
      err_events++;
      last_err = err;
      head_at_err = free_head;
    end
  end

  // longest run of cycles with free sectors and no offer
  localparam int unsigned OfferBound = 24;

  bit          offer_watch;
  int unsigned offer_wait;
  int unsigned offer_wait_max;

  always @(posedge clk) begin
    if (rst_n && offer_watch && !alloc_valid && (free_count != '0)) begin
      offer_wait++;
      if (offer_wait > offer_wait_max) offer_wait_max = offer_wait;
    end else begin
      offer_wait = 0;
    end
  end

  // free a random owned sector
  task automatic give_back(int unsigned count);
    int unsigned keys[$];
    foreach (owned[k]) keys.push_back(k);
    keys.shuffle();
    for (int i = 0; (i < count) && (i < keys.size()); i++) begin
      owned.delete(keys[i]);
      ret_q.push_back(jg_sector_t'(keys[i]));
    end
  endtask

  task automatic settle();
    while ((ret_q.size() != 0) || free_valid) @(negedge clk);
    repeat (8) @(negedge clk);
    while (busy) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic maintenance(jg_unit_op_e op);
    bit taken;
    @(negedge clk);
    mnt_valid = 1'b1;
    mnt.op    = op;
    mnt.granule = '0;
    do begin
      #1 taken = mnt_ready;
      @(negedge clk);
    end while (!taken);
    mnt_valid = 1'b0;
    taken = 1'b0;
    while (!taken) begin
      taken = mnt_done;
      @(negedge clk);
    end
  endtask

  // expected free count from the model: the region less what is owned

  task automatic check_count(string name);
    int unsigned expect_free;
    expect_free = RegionSize - owned.size();
    if (free_count != (SectorW + 1)'(expect_free)) begin
      $error("FAIL %s free count %0d, expected %0d", name, free_count, expect_free);
      errors++;
    end
  endtask

  // every data-region sector exactly once: owned, on the chain from FREE_HEAD, or in [BUMP, DATA_LAST]
  task automatic check_image(string name);
    int unsigned seen[int unsigned];
    int unsigned listed;
    logic [31:0] link;
    int unsigned hops;
    listed = 0;
    foreach (owned[k]) seen[k] = 1;
    for (int unsigned s = bump; s <= DataLast; s++) begin
      seen[s] = seen.exists(s) ? seen[s] + 1 : 1;
      listed++;
    end
    link = free_head;
    hops = 0;
    while (link[31] && (hops < RegionSize)) begin
      int unsigned list;
      list = link[SectorW-1:0];
      seen[list] = seen.exists(list) ? seen[list] + 1 : 1;
      listed++;
      for (int w = 0; w < 64; w++) begin
        logic [31:0] word;
        jg_data_t    line;
        line = dram_line({list[SectorW-1:0], 8'h00} + addr_t'(64 * (w / 16)));
        word = line[32*(w%16)+:32];
        if (w == 0) begin
          link = word;
        end else if (word[31]) begin
          seen[word[SectorW-1:0]] = seen.exists(word[SectorW-1:0]) ? seen[word[SectorW-1:0]] + 1 :
              1;
          listed++;
        end
      end
      hops++;
    end
    for (int unsigned s = DataFirst; s <= DataLast; s++) begin
      if (!seen.exists(s)) begin
        $error("FAIL %s sector %0d not accounted for", name, s);
        errors++;
      end else if (seen[s] != 1) begin
        $error("FAIL %s sector %0d accounted %0d times", name, s, seen[s]);
        errors++;
      end
    end
    if (seen.size() != RegionSize) begin
      $error("FAIL %s %0d sectors named, region has %0d", name, seen.size(), RegionSize);
      errors++;
    end
    if (free_count != (SectorW + 1)'(listed)) begin
      $error("FAIL %s FREE_COUNT %0d, image lists %0d free", name, free_count, listed);
      errors++;
    end
  endtask

  task automatic report(string name, int unsigned start_count);
    if (errors == start_count) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s %0d mismatches", name, errors - start_count);
    end
  endtask

  task automatic claim(output bit granted);
    int unsigned before_grants;
    before_grants = claims_granted;
    @(negedge clk);
    claims_asked++;
    for (int i = 0; (i < 40) && (claims_granted == before_grants); i++) @(negedge clk);
    granted = (claims_granted != before_grants);
  endtask

  task automatic release_claims(int unsigned count);
    while (count > 0) begin
      @(negedge clk);
      claim_rel_gbuf = 1'b1;
      claim_rel_tag  = (count >= 2);
      count          = count - 1 - int'(count >= 2);
      @(negedge clk);
      claim_rel_gbuf = 1'b0;
      claim_rel_tag  = 1'b0;
    end
  endtask

  // every sector of the region allocated once, from the model's count of free sectors
  task automatic drain(string name);
    int unsigned start_cycle;
    start_cycle = cycle;
    take_en = 1'b1;
    while ((owned.size() < RegionSize) && (cycle - start_cycle < 20000)) @(negedge clk);
    take_en = 1'b0;
    settle();
    if (owned.size() != RegionSize) begin
      $error("FAIL %s %0d of %0d sectors allocated after the region was drained", name,
             owned.size(), RegionSize);
      errors++;
    end
    if (alloc_valid || (free_count != '0)) begin
      $error("FAIL %s offer %0b free count %0d with every sector allocated", name, alloc_valid,
             free_count);
      errors++;
    end
  endtask

  // A beat of the head list sector fails once during a refill. Nothing of that sector is taken,
  // the head stays, and the next refill reads it again.
  task automatic refill_read_error();
    int unsigned start_errors;
    int unsigned reads_before;
    logic [31:0] head;
    start_errors = errors;

    // a stack of list sectors in DRAM
    take_en = 1'b1;
    while (owned.size() < 300) @(negedge clk);
    take_en = 1'b0;
    settle();
    give_back(200);
    settle();
    head = free_head;
    if (!head[31]) begin
      $error("FAIL sec_refill_retry no list sector on the stack");
      errors++;
    end

    // beat 1 of the head fails on its first read, then DRAM answers again
    bad_addr[{head[SectorW-1:0], 8'h00}+addr_t'(64)] = 1'b1;
    err_events   = 0;
    reads_before = list_reads;
    take_en      = 1'b1;
    while (err_events == 0) @(negedge clk);
    take_en = 1'b0;
    bad_addr.delete();
    settle();
    if ((err_events != 1) || (last_err.code != ErrListRead) ||
        (last_err.addr != (DramAddrW + 1)'({head[SectorW-1:0], 8'h00})) ||
        (head_at_err != head)) begin
      $error("FAIL sec_refill_retry %0d errors, code %0d at %h, head %h at the error, %h before",
             err_events, last_err.code, last_err.addr, head_at_err, head);
      errors++;
    end
    check_count("sec_refill_retry");

    // the list sector is read again and its sectors handed out
    take_en = 1'b1;
    repeat (300) @(negedge clk);
    take_en = 1'b0;
    settle();
    if (list_reads < reads_before + 2) begin
      $error("FAIL sec_refill_retry %0d list reads after the error, expected the retry",
             list_reads - reads_before - 1);
      errors++;
    end
    check_count("sec_refill_retry after");
    give_back(90);
    settle();
    maintenance(UnitSpill);
    settle();
    check_image("sec_refill_retry");
    drain("sec_refill_retry");
    report("sec_refill_retry", start_errors);
  endtask

  // The list write of a spill of a full return buffer is refused twice in a row. The unit sends it
  // again until it is taken, so the stack keeps every sector.
  task automatic spill_write_error();
    int unsigned start_errors;
    int unsigned writes_before;
    logic [31:0] head_before;
    start_errors = errors;

    take_en = 1'b1;
    while (owned.size() < 150) @(negedge clk);
    take_en = 1'b0;
    settle();
    give_back(Cfg.SecRetDepth);
    settle();
    head_before = free_head;

    // a second full return buffer spills onto the stack and its write fails twice
    writes_before  = list_writes;
    failed_writes  = 0;
    writes_to_fail = 2;
    err_events     = 0;
    give_back(Cfg.SecRetDepth);
    settle();
    if ((failed_writes != 2) || (list_writes != writes_before + 3) || !free_head[31] ||
        (free_head == head_before) || (err_events != 0)) begin
      $error("FAIL sec_write_retry %0d list writes, %0d refused, head %h then %h, %0d errors",
             list_writes - writes_before, failed_writes, head_before, free_head, err_events);
      errors++;
    end
    check_count("sec_write_retry");

    // a UnitSpill whose first write is refused as well
    give_back(70);
    settle();
    writes_to_fail = 1;
    maintenance(UnitSpill);
    settle();
    check_image("sec_write_retry");
    drain("sec_write_retry");
    report("sec_write_retry", start_errors);
  endtask

  // A spill lists the offered sector and its list write fails. The offer is taken while the
  // write waits for its response, so the rewrite that strikes it out follows the repeated write.
  task automatic retry_with_patch();
    int unsigned start_errors;
    int unsigned target;
    int unsigned writes_before;
    jg_sector_t  offered;
    start_errors = errors;

    // an offer from the return buffer with five more sectors on chip
    take_en = 1'b1;
    while (owned.size() < 20) @(negedge clk);
    take_en = 1'b0;
    settle();
    give_back(6);
    settle();
    target  = allocs + 1;
    take_en = 1'b1;
    while (allocs < target) @(negedge clk);
    take_en = 1'b0;
    settle();
    offered = alloc_sector;
    if (!alloc_valid || dut.offer_bump_q) begin
      $error("FAIL sec_retry_patch offer valid %0b from the untouched range %0b", alloc_valid,
             dut.offer_bump_q);
      errors++;
    end

    // the spill's list write fails, and the offer is taken with the error response
    writes_before     = list_writes;
    failed_writes     = 0;
    fail_writes       = 1'b1;
    take_on_write_err = 1'b1;
    target            = allocs + 1;
    fork
      maintenance(UnitSpill);
      begin
        while (!(mb_valid && mb_err)) @(negedge clk);
        fail_writes = 1'b0;
        @(negedge clk);
        take_on_write_err = 1'b0;
      end
    join
    settle();
    if ((allocs != target) || !owned.exists(offered)) begin
      $error("FAIL sec_retry_patch %0d allocations during the spill, offer %0d taken %0b",
             allocs - target + 1, offered, owned.exists(offered));
      errors++;
    end
    if ((failed_writes != 1) || (list_writes < writes_before + 3)) begin
      $error("FAIL sec_retry_patch %0d list writes, %0d refused, expected a repeat and a rewrite",
             list_writes - writes_before, failed_writes);
      errors++;
    end
    check_count("sec_retry_patch");
    check_image("sec_retry_patch");
    drain("sec_retry_patch");
    report("sec_retry_patch", start_errors);
  endtask

  // the claim rule against the model's AVAILABLE: a claim fits while AVAILABLE > WM_CRIT and
  // AVAILABLE >= 4
  int unsigned claims_held;

  function automatic int available_model();
    return int'(RegionSize) - int'(owned.size()) - 4 * int'(claims_held);
  endfunction

  task automatic claim_rule();
    int unsigned start_errors;
    int          margin [3] = '{1, 3, 0};
    int          avail;
    int          expect_claims;
    int unsigned granted_count;
    bit          granted;
    start_errors = errors;
    claims_held  = 0;

    take_en = 1'b1;
    while (owned.size() < 30) @(negedge clk);
    take_en = 1'b0;
    settle();

    // WM_CRIT one, three and zero below AVAILABLE
    foreach (margin[m]) begin
      avail        = available_model();
      regs.wm_crit = jg_sector_t'(avail - margin[m]);
      repeat (8) @(negedge clk);
      if (available != (SectorW + 1)'(avail)) begin
        $error("FAIL sec_claim_rule AVAILABLE %0d, expected %0d", available, avail);
        errors++;
      end
      crit_pulses = 0;
      claim(granted);
      if (granted != (margin[m] > 0)) begin
        $error("FAIL sec_claim_rule AVAILABLE %0d WM_CRIT %0d granted %0b", avail, regs.wm_crit,
               granted);
        errors++;
      end
      if (!granted) begin
        // the write keeps waiting with one CRIT, and is granted once WM_CRIT falls below it
        repeat (40) @(negedge clk);
        if ((crit_pulses != 1) || !demand || !claim_valid) begin
          $error("FAIL sec_claim_rule waiting claim: %0d CRIT pulses, demand %0b, request %0b",
                 crit_pulses, demand, claim_valid);
          errors++;
        end
        regs.wm_crit = jg_sector_t'(avail - 1);
        repeat (10) @(negedge clk);
        granted = (claims_granted == claims_asked);
        if (!granted || (crit_pulses != 1)) begin
          $error("FAIL sec_claim_rule claim granted %0b after WM_CRIT fell, %0d CRIT pulses",
                 granted, crit_pulses);
          errors++;
        end
      end else if (crit_pulses != 0) begin
        $error("FAIL sec_claim_rule %0d CRIT pulses for a granted claim", crit_pulses);
        errors++;
      end
      if (granted) claims_held++;
      repeat (4) @(negedge clk);
      if (claimed != (SectorW + 1)'(4 * claims_held)) begin
        $error("FAIL sec_claim_rule CLAIMED %0d, expected %0d", claimed, 4 * claims_held);
        errors++;
      end
      release_claims(claims_held);
      claims_held = 0;
      repeat (8) @(negedge clk);
    end

    // AVAILABLE below 4 with WM_CRIT 0: claims stop with 1 to 3 sectors left
    regs.wm_crit = '0;
    if (available_model() % 4 == 0) begin
      int unsigned target;
      target  = allocs + 1;
      take_en = 1'b1;
      while (allocs < target) @(negedge clk);
      take_en = 1'b0;
      settle();
    end
    avail         = available_model();
    expect_claims = avail / 4;
    granted_count = 0;
    crit_pulses   = 0;
    granted       = 1'b1;
    while (granted && (granted_count <= RegionSize / 4)) begin
      claim(granted);
      if (granted) begin
        granted_count++;
        claims_held++;
      end
    end
    repeat (20) @(negedge clk);
    if ((granted_count != expect_claims) || (available_model() < 1) ||
        (available_model() > 3)) begin
      $error("FAIL sec_claim_rule %0d claims granted from AVAILABLE %0d, expected %0d",
             granted_count, avail, expect_claims);
      errors++;
    end
    if ((claimed != (SectorW + 1)'(4 * claims_held)) ||
        (available != (SectorW + 1)'(available_model())) || (crit_pulses != 1) || !demand) begin
      $error("FAIL sec_claim_rule CLAIMED %0d AVAILABLE %0d (model %0d), %0d CRIT, demand %0b",
             claimed, available, available_model(), crit_pulses, demand);
      errors++;
    end
    $display("sec_claim_rule: %0d claims from AVAILABLE %0d, %0d left", granted_count, avail,
             available_model());
    report("sec_claim_rule", start_errors);
  endtask

  // The offer is taken in the cycle the return buffer fills, or in the cycle after its spill
  // starts, and a UnitSpill follows with one more sector returned after it is taken. Untouched sectors stay free
  // throughout, so a sector must be offered within the bound while the spills and any refill run.
  task automatic offer_wait_at_spill();
    int unsigned start_errors;
    int unsigned target;
    int unsigned writes_before;
    start_errors = errors;

    // owned sectors for two full return buffers, offer from the untouched range
    take_en = 1'b1;
    while (owned.size() < 2 * Cfg.SecRetDepth + 16) @(negedge clk);
    take_en = 1'b0;
    settle();
    if (!alloc_valid || !dut.offer_bump_q || (dut.bump_left_q < 4)) begin
      $error("FAIL sec_offer_spill offer valid %0b from the untouched range %0b, %0d untouched",
             alloc_valid, dut.offer_bump_q, dut.bump_left_q);
      errors++;
    end

    for (int phase = 0; phase < 2; phase++) begin
      // fill the return buffer and take the offer as it spills
      writes_before  = list_writes;
      offer_wait_max = 0;
      offer_watch    = 1'b1;
      target         = allocs + 1;
      if (phase == 0) begin
        take_at_full = 1'b1;
      end else begin
        take_after_spill = 1'b1;
      end
      give_back(Cfg.SecRetDepth);
      while (allocs < target) @(negedge clk);
      take_at_full     = 1'b0;
      take_after_spill = 1'b0;

      // a UnitSpill with one more return once it is taken
      while ((ret_q.size() != 0) || free_valid) @(negedge clk);
      fork
        maintenance(UnitSpill);
        begin
          while (!mnt_valid) @(negedge clk);
          while (mnt_valid) @(negedge clk);
          give_back(1);
        end
      join
      settle();
      offer_watch = 1'b0;
      $display("sec_offer_spill %0d: longest wait for an offer %0d cycles, %0d list writes", phase,
               offer_wait_max, list_writes - writes_before);
      if (offer_wait_max >= OfferBound) begin
        $error("FAIL sec_offer_spill %0d no offer for %0d cycles with %0d sectors free, bound %0d",
               phase, offer_wait_max, free_count, OfferBound);
        errors++;
      end
      if (list_writes == writes_before) begin
        $error("FAIL sec_offer_spill %0d no list write", phase);
        errors++;
      end
      check_count($sformatf("sec_offer_spill %0d", phase));
    end

    // allocation continues
    take_en = 1'b1;
    repeat (200) @(negedge clk);
    take_en = 1'b0;
    settle();
    check_count("sec_offer_spill after");
    report("sec_offer_spill", start_errors);
  endtask

  initial begin
    string       test_name;
    int unsigned start_errors;
    bit          granted;

    errors            = 0;
    cycle             = 0;
    allocs            = 0;
    frees             = 0;
    crit_pulses       = 0;
    err_events        = 0;
    list_reads        = 0;
    list_writes       = 0;
    take_en           = 1'b0;
    take_on_write_err = 1'b0;
    take_at_full      = 1'b0;
    take_after_spill  = 1'b0;
    offer_watch       = 1'b0;
    offer_wait        = 0;
    offer_wait_max    = 0;
    fail_writes       = 1'b0;
    writes_to_fail    = 0;
    failed_writes     = 0;
    rst_n             = 1'b0;
    mnt_valid         = 1'b0;
    mnt               = '0;
    claims_asked      = 0;
    claims_issued     = 0;
    claims_granted    = 0;
    claim_rel_gbuf    = 1'b0;
    claim_rel_tag     = 1'b0;
    regs              = '0;
    regs.data_first   = jg_sector_t'(DataFirst);
    regs.data_last    = jg_sector_t'(DataLast);
    regs.wm_low       = jg_sector_t'(100);
    regs.wm_crit      = jg_sector_t'(40);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // format: the whole region is untouched
    start_errors = errors;
    maintenance(UnitDrop);
    settle();
    check_count("sec_format");
    if ((bump != jg_sector_t'(DataFirst)) || free_head[31] || (claimed != '0)) begin
      $error("FAIL sec_format bump %0d head %h claimed %0d", bump, free_head, claimed);
      errors++;
    end
    report("sec_format", start_errors);

    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_sec";
    if (test_name != "tb_sec") begin
      case (test_name)
        "sec_refill_retry": refill_read_error();
        "sec_write_retry":  spill_write_error();
        "sec_retry_patch":  retry_with_patch();
        "sec_claim_rule":   claim_rule();
        "sec_offer_spill":  offer_wait_at_spill();
        default: begin
          $error("FAIL tb_sec no test named %s", test_name);
          errors++;
        end
      endcase
      if (errors != 0) $fatal(1, "%s failed", test_name);
      $finish;
    end

    // allocate and return in waves: returns overflow the ret buffer and spill,
    // later allocations refill from the DRAM stack
    start_errors = errors;
    for (int wave = 0; wave < 6; wave++) begin
      take_en = 1'b1;
      while (owned.size() < 150 + 60 * wave) @(negedge clk);
      take_en = 1'b0;
      settle();
      check_count($sformatf("sec_waves alloc %0d", wave));
      give_back(130 + 40 * wave);
      settle();
      check_count($sformatf("sec_waves free %0d", wave));
    end
    if ((list_writes == 0) || (list_reads == 0)) begin
      $error("FAIL sec_waves %0d list writes and %0d list reads, both expected", list_writes,
             list_reads);
      errors++;
    end
    $display("sec_waves: %0d allocations, %0d returns, %0d list writes, %0d list reads", allocs,
             frees, list_writes, list_reads);
    report("sec_waves", start_errors);

    // spill: the DRAM image accounts for every sector
    start_errors = errors;
    give_back(25);
    settle();
    maintenance(UnitSpill);
    settle();
    $display("sec_spill_image: offer valid %0b from the untouched range %0b", alloc_valid,
             dut.offer_bump_q);
    check_image("sec_spill_image");
    report("sec_spill_image", start_errors);

    // spill while the offered sector came from the on-chip pools
    start_errors = errors;
    give_back(6);
    settle();
    begin
      int unsigned target;
      target  = allocs + 1;
      take_en = 1'b1;
      while (allocs < target) @(negedge clk);
      take_en = 1'b0;
    end
    settle();
    maintenance(UnitSpill);
    settle();
    $display("sec_spill_image_offer: offer valid %0b from the untouched range %0b", alloc_valid,
             dut.offer_bump_q);
    check_image("sec_spill_image_offer");
    report("sec_spill_image_offer", start_errors);

    // the listed offer is then allocated: its list word is struck out before the next image
    start_errors = errors;
    begin
      int unsigned target;
      int unsigned patches;
      target  = allocs + 3;
      patches = list_writes;
      take_en = 1'b1;
      while (allocs < target) @(negedge clk);
      take_en = 1'b0;
      settle();
      maintenance(UnitSpill);
      settle();
      if (list_writes == patches) begin
        $error("FAIL sec_spill_image_patch no list write after the listed offer was taken");
        errors++;
      end
    end
    check_image("sec_spill_image_patch");
    report("sec_spill_image_patch", start_errors);

    // a spill of exactly one full list sector plus the offered sector
    start_errors = errors;
    take_en = 1'b1;
    while ((dut.pool_count < 8) || (dut.ret_count != 0) || dut.offer_bump_q) @(negedge clk);
    take_en = 1'b0;
    settle();
    give_back(64 - dut.pool_count - dut.ret_count);
    settle();
    $display("sec_spill_image_batch: %0d on chip besides the offer",
             dut.pool_count + dut.ret_count);
    maintenance(UnitSpill);
    settle();
    check_image("sec_spill_image_batch");
    report("sec_spill_image_batch", start_errors);

    // claims: granted while AVAILABLE is above the critical watermark, then refused with one
    // CRIT pulse
    start_errors = errors;
    claims_held = 0;
    crit_pulses = 0;
    granted = 1'b1;
    begin
      int avail;
      int expect_claims;
      avail = available_model();
      expect_claims = (avail - 40 + 3) / 4;
      while (granted) begin
        claim(granted);
        if (granted) claims_held++;
      end
      repeat (20) @(negedge clk);
      if (claims_held != expect_claims) begin
        $error("FAIL sec_claims %0d claims granted from AVAILABLE %0d, expected %0d", claims_held,
               avail, expect_claims);
        errors++;
      end
    end
    if (!demand || (crit_pulses != 1) || !low) begin
      $error("FAIL sec_claims demand %0b crit pulses %0d low %0b", demand, crit_pulses, low);
      errors++;
    end
    if (claimed != (SectorW + 1)'(4 * claims_held)) begin
      $error("FAIL sec_claims CLAIMED %0d, expected %0d", claimed, 4 * claims_held);
      errors++;
    end
    release_claims(2);
    repeat (6) @(negedge clk);
    if (claim_valid || (claims_granted != claims_asked)) begin
      $error("FAIL sec_claims waiting claim not granted after release");
      errors++;
    end
    claims_held = claims_held - 2 + 1;
    release_claims(claims_held);
    repeat (6) @(negedge clk);
    if ((claimed != '0) || low || demand) begin
      $error("FAIL sec_claims CLAIMED %0d low %0b demand %0b after release", claimed, low, demand);
      errors++;
    end
    report("sec_claims", start_errors);

    // a failed list read, then DRAM answers again
    refill_read_error();

    if (errors == 0) begin
      $display("PASS tb_sec");
    end else begin
      $display("FAIL tb_sec %0d errors", errors);
      $fatal(1, "tb_sec failed");
    end
    $finish;
  end

endmodule
