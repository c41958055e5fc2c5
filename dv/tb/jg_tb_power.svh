  // the block may work in the background only for an accepted request not yet answered or a
  // command not finished, so 64 cycles after both every engine clock and every chip enable is low
  localparam int QuietCycles = 64;

  bit power_checks = 1'b1;
  bit command_open = 1'b0;
  bit cg_force = 1'b0;
  bit cg_force_q = 1'b0;
  longint busy_until = 0;
  longint quiet_cycles_checked = 0;
  bit light_reads = 1'b0;
  int unsigned light_data_beats = 0;
  logic [6:0] engine_en;
  logic [6:0] engine_present;

`ifndef JG_GATE
  // as CLK_STATUS: [3:0] decoders, [5:4] encoders, [6] replacement engine
  assign engine_en = {1'(u_dut.u_gen.clk_en_o), 2'(u_dut.u_cmp.clk_en_o), 4'(u_dut.u_dcmp.clk_en_o)};
`else
  assign engine_en = '0;
`endif
  assign engine_present = {1'b1, 2'((1 << Cfg.NumCmp) - 1), 4'((1 << Cfg.NumDcmp) - 1)};

  // commands and CG_FORCE as seen on the register port
  always @(posedge clk) begin
    if (!rst_n) begin
      command_open <= 1'b0;
      cg_force <= 1'b0;
    end else if (psel && penable && pready && !pslverr) begin
      if (pwrite && paddr == RegCmd && pwdata[2:0] inside {OpFlush, OpInvalidate, OpZero, OpFormat})
        command_open <= 1'b1;
      if (!pwrite && paddr == RegStatus && !prdata[0]) command_open <= 1'b0;
      if (pwrite && paddr == RegCtrl) cg_force <= pwdata[1];
    end
  end

  // the engines register their clock enables, so a cleared CG_FORCE reaches them a cycle later
  always @(posedge clk) cg_force_q <= cg_force;

  // sampled between edges, after the host model has booked the handshakes of the cycle
  always @(negedge clk) begin
    bit quiet;
    if (!rst_n || command_open || rd_out.size() != 0 || b_out.size() != 0) busy_until = cycle;
    if (last_rsp_cycle > busy_until) busy_until = last_rsp_cycle;
    quiet = power_checks && rst_n && cycle - busy_until >= QuietCycles;
    power_quiet = quiet;
    if (quiet) begin
      quiet_cycles_checked++;
      if (engine_en != 0 && !cg_force && !cg_force_q)
        fail($sformatf("engine clock enables %02h %0d cycles after the last response", engine_en,
                       cycle - busy_until));
    end
    if (power_faults != 0)
      fail($sformatf("%s, %0d cycles after the last response", power_fault_msg, cycle - busy_until));
    if (light_reads) begin
      if (engine_en[3:0] != 0)
        fail($sformatf("decoder clock enables %h during reads of zero and trivial granules",
                       engine_en[3:0]));
      if (u_dram.rd_beats_data + u_dram.wr_beats_data != light_data_beats)
        fail("DRAM data beat during reads of zero and trivial granules");
    end
  end

  // reads of zero and trivial granules, which may move table lines only
  function automatic void light_reads_begin();
    light_data_beats = u_dram.rd_beats_data + u_dram.wr_beats_data;
    light_reads = 1'b1;
  endfunction

  function automatic void light_reads_end();
    light_reads = 1'b0;
  endfunction

  // waits until the monitor has checked a stretch of idle cycles
  task automatic settle(string where, int cycles = 32);
    longint checked;
    longint start;
    checked = quiet_cycles_checked;
    start = cycle;
    while (quiet_cycles_checked < checked + cycles) begin
      @(posedge clk);
      if (cycle - start > 20000)
        fail($sformatf("%s: block never idle (%0d reads, %0d writes outstanding, command %0d)", where,
                       rd_out.size(), b_out.size(), command_open));
    end
  endtask
