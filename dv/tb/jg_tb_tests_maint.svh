  // edges of register writes and the interrupt
  longint cmd_write_edge = -1;
  longint irq_write_edge = -1;
  longint irq_rise_edge = -1;
  bit irq_seen = 1'b0;
  rd_rec watch_free;
  wr_rec watch_held;
  rd_rec queued_reads[$];
  wr_rec queued_writes[$];
  bit free_done_at_rise = 1'b0;
  bit held_done_at_rise = 1'b0;
  int queued_at_rise = 0;

  function automatic bit write_answered(wr_rec w);
    if (w == null) return 1'b0;
    foreach (b_out[i]) if (b_out[i] == w) return 1'b0;
    if (aw_cur == w) return 1'b0;
    foreach (aw_todo[i]) if (aw_todo[i] == w) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit read_answered(rd_rec r);
    return r != null && r.beats_seen == r.beats;
  endfunction

  function automatic int queued_left();
    int left;
    left = 0;
    foreach (queued_reads[i]) if (!read_answered(queued_reads[i])) left++;
    foreach (queued_writes[i]) if (!write_answered(queued_writes[i])) left++;
    return left;
  endfunction

  // sampled at the falling edge, when the host model has booked the cycle's handshakes
  always @(negedge clk) begin
    if (!rst_n) begin
      irq_seen = 1'b0;
    end else begin
      if (psel && penable && pwrite && paddr == RegCmd) cmd_write_edge = cycle + 1;
      if (psel && penable && pwrite && paddr == RegIrqStatus) irq_write_edge = cycle + 1;
      if (irq && !irq_seen) begin
        irq_rise_edge = cycle;
        free_done_at_rise = read_answered(watch_free);
        held_done_at_rise = write_answered(watch_held);
        queued_at_rise = queued_left();
      end
      irq_seen = irq;
    end
  end

  task automatic wait_irq_rise(int limit, string what);
    longint start;
    start = cycle;
    while (irq_rise_edge < 0) begin
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("irq_o not raised within %0d cycles of %s", limit, what));
    end
  endtask

  task automatic wait_accepted(string what);
    longint start;
    start = cycle;
    while (aw_todo.size() + ar_todo.size() != 0 || aw_cur != null || ar_cur != null) begin
      @(posedge clk);
      if (cycle - start > 2000) fail($sformatf("%s not accepted in 2000 cycles", what));
    end
  endtask

  task automatic test_cmd_refused();
    localparam int Granules = 8;
    bit [2:0] ops[4] = '{OpZero, OpFormat, OpInvalidate, OpFlush};
    bit [31:0] value;
    bit err;
    bit mnt_err;
    longint length;
    setup(64);
    for (int g = 0; g < Granules; g++) wr_granule(27'(g), gen_mixed(), 8'(g));
    drain();

    // a ZERO or FORMAT taken by mistake would clear the written granules
    reg_wr(RegRangeBase, 0);
    reg_wr(RegRangeCount, 64);
    reg_wr(RegIrqEnable, 32'h8);
    reg_wr(RegIrqStatus, 32'hf);
    irq_rise_edge = -1;
    reg_wr(RegCmd, {29'b0, OpFlush});
    reg_rd(RegStatus, value);
    if (!value[0]) fail("FLUSH ended before the second CMD write");

    foreach (ops[i]) begin
      apb_access(1, RegCmd, {29'b0, ops[i]}, value, err);
      if (!err) fail($sformatf("CMD write of op %0d during FLUSH completed without PSLVERR", ops[i]));
      apb_access(0, RegCmd, 0, value, err);
      if (err) fail("PSLVERR on a read of CMD during FLUSH");
      if (value != 32'(OpFlush)) fail($sformatf("CMD reads %08h after a refused write of op %0d", value, ops[i]));
    end
    reg_rd(RegStatus, value);
    if (!value[0]) fail("FLUSH ended during the refused writes");
    if (irq_rise_edge >= 0) fail("MNT_DONE raised during the refused writes");

    wait_mnt(400000, mnt_err);
    if (mnt_err) fail("FLUSH ended with MNT_ERR after refused CMD writes");
    length = irq_rise_edge - cmd_write_edge;
    if (irq_rise_edge < 0) fail("FLUSH ended without MNT_DONE");
    foreach (touched[g]) begin
      granule_t got;
      string why;
      why = decode_entry(g, read_entry(g), ref_granule(g), 1, got);
      if (why != "") fail($sformatf("granule %h at FLUSH end: %s", g, why));
    end
    reg_rd(RegCmd, value);
    if (value != 0) fail($sformatf("CMD reads %08h with no command running", value));

    // no second command follows
    reg_wr(RegIrqStatus, 32'h8);
    wait_cycles(500);
    reg_rd(RegIrqStatus, value);
    if (value[3]) fail("MNT_DONE raised again after FLUSH");
    reg_rd(RegStatus, value);
    if (value[0]) fail("a command runs after FLUSH");

    for (int g = 0; g < Granules; g++) rd_granule(27'(g), 8'(g));
    drain();
    flush_and_check("after refused CMD writes");
    pass($sformatf("cfg %s, %0d writes refused, FLUSH took %0d cycles", CfgName, $size(ops), length));
  endtask

  // an IRQ_STATUS write placed on each cycle around the end of a FLUSH
  task automatic test_irq_set_and_clear();
    bit [31:0] value;
    bit mnt_err;
    longint lead;
    longint latency;
    longint offset;
    int landed;
    int early;
    int late;
    setup(64);
    run_cmd(OpFlush);
    reg_wr(RegIrqEnable, 32'h8);
    reg_wr(RegIrqStatus, 32'hf);

    // an idle FLUSH moves no DRAM data and takes the same number of cycles every time
    irq_rise_edge = -1;
    reg_wr(RegCmd, {29'b0, OpFlush});
    reg_wr(RegIrqStatus, 32'h0);
    lead = irq_write_edge - cmd_write_edge;
    wait_irq_rise(100000, "idle FLUSH");
    latency = irq_rise_edge - cmd_write_edge;
    wait_mnt(100000, mnt_err);
    if (latency < lead + 4) fail($sformatf("FLUSH took %0d cycles, too few to place a write on its end", latency));

    landed = 0;
    early = 0;
    late = 0;
    for (int step = -3; step <= 3; step++) begin
      bit expect_done;

      // LOW set by raising WM_LOW, MNT_DONE clear
      reg_wr(RegWmLow, 0);
      reg_wr(RegIrqStatus, 32'hf);
      reg_wr(RegWmLow, 32'hfff_ffff);
      wait_cycles(20);
      reg_rd(RegIrqStatus, value);
      if (value[3:0] != 4'b0001) fail($sformatf("IRQ_STATUS %h before the FLUSH, expected LOW alone", value[3:0]));
      if (irq) fail("irq_o high with MNT_DONE clear and LOW not enabled");

      irq_rise_edge = -1;
      reg_wr(RegCmd, {29'b0, OpFlush});
      wait_cycles(int'(latency - lead) + step);
      reg_wr(RegIrqStatus, 32'h9);
      offset = irq_write_edge - cmd_write_edge;
      wait_irq_rise(int'(2 * latency) + 100, $sformatf("FLUSH with the IRQ_STATUS write %0d cycles in", offset));
      wait_mnt(100000, mnt_err);
      reg_rd(RegIrqStatus, value);
      $display("IRQ_STATUS write %0d cycles after CMD, MNT_DONE raised after %0d, IRQ_STATUS %h", offset,
               irq_rise_edge - cmd_write_edge, value[3:0]);

      // a write on the edge of the event clears the old bit and keeps the new one
      expect_done = irq_write_edge <= irq_rise_edge;
      if (irq_write_edge == irq_rise_edge) landed++;
      else if (expect_done) early++;
      else late++;
      if (value[0]) fail($sformatf("LOW still set after its W1C write %0d cycles into the FLUSH", offset));
      if (value[2:1] != 0) fail($sformatf("IRQ_STATUS %h with no error or held write", value[3:0]));
      if (value[3] != expect_done)
        fail($sformatf("MNT_DONE %0d after a W1C write %0d cycles from the command end", value[3],
                       irq_write_edge - irq_rise_edge));
      if (irq != value[3]) fail($sformatf("irq_o %0d with MNT_DONE %0d enabled", irq, value[3]));
    end
    if (landed == 0) fail("no IRQ_STATUS write fell on the edge of the command end");
    if (early == 0 || late == 0) fail("the writes did not straddle the command end");
    reg_wr(RegWmLow, 0);
    pass($sformatf("cfg %s, FLUSH of %0d cycles, writes %0d before, %0d on, %0d after its end", CfgName, latency,
                   early, landed, late));
  endtask

  localparam int DrainRange = 64;

  // once a write waits for sectors, only the requests queued behind unanswered writes may outlast the drain
  task automatic drain_round(bit [2:0] op, bit [26:0] base, bit [26:0] near, bit [26:0] held,
                             output longint length, output int left);
    localparam int Older = 20;
    bit [31:0] value;
    bit mnt_err;
    int near_line;
    int held_line;
    line_t near_data;
    line_t held_data;
    bit [26:0] free_granule;
    bit [26:0] follow_granule;
    wr_rec near_write;
    rd_rec near_read;
    rd_rec held_read;
    rd_rec follow_read;
    longint start;
    string name;
    name = op == OpFormat ? "FORMAT" : "INVALIDATE";
    near_line = rnd() % 16;
    held_line = rnd() % 16;
    near_data = {16{rnd()}};
    held_data = {16{rnd()}};
    free_granule = base + 27'(rnd() % Older);
    // which data a queued read of a formatted line returns is not defined, so the FORMAT round
    // queues its ID follower on a line that is zero before and after the command
    follow_granule = op == OpFormat ? held + 27'd1 : base + 27'(rnd() % Older);

    // a held write starts write-backs from the oldest dirty granule, and the near granule is written last to stay dirty
    for (int g = 0; g < Older; g++) wr_granule(base + 27'(g), gen_granule(KindRandom), 8'(g));
    wr_line(near, (near_line + 1) % 16, {16{rnd()}}, '1, 8'h30);
    drain();

    // write to an absent granule refused a claim
    reg_wr(RegWmCrit, 32'hfff_ffff);
    reg_wr(RegIrqStatus, 32'hf);
    watch_held = wr_line_rec(held, held_line, held_data, '1, 8'h32);
    wait_accepted("write to the held line");
    rd_line(held, held_line, 8'h33);
    held_read = ar_todo[$];
    start = cycle;
    do begin
      reg_rd(RegIrqStatus, value);
      if (cycle - start > 2000) fail("write to an absent granule not refused a claim with WM_CRIT at its maximum");
    end while (!value[1]);
    while (w_todo.size() != 0) @(posedge clk);

    // near write without its W beat, a read of its line and a read behind that on its ID
    w_gap_pct = 100;
    near_write = wr_line_rec(near, near_line, near_data, '1, 8'h30);
    wait_accepted("write to the near line");
    rd_line(near, near_line, 8'h31);
    near_read = ar_todo[$];
    rd_line(follow_granule, rnd() % 16, 8'h31);
    follow_read = ar_todo[$];
    wait_accepted("reads behind the near write");
    wait_cycles(20);
    if (near_read.beats_seen != 0) fail("read answered before the W data of the older write to its line");
    if (write_answered(near_write)) fail("write answered without its W data");
    reg_rd(RegDirtyEntries, value);
    if (value < 2) fail($sformatf("%0d dirty entries left before %s, so the near granule may be clean", value, name));

    // R is held back so that the read waiting on no write is still outstanding at the CMD write
    rready_pct = 0;
    wait_cycles(2);
    rd_line(free_granule, rnd() % 16, 8'h36);
    watch_free = ar_todo[$];
    wait_accepted("read of an older granule");
    queued_reads.push_back(held_read);
    queued_reads.push_back(near_read);
    queued_reads.push_back(follow_read);
    queued_writes.push_back(watch_held);
    queued_writes.push_back(near_write);

    irq_rise_edge = -1;
    reg_wr(RegCmd, {29'b0, op});
    if (read_answered(watch_free)) fail("read of an older granule answered with R held back");
    wait_cycles(200);
    if (irq_rise_edge >= 0) fail($sformatf("%s ended with R of a read that waits on no write held back", name));
    rready_pct = 100;

    // the command ends while the near W beat is still kept back
    wait_irq_rise(200000, name);
    wait_mnt(200000, mnt_err);
    if (mnt_err) fail($sformatf("%s ended with MNT_ERR", name));
    length = irq_rise_edge - cmd_write_edge;
    left = queued_at_rise;
    if (!free_done_at_rise)
      fail($sformatf("%s ended before the read of granule %h, which waits on no write, was answered", name,
                     free_granule));
    if (held_done_at_rise)
      fail($sformatf("write held on sectors answered during %s with WM_CRIT at its maximum", name));
    if (write_answered(near_write)) fail($sformatf("write answered during %s without its W data", name));

    // FORMAT zeroes the range, and both writes left queued land after it
    if (op == OpFormat) begin
      for (int g = 0; g < DrainRange; g++) model_zero(27'(g));
      ref_line[{held, 4'(held_line)}] = held_data;
      ref_line[{near, 4'(near_line)}] = near_data;
    end

    // queued requests in their order
    w_gap_pct = 0;
    reg_wr(RegWmCrit, 0);
    drain(200000, $sformatf("requests left queued by %s", name));

    // every line after the command
    rd_granule(near, 8'h34);
    rd_granule(held, 8'h35);
    if (op == OpFormat) for (int g = 0; g < DrainRange; g++) rd_line(27'(g), rnd() % 16, 8'h37);
    else for (int g = 0; g < Older; g++) rd_line(base + 27'(g), rnd() % 16, 8'h37);
    drain();
    watch_free = null;
    watch_held = null;
    queued_reads.delete();
    queued_writes.delete();
  endtask

  task automatic test_drain_held_write();
    longint invalidate_length;
    longint format_length;
    int invalidate_left;
    int format_left;
    setup(DrainRange);
    reg_wr(RegIrqEnable, 32'h8);
    drain_round(OpInvalidate, 27'd0, 27'd20, 27'd21, invalidate_length, invalidate_left);
    run_cmd(OpFlush);
    reg_wr(RegRangeBase, 0);
    reg_wr(RegRangeCount, DrainRange);
    drain_round(OpFormat, 27'd32, 27'd52, 27'd53, format_length, format_left);
    flush_and_check("after INVALIDATE and FORMAT");
    pass($sformatf("cfg %s, INVALIDATE %0d cycles with %0d of 5 requests left queued, FORMAT %0d cycles with %0d",
                   CfgName, invalidate_length, invalidate_left, format_length, format_left));
  endtask

  task automatic run_maint_test(string bare, output bit found);
    found = 1'b1;
    case (bare)
      "cmd_refused": fork test_cmd_refused(); join
      "irq_set_and_clear": fork test_irq_set_and_clear(); join
      "drain_held_write": fork test_drain_held_write(); join
      default: found = 1'b0;
    endcase
  endtask
