  // one process drives the bus for every caller
  bit apb_lock = 0;
  bit apb_req = 0;
  bit apb_write = 0;
  bit [11:0] apb_addr = 0;
  bit [31:0] apb_wdata = 0;
  bit [31:0] apb_rdata = 0;
  bit apb_err = 0;

  initial begin
    int waited;
    forever begin
      wait (apb_req);
      @(posedge clk);
      psel <= 1;
      penable <= 0;
      pwrite <= apb_write;
      paddr <= apb_addr;
      pwdata <= apb_wdata;
      @(posedge clk);
      penable <= 1;
      @(posedge clk);
      waited = 0;
      while (!pready) begin
        @(posedge clk);
        waited++;
        if (waited > 32) fail($sformatf("APB access to %03h never completed", apb_addr));
      end
      if (waited != 0) fail($sformatf("APB access to %03h took %0d wait states", apb_addr, waited));
      apb_rdata = prdata;
      apb_err = pslverr;
      psel <= 0;
      penable <= 0;
      apb_req = 0;
    end
  end

  task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit err);
    while (apb_lock) @(posedge clk);
    apb_lock = 1;
    apb_write = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_req = 1;
    wait (!apb_req);
    rdata = apb_rdata;
    err = apb_err;
    apb_lock = 0;
  endtask

  task automatic reg_wr(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit err;
    apb_access(1, addr, data, rdata, err);
    if (err) fail($sformatf("PSLVERR on write of %08h to %03h", data, addr));
  endtask

  task automatic reg_rd(bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb_access(0, addr, 0, data, err);
    if (err) fail($sformatf("PSLVERR on read of %03h", addr));
  endtask

  task automatic wait_mnt(int limit, output bit mnt_err);
    bit [31:0] status;
    longint start;
    start = cycle;
    do begin
      reg_rd(RegStatus, status);
      if (cycle - start > limit) fail($sformatf("command still busy after %0d cycles", limit));
    end while (status[0]);
    mnt_err = status[2];
  endtask

  task automatic run_cmd(bit [2:0] op, int limit = 400000, bit allow_err = 0);
    bit mnt_err;
    reg_wr(RegCmd, {29'b0, op});
    wait_mnt(limit, mnt_err);
    if (mnt_err && !allow_err) fail($sformatf("command %0d ended with MNT_ERR", op));
  endtask

  task automatic zero_range(bit [26:0] base, int count, int limit = 400000);
    reg_wr(RegRangeBase, 32'(base));
    reg_wr(RegRangeCount, count);
    run_cmd(OpZero, limit);
  endtask

  // programs the regions, formats the granules in use and enables the block
  bit [4:0] cfg_stt_base = 5'd1;
  bit [27:0] cfg_data_first = 28'h100_0000;
  bit [27:0] cfg_data_last = 28'h100_ffff;

  task automatic setup(int granules, bit [27:0] sectors = 28'h1_0000, int wm_low = 0,
                       int wm_crit = 0);
    cfg_data_last = cfg_data_first + sectors - 1;
    reg_wr(RegSttBase, 32'(cfg_stt_base));
    reg_wr(RegDataFirst, 32'(cfg_data_first));
    reg_wr(RegDataLast, 32'(cfg_data_last));
    reg_wr(RegWmLow, wm_low);
    reg_wr(RegWmCrit, wm_crit);
    reg_wr(RegRangeBase, 0);
    reg_wr(RegRangeCount, granules);
    run_cmd(OpFormat);
    reg_wr(RegIrqStatus, 32'hf);
    reg_wr(RegErrStatus, 32'h8000_000f);
    reg_wr(RegCtrl, 32'h1);
    model_clear();
    model_enable = 1;
    u_dram.stt_base = cfg_stt_base;
    u_dram.data_first = cfg_data_first;
    u_dram.data_last = cfg_data_last;
  endtask

  task automatic do_reset(int cycles = 8);
    @(posedge clk);
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
    model_enable = 0;
    @(posedge clk);
  endtask

  // statistics counter
  task automatic stat(bit [11:0] addr, output int unsigned value);
    bit [31:0] data;
    reg_rd(addr, data);
    value = data;
  endtask
