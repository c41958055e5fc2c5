module tb;
  import jg_pkg::*;

  localparam jg_cfg_t Cfg = JgCfgSmall;
  localparam int unsigned Rows = 2 * Cfg.SubBlocks;
  localparam int unsigned Cycles = 6000;
  // a read answers three cycles after the grant and four or more after its handshake
  localparam int unsigned GrantLatency = 3;
  localparam int unsigned ReadLatencyMin = 4;
  localparam int unsigned ReadLatencyMax = 16;

  logic                    clk;
  logic                    rst_n;

  logic                    gw_valid;
  logic                    gw_ready;
  jg_sba_wr_t              gw;
  logic                    iw_valid;
  logic                    iw_ready;
  jg_sba_wr_t              iw;
  logic                    dr_valid;
  logic                    dr_ready;
  jg_sba_addr_t            dr_addr;
  logic                    dr_rsp_valid;
  jg_data_t                dr_rsp_data;
  logic                    sr_valid;
  logic                    sr_ready;
  jg_sba_addr_t            sr_addr;
  logic                    sr_rsp_valid;
  jg_data_t                sr_rsp_data;
  logic                    free_valid;
  logic                    free_ready;
  jg_sb_ptr_t              free_ptr;
  logic                    ret_valid;
  logic                    ret_ready;
  jg_sb_ptr_t              ret_ptr;
  logic         [SbPtrW:0] free_count;
  logic                    pool_reset;
  logic                    busy;

  jg_sba #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .gw_valid_i(gw_valid),
      .gw_ready_o(gw_ready),
      .gw_i(gw),
      .iw_valid_i(iw_valid),
      .iw_ready_o(iw_ready),
      .iw_i(iw),
      .dr_valid_i(dr_valid),
      .dr_ready_o(dr_ready),
      .dr_addr_i(dr_addr),
      .dr_rsp_valid_o(dr_rsp_valid),
      .dr_rsp_data_o(dr_rsp_data),
      .sr_valid_i(sr_valid),
      .sr_ready_o(sr_ready),
      .sr_addr_i(sr_addr),
      .sr_rsp_valid_o(sr_rsp_valid),
      .sr_rsp_data_o(sr_rsp_data),
      .free_valid_o(free_valid),
      .free_ready_i(free_ready),
      .free_ptr_o(free_ptr),
      .ret_valid_i(ret_valid),
      .ret_ready_o(ret_ready),
      .ret_ptr_i(ret_ptr),
      .free_count_o(free_count),
      .pool_reset_i(pool_reset),
      .busy_o(busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;
  bit          traffic_en;
  bit          fill_en;
  int unsigned fill_row;

  always @(posedge clk) cycle <= cycle + 1;

  // no port takes or offers a transfer while reset is low
  function automatic bit ports_quiet();
    return !gw_ready && !iw_ready && !dr_ready && !sr_ready && !ret_ready && !free_valid &&
           !dr_rsp_valid && !sr_rsp_valid;
  endfunction

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> ports_quiet());

  task automatic fail(string msg);
    $display("FAIL %s", msg);
    $error("%s", msg);
    errors++;
  endtask

  function automatic jg_data_t random_data();
    jg_data_t d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  function automatic jg_sba_addr_t random_addr();
    jg_sba_addr_t a;
    a.ptr  = jg_sb_ptr_t'($urandom_range(0, Cfg.SubBlocks - 1));
    a.half = 1'($urandom_range(0, 1));
    return a;
  endfunction

  // array model; expected read data is taken at the grant
  jg_data_t    model           [Rows];
  jg_data_t    dr_expect       [   $];
  jg_data_t    sr_expect       [   $];
  int unsigned dr_due          [   $];
  int unsigned sr_due          [   $];
  int unsigned dr_sent         [   $];
  int unsigned sr_sent         [   $];
  int unsigned accesses;
  int unsigned parallel_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      gw_valid <= 1'b0;
      iw_valid <= 1'b0;
      dr_valid <= 1'b0;
      sr_valid <= 1'b0;
    end else begin
      int unsigned granted;
      int unsigned sent;
      granted = 0;
      // the ports sit behind skid buffers, so the array order is the order of the grants
      if (dut.port_valid[0] && dut.port_ready[0]) begin
        model[{dut.gw.addr.ptr, dut.gw.addr.half}] = dut.gw.data;
        granted++;
      end
      if (dut.port_valid[1] && dut.port_ready[1]) begin
        model[{dut.iw.addr.ptr, dut.iw.addr.half}] = dut.iw.data;
        granted++;
      end
      if (dut.port_valid[2] && dut.port_ready[2]) begin
        dr_expect.push_back(model[{dut.port_addr[2].ptr, dut.port_addr[2].half}]);
        dr_due.push_back(cycle + GrantLatency);
        granted++;
      end
      if (dut.port_valid[3] && dut.port_ready[3]) begin
        sr_expect.push_back(model[{dut.port_addr[3].ptr, dut.port_addr[3].half}]);
        sr_due.push_back(cycle + GrantLatency);
        granted++;
      end
      if (dr_valid && dr_ready) dr_sent.push_back(cycle);
      if (sr_valid && sr_ready) sr_sent.push_back(cycle);
      accesses += granted;
      if (granted > 1) parallel_cycles++;

      if (gw_valid && gw_ready && fill_en) begin
        fill_row++;
      end
      if (!gw_valid || gw_ready) begin
        if (fill_en) begin
          gw_valid <= (fill_row < Rows) && !(gw_valid && gw_ready && (fill_row + 1 > Rows));
          gw.addr  <= jg_sba_addr_t'(fill_row);
        end else begin
          gw_valid <= traffic_en && ($urandom_range(0, 2) != 0);
          gw.addr  <= random_addr();
        end
        gw.data <= random_data();
      end
      if (!iw_valid || iw_ready) begin
        iw_valid <= traffic_en && ($urandom_range(0, 2) != 0);
        iw.addr  <= random_addr();
        iw.data  <= random_data();
      end
      if (!dr_valid || dr_ready) begin
        dr_valid <= traffic_en && ($urandom_range(0, 2) != 0);
        dr_addr  <= random_addr();
      end
      if (!sr_valid || sr_ready) begin
        sr_valid <= traffic_en && ($urandom_range(0, 2) != 0);
        sr_addr  <= random_addr();
      end

      if (dr_rsp_valid) begin
        if (dr_expect.size() == 0) begin
          fail("sba_ports decoder response with no read");
        end else begin
          if (dr_rsp_data !== dr_expect.pop_front()) fail("sba_ports decoder read data");
          sent = dr_sent.pop_front();
          if (dr_due.pop_front() != cycle) fail("sba_ports decoder read latency after grant");
          if (cycle - sent < ReadLatencyMin || cycle - sent > ReadLatencyMax)
            fail("sba_ports decoder read latency after handshake");
        end
      end
      if (sr_rsp_valid) begin
        if (sr_expect.size() == 0) begin
          fail("sba_ports scatter response with no read");
        end else begin
          if (sr_rsp_data !== sr_expect.pop_front()) fail("sba_ports scatter read data");
          sent = sr_sent.pop_front();
          if (sr_due.pop_front() != cycle) fail("sba_ports scatter read latency after grant");
          if (cycle - sent < ReadLatencyMin || cycle - sent > ReadLatencyMax)
            fail("sba_ports scatter read latency after handshake");
        end
      end
    end
  end

  // pool: the model owns what it takes and returns it later
  bit          taken   [int unsigned];
  jg_sb_ptr_t  ret_list[$];
  bit          pool_en;
  int unsigned pops;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_ready <= 1'b0;
      ret_valid  <= 1'b0;
    end else begin
      if (free_valid && free_ready) begin
        if (taken.exists(free_ptr))
          fail($sformatf("sba_pool pointer %0d handed out twice", free_ptr));
        if (free_ptr >= Cfg.SubBlocks)
          fail($sformatf("sba_pool pointer %0d out of range", free_ptr));
        taken[free_ptr] = 1'b1;
        pops++;
      end
      if (ret_valid && ret_ready) begin
        taken.delete(ret_ptr);
      end
      free_ready <= pool_en && ($urandom_range(0, 1) != 0);
      if (!ret_valid || ret_ready) begin
        if (pool_en && (ret_list.size() != 0) && ($urandom_range(0, 2) == 0)) begin
          ret_valid <= 1'b1;
          ret_ptr   <= ret_list.pop_front();
        end else begin
          ret_valid <= 1'b0;
        end
      end
    end
  end

  task automatic give_back(int unsigned count);
    int unsigned keys[$];
    foreach (taken[k]) keys.push_back(k);
    keys.shuffle();
    for (int i = 0; (i < count) && (i < keys.size()); i++) begin
      ret_list.push_back(jg_sb_ptr_t'(keys[i]));
    end
  endtask

  task automatic pool_settle();
    pool_en = 1'b0;
    while (ret_list.size() != 0) begin
      pool_en = 1'b1;
      @(negedge clk);
      pool_en = 1'b0;
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
  endtask

  task automatic report(string name, int unsigned start_count);
    if (errors == start_count) $display("PASS %s", name);
    else $display("FAIL %s %0d mismatches", name, errors - start_count);
  endtask

  initial begin
    int unsigned start_errors;

    errors          = 0;
    cycle           = 0;
    accesses        = 0;
    parallel_cycles = 0;
    pops            = 0;
    traffic_en      = 1'b0;
    fill_en         = 1'b0;
    pool_en         = 1'b0;
    pool_reset      = 1'b0;
    // reset is asserted with an edge, as at power-up, so the outputs are defined from then on
    rst_n           = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // fill the array so every row holds known data
    start_errors = errors;
    fill_row = 0;
    fill_en = 1'b1;
    while (fill_row < Rows) @(negedge clk);
    fill_en = 1'b0;
    repeat (4) @(negedge clk);

    // four ports at random, several bank groups a cycle
    traffic_en = 1'b1;
    repeat (Cycles) @(negedge clk);
    traffic_en = 1'b0;
    repeat (10) @(negedge clk);
    if ((dr_expect.size() != 0) || (sr_expect.size() != 0)) fail("sba_ports reads left unanswered");
    if (parallel_cycles < Cycles / 4) begin
      fail($sformatf("sba_ports only %0d cycles with parallel accesses", parallel_cycles));
    end
    $display("sba_ports: %0d accesses in %0d cycles, %0d cycles with more than one", accesses,
             Cycles, parallel_cycles);
    if (busy) fail("sba_ports busy while idle");
    report("sba_ports", start_errors);

    // pool: take everything, return some, take again; the count is exact throughout
    start_errors = errors;
    if (free_count != (SbPtrW + 1)'(Cfg.SubBlocks)) fail("sba_pool count after reset");
    pool_en = 1'b1;
    while (taken.size() < Cfg.SubBlocks) @(negedge clk);
    repeat (10) @(negedge clk);
    if (free_valid || (free_count != '0)) fail("sba_pool offers a pointer when empty");
    for (int round = 0; round < 6; round++) begin
      give_back(40 + 20 * round);
      pool_settle();
      if (free_count != (SbPtrW + 1)'(Cfg.SubBlocks - taken.size())) begin
        fail($sformatf("sba_pool count %0d, expected %0d", free_count, Cfg.SubBlocks - taken.size()
             ));
      end
      pool_en = 1'b1;
      repeat ($urandom_range(20, 200)) @(negedge clk);
      pool_en = 1'b0;
      repeat (8) @(negedge clk);
      if (free_count != (SbPtrW + 1)'(Cfg.SubBlocks - taken.size())) begin
        fail($sformatf("sba_pool count %0d, expected %0d", free_count, Cfg.SubBlocks - taken.size()
             ));
      end
    end
    report("sba_pool", start_errors);

    // pool reset makes every sub-block free again
    start_errors = errors;
    pool_en = 1'b0;
    repeat (4) @(negedge clk);
    pool_reset = 1'b1;
    @(negedge clk);
    pool_reset = 1'b0;
    taken.delete();
    repeat (4) @(negedge clk);
    if (free_count != (SbPtrW + 1)'(Cfg.SubBlocks)) fail("sba_pool_reset count");
    pool_en = 1'b1;
    while (taken.size() < Cfg.SubBlocks) @(negedge clk);
    pool_en = 1'b0;
    report("sba_pool_reset", start_errors);

    // reset under traffic, then a write and a read in the first cycle after reset
    start_errors = errors;
    traffic_en = 1'b1;
    pool_en = 1'b1;
    repeat (200) @(negedge clk);
    rst_n = 1'b0;
    traffic_en = 1'b0;
    pool_en = 1'b0;
    for (int i = 0; i < 4; i++) begin
      #1;
      if (!ports_quiet()) begin
        fail($sformatf("sba_reset ports active in reset: ready %b%b%b%b%b, valid %b%b%b", gw_ready,
                       iw_ready, dr_ready, sr_ready, ret_ready, free_valid, dr_rsp_valid,
                       sr_rsp_valid));
      end
      @(negedge clk);
    end
    // reads in flight and sub-blocks taken are lost with the reset
    dr_expect.delete();
    sr_expect.delete();
    dr_due.delete();
    sr_due.delete();
    dr_sent.delete();
    sr_sent.delete();
    taken.delete();
    ret_list.delete();
    begin
      jg_sba_addr_t first_addr;
      jg_data_t     first_data;
      first_addr = random_addr();
      first_data = random_data();
      rst_n = 1'b1;
      gw_valid = 1'b1;
      gw.addr = first_addr;
      gw.data = first_data;
      dr_valid = 1'b1;
      dr_addr = jg_sba_addr_t'(first_addr ^ 1);
      #1;
      if (!(gw_ready && iw_ready && dr_ready && sr_ready && ret_ready)) begin
        fail($sformatf("sba_reset ready %b%b%b%b%b in the first cycle after reset", gw_ready,
                       iw_ready, dr_ready, sr_ready, ret_ready));
      end
      @(negedge clk);
      repeat (ReadLatencyMax) @(negedge clk);
      if (dr_expect.size() != 0) fail("sba_reset read of the first cycle unanswered");
      // the write of the first cycle is in the array
      dr_valid = 1'b1;
      dr_addr = first_addr;
      @(negedge clk);
      dr_valid = 1'b0;
      repeat (ReadLatencyMax) begin
        @(posedge clk);
        #1;
        if (dr_rsp_valid) break;
      end
      if (!dr_rsp_valid || (dr_rsp_data !== first_data)) begin
        fail("sba_reset write of the first cycle after reset not in the array");
      end
    end
    if (free_count != (SbPtrW + 1)'(Cfg.SubBlocks)) fail("sba_reset pool count after reset");
    report("sba_reset", start_errors);

    if (errors == 0) begin
      $display("PASS tb_sba");
    end else begin
      $display("FAIL tb_sba %0d errors", errors);
      $fatal(1, "tb_sba failed");
    end
    $finish;
  end

endmodule
