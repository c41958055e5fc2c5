module tb;
  import jg_pkg::*;

  localparam jg_cfg_t Cfg = JgCfgFull;
  localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays;
  localparam int unsigned IdleBudget = 64;
  localparam int unsigned StuckBudget = 300;

  logic clk;
  logic rst_n;
  logic cg_force;
  logic [15:0] gen_period;
  logic [1:0] evt_valid;
  jg_gen_evt_t evt[2];
  logic lookup;
  logic vic_valid;
  logic vic_ready;
  jg_tag_idx_t vic_idx;
  logic vic_need;
  logic clk_en;

  string test_name;
  int unsigned seed;
  int cycle;
  int errors;
  int victims;
  int sweeps;

  // the tag store as the testbench drives it
  bit valid[NumTags];
  bit busy[NumTags];
  bit offered[NumTags];
  bit random_on;
  bit manual;
  int drop_rate;

  // the offer comes from a flop, so a taken tag may have an event in the cycle it is taken, and is
  // then judged by its state before that event
  bit last_event[2];
  int last_idx[2];
  bit last_valid[2];
  bit last_busy[2];
  bit last_offered[2];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  jg_gen #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cg_force_i(cg_force),
      .gen_period_i(gen_period),
      .evt_valid_i(evt_valid),
      .evt_i(evt),
      .lookup_i(lookup),
      .vic_valid_o(vic_valid),
      .vic_ready_i(vic_ready),
      .vic_idx_o(vic_idx),
      .vic_need_i(vic_need),
      .clk_en_o(clk_en)
  );

  task automatic fail(string reason);
    errors++;
    $error("FAIL %s %s (cycle %0d)", test_name, reason, cycle);
  endtask

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // a swept tag may be offered again
  always @(posedge clk) begin
    if (dut.sweep_done) begin
      sweeps++;
      for (int i = 0; i < NumTags; i++) offered[i] = 1'b0;
    end
  end

  // random events, at most one per tag per cycle
  task automatic drive_events();
    jg_gen_evt_t e0;
    jg_gen_evt_t e1;
    logic [1:0] v;
    int i0;
    int i1;
    e0 = '0;
    e1 = '0;
    v = '0;
    i0 = $urandom_range(NumTags - 1);
    i1 = $urandom_range(NumTags - 1);
    last_event = '{1'b0, 1'b0};
    if (random_on && chance(60)) begin
      e0.idx = jg_tag_idx_t'(i0);
      v[0] = 1'b1;
      last_event[0] = 1'b1;
      last_idx[0] = i0;
      last_valid[0] = valid[i0];
      last_busy[0] = busy[i0];
      last_offered[0] = offered[i0];
      if (!valid[i0]) begin
        e0.alloc  = 1'b1;
        valid[i0] = 1'b1;
        busy[i0]  = 1'b0;
      end else if (busy[i0]) begin
        e0.busy_clr = 1'b1;
        busy[i0] = 1'b0;
      end else begin
        case ($urandom_range(
            3
        ))
          0: e0.hit = 1'b1;
          1: begin
            e0.busy_set = 1'b1;
            busy[i0] = 1'b1;
          end
          2: e0.dirty_set = 1'b1;
          default: begin
            if (chance(drop_rate)) begin
              e0.drop   = 1'b1;
              valid[i0] = 1'b0;
            end else begin
              e0.dirty_clr = 1'b1;
            end
          end
        endcase
      end
      offered[i0] = 1'b0;
    end
    if (random_on && chance(30) && i1 != i0 && valid[i1] && busy[i1]) begin
      e1.idx = jg_tag_idx_t'(i1);
      e1.busy_clr = 1'b1;
      last_event[1] = 1'b1;
      last_idx[1] = i1;
      last_valid[1] = valid[i1];
      last_busy[1] = busy[i1];
      last_offered[1] = offered[i1];
      busy[i1] = 1'b0;
      v[1] = 1'b1;
    end
    evt_valid <= v;
    evt[0] <= e0;
    evt[1] <= e1;
    lookup <= random_on && chance(40);
  endtask

  // the tag unit drops about half of its victims
  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= '0;
      lookup <= 1'b0;
      vic_ready <= 1'b0;
    end else begin
      // victims taken by the tag unit: each must be a valid, idle tag not handed out since it last changed
      if (vic_valid && vic_ready) begin
        bit was_valid;
        bit was_busy;
        bit was_offered;
        bit changed;
        was_valid = valid[vic_idx];
        was_busy = busy[vic_idx];
        was_offered = offered[vic_idx];
        changed = 1'b0;
        for (int c = 0; c < 2; c++) begin
          if (last_event[c] && last_idx[c] == int'(vic_idx)) begin
            was_valid = last_valid[c];
            was_busy = last_busy[c];
            was_offered = last_offered[c];
            changed = 1'b1;
          end
        end
        if (!was_valid) fail($sformatf("victim %0d is not valid", vic_idx));
        if (was_busy) fail($sformatf("victim %0d is busy", vic_idx));
        if (was_offered) fail($sformatf("victim %0d offered twice", vic_idx));
        if (!changed) offered[vic_idx] = 1'b1;
        victims++;
      end
      if (!manual) drive_events();
      vic_ready <= vic_need || (random_on && chance(20));
    end
  end

  task automatic quiet(int cycles);
    random_on = 1'b0;
    vic_need  = 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // cycles from the last event until the clock enable falls
  task automatic check_idle();
    int wait_cycles;
    random_on = 1'b0;
    vic_need  = 1'b0;
    @(posedge clk);
    @(posedge clk);
    wait_cycles = 0;
    while (clk_en && wait_cycles < 10 * IdleBudget) begin
      @(posedge clk);
      wait_cycles++;
    end
    $display("clock enable low %0d cycles after the last event", wait_cycles);
    if (wait_cycles > IdleBudget)
      fail($sformatf("clock enable still high %0d cycles after the last event", wait_cycles));
  endtask

  initial begin
    int start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "gen_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    victims = 0;
    sweeps = 0;
    rst_n = 1'b0;
    cg_force = 1'b0;
    gen_period = 16'd256;
    vic_need = 1'b0;
    random_on = 1'b0;
    manual = 1'b0;
    drop_rate = 50;
    last_event = '{1'b0, 1'b0};
    for (int i = 0; i < NumTags; i++) begin
      valid[i] = 1'b0;
      busy[i] = 1'b0;
      offered[i] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "gen_stuck": begin
        // every tag referenced, sweeps far apart and no lookups: a wanted victim must still come
        gen_period = 16'd0;
        drop_rate  = 0;
        random_on  = 1'b1;
        while (sweeps == 0 && cycle < 20000) @(posedge clk);
        random_on = 1'b0;
        manual = 1'b1;
        for (int i = 0; i < NumTags; i += 2) begin
          @(posedge clk);
          evt_valid <= 2'b11;
          evt[0] <= '{alloc: !valid[i], hit: valid[i], idx: jg_tag_idx_t'(i), default: 1'b0};
          evt[1] <= '{
              alloc: !valid[i+1],
              hit: valid[i+1],
              idx: jg_tag_idx_t'(i + 1),
              default: 1'b0
          };
          valid[i]   = 1'b1;
          valid[i+1] = 1'b1;
        end
        for (int i = 0; i < NumTags; i++) begin
          if (busy[i]) begin
            @(posedge clk);
            evt_valid <= 2'b01;
            evt[0] <= '{busy_clr: 1'b1, hit: 1'b1, idx: jg_tag_idx_t'(i), default: 1'b0};
            busy[i] = 1'b0;
          end
        end
        @(posedge clk);
        evt_valid <= '0;
        manual = 1'b0;
        repeat (300) @(posedge clk);
        start = cycle;
        vic_need = 1'b1;
        while (!vic_valid && cycle - start < StuckBudget) @(posedge clk);
        $display("victim offered %0d cycles after the need", cycle - start);
        if (!vic_valid) fail($sformatf("no victim within %0d cycles", StuckBudget));
        vic_need = 1'b0;
        check_idle();
      end
      "gen_idle_sweep": begin
        // a few unreferenced tags and a sweep due at the last lookup, so a sweep and a refill of
        // the pool are still to come when the requests stop
        int last_request;
        int wait_cycles;
        manual = 1'b1;
        gen_period = 16'd4;
        for (int i = 0; i < 8; i += 2) begin
          @(posedge clk);
          evt_valid <= 2'b11;
          evt[0] <= '{alloc: 1'b1, idx: jg_tag_idx_t'(i * 37), default: 1'b0};
          evt[1] <= '{alloc: 1'b1, idx: jg_tag_idx_t'((i + 1) * 37), default: 1'b0};
          valid[i*37] = 1'b1;
          valid[(i+1)*37] = 1'b1;
        end
        @(posedge clk);
        evt_valid <= '0;
        repeat (200) @(posedge clk);
        for (int round = 0; round < 3; round++) begin
          repeat (4) begin
            @(posedge clk);
            lookup <= 1'b1;
          end
          @(posedge clk);
          lookup <= 1'b0;
          last_request = cycle;
          @(posedge clk);
          if (!dut.sweep_pending && !dut.sweep_active) fail("no sweep due after the lookups");
          // the enable is watched well past the budget, so a late rise is seen too
          wait_cycles = 0;
          for (int c = 1; c <= 10 * IdleBudget; c++) begin
            if (clk_en) wait_cycles = c;
            @(posedge clk);
          end
          $display("clock enable last high %0d cycles after the last request", wait_cycles);
          if (wait_cycles >= IdleBudget)
            fail($sformatf("clock enable high %0d cycles after the last request", wait_cycles));
        end

        // the sweep and the refill go on once a victim is wanted
        start = cycle;
        vic_need = 1'b1;
        while (!vic_valid && cycle - start < StuckBudget) @(posedge clk);
        $display("victim offered %0d cycles after the need", cycle - start);
        if (!vic_valid) fail($sformatf("no victim within %0d cycles", StuckBudget));
        if (sweeps == 0) fail("no sweep completed");
        vic_need = 1'b0;
        manual = 1'b0;
        check_idle();
      end
      "gen_idle_update": begin
        // owner updates can trail the host response by up to the whole budget (the busy clear
        // after a hit's decode), so one that comes after the requests have stopped must leave the
        // enable low
        int last_request;
        int update_cycle;
        int high_cycles;
        manual = 1'b1;
        gen_period = 16'd4;
        for (int i = 0; i < 8; i += 2) begin
          @(posedge clk);
          evt_valid <= 2'b11;
          evt[0] <= '{alloc: 1'b1, idx: jg_tag_idx_t'(i * 37), default: 1'b0};
          evt[1] <= '{alloc: 1'b1, idx: jg_tag_idx_t'((i + 1) * 37), default: 1'b0};
          valid[i*37] = 1'b1;
          valid[(i+1)*37] = 1'b1;
        end
        @(posedge clk);
        evt_valid <= '0;
        repeat (200) @(posedge clk);
        for (int round = 0; round < 3; round++) begin
          // lookups that hit two tags and hold them busy, and a sweep due at the last lookup
          for (int l = 0; l < 4; l++) begin
            @(posedge clk);
            lookup <= 1'b1;
            evt_valid <= {1'b0, l < 2};
            evt[0] <= '{
                hit: 1'b1,
                busy_set: 1'b1,
                idx: jg_tag_idx_t'((2 * round + l) * 37),
                default: 1'b0
            };
            if (l < 2) busy[(2*round+l)*37] = 1'b1;
          end
          @(posedge clk);
          lookup <= 1'b0;
          evt_valid <= '0;
          last_request = cycle;
          repeat (100) @(posedge clk);
          if (clk_en)
            fail($sformatf("round %0d: clock enable high 100 cycles after the last request", round));

          // the busy clears and a dirty set, one cycle apart
          for (int l = 0; l < 2; l++) begin
            @(posedge clk);
            evt_valid <= 2'b10;
            evt[1] <= '{
                busy_clr: 1'b1,
                dirty_set: l == 1,
                idx: jg_tag_idx_t'((2 * round + l) * 37),
                default: 1'b0
            };
            busy[(2*round+l)*37] = 1'b0;
          end
          @(posedge clk);
          evt_valid <= '0;
          update_cycle = cycle;
          high_cycles = 0;
          for (int c = 0; c < 10 * IdleBudget; c++) begin
            if (clk_en) high_cycles++;
            @(posedge clk);
          end
          $display("round %0d: clock enable high %0d cycles after the owner updates", round,
                   high_cycles);
          if (high_cycles != 0)
            fail($sformatf("round %0d: updates %0d cycles after the last request held the enable for %0d cycles",
                           round, update_cycle - last_request, high_cycles));
        end

        // the refill goes on once a victim is wanted
        start = cycle;
        vic_need = 1'b1;
        while (!vic_valid && cycle - start < StuckBudget) @(posedge clk);
        $display("victim offered %0d cycles after the need", cycle - start);
        if (!vic_valid) fail($sformatf("no victim within %0d cycles", StuckBudget));
        vic_need = 1'b0;
        manual = 1'b0;
        check_idle();
      end
      "gen_need_busy": begin
        // a victim wanted for good, first with no valid tag, then with every valid tag busy:
        // nothing can change without an event, so the enable must stay low
        int last_event_cycle;
        int wait_cycles;
        manual = 1'b1;
        vic_need = 1'b1;
        last_event_cycle = cycle;
        wait_cycles = 0;
        for (int c = 1; c <= 10 * IdleBudget; c++) begin
          if (clk_en) wait_cycles = c;
          @(posedge clk);
        end
        $display("empty store: clock enable last high %0d cycles after the need", wait_cycles);
        if (wait_cycles >= IdleBudget)
          fail($sformatf("empty store: clock enable high %0d cycles after the need", wait_cycles));

        for (int i = 0; i < 8; i++) begin
          @(posedge clk);
          evt_valid <= 2'b01;
          evt[0] <= '{alloc: 1'b1, idx: jg_tag_idx_t'(i * 37), default: 1'b0};
          valid[i*37] = 1'b1;
        end
        for (int i = 0; i < 8; i++) begin
          @(posedge clk);
          evt_valid <= 2'b01;
          evt[0] <= '{busy_set: 1'b1, idx: jg_tag_idx_t'(i * 37), default: 1'b0};
          busy[i*37] = 1'b1;
        end
        @(posedge clk);
        evt_valid <= '0;
        last_event_cycle = cycle;
        wait_cycles = 0;
        for (int c = 1; c <= 10 * IdleBudget; c++) begin
          if (clk_en) wait_cycles = c;
          @(posedge clk);
        end
        $display("busy tags: clock enable last high %0d cycles after the last event", wait_cycles);
        if (wait_cycles >= IdleBudget)
          fail($sformatf("busy tags: clock enable high %0d cycles after the last event", wait_cycles));
        if (vic_valid) fail("victim offered while every valid tag is busy");

        // a referenced tag that turns idle needs a sweep, which the wanted victim must get
        @(posedge clk);
        evt_valid <= 2'b01;
        evt[0] <= '{busy_clr: 1'b1, idx: jg_tag_idx_t'(3 * 37), default: 1'b0};
        busy[3*37] = 1'b0;
        @(posedge clk);
        evt_valid <= '0;
        start = cycle;
        while (!vic_valid && cycle - start < StuckBudget) @(posedge clk);
        $display("victim offered %0d cycles after the busy clear", cycle - start);
        if (!vic_valid) fail($sformatf("no victim within %0d cycles of the busy clear", StuckBudget));
        else if (vic_idx != jg_tag_idx_t'(3 * 37)) fail($sformatf("victim %0d offered, not the idle tag", vic_idx));
        vic_need = 1'b0;
        manual = 1'b0;
        check_idle();
      end
      "gen_idle": begin
        for (int round = 0; round < 20 && errors == 0; round++) begin
          random_on = 1'b1;
          repeat ($urandom_range(2000, 50)) @(posedge clk);
          check_idle();
        end
      end
      default: begin
        random_on = 1'b1;
        repeat (30000) begin
          @(posedge clk);
          vic_need = chance(10) ? !vic_need : vic_need;
        end
        quiet(10);
        if (victims == 0 || sweeps == 0)
          fail($sformatf("%0d victims and %0d sweeps", victims, sweeps));
      end
    endcase

    $display("victims %0d sweeps %0d", victims, sweeps);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s %0d errors", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL %s watchdog", test_name);
    $fatal(1);
  end

endmodule
