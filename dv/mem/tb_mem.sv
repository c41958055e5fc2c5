module tb;
  import jg_pkg::*;
  import jg_mem_pkg::*;

`ifdef JG_CFG_ONE_CHANNEL
  localparam jg_cfg_t Cfg = JgCfgFullOneChannel;
`else
  localparam jg_cfg_t Cfg = JgCfgFull;
`endif
  localparam int unsigned Channels = Cfg.DramChannels;
  localparam int unsigned ChanAddrW = dram_chan_addr_w(Cfg);
  localparam int unsigned IdleLimit = 20000;
  localparam int unsigned CycleLimit = 2000000;
  localparam int unsigned RegionSectors = 64;
  localparam int unsigned NumSubBlocks = 256;
  localparam logic [DramIdW-1:0] SttId = DramIdW'(ClsStt);
  localparam logic [DramIdW-1:0] LstId = DramIdW'(ClsLst);
  localparam logic [DramIdW-1:0] GatherId = DramIdW'(ClsGather);
  localparam logic [DramIdW-1:0] ScatterId = DramIdW'(ClsScatter);

  typedef logic [DramAddrW-1:0] addr_t;
  typedef logic [DramAddrW-7:0] beat_addr_t;
  typedef logic [ChanAddrW-1:0] chan_addr_t;
  typedef logic [39:0] burst_key_t;

  logic                                       clk;
  logic                                       rst_n;

  // AXI, one element per channel
  logic         [Channels-1:0]                awvalid;
  wire          [Channels-1:0]                awready;
  logic         [Channels-1:0][  DramIdW-1:0] awid;
  logic         [Channels-1:0][ChanAddrW-1:0] awaddr;
  logic         [Channels-1:0][          7:0] awlen;
  logic         [Channels-1:0][          2:0] awsize;
  logic         [Channels-1:0][          1:0] awburst;
  logic         [Channels-1:0]                wvalid;
  wire          [Channels-1:0]                wready;
  logic         [Channels-1:0][    DataW-1:0] wdata;
  logic         [Channels-1:0][    StrbW-1:0] wstrb;
  logic         [Channels-1:0]                wlast;
  wire          [Channels-1:0]                bvalid;
  logic         [Channels-1:0]                bready;
  wire          [Channels-1:0][  DramIdW-1:0] bid;
  wire          [Channels-1:0][          1:0] bresp;
  logic         [Channels-1:0]                arvalid;
  wire          [Channels-1:0]                arready;
  logic         [Channels-1:0][  DramIdW-1:0] arid;
  logic         [Channels-1:0][ChanAddrW-1:0] araddr;
  logic         [Channels-1:0][          7:0] arlen;
  logic         [Channels-1:0][          2:0] arsize;
  logic         [Channels-1:0][          1:0] arburst;
  wire          [Channels-1:0]                rvalid;
  logic         [Channels-1:0]                rready;
  wire          [Channels-1:0][  DramIdW-1:0] rid;
  wire          [Channels-1:0][    DataW-1:0] rdata;
  wire          [Channels-1:0][          1:0] rresp;
  wire          [Channels-1:0]                rlast;

  // clients
  logic                                       stt_mreq_valid;
  logic                                       stt_mreq_ready;
  jg_mreq_t                                   stt_mreq;
  logic                                       stt_mw_valid;
  logic                                       stt_mw_ready;
  jg_mwdata_t                                 stt_mw;
  logic                                       stt_mr_valid;
  logic                                       stt_mr_ready;
  jg_mrdata_t                                 stt_mr;
  logic                                       stt_mb_valid;
  logic                                       stt_mb_err;
  logic                                       lst_mreq_valid;
  logic                                       lst_mreq_ready;
  jg_mreq_t                                   lst_mreq;
  logic                                       lst_mw_valid;
  logic                                       lst_mw_ready;
  jg_mwdata_t                                 lst_mw;
  logic                                       lst_mr_valid;
  logic                                       lst_mr_ready;
  jg_mrdata_t                                 lst_mr;
  logic                                       lst_mb_valid;
  logic                                       lst_mb_err;
  logic                                       gather_valid;
  logic                                       gather_ready;
  jg_xfer_req_t                               gather;
  logic                                       gather_done_valid;
  jg_xfer_rsp_t                               gather_done;
  logic                                       sba_gw_valid;
  logic                                       sba_gw_ready;
  jg_sba_wr_t                                 sba_gw;
  logic                                       scatter_valid;
  logic                                       scatter_ready;
  jg_xfer_req_t                               scatter;
  logic                                       scatter_done_valid;
  jg_xfer_rsp_t                               scatter_done;
  logic                                       sba_sr_valid;
  logic                                       sba_sr_ready;
  jg_sba_addr_t                               sba_sr_addr;
  logic                                       sba_sr_rsp_valid;
  jg_data_t                                   sba_sr_rsp_data;
  logic                                       busy;
  jg_stat_evt_t                               stat;
  logic                                       err_valid;
  jg_err_t                                    err;

  jg_mem #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .m_awvalid_o(awvalid),
      .m_awready_i(awready),
      .m_awid_o(awid),
      .m_awaddr_o(awaddr),
      .m_awlen_o(awlen),
      .m_awsize_o(awsize),
      .m_awburst_o(awburst),
      .m_wvalid_o(wvalid),
      .m_wready_i(wready),
      .m_wdata_o(wdata),
      .m_wstrb_o(wstrb),
      .m_wlast_o(wlast),
      .m_bvalid_i(bvalid),
      .m_bready_o(bready),
      .m_bid_i(bid),
      .m_bresp_i(bresp),
      .m_arvalid_o(arvalid),
      .m_arready_i(arready),
      .m_arid_o(arid),
      .m_araddr_o(araddr),
      .m_arlen_o(arlen),
      .m_arsize_o(arsize),
      .m_arburst_o(arburst),
      .m_rvalid_i(rvalid),
      .m_rready_o(rready),
      .m_rid_i(rid),
      .m_rdata_i(rdata),
      .m_rresp_i(rresp),
      .m_rlast_i(rlast),
      .stt_mreq_valid_i(stt_mreq_valid),
      .stt_mreq_ready_o(stt_mreq_ready),
      .stt_mreq_i(stt_mreq),
      .stt_mw_valid_i(stt_mw_valid),
      .stt_mw_ready_o(stt_mw_ready),
      .stt_mw_i(stt_mw),
      .stt_mr_valid_o(stt_mr_valid),
      .stt_mr_ready_i(stt_mr_ready),
      .stt_mr_o(stt_mr),
      .stt_mb_valid_o(stt_mb_valid),
      .stt_mb_err_o(stt_mb_err),
      .lst_mreq_valid_i(lst_mreq_valid),
      .lst_mreq_ready_o(lst_mreq_ready),
      .lst_mreq_i(lst_mreq),
      .lst_mw_valid_i(lst_mw_valid),
      .lst_mw_ready_o(lst_mw_ready),
      .lst_mw_i(lst_mw),
      .lst_mr_valid_o(lst_mr_valid),
      .lst_mr_ready_i(lst_mr_ready),
      .lst_mr_o(lst_mr),
      .lst_mb_valid_o(lst_mb_valid),
      .lst_mb_err_o(lst_mb_err),
      .gather_valid_i(gather_valid),
      .gather_ready_o(gather_ready),
      .gather_i(gather),
      .gather_done_valid_o(gather_done_valid),
      .gather_done_o(gather_done),
      .sba_gw_valid_o(sba_gw_valid),
      .sba_gw_ready_i(sba_gw_ready),
      .sba_gw_o(sba_gw),
      .scatter_valid_i(scatter_valid),
      .scatter_ready_o(scatter_ready),
      .scatter_i(scatter),
      .scatter_done_valid_o(scatter_done_valid),
      .scatter_done_o(scatter_done),
      .sba_sr_valid_o(sba_sr_valid),
      .sba_sr_ready_i(sba_sr_ready),
      .sba_sr_addr_o(sba_sr_addr),
      .sba_sr_rsp_valid_i(sba_sr_rsp_valid),
      .sba_sr_rsp_data_i(sba_sr_rsp_data),
      .busy_o(busy),
      .stat_o(stat),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;
  int unsigned last_progress;

  function automatic void fail(string msg);
    $display("FAIL %s, cycle %0d", msg, cycle);
    $error("%s", msg);
    errors++;
  endfunction

  // hang watchdog: progress is any handshake at the DRAM ports or toward a client
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || (|(arvalid & arready)) || (|(awvalid & awready)) || (|(wvalid & wready)) ||
        (|(rvalid & rready)) || (|(bvalid & bready)) || gather_done_valid || scatter_done_valid ||
        (stt_mr_valid && stt_mr_ready) || (lst_mr_valid && lst_mr_ready) || stt_mb_valid ||
        lst_mb_valid || !busy) begin
      last_progress = cycle;
    end
    if ((cycle > last_progress + IdleLimit) || (cycle > CycleLimit)) begin
      $display("FAIL tb_mem watchdog at cycle %0d, last progress at %0d", cycle, last_progress);
      $fatal(1, "watchdog");
    end
  end

  // address map
  function automatic int unsigned chan_of(addr_t a);
    if (Channels == 1) return 0;
    return int'(a[8] ^ a[13] ^ a[18] ^ a[23] ^ a[28] ^ a[33]);
  endfunction

  function automatic chan_addr_t local_of(addr_t a);
    addr_t folded;
    if (Channels == 1) return chan_addr_t'(a);
    folded = {1'b0, a[35:9], a[7:0]};
    return chan_addr_t'(folded);
  endfunction

  function automatic addr_t global_of(int unsigned c, chan_addr_t l);
    addr_t wide;
    addr_t a;
    wide = addr_t'(l);
    if (Channels == 1) return wide;
    a = {wide[34:8], 1'b0, wide[7:0]};
    a[8] = 1'(c) ^ a[13] ^ a[18] ^ a[23] ^ a[28] ^ a[33];
    return a;
  endfunction

  function automatic int unsigned chan_of_sector(int unsigned sector);
    return chan_of(addr_t'(sector) << 8);
  endfunction

  function automatic burst_key_t burst_key(bit we, logic [DramIdW-1:0] id, beat_addr_t first,
                                           int unsigned beats);
    return {1'b0, we, id, first, 2'(beats - 1)};
  endfunction

  // sector regions, placed high in the address space so that every hash bit is exercised
  int unsigned stt_base;
  int unsigned lst_base;
  int unsigned gather_base;
  int unsigned scatter_base;
  int unsigned shared_base;

  // DRAM image, one for all channels
  jg_data_t dram[beat_addr_t];
  bit bad_beat[beat_addr_t];
  int unsigned rd_inflight_sector[int unsigned];
  int unsigned wr_inflight_sector[int unsigned];

  function automatic jg_data_t dram_beat(beat_addr_t a);
    return dram.exists(a) ? dram[a] : {16{32'(a)}};
  endfunction

  // bursts the clients have asked for, with their write data, matched at the address handshake
  typedef struct packed {
    logic [3:0][DataW-1:0] data;
    logic                  check;
  } burst_exp_t;

  burst_exp_t expect_burst[burst_key_t][$];

  function automatic void expect_add(burst_key_t key, logic [3:0][DataW-1:0] data, bit check);
    burst_exp_t e;
    e.data  = data;
    e.check = check;
    expect_burst[key].push_back(e);
  endfunction

  function automatic bit expect_take(burst_key_t key, output burst_exp_t e);
    if (!expect_burst.exists(key)) return 1'b0;
    e = expect_burst[key].pop_front();
    if (expect_burst[key].size() == 0) expect_burst.delete(key);
    return 1'b1;
  endfunction

  // request order of each client's DRAM operations, index {id, we}, and of the jobs
  burst_key_t  client_order_q  [4] [$];
  int unsigned client_reordered[4];

  typedef struct packed {
    burst_key_t [3:0] keys;
    logic [3:0]       open;
  } job_dram_t;

  job_dram_t   job_dram_q[2] [$];
  int unsigned job_held  [2];

  function automatic void dram_done(burst_key_t key, logic [DramIdW-1:0] id, bit we);
    if (id < 2) begin
      int unsigned q;
      int found;
      q = 2 * int'(id) + int'(we);
      found = -1;
      for (int i = 0; i < client_order_q[q].size(); i++) begin
        if ((found < 0) && (client_order_q[q][i] == key)) found = i;
      end
      if (found < 0) begin
        fail($sformatf("tb_mem client burst %h completed without a request", key));
      end else begin
        if (found > 0) client_reordered[q]++;
        client_order_q[q].delete(found);
      end
    end else begin
      int unsigned q;
      int found;
      int slot;
      q = int'(id) - 2;
      found = -1;
      for (int i = 0; i < job_dram_q[q].size(); i++) begin
        for (int k = 0; k < 4; k++) begin
          if ((found < 0) && job_dram_q[q][i].open[k] && (job_dram_q[q][i].keys[k] == key)) begin
            found = i;
            slot  = k;
          end
        end
      end
      if (found < 0) begin
        fail($sformatf("tb_mem job burst %h completed without a job", key));
      end else begin
        job_dram_q[q][found].open[slot] = 1'b0;
        if (job_dram_q[q][found].open == '0) begin
          if (found > 0) job_held[q]++;
          job_dram_q[q].delete(found);
        end
      end
    end
  endfunction

  // per-channel holds and figures
  bit ar_hold[Channels];
  bit aw_hold[Channels];
  bit w_hold[Channels];
  bit r_hold[Channels];
  bit b_hold[Channels];
  int unsigned reads_out[Channels];
  int unsigned writes_out[Channels];
  int unsigned max_reads_out[Channels];
  int unsigned max_writes_out[Channels];
  int unsigned r_beats_seen[Channels];
  int unsigned w_beats_seen[Channels];
  int unsigned stat_rd_beats[MaxDramChannels];
  int unsigned stat_wr_beats[MaxDramChannels];
  int unsigned ar_bursts[Channels][4];
  int unsigned aw_bursts[Channels][4];
  int unsigned b_errs_sent;
  addr_t err_addr_expect[$];
  int unsigned r_both_cycles;
  int unsigned ar_both_cycles;
  int unsigned w_split_cycles;

  typedef struct packed {
    logic [DramIdW-1:0]    id;
    beat_addr_t            first;
    logic [2:0]            beats;
    logic [2:0]            sent;
    logic [31:0]           due;
    logic                  err;
    burst_key_t            key;
    logic [3:0][DataW-1:0] data;
    logic                  check;
  } burst_t;

  localparam int unsigned PaceAr = 0;
  localparam int unsigned PaceAw = 1;
  localparam int unsigned PaceW = 2;
  localparam int unsigned PaceR = 3;
  localparam int unsigned PaceB = 4;

  function automatic bit pace_draw(int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  function automatic int unsigned pace_level();
    case ($urandom_range(
        0, 4
    ))
      0: return 25;
      1: return 50;
      2: return 75;
      3: return 90;
      default: return 100;
    endcase
  endfunction

  // DRAM model of each channel
  for (genvar c = 0; c < Channels; c++) begin : g_dram
    burst_t      rq        [$];
    burst_t      aw_q      [$];
    burst_t      bq        [$];
    int unsigned w_count;
    bit          w_err;
    bit          r_shown;
    bit          b_shown;
    int unsigned r_pick;
    int unsigned b_pick;
    int unsigned pct       [5];
    int unsigned pace_until[5];
    int unsigned latency;
    int unsigned jitter;
    logic ar_rdy, aw_rdy, w_rdy, r_go, b_go;
    logic                     r_valid_q;
    logic       [DramIdW-1:0] r_id_q;
    jg_data_t                 r_data_q;
    logic       [        1:0] r_resp_q;
    logic                     r_last_q;
    logic                     b_valid_q;
    logic       [DramIdW-1:0] b_id_q;
    logic       [        1:0] b_resp_q;

    // master outputs held since the last cycle without a handshake
    bit                       ar_wait;
    bit                       aw_wait;
    bit                       w_wait;
    logic       [DramIdW-1:0] ar_id_prev;
    chan_addr_t               ar_addr_prev;
    logic       [        7:0] ar_len_prev;
    logic       [DramIdW-1:0] aw_id_prev;
    chan_addr_t               aw_addr_prev;
    logic       [        7:0] aw_len_prev;
    jg_data_t                 w_data_prev;
    logic                     w_last_prev;

    assign arready[c] = ar_rdy;
    assign awready[c] = aw_rdy;
    assign wready[c]  = w_rdy;
    assign rvalid[c]  = r_valid_q;
    assign rid[c]     = r_id_q;
    assign rdata[c]   = r_data_q;
    assign rresp[c]   = r_resp_q;
    assign rlast[c]   = r_last_q;
    assign bvalid[c]  = b_valid_q;
    assign bid[c]     = b_id_q;
    assign bresp[c]   = b_resp_q;

    initial begin
      latency = $urandom_range(4, 30);
      jitter  = $urandom_range(10, 60);
      for (int k = 0; k < 5; k++) begin
        pct[k] = 75;
        pace_until[k] = 0;
      end
    end

    function automatic bit shape_bad(chan_addr_t a, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
      return (size != 3'd6) || (burst != 2'b01) || (len > 3) || (a[5:0] != 0) ||
          (int'(a[7:6]) + int'(len) > 3);
    endfunction

    function automatic void check_expected(string kind, burst_key_t key, chan_addr_t l, addr_t g,
                                           output burst_exp_t e);
      if (!expect_take(key, e)) begin
        string other;
        other = "";
        for (int o = 0; o < Channels; o++) begin
          burst_key_t alt;
          alt = key;
          alt[31:2] = beat_addr_t'(global_of(o, l) >> 6);
          if ((o != c) && expect_burst.exists(alt)) begin
            other = $sformatf(", its local address belongs to sector %h of channel %0d",
                              global_of(o, l) >> 8, o);
          end
        end
        begin
          burst_key_t alt;
          alt = key;
          alt[31:2] = beat_addr_t'(addr_t'(l) >> 6);
          if (expect_burst.exists(alt)) other = ", it carries the global address unmapped";
        end
        fail($sformatf(
             "tb_mem %s on channel %0d local %h (global %h, id %0d, %0d beats) matches no request%s",
             kind,
             c,
             l,
             g,
             key[37:32],
             key[1:0] + 1,
             other
             ));
        e = '0;
      end
    endfunction

    // ready and response pace of this channel, drawn on its own
    always @(posedge clk) begin
      for (int k = 0; k < 5; k++) begin
        if (cycle >= pace_until[k]) begin
          if ($urandom_range(0, 9) == 0) begin
            pct[k] = 0;
            pace_until[k] = cycle + $urandom_range(20, 150);
          end else begin
            pct[k] = pace_level();
            pace_until[k] = cycle + $urandom_range(20, 300);
          end
        end
      end
      ar_rdy <= pace_draw(pct[PaceAr]) && !ar_hold[c];
      aw_rdy <= pace_draw(pct[PaceAw]) && !aw_hold[c];
      w_rdy  <= pace_draw(pct[PaceW]) && !w_hold[c];
      r_go   <= pace_draw(pct[PaceR]);
      b_go   <= pace_draw(pct[PaceB]);
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        rq.delete();
        aw_q.delete();
        bq.delete();
        w_count = 0;
        w_err = 0;
        r_shown = 0;
        b_shown = 0;
        ar_wait = 0;
        aw_wait = 0;
        w_wait = 0;
        reads_out[c] = 0;
        writes_out[c] = 0;
      end else begin
        // handshake outputs stay put until taken
        if (ar_wait && (!arvalid[c] || (arid[c] != ar_id_prev) || (araddr[c] != ar_addr_prev) ||
                        (arlen[c] != ar_len_prev))) begin
          fail($sformatf("tb_mem channel %0d AR changed before its handshake", c));
        end
        if (aw_wait && (!awvalid[c] || (awid[c] != aw_id_prev) || (awaddr[c] != aw_addr_prev) ||
                        (awlen[c] != aw_len_prev))) begin
          fail($sformatf("tb_mem channel %0d AW changed before its handshake", c));
        end
        if (w_wait && (!wvalid[c] || (wdata[c] !== w_data_prev) || (wlast[c] != w_last_prev))) begin
          fail($sformatf("tb_mem channel %0d W changed before its handshake", c));
        end
        ar_wait      = arvalid[c] && !ar_rdy;
        ar_id_prev   = arid[c];
        ar_addr_prev = araddr[c];
        ar_len_prev  = arlen[c];
        aw_wait      = awvalid[c] && !aw_rdy;
        aw_id_prev   = awid[c];
        aw_addr_prev = awaddr[c];
        aw_len_prev  = awlen[c];
        w_wait       = wvalid[c] && !w_rdy;
        w_data_prev  = wdata[c];
        w_last_prev  = wlast[c];

        // read address: shape, channel and local address, hazard
        if (arvalid[c] && ar_rdy) begin
          burst_t      b;
          burst_exp_t  e;
          addr_t       g;
          int unsigned sct;
          g   = global_of(c, araddr[c]);
          sct = int'(g[DramAddrW-1:8]);
          if (shape_bad(araddr[c], arlen[c], arsize[c], arburst[c])) begin
            fail($sformatf("tb_mem channel %0d illegal AR addr %h len %0d", c, araddr[c], arlen[c]
                 ));
          end
          if (arid[c] > ScatterId) fail($sformatf("tb_mem channel %0d AR id %0d", c, arid[c]));
          if (wr_inflight_sector.exists(sct)) begin
            fail($sformatf("tb_mem channel %0d read of sector %h with a write in flight", c, sct));
          end
          rd_inflight_sector[sct] = rd_inflight_sector.exists(sct) ? rd_inflight_sector[sct] + 1 :
              1;
          b = '0;
          b.id = arid[c];
          b.first = g[DramAddrW-1:6];
          b.beats = 3'(arlen[c] + 1);
          b.key = burst_key(1'b0, arid[c], b.first, arlen[c] + 1);
          b.due = cycle + latency + $urandom_range(0, jitter);
          check_expected("AR", b.key, araddr[c], g, e);
          rq.push_back(b);
          ar_bursts[c][arid[c][1:0]]++;
          reads_out[c]++;
          if (reads_out[c] > max_reads_out[c]) max_reads_out[c] = reads_out[c];
          if (reads_out[c] > Cfg.DramRdMax) begin
            fail($sformatf("tb_mem channel %0d has %0d reads outstanding", c, reads_out[c]));
          end
        end

        // write address
        if (awvalid[c] && aw_rdy) begin
          burst_t      b;
          burst_exp_t  e;
          addr_t       g;
          int unsigned sct;
          g   = global_of(c, awaddr[c]);
          sct = int'(g[DramAddrW-1:8]);
          if (shape_bad(awaddr[c], awlen[c], awsize[c], awburst[c])) begin
            fail($sformatf("tb_mem channel %0d illegal AW addr %h len %0d", c, awaddr[c], awlen[c]
                 ));
          end
          if (awid[c] > ScatterId) fail($sformatf("tb_mem channel %0d AW id %0d", c, awid[c]));
          if (rd_inflight_sector.exists(sct)) begin
            fail($sformatf("tb_mem channel %0d write of sector %h with a read in flight", c, sct));
          end
          wr_inflight_sector[sct] = wr_inflight_sector.exists(sct) ? wr_inflight_sector[sct] + 1 :
              1;
          b = '0;
          b.id = awid[c];
          b.first = g[DramAddrW-1:6];
          b.beats = 3'(awlen[c] + 1);
          b.key = burst_key(1'b1, awid[c], b.first, awlen[c] + 1);
          check_expected("AW", b.key, awaddr[c], g, e);
          b.data  = e.data;
          b.check = e.check;
          aw_q.push_back(b);
          aw_bursts[c][awid[c][1:0]]++;
          writes_out[c]++;
          if (writes_out[c] > max_writes_out[c]) max_writes_out[c] = writes_out[c];
          if (writes_out[c] > Cfg.DramWrMax) begin
            fail($sformatf("tb_mem channel %0d has %0d writes outstanding", c, writes_out[c]));
          end
        end

        // W beats belong to the oldest AW of this channel
        if (wvalid[c] && w_rdy) begin
          if (aw_q.size() == 0) begin
            fail($sformatf("tb_mem channel %0d W beat with no AW", c));
          end else begin
            beat_addr_t a;
            a = aw_q[0].first + beat_addr_t'(w_count);
            if (wstrb[c] != '1) fail($sformatf("tb_mem channel %0d partial strobe", c));
            if (aw_q[0].check && (wdata[c] !== aw_q[0].data[w_count])) begin
              fail($sformatf(
                   "tb_mem channel %0d W beat %0d of %h (id %0d) data %h, expected %h",
                   c,
                   w_count,
                   aw_q[0].first << 6,
                   aw_q[0].id,
                   wdata[c][31:0],
                   aw_q[0].data[w_count][31:0]
                   ));
            end
            dram[a] = wdata[c];
            w_err   = w_err || bad_beat.exists(a);
            w_count++;
            w_beats_seen[c]++;
            if (wlast[c] != (w_count == aw_q[0].beats)) begin
              fail($sformatf("tb_mem channel %0d WLAST misplaced", c));
            end
            if (w_count == aw_q[0].beats) begin
              burst_t b;
              b = aw_q.pop_front();
              b.due = cycle + latency / 2 + $urandom_range(0, jitter);
              b.err = w_err;
              bq.push_back(b);
              w_count = 0;
              w_err   = 0;
            end
          end
        end

        // R beat taken
        if (r_valid_q && rready[c]) begin
          r_shown = 0;
          r_beats_seen[c]++;
          rq[r_pick].sent++;
          if (rq[r_pick].sent == rq[r_pick].beats) begin
            int unsigned sct;
            sct = int'(rq[r_pick].first >> 2);
            rd_inflight_sector[sct] = rd_inflight_sector[sct] - 1;
            if (rd_inflight_sector[sct] == 0) rd_inflight_sector.delete(sct);
            dram_done(rq[r_pick].key, rq[r_pick].id, 1'b0);
            rq.delete(r_pick);
            reads_out[c]--;
          end
        end

        // B taken
        if (b_valid_q && bready[c]) begin
          int unsigned sct;
          b_shown = 0;
          sct = int'(bq[b_pick].first >> 2);
          if (bq[b_pick].err) begin
            b_errs_sent++;
            if (bq[b_pick].id == ScatterId) err_addr_expect.push_back(addr_t'(sct) << 8);
            else err_addr_expect.push_back(addr_t'(bq[b_pick].first) << 6);
          end
          wr_inflight_sector[sct] = wr_inflight_sector[sct] - 1;
          if (wr_inflight_sector[sct] == 0) wr_inflight_sector.delete(sct);
          dram_done(bq[b_pick].key, bq[b_pick].id, 1'b1);
          bq.delete(b_pick);
          writes_out[c]--;
        end
      end
    end

    // responses: any due burst whose ID has no older burst open, held until taken
    always @(negedge clk) begin
      int unsigned cand[$];
      if (!rst_n) begin
        r_valid_q <= 1'b0;
        b_valid_q <= 1'b0;
      end else begin
        if (!r_shown) begin
          r_valid_q <= 1'b0;
          cand.delete();
          for (int i = 0; i < rq.size(); i++) begin
            bit older;
            older = 1'b0;
            for (int j = 0; j < i; j++) older |= (rq[j].id == rq[i].id);
            if (!older && (rq[i].due <= cycle)) cand.push_back(i);
          end
          if ((cand.size() != 0) && r_go && !r_hold[c]) begin
            beat_addr_t a;
            r_pick = cand[$urandom_range(0, cand.size()-1)];
            a = rq[r_pick].first + beat_addr_t'(rq[r_pick].sent);
            r_shown = 1;
            r_valid_q <= 1'b1;
            r_id_q <= rq[r_pick].id;
            r_data_q <= dram_beat(a);
            r_resp_q <= bad_beat.exists(a) ? 2'b10 : 2'b00;
            r_last_q <= (rq[r_pick].sent + 1 == rq[r_pick].beats);
          end
        end
        if (!b_shown) begin
          b_valid_q <= 1'b0;
          cand.delete();
          for (int i = 0; i < bq.size(); i++) begin
            bit older;
            older = 1'b0;
            for (int j = 0; j < i; j++) older |= (bq[j].id == bq[i].id);
            if (!older && (bq[i].due <= cycle)) cand.push_back(i);
          end
          if ((cand.size() != 0) && b_go && !b_hold[c]) begin
            b_pick  = cand[$urandom_range(0, cand.size()-1)];
            b_shown = 1;
            b_valid_q <= 1'b1;
            b_id_q <= bq[b_pick].id;
            b_resp_q <= bq[b_pick].err ? 2'b10 : 2'b00;
          end
        end
      end
    end
  end

  // both channels in one cycle
  always @(posedge clk) begin
    if (rst_n && (Channels > 1)) begin
      if (&(rvalid & rready)) r_both_cycles++;
      if (&(arvalid & arready)) ar_both_cycles++;
      if ((&wvalid) && (wready[0] != wready[Channels-1])) w_split_cycles++;
    end
  end

  // sub-block array model
  jg_data_t    sba      [NumSubBlocks*2];
  jg_data_t    sr_pipe_q[             $];
  int unsigned sr_due_q [             $];

  always @(posedge clk) begin
    sba_gw_ready <= ($urandom_range(0, 3) != 0);
    sba_sr_ready <= ($urandom_range(0, 3) != 0);
    if (!rst_n) begin
      sr_pipe_q.delete();
      sr_due_q.delete();
    end else begin
      if (sba_gw_valid && sba_gw_ready) begin
        sba[{sba_gw.addr.ptr[7:0], sba_gw.addr.half}] = sba_gw.data;
      end
      if (sba_sr_valid && sba_sr_ready) begin
        sr_pipe_q.push_back(sba[{sba_sr_addr.ptr[7:0], sba_sr_addr.half}]);
        sr_due_q.push_back(cycle + 2);
      end
    end
  end

  always @(negedge clk) begin
    sba_sr_rsp_valid <= 1'b0;
    if ((sr_due_q.size() != 0) && (sr_due_q[0] <= cycle)) begin
      sba_sr_rsp_valid <= 1'b1;
      sba_sr_rsp_data  <= sr_pipe_q.pop_front();
      void'(sr_due_q.pop_front());
    end
  end

  // client checkers: data, err and order of every response
  jg_data_t    stt_expect_q    [$];
  bit          stt_err_q       [$];
  bit          stt_berr_q      [$];
  jg_data_t    lst_expect_q    [$];
  bit          lst_err_q       [$];
  bit          lst_berr_q      [$];
  int unsigned stt_beats_taken;
  int unsigned lst_beats_taken;
  int unsigned stt_b_seen;
  int unsigned lst_b_seen;
  int unsigned err_events;
  jg_err_t     last_err;

  always @(posedge clk) begin
    stt_mr_ready <= ($urandom_range(0, 3) != 0);
    lst_mr_ready <= ($urandom_range(0, 3) != 0);
    if (rst_n) begin
      if (stt_mr_valid && stt_mr_ready) begin
        stt_beats_taken++;
        if (stt_expect_q.size() == 0) begin
          fail("tb_mem unexpected table line beat");
        end else begin
          jg_data_t e;
          bit       x;
          e = stt_expect_q.pop_front();
          x = stt_err_q.pop_front();
          if (stt_mr.err != x) begin
            fail($sformatf("tb_mem table beat err %0b, expected %0b", stt_mr.err, x));
          end else if (!x && (stt_mr.data !== e)) begin
            fail($sformatf("tb_mem table line data %h, expected %h", stt_mr.data[31:0], e[31:0]));
          end
        end
      end
      if (lst_mr_valid && lst_mr_ready) begin
        lst_beats_taken++;
        if (lst_expect_q.size() == 0) begin
          fail("tb_mem unexpected list beat");
        end else begin
          jg_data_t e;
          bit       x;
          e = lst_expect_q.pop_front();
          x = lst_err_q.pop_front();
          if (lst_mr.err != x) begin
            fail($sformatf("tb_mem list beat err %0b, expected %0b", lst_mr.err, x));
          end else if (!x && (lst_mr.data !== e)) begin
            fail($sformatf("tb_mem list data %h, expected %h", lst_mr.data[31:0], e[31:0]));
          end
        end
      end
      if (stt_mb_valid) begin
        stt_b_seen++;
        if (stt_berr_q.size() == 0) fail("tb_mem unexpected table write response");
        else if (stt_mb_err != stt_berr_q.pop_front()) begin
          fail($sformatf("tb_mem table write response %0d err %0b", stt_b_seen, stt_mb_err));
        end
      end
      if (lst_mb_valid) begin
        lst_b_seen++;
        if (lst_berr_q.size() == 0) fail("tb_mem unexpected list write response");
        else if (lst_mb_err != lst_berr_q.pop_front()) begin
          fail($sformatf("tb_mem list write response %0d err %0b", lst_b_seen, lst_mb_err));
        end
      end
      for (int c = 0; c < MaxDramChannels; c++) begin
        if (stat.dram_rd_beat[c]) stat_rd_beats[c]++;
        if (stat.dram_wr_beat[c]) stat_wr_beats[c]++;
      end
      if (err_valid) begin
        int found;
        err_events++;
        last_err = err;
        found = -1;
        foreach (err_addr_expect[i]) begin
          if ((found < 0) && (err.addr == (DramAddrW + 1)'(err_addr_expect[i]))) found = i;
        end
        if (err.code != ErrDramWrite) begin
          fail($sformatf("tb_mem error code %0d reported", err.code));
        end else if (found < 0) begin
          fail($sformatf("tb_mem write error reported at %h, no failed write there", err.addr));
        end else begin
          err_addr_expect.delete(found);
        end
      end
    end
  end

  // the reference memory for client traffic, updated in program order
  jg_data_t ref_mem[beat_addr_t];

  function automatic jg_data_t ref_beat(beat_addr_t a);
    return ref_mem.exists(a) ? ref_mem[a] : dram_beat(a);
  endfunction

  function automatic jg_data_t random_data();
    jg_data_t d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom();
    return d;
  endfunction

  // drivers
  typedef enum int {
    RdySttReq,
    RdyLstReq,
    RdySttW,
    RdyLstW,
    RdyGather,
    RdyScatter
  } rdy_e;

  function automatic logic ready_of(rdy_e which);
    unique case (which)
      RdySttReq: return stt_mreq_ready;
      RdyLstReq: return lst_mreq_ready;
      RdySttW:   return stt_mw_ready;
      RdyLstW:   return lst_mw_ready;
      RdyGather: return gather_ready;
      default:   return scatter_ready;
    endcase
  endfunction

  // returns at the handshake, or at once when reset is asserted
  task automatic wait_ready(rdy_e which);
    bit taken;
    do begin
      #1 taken = ready_of(which);
      @(posedge clk);
      #1;
      if (!rst_n) return;
      if (!taken) @(negedge clk);
    end while (!taken);
  endtask

  mailbox #(jg_mwdata_t) stt_wdata_mb = new();
  mailbox #(jg_mwdata_t) lst_wdata_mb = new();
  int unsigned resets;

  task automatic stt_op(bit we, int unsigned line);
    beat_addr_t a;
    a = beat_addr_t'(stt_base * 4 + line);
    @(negedge clk);
    stt_mreq_valid    = 1'b1;
    stt_mreq.we       = we;
    stt_mreq.addr     = {a, 6'h00};
    stt_mreq.beats_m1 = 2'd0;
    client_order_q[2*SttId+we].push_back(burst_key(we, SttId, a, 1));
    if (we) begin
      jg_mwdata_t w;
      w.data = random_data();
      w.last = 1'b1;
      ref_mem[a] = w.data;
      expect_add(burst_key(1'b1, SttId, a, 1), {4{w.data}}, 1'b1);
      stt_wdata_mb.put(w);
      stt_berr_q.push_back(bad_beat.exists(a));
    end else begin
      expect_add(burst_key(1'b0, SttId, a, 1), '0, 1'b0);
      stt_expect_q.push_back(ref_beat(a));
      stt_err_q.push_back(bad_beat.exists(a));
    end
    wait_ready(RdySttReq);
    stt_mreq_valid = 1'b0;
  endtask

  task automatic lst_op(bit we, int unsigned sector);
    beat_addr_t a;
    logic [3:0][DataW-1:0] data;
    bit bad;
    a = beat_addr_t'((lst_base + sector) * 4);
    @(negedge clk);
    lst_mreq_valid    = 1'b1;
    lst_mreq.we       = we;
    lst_mreq.addr     = {a, 6'h00};
    lst_mreq.beats_m1 = 2'd3;
    client_order_q[2*LstId+we].push_back(burst_key(we, LstId, a, 4));
    bad = 1'b0;
    for (int b = 0; b < 4; b++) begin
      bad |= bad_beat.exists(a + beat_addr_t'(b));
      if (we) begin
        jg_mwdata_t w;
        w.data = random_data();
        w.last = (b == 3);
        data[b] = w.data;
        ref_mem[a+beat_addr_t'(b)] = w.data;
        lst_wdata_mb.put(w);
      end else begin
        lst_expect_q.push_back(ref_beat(a + beat_addr_t'(b)));
        lst_err_q.push_back(bad_beat.exists(a + beat_addr_t'(b)));
      end
    end
    if (we) begin
      expect_add(burst_key(1'b1, LstId, a, 4), data, 1'b1);
      lst_berr_q.push_back(bad);
    end else begin
      expect_add(burst_key(1'b0, LstId, a, 4), '0, 1'b0);
    end
    wait_ready(RdyLstReq);
    lst_mreq_valid = 1'b0;
  endtask

  // write data follows its request at a random pace, and a reset drops what is queued
  initial begin
    stt_mw_valid = 1'b0;
    stt_mw = '0;
    forever begin
      jg_mwdata_t  w;
      int unsigned epoch;
      stt_wdata_mb.get(w);
      epoch = resets;
      @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      if ((epoch == resets) && rst_n) begin
        stt_mw_valid = 1'b1;
        stt_mw = w;
        wait_ready(RdySttW);
        stt_mw_valid = 1'b0;
      end
    end
  end

  initial begin
    lst_mw_valid = 1'b0;
    lst_mw = '0;
    forever begin
      jg_mwdata_t  w;
      int unsigned epoch;
      lst_wdata_mb.get(w);
      epoch = resets;
      @(negedge clk);
      if ($urandom_range(0, 2) == 0) @(negedge clk);
      if ((epoch == resets) && rst_n) begin
        lst_mw_valid = 1'b1;
        lst_mw = w;
        wait_ready(RdyLstW);
        lst_mw_valid = 1'b0;
      end
    end
  end

  // transfers: the job table maps tags to what each job must produce
  typedef struct {
    jg_xfer_req_t req;
    bit           expect_err;
    bit           check;
  } job_t;

  job_t        gather_jobs       [int unsigned];
  job_t        scatter_jobs      [int unsigned];
  int unsigned gather_order_q    [           $];
  int unsigned scatter_order_q   [           $];
  int unsigned next_tag;
  int unsigned gathers_done;
  int unsigned scatters_done;
  int unsigned gather_errs_done;
  int unsigned scatter_errs_done;
  bit          sb_busy           [NumSubBlocks];
  bit          sector_busy       [int unsigned];

  function automatic int unsigned xfer_bursts(jg_xfer_req_t x);
    return (int'(x.beats) + 3) / 4;
  endfunction

  function automatic burst_key_t xfer_key(jg_xfer_req_t x, int unsigned k, bit we);
    int unsigned n;
    n = int'(x.beats) - 4 * k;
    if (n > 4) n = 4;
    return burst_key(we, we ? ScatterId : GatherId, {x.sector[k], 2'b00}, n);
  endfunction

  function automatic bit xfer_split(jg_xfer_req_t x);
    for (int k = 1; k < xfer_bursts(x); k++) begin
      if (chan_of_sector(x.sector[k]) != chan_of_sector(x.sector[0])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic jg_xfer_req_t make_xfer(int unsigned base, int unsigned beats);
    jg_xfer_req_t x;
    int unsigned  sb;
    x       = '0;
    x.tag   = jg_tag_idx_t'(next_tag);
    x.beats = BeatCountW'(beats);
    for (int s = 0; s < 4; s++) begin
      x.sector[s] = jg_sector_t'(base + $urandom_range(0, RegionSectors - 1));
    end
    // sub-blocks are not shared between jobs in flight
    for (int p = 0; p < 8; p++) begin
      do sb = $urandom_range(0, NumSubBlocks - 1); while (sb_busy[sb]);
      sb_busy[sb] = 1'b1;
      x.ptr[p] = jg_sb_ptr_t'(sb);
    end
    return x;
  endfunction

  function automatic bit xfer_has_bad(jg_xfer_req_t x);
    for (int b = 0; b < x.beats; b++) begin
      if (bad_beat.exists({x.sector[b/4], 2'(b % 4)})) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void distinct_sectors(ref jg_xfer_req_t x);
    for (int s = 1; s < 4; s++) begin
      for (int t = 0; t < s; t++) begin
        if (x.sector[s] == x.sector[t]) x.sector[s] = x.sector[t] + 1'b1;
      end
    end
  endfunction

  function automatic void job_register(int unsigned q, jg_xfer_req_t x);
    job_dram_t j;
    j = '0;
    for (int k = 0; k < xfer_bursts(x); k++) begin
      j.keys[k] = xfer_key(x, k, q == 1);
      j.open[k] = 1'b1;
    end
    job_dram_q[q].push_back(j);
  endfunction

  task automatic issue_gather(jg_xfer_req_t x, bit check);
    gather_jobs[x.tag] = '{req: x, expect_err: xfer_has_bad(x), check: check};
    for (int k = 0; k < xfer_bursts(x); k++) expect_add(xfer_key(x, k, 1'b0), '0, 1'b0);
    job_register(0, x);
    @(negedge clk);
    gather_valid = 1'b1;
    gather       = x;
    wait_ready(RdyGather);
    gather_valid = 1'b0;
  endtask

  task automatic start_gather(int unsigned base, int unsigned beats, bit check);
    jg_xfer_req_t x;
    x = make_xfer(base, beats);
    distinct_sectors(x);
    next_tag = (next_tag + 1) % (1 << TagIdxW);
    issue_gather(x, check);
  endtask

  task automatic issue_scatter(jg_xfer_req_t x, bit check);
    for (int p = 0; p < 16; p++) sba[{x.ptr[p/2][7:0], 1'(p%2)}] = random_data();
    for (int k = 0; k < xfer_bursts(x); k++) begin
      logic [3:0][DataW-1:0] data;
      for (int b = 0; b < 4; b++) begin
        int unsigned beat;
        beat = 4 * k + b;
        data[b] = sba[{x.ptr[beat/2][7:0], 1'(beat%2)}];
      end
      expect_add(xfer_key(x, k, 1'b1), data, 1'b1);
    end
    scatter_jobs[x.tag] = '{req: x, expect_err: xfer_has_bad(x), check: check};
    job_register(1, x);
    @(negedge clk);
    scatter_valid = 1'b1;
    scatter       = x;
    wait_ready(RdyScatter);
    scatter_valid = 1'b0;
  endtask

  task automatic start_scatter(int unsigned base, int unsigned beats, bit check);
    jg_xfer_req_t x;
    x = make_xfer(base, beats);
    // a checked scatter owns its sectors until done, so no other job overwrites them
    for (int s = 0; s < 4; s++) begin
      if (check) begin
        int unsigned cand;
        do cand = base + $urandom_range(0, RegionSectors - 1); while (sector_busy.exists(cand));
        sector_busy[cand] = 1'b1;
        x.sector[s] = jg_sector_t'(cand);
      end
    end
    if (!check) distinct_sectors(x);
    next_tag = (next_tag + 1) % (1 << TagIdxW);
    issue_scatter(x, check);
  endtask

  // a sector of the region on a given channel, free for a checked scatter and without bad beats
  function automatic int unsigned pick_sector(int unsigned base, int unsigned chan);
    int unsigned cand;
    bit          ok;
    do begin
      cand = base + $urandom_range(0, RegionSectors - 1);
      ok   = (chan_of_sector(cand) == chan) && !sector_busy.exists(cand);
      for (int b = 0; b < 4; b++) ok &= !bad_beat.exists({jg_sector_t'(cand), 2'(b)});
    end while (!ok);
    return cand;
  endfunction

  // a job whose bursts alternate between the channels from a given one, or stay on it
  function automatic jg_xfer_req_t make_placed(int unsigned base, int unsigned beats,
                                               int unsigned first_chan, bit alternate, bit own);
    jg_xfer_req_t x;
    x = make_xfer(base, beats);
    for (int s = 0; s < 4; s++) begin
      int unsigned cand;
      bit          dup;
      do begin
        cand = pick_sector(base, alternate ? (first_chan + s) % Channels : first_chan);
        dup  = 1'b0;
        for (int t = 0; t < s; t++) dup |= (x.sector[t] == cand);
      end while (dup);
      x.sector[s] = jg_sector_t'(cand);
      if (own) sector_busy[cand] = 1'b1;
    end
    next_tag = (next_tag + 1) % (1 << TagIdxW);
    return x;
  endfunction

  function automatic jg_xfer_req_t make_split(int unsigned base, int unsigned beats,
                                              int unsigned first_chan, bit own);
    return make_placed(base, beats, first_chan, 1'b1, own);
  endfunction

  // acceptance order of the jobs
  always @(posedge clk) begin
    if (rst_n && gather_valid && gather_ready) gather_order_q.push_back(gather.tag);
    if (rst_n && scatter_valid && scatter_ready) scatter_order_q.push_back(scatter.tag);
  end

  always @(posedge clk) begin
    if (rst_n && gather_done_valid) begin
      if (!gather_jobs.exists(gather_done.tag)) begin
        fail($sformatf("tb_mem gather done for unknown tag %0d", gather_done.tag));
      end else begin
        job_t j;
        j = gather_jobs[gather_done.tag];
        if ((gather_order_q.size() == 0) || (gather_order_q[0] != gather_done.tag)) begin
          fail($sformatf(
               "tb_mem gather tag %0d done out of acceptance order, oldest is %0d",
               gather_done.tag,
               (gather_order_q.size() != 0) ? gather_order_q[0] : -1
               ));
        end
        foreach (gather_order_q[i]) begin
          if (gather_order_q[i] == gather_done.tag) begin
            gather_order_q.delete(i);
            break;
          end
        end
        if (gather_done.err != j.expect_err) begin
          fail($sformatf(
               "tb_mem gather tag %0d err %0b, expected %0b",
               gather_done.tag,
               gather_done.err,
               j.expect_err
               ));
        end else if (j.check && !j.expect_err) begin
          for (int b = 0; b < j.req.beats; b++) begin
            if (sba[{j.req.ptr[b/2][7:0], 1'(b%2)}] !== dram_beat(
                    {j.req.sector[b/4], 2'(b % 4)}
                )) begin
              fail($sformatf("tb_mem gather tag %0d beat %0d data", gather_done.tag, b));
            end
          end
        end
        if (gather_done.err) gather_errs_done++;
        for (int p = 0; p < 8; p++) sb_busy[j.req.ptr[p][7:0]] = 1'b0;
        gather_jobs.delete(gather_done.tag);
        gathers_done++;
      end
    end
    if (rst_n && scatter_done_valid) begin
      if (!scatter_jobs.exists(scatter_done.tag)) begin
        fail($sformatf("tb_mem scatter done for unknown tag %0d", scatter_done.tag));
      end else begin
        job_t j;
        j = scatter_jobs[scatter_done.tag];
        if ((scatter_order_q.size() == 0) || (scatter_order_q[0] != scatter_done.tag)) begin
          fail($sformatf(
               "tb_mem scatter tag %0d done out of acceptance order, oldest is %0d",
               scatter_done.tag,
               (scatter_order_q.size() != 0) ? scatter_order_q[0] : -1
               ));
        end
        foreach (scatter_order_q[i]) begin
          if (scatter_order_q[i] == scatter_done.tag) begin
            scatter_order_q.delete(i);
            break;
          end
        end
        if (scatter_done.err != j.expect_err) begin
          fail($sformatf(
               "tb_mem scatter tag %0d err %0b, expected %0b",
               scatter_done.tag,
               scatter_done.err,
               j.expect_err
               ));
        end else if (j.check) begin
          for (int b = 0; b < j.req.beats; b++) begin
            if (dram_beat(
                    {j.req.sector[b/4], 2'(b % 4)}
                ) !== sba[{j.req.ptr[b/2][7:0], 1'(b%2)}]) begin
              fail($sformatf("tb_mem scatter tag %0d beat %0d data", scatter_done.tag, b));
            end
          end
        end
        if (scatter_done.err) scatter_errs_done++;
        for (int p = 0; p < 8; p++) sb_busy[j.req.ptr[p][7:0]] = 1'b0;
        if (j.check) begin
          for (int sct = 0; sct < 4; sct++) sector_busy.delete(j.req.sector[sct]);
        end
        scatter_jobs.delete(scatter_done.tag);
        scatters_done++;
      end
    end
  end

  function automatic bit dram_idle();
    for (int c = 0; c < Channels; c++) begin
      if ((reads_out[c] != 0) || (writes_out[c] != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain();
    int unsigned start;
    start = cycle;
    while ((stt_expect_q.size() != 0) || (lst_expect_q.size() != 0) ||
           (stt_berr_q.size() != 0) || (lst_berr_q.size() != 0) ||
           (gather_jobs.size() != 0) || (scatter_jobs.size() != 0) || busy || !dram_idle()) begin
      @(negedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf(
             {
               "tb_mem drain stuck: %0d table and %0d list beats, %0d and %0d write ",
               "responses, %0d gathers, %0d scatters, busy %0b,%s"
             },
             stt_expect_q.size(),
             lst_expect_q.size(),
             stt_berr_q.size(),
             lst_berr_q.size(),
             gather_jobs.size(),
             scatter_jobs.size(),
             busy,
             figures()
             ));
        $fatal(1, "drain stuck");
      end
    end
    repeat (4) @(negedge clk);
    if (expect_burst.size() != 0) begin
      fail($sformatf("tb_mem %0d requested bursts never issued", expect_burst.size()));
      expect_burst.delete();
    end
  endtask

  // beat counts of the status pulses against the model, per channel
  task automatic check_stats(string name);
    for (int c = 0; c < MaxDramChannels; c++) begin
      int unsigned r_model;
      int unsigned w_model;
      r_model = (c < Channels) ? r_beats_seen[c] : 0;
      w_model = (c < Channels) ? w_beats_seen[c] : 0;
      if ((stat_rd_beats[c] != r_model) || (stat_wr_beats[c] != w_model)) begin
        fail($sformatf(
             "%s channel %0d beat pulses: %0d read, %0d write, expected %0d and %0d",
             name,
             c,
             stat_rd_beats[c],
             stat_wr_beats[c],
             r_model,
             w_model
             ));
      end
    end
  endtask

  task automatic report(string name, int unsigned start_count);
    if (errors == start_count) $display("PASS %s", name);
    else $display("FAIL %s %0d mismatches", name, errors - start_count);
  endtask

  task automatic need_two_channels(string name);
    if (Channels < 2) begin
      fail($sformatf("%s needs two DRAM channels, this build has one", name));
      $fatal(1, "%s cannot run", name);
    end
  endtask

  function automatic string figures();
    string s;
    s = "";
    for (int c = 0; c < Channels; c++) begin
      s = {
        s,
        $sformatf(
            " ch%0d: %0d/%0d R/W beats, most out %0d reads %0d writes;",
            c,
            r_beats_seen[c],
            w_beats_seen[c],
            max_reads_out[c],
            max_writes_out[c]
        )
      };
    end
    return s;
  endfunction

  // random holds of one kind on each channel, until stopped
  bit holds_on;

  task automatic random_holds(bit reads, bit writes, bit wdata);
    while (holds_on) begin
      int unsigned c;
      int unsigned len;
      c   = $urandom_range(0, Channels - 1);
      len = $urandom_range(10, 200);
      if (reads) r_hold[c] = 1'b1;
      if (writes) b_hold[c] = 1'b1;
      if (wdata) w_hold[c] = 1'b1;
      repeat (len) @(negedge clk);
      r_hold[c] = 1'b0;
      b_hold[c] = 1'b0;
      w_hold[c] = 1'b0;
      repeat ($urandom_range(0, 60)) @(negedge clk);
    end
  endtask

  // handshakes on one sector, for mem_write_loses
  int unsigned probe_sector;
  int unsigned probe_ar_cycle;
  int unsigned probe_r_last_cycle;
  int unsigned probe_aw_cycle;
  int unsigned probe_aw_count;
  int unsigned probe_w_taken_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Channels; c++) begin
        if (arvalid[c] && arready[c] && ((global_of(c, araddr[c]) >> 8) == probe_sector)) begin
          probe_ar_cycle = cycle;
        end
        if (rvalid[c] && rready[c] && rlast[c] && (rid[c] == LstId)) probe_r_last_cycle = cycle;
        if (awvalid[c] && awready[c] && ((global_of(c, awaddr[c]) >> 8) == probe_sector)) begin
          probe_aw_cycle = cycle;
          probe_aw_count++;
        end
      end
      if (stt_mw_valid && stt_mw_ready) probe_w_taken_cycle = cycle;
    end
  end

  // A table-line write of a sector is offered while a list read of the same sector waits behind
  // a stalled AR channel, so the write loses its turn and follows the read.
  task automatic write_loses_same_sector();
    int unsigned start_errors;
    int unsigned release_cycle;
    int unsigned line;
    beat_addr_t  a;
    jg_data_t    old_data;
    start_errors = errors;

    // gathers fill the AR path while it is held
    probe_sector = lst_base + 7;
    for (int c = 0; c < Channels; c++) ar_hold[c] = 1'b1;
    for (int i = 0; i < 3; i++) start_gather(gather_base, 16, 1'b1);
    repeat (20) @(negedge clk);

    // the read, then the write of a line of the same sector
    line = (probe_sector - stt_base) * 4 + 2;
    a = beat_addr_t'(stt_base * 4 + line);
    old_data = ref_beat(a);
    lst_op(1'b0, probe_sector - lst_base);
    stt_op(1'b1, line);
    repeat (40) @(negedge clk);
    if (probe_aw_count != 0)
      fail("mem_write_loses write of the sector issued while its read waits");
    if (probe_w_taken_cycle == 0) fail("mem_write_loses write data not taken while the read waits");
    release_cycle = cycle;
    for (int c = 0; c < Channels; c++) ar_hold[c] = 1'b0;
    drain();

    if ((probe_ar_cycle < release_cycle) || (probe_aw_count != 1) ||
        (probe_aw_cycle <= probe_ar_cycle) || (probe_aw_cycle <= probe_r_last_cycle)) begin
      fail($sformatf(
           "mem_write_loses AR at %0d, last R at %0d, AW at %0d (%0d), released at %0d",
           probe_ar_cycle,
           probe_r_last_cycle,
           probe_aw_cycle,
           probe_aw_count,
           release_cycle
           ));
    end
    if ((dram_beat(a) !== ref_mem[a]) || (dram_beat(a) === old_data)) begin
      fail("mem_write_loses DRAM does not hold the write after the read");
    end
    $display("mem_write_loses: sector %h on channel %0d, AR at %0d, last R at %0d, AW at %0d",
             probe_sector, chan_of_sector(probe_sector), probe_ar_cycle, probe_r_last_cycle,
             probe_aw_cycle);
    report("mem_write_loses", start_errors);
  endtask

  // all four classes at once on every channel, with every beat checked
  task automatic mixed(string name, int unsigned stt_count, int unsigned lst_count,
                       int unsigned gather_count, int unsigned scatter_count, bit wdata_holds);
    int unsigned start_errors;
    start_errors = errors;
    for (int c = 0; c < Channels; c++) begin
      max_reads_out[c]  = 0;
      max_writes_out[c] = 0;
      for (int k = 0; k < 4; k++) begin
        ar_bursts[c][k] = 0;
        aw_bursts[c][k] = 0;
      end
    end
    holds_on = wdata_holds;
    fork
      random_holds(1'b0, 1'b0, 1'b1);
      begin
        fork
          for (int i = 0; i < stt_count; i++)
          stt_op($urandom_range(0, 2) == 0, $urandom_range(0, 4 * RegionSectors - 1));
          for (int i = 0; i < lst_count; i++)
          lst_op($urandom_range(0, 1), $urandom_range(0, RegionSectors - 1));
          for (int i = 0; i < gather_count; i++)
          start_gather(gather_base, $urandom_range(1, 16), 1'b1);
          for (int i = 0; i < scatter_count; i++)
          start_scatter(scatter_base, $urandom_range(1, 16), 1'b1);
        join
        holds_on = 1'b0;
      end
    join
    drain();
    $display("%s: %0d gathers, %0d scatters,%s %0d cycles", name, gathers_done, scatters_done,
             figures(), cycle);
    for (int c = 0; c < Channels; c++) begin
      if ((max_reads_out[c] > Cfg.DramRdMax) || (max_writes_out[c] > Cfg.DramWrMax)) begin
        fail($sformatf("%s channel %0d outstanding limit exceeded", name, c));
      end
      if ((max_reads_out[c] < 8) || (max_writes_out[c] < 4)) begin
        fail($sformatf("%s channel %0d too little overlap to test ordering", name, c));
      end
      for (int k = 0; k < 4; k++) begin
        if (((k != ScatterId) && (ar_bursts[c][k] == 0)) || ((k != GatherId) && (aw_bursts[c][k] == 0))) begin
          fail($sformatf(
               "%s channel %0d carried no burst of class %0d in some direction", name, c, k));
        end
      end
    end
    if (Channels > 1) begin
      $display("%s: R on both channels in %0d cycles, AR in %0d, W ready differing in %0d", name,
               r_both_cycles, ar_both_cycles, w_split_cycles);
      if ((r_both_cycles == 0) || (ar_both_cycles == 0) || (w_split_cycles == 0)) begin
        fail($sformatf("%s channels never overlapped", name));
      end
    end
    check_stats(name);
    report(name, start_errors);
  endtask

  // held job completions (0 and 1) and reordered client responses (2 to 5)
  function automatic int unsigned event_count(int unsigned which);
    return (which < 2) ? job_held[which] : client_reordered[which-2];
  endfunction

  // wait for a count to rise, failing after a bound
  task automatic wait_rise(int unsigned which, int unsigned from, string what);
    int unsigned start;
    start = cycle;
    while ((event_count(which) == from) && (cycle - start < 3000)) @(negedge clk);
    if (event_count(which) == from) fail($sformatf("%s did not happen", what));
  endtask

  // DR-16: a younger job on one channel finishes at DRAM before an older one on the other
  task automatic done_order();
    int unsigned start_errors;
    start_errors = errors;
    need_two_channels("mem_done_order");
    for (int scatter_side = 0; scatter_side < 2; scatter_side++) begin
      for (int held = 0; held < 2; held++) begin
        for (int errs = 0; errs < 4; errs++) begin
          jg_xfer_req_t older;
          jg_xfer_req_t younger;
          int unsigned  base;
          int unsigned  held_before;
          int unsigned  done_before;
          int unsigned  errs_before;
          int unsigned  older_sector;
          int unsigned  younger_sector;
          base = scatter_side ? scatter_base : gather_base;
          bad_beat.delete();
          older_sector = pick_sector(base, held);
          sector_busy[older_sector] = 1'b1;
          younger_sector = pick_sector(base, 1 - held);
          sector_busy[younger_sector] = 1'b1;
          if (errs[0]) bad_beat[{jg_sector_t'(younger_sector), 2'($urandom_range(0, 3))}] = 1'b1;
          if (errs[1]) bad_beat[{jg_sector_t'(older_sector), 2'($urandom_range(0, 3))}] = 1'b1;
          older = make_xfer(base, 4);
          older.sector = {4{jg_sector_t'(older_sector)}};
          next_tag = (next_tag + 1) % (1 << TagIdxW);
          younger = make_xfer(base, 4);
          younger.sector = {4{jg_sector_t'(younger_sector)}};
          next_tag = (next_tag + 1) % (1 << TagIdxW);
          held_before = job_held[scatter_side];
          done_before = scatter_side ? scatters_done : gathers_done;
          errs_before = scatter_side ? scatter_errs_done : gather_errs_done;

          // the older job's response is held on its channel
          if (scatter_side) b_hold[held] = 1'b1;
          else r_hold[held] = 1'b1;
          if (scatter_side) begin
            issue_scatter(older, 1'b1);
            issue_scatter(younger, 1'b1);
          end else begin
            issue_gather(older, 1'b1);
            issue_gather(younger, 1'b1);
          end
          wait_rise(
              scatter_side, held_before, $sformatf(
              "mem_done_order %s younger job finishing first", scatter_side ? "scatter" : "gather"
              ));
          repeat (40) @(negedge clk);
          if ((scatter_side ? scatters_done : gathers_done) != done_before) begin
            fail($sformatf(
                 "mem_done_order %s done before the older job's response",
                 scatter_side ? "scatter" : "gather"
                 ));
          end
          b_hold[held] = 1'b0;
          r_hold[held] = 1'b0;
          drain();
          sector_busy.delete(older_sector);
          sector_busy.delete(younger_sector);
          if ((scatter_side ? scatter_errs_done : gather_errs_done) - errs_before != errs[0] + errs[1]) begin
            fail($sformatf(
                 "mem_done_order %s errors %0d, expected %0d",
                 scatter_side ? "scatter" : "gather",
                 (scatter_side ? scatter_errs_done : gather_errs_done) - errs_before,
                 errs[0] + errs[1]
                 ));
          end
        end
      end
    end
    bad_beat.delete();

    // random jobs with errors on both channels and responses held at random
    for (int c = 0; c < Channels; c++) begin
      for (int s = 0; s < RegionSectors; s += 5) begin
        if (chan_of_sector(gather_base + s) == c)
          bad_beat[{jg_sector_t'(gather_base+s), 2'(c+s%3)}] = 1'b1;
        if (chan_of_sector(scatter_base + s) == c)
          bad_beat[{jg_sector_t'(scatter_base+s), 2'(c+s%3)}] = 1'b1;
      end
    end
    job_held[0] = 0;
    job_held[1] = 0;
    holds_on = 1'b1;
    fork
      random_holds(1'b1, 1'b1, 1'b0);
      begin
        fork
          for (int i = 0; i < 150; i++) start_gather(gather_base, $urandom_range(1, 16), 1'b1);
          for (int i = 0; i < 150; i++) start_scatter(scatter_base, $urandom_range(1, 16), 1'b1);
        join
        holds_on = 1'b0;
      end
    join
    drain();
    bad_beat.delete();
    $display(
        "mem_done_order: %0d gather and %0d scatter completions held for an older job, %0d and %0d failed",
        job_held[0], job_held[1], gather_errs_done, scatter_errs_done);
    if ((job_held[0] == 0) || (job_held[1] == 0) || (gather_errs_done == 0) || (scatter_errs_done == 0)) begin
      fail("mem_done_order random phase held no completion or failed no job");
    end
    report("mem_done_order", start_errors);
  endtask

  // table and list responses in request order while the channels answer out of order
  task automatic client_order();
    int unsigned start_errors;
    start_errors = errors;
    need_two_channels("mem_client_order");
    for (int kind = 0; kind < 4; kind++) begin
      for (int held = 0; held < 2; held++) begin
        for (int errs = 0; errs < 4; errs++) begin
          bit          we;
          bit          lst;
          int unsigned target           [2];
          int unsigned q;
          int unsigned reordered_before;
          int unsigned taken_before;
          int unsigned b_before;
          we  = kind[0];
          lst = kind[1];
          q   = 2 * int'(lst) + int'(we);
          bad_beat.delete();

          // older on the held channel, younger on the other
          for (int i = 0; i < 2; i++) begin
            int unsigned chan;
            chan = (i == 0) ? held : 1 - held;
            if (lst) begin
              target[i] = pick_sector(lst_base, chan) - lst_base;
              if (errs[1-i])
                bad_beat[{jg_sector_t'(lst_base+target[i]), 2'($urandom_range(0, 3))}] = 1'b1;
            end else begin
              target[i] = (pick_sector(stt_base, chan) - stt_base) * 4 + $urandom_range(0, 3);
              if (errs[1-i]) bad_beat[beat_addr_t'(stt_base*4+target[i])] = 1'b1;
            end
          end
          if (we) b_hold[held] = 1'b1;
          else r_hold[held] = 1'b1;
          reordered_before = client_reordered[q];
          taken_before = lst ? lst_beats_taken : stt_beats_taken;
          b_before = lst ? lst_b_seen : stt_b_seen;
          for (int i = 0; i < 2; i++) begin
            if (lst) lst_op(we, target[i]);
            else stt_op(we, target[i]);
          end
          wait_rise(q + 2, reordered_before, $sformatf(
                    "mem_client_order %s %s answered out of order",
                    lst ? "list" : "table",
                    we ? "write" : "read"
                    ));
          repeat (40) @(negedge clk);
          if (!we && ((lst ? lst_beats_taken : stt_beats_taken) != taken_before)) begin
            fail("mem_client_order read data delivered before the older read's data");
          end
          if (we && ((lst ? lst_b_seen : stt_b_seen) != b_before)) begin
            fail("mem_client_order write response delivered before the older write's response");
          end
          b_hold[held] = 1'b0;
          r_hold[held] = 1'b0;
          drain();
        end
      end
    end
    bad_beat.delete();

    // random client traffic with errors on both channels and responses held at random
    for (int s = 0; s < RegionSectors; s += 3) begin
      bad_beat[{jg_sector_t'(stt_base+s), 2'(s%4)}] = 1'b1;
      if (s % 2 == 0) bad_beat[{jg_sector_t'(lst_base+s), 2'((s/2)%4)}] = 1'b1;
    end
    for (int q = 0; q < 4; q++) client_reordered[q] = 0;
    holds_on = 1'b1;
    fork
      random_holds(1'b1, 1'b1, 1'b0);
      begin
        fork
          for (int i = 0; i < 500; i++)
          stt_op($urandom_range(0, 1), $urandom_range(0, 4 * RegionSectors - 1));
          for (int i = 0; i < 150; i++)
          lst_op($urandom_range(0, 1), $urandom_range(0, RegionSectors - 1));
        join
        holds_on = 1'b0;
      end
    join
    drain();
    bad_beat.delete();
    $display(
        "mem_client_order: reordered table reads %0d, table writes %0d, list reads %0d, list writes %0d",
        client_reordered[0], client_reordered[1], client_reordered[2], client_reordered[3]);
    for (int q = 0; q < 4; q++) begin
      if (client_reordered[q] == 0)
        fail($sformatf("mem_client_order class %0d never reordered", q));
    end
    report("mem_client_order", start_errors);
  endtask

  // an error on one burst of a gather split across the channels fails that gather only
  task automatic split_error();
    int unsigned start_errors;
    int unsigned failing;
    int unsigned clean;
    int unsigned err_chan[2];
    start_errors = errors;
    need_two_channels("mem_split_error");
    failing = 0;
    clean = 0;
    err_chan = '{0, 0};
    bad_beat.delete();
    gather_errs_done = 0;
    for (int i = 0; i < 60; i++) begin
      jg_xfer_req_t x;
      int           k;
      x = make_split(gather_base, $urandom_range(5, 16), $urandom_range(0, 1), 1'b0);
      if (!xfer_split(x)) fail("mem_split_error job not split");

      // the failing burst's sector must be used by no gather in flight
      k = -1;
      if (i % 3 == 1) begin
        for (int t = 0; t < xfer_bursts(x); t++) begin
          bit used;
          used = 1'b0;
          foreach (gather_jobs[g]) begin
            for (int u = 0; u < xfer_bursts(gather_jobs[g].req); u++) begin
              used |= (gather_jobs[g].req.sector[u] == x.sector[t]);
            end
          end
          if (!used && (k < 0)) k = t;
        end
      end
      if (k >= 0) begin
        int unsigned n;
        n = int'(x.beats) - 4 * k;
        if (n > 4) n = 4;
        bad_beat[{x.sector[k], 2'($urandom_range(0, n-1))}] = 1'b1;
        err_chan[chan_of_sector(x.sector[k])]++;
        failing++;
      end else begin
        clean++;
      end
      issue_gather(x, 1'b1);
    end
    drain();
    sector_busy.delete();
    bad_beat.delete();
    $display(
        "mem_split_error: %0d failing and %0d clean split gathers, errors on channel 0 %0d, channel 1 %0d, %0d failed",
        failing, clean, err_chan[0], err_chan[1], gather_errs_done);
    if (gather_errs_done != failing) begin
      fail($sformatf("mem_split_error %0d gathers failed, expected %0d", gather_errs_done, failing
           ));
    end
    if ((err_chan[0] == 0) || (err_chan[1] == 0))
      fail("mem_split_error errors not on both channels");
    report("mem_split_error", start_errors);
  endtask

  // each channel in turn with its responses held and every class aimed at it
  task automatic limits();
    int unsigned start_errors;
    start_errors = errors;
    for (int h = 0; h < Channels; h++) begin
      max_reads_out[h] = 0;
      max_writes_out[h] = 0;
      r_hold[h] = 1'b1;
      b_hold[h] = 1'b1;
      fork
        for (int i = 0; i < 24; i++) begin
          jg_xfer_req_t x;
          x = make_placed(gather_base, 16, h, 1'b0, 1'b0);
          issue_gather(x, 1'b1);
        end
        for (int i = 0; i < 12; i++) begin
          jg_xfer_req_t x;
          x = make_placed(scatter_base, 16, h, 1'b0, 1'b1);
          issue_scatter(x, 1'b1);
        end
        for (int i = 0; i < 60; i++) begin
          stt_op(i % 2, (pick_sector(stt_base, h) - stt_base) * 4 + $urandom_range(0, 3));
        end
        for (int i = 0; i < 20; i++) lst_op(i % 2, pick_sector(lst_base, h) - lst_base);
        begin
          repeat (800) @(negedge clk);
          $display(
              "mem_limits: channel %0d held, %0d reads and %0d writes outstanding at most (limits %0d and %0d)",
              h, max_reads_out[h], max_writes_out[h], Cfg.DramRdMax, Cfg.DramWrMax);
          if ((max_reads_out[h] < Cfg.DramRdMax / 2) || (max_writes_out[h] < Cfg.DramWrMax / 2)) begin
            fail($sformatf("mem_limits channel %0d held too little traffic to test the limits", h));
          end
          r_hold[h] = 1'b0;
          b_hold[h] = 1'b0;
        end
      join
      drain();
    end
    check_stats("mem_limits");
    report("mem_limits", start_errors);
  endtask

  // no port of the unit takes or offers a transfer while reset is low
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
    (arvalid == '0) && (awvalid == '0) && (wvalid == '0) && (rready == '0) && (bready == '0) &&
    !stt_mr_valid && !stt_mb_valid && !lst_mr_valid && !lst_mb_valid && !gather_done_valid &&
    !sba_gw_valid && !scatter_done_valid && !sba_sr_valid && !err_valid &&
    !stt_mreq_ready && !stt_mw_ready && !lst_mreq_ready && !lst_mw_ready && !gather_ready &&
    !scatter_ready);

  // AXI valid and ready outputs and every valid and ready toward a client low
  task automatic check_quiet(string name);
    if ((arvalid != '0) || (awvalid != '0) || (wvalid != '0) || (rready != '0) || (bready != '0)) begin
      fail($sformatf("%s AXI handshake outputs active in reset", name));
    end
    if (stt_mr_valid || stt_mb_valid || lst_mr_valid || lst_mb_valid || gather_done_valid ||
        sba_gw_valid || scatter_done_valid || sba_sr_valid || err_valid) begin
      fail($sformatf(
           {
             "%s client valid outputs active in reset: table %b%b, list %b%b, ",
             "gather %b%b, scatter %b%b, error %b"
           },
           name,
           stt_mr_valid,
           stt_mb_valid,
           lst_mr_valid,
           lst_mb_valid,
           gather_done_valid,
           sba_gw_valid,
           scatter_done_valid,
           sba_sr_valid,
           err_valid
           ));
    end
    if (stt_mreq_ready || stt_mw_ready || lst_mreq_ready || lst_mw_ready || gather_ready ||
        scatter_ready) begin
      fail($sformatf(
           "%s client ready outputs active in reset: table %b%b, list %b%b, gather %b, scatter %b",
           name, stt_mreq_ready, stt_mw_ready, lst_mreq_ready, lst_mw_ready, gather_ready,
           scatter_ready));
    end
  endtask

  // every client port takes a transfer in the first cycle after reset
  task automatic check_first_cycle(string name);
    @(negedge clk);
    #1;
    if (!(stt_mreq_ready && stt_mw_ready && lst_mreq_ready && lst_mw_ready && gather_ready &&
          scatter_ready)) begin
      fail($sformatf(
           "%s client ready outputs low in the first cycle after reset: table %b%b, list %b%b, gather %b, scatter %b",
           name, stt_mreq_ready, stt_mw_ready, lst_mreq_ready, lst_mw_ready, gather_ready,
           scatter_ready));
    end
    if (!(stt_mreq_valid && lst_mreq_valid && gather_valid && scatter_valid)) begin
      fail($sformatf("%s requests not offered in the first cycle after reset", name));
    end
  endtask

  // a reset in the middle of traffic on every channel, then one more of each kind
  task automatic reset_traffic();
    int unsigned start_errors;
    int unsigned start;
    bit          busy_all;
    start_errors = errors;
    fork
      forever start_gather(gather_base, $urandom_range(5, 16), 1'b1);
      forever start_scatter(scatter_base, $urandom_range(5, 16), 1'b1);
      forever stt_op($urandom_range(0, 1), $urandom_range(0, 4 * RegionSectors - 1));
      forever lst_op($urandom_range(0, 1), $urandom_range(0, RegionSectors - 1));
      begin
        repeat ($urandom_range(150, 400)) @(negedge clk);
        start = cycle;
        do begin
          @(negedge clk);
          busy_all = 1'b1;
          for (int c = 0; c < Channels; c++)
          busy_all &= (reads_out[c] != 0) && (writes_out[c] != 0);
        end while (!busy_all && (cycle - start < 2000));
        if (!busy_all) fail("mem_reset_traffic channels not all busy before reset");
      end
    join_any
    disable fork;
    $display("mem_reset_traffic: reset at cycle %0d with%s", cycle, figures());

    // reset, with every handshake output low in each of its cycles
    rst_n = 1'b0;
    resets++;
    gather_valid   = 1'b0;
    scatter_valid  = 1'b0;
    stt_mreq_valid = 1'b0;
    lst_mreq_valid = 1'b0;
    stt_mw_valid   = 1'b0;
    lst_mw_valid   = 1'b0;
    begin
      jg_mwdata_t w;
      while (stt_wdata_mb.try_get(w));
      while (lst_wdata_mb.try_get(w));
    end
    gather_jobs.delete();
    scatter_jobs.delete();
    gather_order_q.delete();
    scatter_order_q.delete();
    job_dram_q[0].delete();
    job_dram_q[1].delete();
    for (int q = 0; q < 4; q++) client_order_q[q].delete();
    expect_burst.delete();
    sector_busy.delete();
    stt_expect_q.delete();
    lst_expect_q.delete();
    stt_err_q.delete();
    lst_err_q.delete();
    stt_berr_q.delete();
    lst_berr_q.delete();
    rd_inflight_sector.delete();
    wr_inflight_sector.delete();
    err_addr_expect.delete();
    // writes cut off by the reset leave DRAM as the model holds it
    ref_mem.delete();
    for (int i = 0; i < NumSubBlocks; i++) sb_busy[i] = 1'b0;
    #1 check_quiet("mem_reset_traffic");
    repeat (3) begin
      @(negedge clk);
      check_quiet("mem_reset_traffic");
    end
    for (int c = 0; c < MaxDramChannels; c++) begin
      stat_rd_beats[c] = 0;
      stat_wr_beats[c] = 0;
    end
    for (int c = 0; c < Channels; c++) begin
      r_beats_seen[c] = 0;
      w_beats_seen[c] = 0;
    end
    // released after an edge, so that the requests below meet the first edge out of reset
    @(posedge clk);
    #1 rst_n = 1'b1;

    // one of each kind from the first cycle after reset, jobs split over the channels
    fork
      check_first_cycle("mem_reset_traffic");
      begin
        jg_xfer_req_t x;
        x = make_split(gather_base, 9, 0, 1'b0);
        issue_gather(x, 1'b1);
      end
      begin
        jg_xfer_req_t x;
        x = make_split(scatter_base, 7, Channels - 1, 1'b1);
        issue_scatter(x, 1'b1);
      end
      begin
        stt_op(1'b0, 3);
        stt_op(1'b1, 4 * RegionSectors - 1);
      end
      begin
        lst_op(1'b1, 5);
        lst_op(1'b0, 6);
      end
    join
    drain();
    check_stats("mem_reset_traffic");
    report("mem_reset_traffic", start_errors);
  endtask

  // tests
  initial begin
    string       test_name;
    int unsigned start_errors;
    int unsigned clean_err_events;
    int unsigned region_high;

    errors                = 0;
    cycle                 = 0;
    last_progress         = 0;
    next_tag              = 0;
    resets                = 0;
    err_events            = 0;
    b_errs_sent           = 0;
    stt_b_seen            = 0;
    lst_b_seen            = 0;
    stt_beats_taken       = 0;
    lst_beats_taken       = 0;
    gathers_done          = 0;
    scatters_done         = 0;
    gather_errs_done      = 0;
    scatter_errs_done     = 0;
    r_both_cycles         = 0;
    ar_both_cycles        = 0;
    w_split_cycles        = 0;
    holds_on              = 1'b0;
    rst_n                 = 1'b1;
    stt_mreq_valid        = 1'b0;
    stt_mreq              = '0;
    lst_mreq_valid        = 1'b0;
    lst_mreq              = '0;
    gather_valid          = 1'b0;
    gather                = '0;
    scatter_valid         = 1'b0;
    scatter               = '0;
    for (int c = 0; c < Channels; c++) begin
      ar_hold[c] = 1'b0;
      aw_hold[c] = 1'b0;
      w_hold[c] = 1'b0;
      r_hold[c] = 1'b0;
      b_hold[c] = 1'b0;
      max_reads_out[c] = 0;
      max_writes_out[c] = 0;
      r_beats_seen[c] = 0;
      w_beats_seen[c] = 0;
    end
    for (int c = 0; c < MaxDramChannels; c++) begin
      stat_rd_beats[c] = 0;
      stat_wr_beats[c] = 0;
    end
    for (int q = 0; q < 4; q++) client_reordered[q] = 0;
    job_held[0] = 0;
    job_held[1] = 0;
    for (int i = 0; i < NumSubBlocks; i++) sb_busy[i] = 1'b0;
    for (int i = 0; i < 2 * NumSubBlocks; i++) sba[i] = random_data();
    probe_sector        = '1;
    probe_ar_cycle      = 0;
    probe_r_last_cycle  = 0;
    probe_aw_cycle      = 0;
    probe_aw_count      = 0;
    probe_w_taken_cycle = 0;

    // regions of 64 sectors under random upper address bits
    region_high         = $urandom_range(0, 16'hffff) << 12;
    stt_base            = region_high | 32'h100;
    lst_base            = region_high | 32'h200;
    gather_base         = region_high | 32'h300;
    scatter_base        = region_high | 32'h400;
    shared_base         = region_high | 32'h500;

    // the testbench's own map is one to one
    for (int i = 0; i < 1000; i++) begin
      addr_t a;
      a = {$urandom(), $urandom()};
      if (global_of(chan_of(a), local_of(a)) != a)
        fail($sformatf("tb_mem map of %h not inverted", a));
    end

    // reset is asserted with an edge, as at power-up, so the outputs are defined from then on
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_mem";
    case (test_name)
      "mem_write_loses": write_loses_same_sector();
      "mem_channels": mixed("mem_channels", 1200, 200, 300, 200, 1'b1);
      "mem_done_order": done_order();
      "mem_client_order": client_order();
      "mem_split_error": split_error();
      "mem_reset_traffic": reset_traffic();
      "mem_limits": limits();
      "tb_mem": begin
        mixed("mem_mixed", 600, 80, 150, 100, 1'b0);

        // gathers and scatters on the same sectors: the DRAM model checks the sector hazards
        start_errors = errors;
        fork
          for (int i = 0; i < 150; i++) start_gather(shared_base, $urandom_range(1, 16), 1'b0);
          for (int i = 0; i < 150; i++) start_scatter(shared_base, $urandom_range(1, 16), 1'b0);
        join
        drain();
        check_stats("mem_hazards");
        report("mem_hazards", start_errors);

        // failed beats flag their gather, scatter or table read, at a rate of each channel's own
        start_errors = errors;
        begin
          int unsigned rate[Channels];
          for (int c = 0; c < Channels; c++) rate[c] = $urandom_range(15, 50);
          for (int s = 0; s < RegionSectors; s++) begin
            if ($urandom_range(0, 99) < rate[chan_of_sector(gather_base+s)]) begin
              bad_beat[{jg_sector_t'(gather_base+s), 2'($urandom_range(0, 3))}] = 1'b1;
            end
            if ($urandom_range(0, 99) < rate[chan_of_sector(scatter_base+s)]) begin
              bad_beat[{jg_sector_t'(scatter_base+s), 2'($urandom_range(0, 3))}] = 1'b1;
            end
          end
        end
        bad_beat[beat_addr_t'(stt_base*4+5)] = 1'b1;
        bad_beat[beat_addr_t'(stt_base*4+7)] = 1'b1;
        clean_err_events = err_events;
        err_events = 0;
        b_errs_sent = 0;
        fork
          for (int i = 0; i < 60; i++) start_gather(gather_base, $urandom_range(1, 16), 1'b1);
          for (int i = 0; i < 60; i++) start_scatter(scatter_base, $urandom_range(1, 16), 1'b1);
          for (int i = 0; i < 30; i++) stt_op(i % 3 == 2, (i % 3 == 2) ? 7 : 5);
        join
        drain();
        if ((err_events == 0) || (last_err.code != ErrDramWrite)) begin
          fail($sformatf(
               "tb_mem %0d write errors reported, last code %0d", err_events, last_err.code));
        end
        bad_beat.delete();
        check_stats("mem_errors");
        report("mem_errors", start_errors);

        // exactly one error event per failed write response, and none before any failed
        start_errors = errors;
        if (clean_err_events != 0) begin
          fail($sformatf("tb_mem %0d errors reported with no failed response", clean_err_events));
        end
        if ((err_events != b_errs_sent) || (err_addr_expect.size() != 0)) begin
          fail($sformatf(
               "tb_mem %0d write errors for %0d failed write responses", err_events, b_errs_sent));
        end
        if (b_errs_sent == 0) fail("tb_mem no failed write response was sent");
        report("mem_error_count", start_errors);

        reset_traffic();
      end
      default: fail($sformatf("tb_mem unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("PASS tb_mem %s", test_name);
    end else begin
      $display("FAIL tb_mem %0d errors", errors);
      $fatal(1, "tb_mem failed");
    end
    $finish;
  end

endmodule
