module jg_tb;
  import jg_pkg::*;
  import jg_tb_pkg::*;

`ifdef JG_CFG_SMALL
  localparam jg_cfg_t Cfg = JgCfgSmall;
  localparam string CfgName = "small";
`elsif JG_CFG_ONE_CHANNEL
  localparam jg_cfg_t Cfg = JgCfgFullOneChannel;
  localparam string CfgName = "full, one channel";
`elsif JG_CFG_LAYOUT
  localparam jg_cfg_t Cfg = JgCfgLayout;
  localparam string CfgName = "layout";
`else
  localparam jg_cfg_t Cfg = JgCfgFull;
  localparam string CfgName = "full";
`endif
  localparam int Channels = Cfg.DramChannels;
  localparam int ChannelAddrW = dram_chan_addr_w(Cfg);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  always #5 clk = ~clk;

  // host port
  logic s_awvalid = 1'b0;
  logic s_awready;
  logic [7:0] s_awid = '0;
  logic [36:0] s_awaddr = '0;
  logic [7:0] s_awlen = '0;
  logic [2:0] s_awsize = '0;
  logic [1:0] s_awburst = '0;
  logic s_wvalid = 1'b0;
  logic s_wready;
  logic [511:0] s_wdata = '0;
  logic [63:0] s_wstrb = '0;
  logic s_wlast = 1'b0;
  logic s_bvalid;
  logic s_bready = 1'b0;
  logic [7:0] s_bid;
  logic [1:0] s_bresp;
  logic s_arvalid = 1'b0;
  logic s_arready;
  logic [7:0] s_arid = '0;
  logic [36:0] s_araddr = '0;
  logic [7:0] s_arlen = '0;
  logic [2:0] s_arsize = '0;
  logic [1:0] s_arburst = '0;
  logic s_rvalid;
  logic s_rready = 1'b0;
  logic [7:0] s_rid;
  logic [511:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;

  // DRAM ports, element c is channel c
  logic [Channels-1:0] m_awvalid;
  logic [Channels-1:0] m_awready;
  logic [Channels-1:0][DramIdW-1:0] m_awid;
  logic [Channels-1:0][ChannelAddrW-1:0] m_awaddr;
  logic [Channels-1:0][7:0] m_awlen;
  logic [Channels-1:0][2:0] m_awsize;
  logic [Channels-1:0][1:0] m_awburst;
  logic [Channels-1:0] m_wvalid;
  logic [Channels-1:0] m_wready;
  logic [Channels-1:0][511:0] m_wdata;
  logic [Channels-1:0][63:0] m_wstrb;
  logic [Channels-1:0] m_wlast;
  logic [Channels-1:0] m_bvalid;
  logic [Channels-1:0] m_bready;
  logic [Channels-1:0][DramIdW-1:0] m_bid;
  logic [Channels-1:0][1:0] m_bresp;
  logic [Channels-1:0] m_arvalid;
  logic [Channels-1:0] m_arready;
  logic [Channels-1:0][DramIdW-1:0] m_arid;
  logic [Channels-1:0][ChannelAddrW-1:0] m_araddr;
  logic [Channels-1:0][7:0] m_arlen;
  logic [Channels-1:0][2:0] m_arsize;
  logic [Channels-1:0][1:0] m_arburst;
  logic [Channels-1:0] m_rvalid;
  logic [Channels-1:0] m_rready;
  logic [Channels-1:0][DramIdW-1:0] m_rid;
  logic [Channels-1:0][511:0] m_rdata;
  logic [Channels-1:0][1:0] m_rresp;
  logic [Channels-1:0] m_rlast;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

`ifdef JG_GATE
  jg_top u_dut (
`else
  jg_top #(
    .Cfg(Cfg)
  ) u_dut (
`endif
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .s_awvalid_i(s_awvalid),
    .s_awready_o(s_awready),
    .s_awid_i   (s_awid),
    .s_awaddr_i (s_awaddr),
    .s_awlen_i  (s_awlen),
    .s_awsize_i (s_awsize),
    .s_awburst_i(s_awburst),
    .s_wvalid_i (s_wvalid),
    .s_wready_o (s_wready),
    .s_wdata_i  (s_wdata),
    .s_wstrb_i  (s_wstrb),
    .s_wlast_i  (s_wlast),
    .s_bvalid_o (s_bvalid),
    .s_bready_i (s_bready),
    .s_bid_o    (s_bid),
    .s_bresp_o  (s_bresp),
    .s_arvalid_i(s_arvalid),
    .s_arready_o(s_arready),
    .s_arid_i   (s_arid),
    .s_araddr_i (s_araddr),
    .s_arlen_i  (s_arlen),
    .s_arsize_i (s_arsize),
    .s_arburst_i(s_arburst),
    .s_rvalid_o (s_rvalid),
    .s_rready_i (s_rready),
    .s_rid_o    (s_rid),
    .s_rdata_o  (s_rdata),
    .s_rresp_o  (s_rresp),
    .s_rlast_o  (s_rlast),
    .m_awvalid_o(m_awvalid),
    .m_awready_i(m_awready),
    .m_awid_o   (m_awid),
    .m_awaddr_o (m_awaddr),
    .m_awlen_o  (m_awlen),
    .m_awsize_o (m_awsize),
    .m_awburst_o(m_awburst),
    .m_wvalid_o (m_wvalid),
    .m_wready_i (m_wready),
    .m_wdata_o  (m_wdata),
    .m_wstrb_o  (m_wstrb),
    .m_wlast_o  (m_wlast),
    .m_bvalid_i (m_bvalid),
    .m_bready_o (m_bready),
    .m_bid_i    (m_bid),
    .m_bresp_i  (m_bresp),
    .m_arvalid_o(m_arvalid),
    .m_arready_i(m_arready),
    .m_arid_o   (m_arid),
    .m_araddr_o (m_araddr),
    .m_arlen_o  (m_arlen),
    .m_arsize_o (m_arsize),
    .m_arburst_o(m_arburst),
    .m_rvalid_i (m_rvalid),
    .m_rready_o (m_rready),
    .m_rid_i    (m_rid),
    .m_rdata_i  (m_rdata),
    .m_rresp_i  (m_rresp),
    .m_rlast_i  (m_rlast),
    .psel_i     (psel),
    .penable_i  (penable),
    .pwrite_i   (pwrite),
    .paddr_i    (paddr),
    .pwdata_i   (pwdata),
    .prdata_o   (prdata),
    .pready_o   (pready),
    .pslverr_o  (pslverr),
    .irq_o      (irq)
  );

  jg_tb_dram #(
    .Channels(Channels),
    .AddrW   (ChannelAddrW)
  ) u_dram (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .awvalid(m_awvalid),
    .awready(m_awready),
    .awid   (m_awid),
    .awaddr (m_awaddr),
    .awlen  (m_awlen),
    .awsize (m_awsize),
    .awburst(m_awburst),
    .wvalid (m_wvalid),
    .wready (m_wready),
    .wdata  (m_wdata),
    .wstrb  (m_wstrb),
    .wlast  (m_wlast),
    .bvalid (m_bvalid),
    .bready (m_bready),
    .bid    (m_bid),
    .bresp  (m_bresp),
    .arvalid(m_arvalid),
    .arready(m_arready),
    .arid   (m_arid),
    .araddr (m_araddr),
    .arlen  (m_arlen),
    .arsize (m_arsize),
    .arburst(m_arburst),
    .rvalid (m_rvalid),
    .rready (m_rready),
    .rid    (m_rid),
    .rdata  (m_rdata),
    .rresp  (m_rresp),
    .rlast  (m_rlast)
  );

  string test_name = "";
  int unsigned seed = 1;
  longint watchdog = 3000000;
  jg_tb_rand rng = new(1);

  function automatic int unsigned rnd();
    return rng.next();
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return rng.range(low, high);
  endfunction

  function automatic bit chance(int pct);
    return rng.chance(pct);
  endfunction

  function automatic granule_t gen_granule(kind_e kind);
    return rng.granule(kind);
  endfunction

  function automatic granule_t gen_mixed();
    return rng.mixed();
  endfunction

  function automatic granule_t gen_sparse();
    return rng.sparse();
  endfunction

  function automatic line_t gen_line(int style);
    return rng.line(style);
  endfunction

  function automatic bit [63:0] rnd_strb();
    return rng.strb();
  endfunction



  function automatic void fail(string why);
    $display("FAIL %s %s (cycle %0d)", test_name, why, cycle);
    $fatal(1, "%s failed", test_name);
  endfunction

  // DRAM handshakes of the cycle on any channel, by global address
  function automatic bit [35:0] ar_global_addr(int c);
    return u_dram.global_addr(c, 36'(m_araddr[c]));
  endfunction

  function automatic bit [35:0] aw_global_addr(int c);
    return u_dram.global_addr(c, 36'(m_awaddr[c]));
  endfunction

  function automatic bit dram_ar_sector_taken(bit [27:0] sector);
    for (int c = 0; c < Channels; c++) begin
      bit [35:0] addr;
      addr = ar_global_addr(c);
      if (m_arvalid[c] && m_arready[c] && addr[35:8] == sector) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dram_aw_line_taken(bit [29:0] line);
    for (int c = 0; c < Channels; c++) begin
      bit [35:0] addr;
      addr = aw_global_addr(c);
      if (m_awvalid[c] && m_awready[c] && addr[35:6] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dram_aw_data_taken();
    for (int c = 0; c < Channels; c++)
      if (m_awvalid[c] && m_awready[c] && u_dram.in_data(aw_global_addr(c))) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int dram_b_taken();
    int count;
    count = 0;
    for (int c = 0; c < Channels; c++) if (m_bvalid[c] && m_bready[c]) count++;
    return count;
  endfunction

  function automatic int dram_r_errors_taken();
    int count;
    count = 0;
    for (int c = 0; c < Channels; c++) if (m_rvalid[c] && m_rready[c] && m_rresp[c] != 0) count++;
    return count;
  endfunction

`include "jg_tb_host.svh"
`include "jg_tb_apb.svh"
`include "jg_tb_power.svh"
`include "jg_tb_image.svh"
`include "jg_tb_tests.svh"
`include "jg_tb_tests_errors.svh"
`include "jg_tb_tests_maint.svh"
`include "jg_tb_tests_slots.svh"
`include "jg_tb_tests_chan.svh"
`include "jg_tb_tests_repair.svh"
`include "jg_tb_tests_fill.svh"
`include "jg_tb_tests_stream.svh"
`include "jg_tb_tests_idle.svh"

  // reset falls at time zero so that the asynchronous reset acts before the first clock edge. The
  // fall waits for #0 because the simulator loads its random start state after the first
  // assignments of time zero and would hide an earlier edge.
  initial #0 rst_n = 1'b0;

  // reset must keep every ready and valid output low
  always @(posedge clk) begin
    if (!rst_n && reset_checks) begin
      if (s_awready || s_wready || s_bvalid || s_arready || s_rvalid)
        fail($sformatf("host port ready or valid high in reset: awready %b wready %b bvalid %b arready %b rvalid %b",
                       s_awready, s_wready, s_bvalid, s_arready, s_rvalid));
      if (m_awvalid != 0 || m_wvalid != 0 || m_bready != 0 || m_arvalid != 0 || m_rready != 0)
        fail($sformatf("DRAM port ready or valid high in reset (bit c is channel c): awvalid %b wvalid %b bready %b arvalid %b rready %b",
                       m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready));
      if (pready) fail("pready high in reset");
    end
  end

  // register values that bound the DRAM regions the model accepts
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && pwrite && !pslverr) begin
      if (paddr == RegSttBase) u_dram.stt_base = pwdata[4:0];
      if (paddr == RegDataFirst) u_dram.data_first = pwdata[27:0];
      if (paddr == RegDataLast) u_dram.data_last = pwdata[27:0];
    end
  end

  // the two-channel tests take their own names first and reset the block themselves
  task automatic run_any_test(string name);
    string bare;
    bit found;
    bare = name.substr(0, 4) == "test_" ? name.substr(5, name.len() - 1) : name;
    run_chan_test(bare, found);
    if (!found) run_repair_test(bare, found);
    if (!found) run_fill_test(bare, found);
    if (!found) run_test(name);
    else if (!passed) fail("test returned without a verdict");
  endtask

`ifdef JG_GATE
  // the netlist starts from unknown values, so every control output must be known after reset
  bit reset_released = 1'b0;
  always @(negedge clk) begin
    if (rst_n === 1'b1) reset_released = 1'b1;
    if (reset_released && rst_n === 1'b1) begin
      if ($isunknown({s_awready, s_wready, s_bvalid, s_arready, s_rvalid}))
        fail($sformatf("host port ready or valid unknown: awready %b wready %b bvalid %b arready %b rvalid %b",
                       s_awready, s_wready, s_bvalid, s_arready, s_rvalid));
      if ($isunknown({m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready}))
        fail($sformatf("DRAM port ready or valid unknown (bit c is channel c): awvalid %b wvalid %b bready %b arvalid %b rready %b",
                       m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready));
      if ($isunknown({pready, irq})) fail($sformatf("pready %b or irq %b unknown", pready, irq));
    end
  end
`endif

  always @(posedge clk) begin
    if (cycle > watchdog) fail($sformatf("watchdog at cycle %0d", watchdog));
    if (u_dram.protocol_errors != 0) fail({"DRAM port protocol: ", u_dram.protocol_msg});
  end

  final begin
    if (Channels > 1)
      $display("DRAM beats by channel: reads %0d and %0d, writes %0d and %0d",
               u_dram.channel_rd_beats[0], u_dram.channel_rd_beats[1], u_dram.channel_wr_beats[0],
               u_dram.channel_wr_beats[1]);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($value$plusargs("seed=%d", seed)) begin
      rng = new(seed);
      u_dram.seed(seed);
    end
    run_any_test(test_name);
  end

endmodule
