module jg_cov_points
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_awvalid_i,
    input logic                 s_awready_o,
    input logic [HostAddrW-1:0] s_awaddr_i,
    input logic                 s_wvalid_i,
    input logic                 s_wready_o,
    input logic [    StrbW-1:0] s_wstrb_i,
    input logic                 s_wlast_i,
    input logic                 s_bvalid_o,
    input logic                 s_bready_i,
    input logic [          1:0] s_bresp_o,
    input logic                 s_arvalid_i,
    input logic                 s_arready_o,
    input logic [HostAddrW-1:0] s_araddr_i,
    input logic [          7:0] s_arlen_i,
    input logic                 s_rvalid_o,
    input logic                 s_rready_i,
    input logic [          1:0] s_rresp_o,
    input logic                 s_rlast_o,
    input logic [Cfg.DramChannels-1:0]      m_bvalid_i,
    input logic [Cfg.DramChannels-1:0]      m_bready_o,
    input logic [Cfg.DramChannels-1:0][1:0] m_bresp_i,
    input logic [Cfg.DramChannels-1:0]      m_rvalid_i,
    input logic [Cfg.DramChannels-1:0]      m_rready_o,
    input logic [Cfg.DramChannels-1:0][1:0] m_rresp_i,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input logic [         11:0] paddr_i,
    input logic [         31:0] pwdata_i,
    input logic [         31:0] prdata_o,
    input logic                 pready_o
);

  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCmd = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [2:0] OpNone = 3'd0;
  localparam logic [2:0] OpFlush = 3'd1;
  localparam logic [2:0] OpInvalidate = 3'd2;
  localparam logic [2:0] OpZero = 3'd3;

  logic ar_fire, aw_fire, w_fire, r_fire, b_fire;
  logic apb_write, apb_read;
  int reads_open, writes_open, w_owed;
  logic [2:0] command;
  logic crit_seen;

  assign ar_fire = s_arvalid_i && s_arready_o;
  assign aw_fire = s_awvalid_i && s_awready_o;
  assign w_fire = s_wvalid_i && s_wready_o;
  assign r_fire = s_rvalid_o && s_rready_i;
  assign b_fire = s_bvalid_o && s_bready_i;
  assign apb_write = psel_i && penable_i && pready_o && pwrite_i;
  assign apb_read = psel_i && penable_i && pready_o && !pwrite_i;

  // requests accepted and not answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open <= 0;
      writes_open <= 0;
      w_owed <= 0;
    end else begin
      reads_open <= reads_open + int'(ar_fire) - int'(r_fire && s_rlast_o);
      writes_open <= writes_open + int'(aw_fire) - int'(b_fire);
      w_owed <= w_owed + int'(aw_fire) - int'(w_fire && s_wlast_i);
    end
  end

  // maintenance command seen on the register port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command <= OpNone;
      crit_seen <= 1'b0;
    end else begin
      if (apb_write && paddr_i == RegCmd) command <= pwdata_i[2:0];
      else if (apb_read && paddr_i == RegStatus && !prdata_o[0]) command <= OpNone;
      if (apb_read && paddr_i == RegIrqStatus && prdata_o[1]) crit_seen <= 1'b1;
    end
  end

  // host port
  cp_read_okay : cover property (@(posedge clk_i) r_fire && s_rresp_o == 2'b00);
  cp_write_okay : cover property (@(posedge clk_i) b_fire && s_bresp_o == 2'b00);
  cp_same_line_ar_aw :
  cover property (@(posedge clk_i) ar_fire && aw_fire && s_araddr_i[HostAddrW-1:6] == s_awaddr_i[HostAddrW-1:6]);
  cp_reads_open_64 : cover property (@(posedge clk_i) reads_open >= 64);
  cp_open_96 : cover property (@(posedge clk_i) reads_open >= 64 && writes_open >= 32);
  cp_w_after_aw : cover property (@(posedge clk_i) w_owed > 0 && !s_wvalid_i);
  cp_partial_strobe :
  cover property (@(posedge clk_i) w_fire && s_wstrb_i != '1 && s_wstrb_i != '0);
  cp_illegal_long_burst : cover property (@(posedge clk_i) ar_fire && s_arlen_i == 8'd255);
  cp_read_slverr : cover property (@(posedge clk_i) r_fire && s_rresp_o == 2'b10);
  cp_write_slverr : cover property (@(posedge clk_i) b_fire && s_bresp_o == 2'b10);

  // dram errors, on any channel
  for (genvar c = 0; c < Cfg.DramChannels; c++) begin : g_chan
    cp_dram_read_slverr :
    cover property (@(posedge clk_i) m_rvalid_i[c] && m_rready_o[c] && m_rresp_i[c] == 2'b10);
    cp_dram_read_decerr :
    cover property (@(posedge clk_i) m_rvalid_i[c] && m_rready_o[c] && m_rresp_i[c] == 2'b11);
    cp_dram_write_error :
    cover property (@(posedge clk_i) m_bvalid_i[c] && m_bready_o[c] && m_bresp_i[c][1]);
  end

  // reset
  cp_reset_in_traffic :
  cover property (@(posedge clk_i) rst_ni && reads_open > 0 && writes_open > 0 ##1 !rst_ni);
  cp_reset_in_command :
  cover property (@(posedge clk_i) rst_ni && command != OpNone ##1 !rst_ni);
  cp_request_after_reset :
  cover property (@(posedge clk_i) !rst_ni ##1 rst_ni && (s_arvalid_i || s_awvalid_i));

  // maintenance and watermarks
  cp_flush_traffic : cover property (@(posedge clk_i) command == OpFlush && (ar_fire || aw_fire));
  cp_invalidate_traffic :
  cover property (@(posedge clk_i) command == OpInvalidate && reads_open > 0 && writes_open > 0);
  cp_zero_traffic : cover property (@(posedge clk_i) command == OpZero && (ar_fire || aw_fire));
  cp_zero_held_write :
  cover property (@(posedge clk_i) apb_write && paddr_i == RegCmd && pwdata_i[2:0] == OpZero && crit_seen && writes_open > 0);
  cp_watermark_low :
  cover property (@(posedge clk_i) apb_read && paddr_i == RegIrqStatus && prdata_o[0]);
  cp_watermark_crit :
  cover property (@(posedge clk_i) apb_read && paddr_i == RegIrqStatus && prdata_o[1]);
  cp_command_error : cover property (@(posedge clk_i) apb_read && paddr_i == RegStatus && prdata_o[2]);

endmodule

bind jg_top jg_cov_points #(.Cfg(Cfg)) u_cov_points (.*);
