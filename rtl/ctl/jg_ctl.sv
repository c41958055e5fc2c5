module jg_ctl
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned NumErrSrc = 5,
    parameter int unsigned NumClkEn = 7,
    parameter type mnt_t = jg_mnt_req_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // APB3
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic         [         11:0] paddr_i,
    input  logic         [         31:0] pwdata_i,
    output logic         [         31:0] prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    output logic                         irq_o,
    output jg_regs_t                     regs_o,
    // host tracker hold and drain
    output logic                         trk_hold_o,
    output logic                         claim_hold_o,
    input  logic                         trk_rd_idle_i,
    input  logic                         trk_wr_idle_i,
    input  logic                         gbuf_wr_held_i,
    input  logic         [   GbufIdxW:0] gbuf_dirty_count_i,
    // maintenance steps
    output logic                         gbuf_mnt_valid_o,
    input  logic                         gbuf_mnt_ready_i,
    output mnt_t                         gbuf_mnt_o,
    input  logic                         gbuf_mnt_done_i,
    output logic                         tag_mnt_valid_o,
    input  logic                         tag_mnt_ready_i,
    output mnt_t                         tag_mnt_o,
    input  logic                         tag_mnt_done_i,
    input  logic                         tag_mnt_err_i,
    output logic                         stt_mnt_valid_o,
    input  logic                         stt_mnt_ready_i,
    output mnt_t                         stt_mnt_o,
    input  logic                         stt_mnt_done_i,
    output logic                         sec_mnt_valid_o,
    input  logic                         sec_mnt_ready_i,
    output mnt_t                         sec_mnt_o,
    input  logic                         sec_mnt_done_i,
    output logic                         sba_pool_reset_o,
    // status
    input  logic         [    SectorW:0] free_count_i,
    input  logic         [    SectorW:0] claimed_i,
    input  logic         [    SectorW:0] available_i,
    input  logic         [         31:0] free_head_i,
    input  logic         [  SectorW-1:0] bump_i,
    input  logic                         sec_low_i,
    input  logic                         sec_crit_i,
    input  logic         [NumErrSrc-1:0] err_valid_i,
    input  jg_err_t                      err_i             [NumErrSrc],
    input  jg_stat_evt_t                 stat_i,
    input  logic         [ NumClkEn-1:0] clk_en_i,
    input  logic         [          5:0] busy_i
);

  localparam int unsigned WordAddrW = 10;
  localparam int unsigned NumStats = 12;
  localparam int unsigned StatIncW = 2;
  localparam int unsigned NumIrq = 4;
  localparam logic [31:0] BlockId = 32'h4A47_0001;
  localparam logic [15:0] GenPeriodReset = 16'd1024;
  localparam jg_sb_ptr_t SbaLowReset = 13'd64;

  // register word offsets
  localparam logic [WordAddrW-1:0] RegId = 10'h000;
  localparam logic [WordAddrW-1:0] RegCtrl = 10'h001;
  localparam logic [WordAddrW-1:0] RegStatus = 10'h002;
  localparam logic [WordAddrW-1:0] RegCmd = 10'h003;
  localparam logic [WordAddrW-1:0] RegRangeBase = 10'h004;
  localparam logic [WordAddrW-1:0] RegRangeCount = 10'h005;
  localparam logic [WordAddrW-1:0] RegSttBase = 10'h006;
  localparam logic [WordAddrW-1:0] RegDataFirst = 10'h007;
  localparam logic [WordAddrW-1:0] RegDataLast = 10'h008;
  localparam logic [WordAddrW-1:0] RegWmLow = 10'h009;
  localparam logic [WordAddrW-1:0] RegWmCrit = 10'h00A;
  localparam logic [WordAddrW-1:0] RegGenPeriod = 10'h00B;
  localparam logic [WordAddrW-1:0] RegSbaLow = 10'h00C;
  localparam logic [WordAddrW-1:0] RegIrqStatus = 10'h010;
  localparam logic [WordAddrW-1:0] RegIrqEnable = 10'h011;
  localparam logic [WordAddrW-1:0] RegErrStatus = 10'h012;
  localparam logic [WordAddrW-1:0] RegErrAddrLo = 10'h013;
  localparam logic [WordAddrW-1:0] RegErrAddrHi = 10'h014;
  localparam logic [WordAddrW-1:0] RegFreeCount = 10'h018;
  localparam logic [WordAddrW-1:0] RegClaimed = 10'h019;
  localparam logic [WordAddrW-1:0] RegAvailable = 10'h01A;
  localparam logic [WordAddrW-1:0] RegDirtyEntries = 10'h01B;
  localparam logic [WordAddrW-1:0] RegClkStatus = 10'h01C;
  localparam logic [WordAddrW-1:0] RegFreeHead = 10'h01D;
  localparam logic [WordAddrW-1:0] RegBump = 10'h01E;
  localparam logic [WordAddrW-1:0] RegStatFirst = 10'h020;
  localparam logic [WordAddrW-1:0] RegStatClear = 10'h03F;

  // interrupt bits
  localparam int unsigned IrqLow = 0;
  localparam int unsigned IrqCrit = 1;
  localparam int unsigned IrqErr = 2;
  localparam int unsigned IrqMntDone = 3;

  // statistics counters in register order
  localparam int unsigned StatHostReads = 0;
  localparam int unsigned StatHostWrites = 1;
  localparam int unsigned StatGbufHits = 2;
  localparam int unsigned StatTagHits = 3;
  localparam int unsigned StatTagMisses = 4;
  localparam int unsigned StatSttMisses = 5;
  localparam int unsigned StatDramRdBeats = 6;
  localparam int unsigned StatDramWrBeats = 7;
  localparam int unsigned StatWritebacks = 8;
  localparam int unsigned StatEvictions = 9;
  localparam int unsigned StatDram1RdBeats = 10;
  localparam int unsigned StatDram1WrBeats = 11;

  // APB access phases
  logic                 run_q;
  logic                 setup;
  logic                 access;
  logic                 write;
  logic [WordAddrW-1:0] word;
  logic                 aligned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign setup   = psel_i && !penable_i;
  assign access  = psel_i && penable_i && run_q;
  assign word    = paddr_i[11:2];
  assign aligned = paddr_i[1:0] == 2'b00;
  assign write   = access && pwrite_i;

  // register state
  logic                          enable_q;
  logic                          cg_force_q;
  logic         [  GranuleW-1:0] range_base_q;
  logic         [   SectorW-1:0] range_count_q;
  logic         [           4:0] stt_base_q;
  jg_sector_t                    data_first_q;
  jg_sector_t                    data_last_q;
  jg_sector_t                    wm_low_q;
  jg_sector_t                    wm_crit_q;
  logic         [          15:0] gen_period_q;
  jg_sb_ptr_t                    sba_low_q;
  logic         [    NumIrq-1:0] irq_status_q;
  logic         [    NumIrq-1:0] irq_enable_q;
  jg_err_code_e                  err_code_q;
  logic                          err_more_q;
  logic         [   DramAddrW:0] err_addr_q;
  logic         [StatCountW-1:0] stat_q        [NumStats];
  logic         [  StatIncW-1:0] stat_inc_q    [NumStats];
  logic                          stat_clear_q;
  jg_mnt_cmd_e                   cmd_q;
  logic                          mnt_err_q;
  logic                          mnt_done;
  logic                          sec_low_q;

  logic                          busy;
  logic                          mapped;
  logic                          cmd_refused;
  logic                          idle;

  assign idle = trk_rd_idle_i && trk_wr_idle_i && !busy && (busy_i == '0);

  always_comb begin
    mapped = 1'b0;
    if (aligned) begin
      case (word)
        RegId, RegCtrl, RegStatus, RegCmd, RegRangeBase, RegRangeCount, RegSttBase,
        RegDataFirst, RegDataLast, RegWmLow, RegWmCrit, RegGenPeriod, RegSbaLow,
        RegIrqStatus, RegIrqEnable, RegErrStatus, RegErrAddrLo, RegErrAddrHi,
        RegFreeCount, RegClaimed, RegAvailable, RegDirtyEntries, RegClkStatus,
        RegFreeHead, RegBump, RegStatClear: begin
          mapped = 1'b1;
        end
        default: begin
          mapped = (word >= RegStatFirst) && (word < RegStatFirst + WordAddrW'(NumStats));
        end
      endcase
    end
  end

  assign cmd_refused = pwrite_i && (word == RegCmd) && busy;

  // clock enables by engine
  logic [3:0] clk_dcmp;
  logic [1:0] clk_cmp;
  logic       clk_gen;

  always_comb begin
    clk_dcmp                  = '0;
    clk_cmp                   = '0;
    clk_dcmp[Cfg.NumDcmp-1:0] = clk_en_i[Cfg.NumDcmp-1:0];
    clk_cmp[Cfg.NumCmp-1:0]   = clk_en_i[Cfg.NumDcmp+:Cfg.NumCmp];
    clk_gen                   = clk_en_i[Cfg.NumDcmp+Cfg.NumCmp];
  end

  // read data, decoded in the setup phase
  logic [31:0] rdata;
  logic [31:0] rdata_q;
  logic        unmapped_q;

  always_comb begin
    rdata = '0;
    case (word)
      RegId:           rdata = BlockId;
      RegCtrl:         rdata = {30'd0, cg_force_q, enable_q};
      RegStatus:       rdata = {29'd0, mnt_err_q, idle, busy};
      RegCmd:          rdata = {29'd0, cmd_q};
      RegRangeBase:    rdata = 32'(range_base_q);
      RegRangeCount:   rdata = 32'(range_count_q);
      RegSttBase:      rdata = 32'(stt_base_q);
      RegDataFirst:    rdata = 32'(data_first_q);
      RegDataLast:     rdata = 32'(data_last_q);
      RegWmLow:        rdata = 32'(wm_low_q);
      RegWmCrit:       rdata = 32'(wm_crit_q);
      RegGenPeriod:    rdata = 32'(gen_period_q);
      RegSbaLow:       rdata = 32'(sba_low_q);
      RegIrqStatus:    rdata = 32'(irq_status_q);
      RegIrqEnable:    rdata = 32'(irq_enable_q);
      RegErrStatus:    rdata = {err_more_q, 27'd0, err_code_q};
      RegErrAddrLo:    rdata = err_addr_q[31:0];
      RegErrAddrHi:    rdata = 32'(err_addr_q[DramAddrW:32]);
      RegFreeCount:    rdata = 32'(free_count_i);
      RegClaimed:      rdata = 32'(claimed_i);
      RegAvailable:    rdata = 32'(available_i);
      RegDirtyEntries: rdata = 32'(gbuf_dirty_count_i);
      RegClkStatus:    rdata = {25'd0, clk_gen, clk_cmp, clk_dcmp};
      RegFreeHead:     rdata = free_head_i;
      RegBump:         rdata = 32'(bump_i);
      default: begin
        for (int i = 0; i < NumStats; i++) begin
          if ((word == RegStatFirst + WordAddrW'(i)) && !stat_clear_q) begin
            rdata = stat_q[i];
          end
        end
      end
    endcase
    if (!mapped) begin
      rdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q    <= '0;
      unmapped_q <= 1'b0;
    end else if (setup) begin
      rdata_q    <= pwrite_i ? '0 : rdata;
      unmapped_q <= !mapped;
    end
  end

  assign pready_o  = run_q;
  assign prdata_o  = rdata_q;
  assign pslverr_o = access && (unmapped_q || cmd_refused);

  // writes
  logic        write_ok;
  logic        cmd_start;
  jg_mnt_cmd_e cmd_new;

  assign write_ok = write && !unmapped_q && !cmd_refused;
  assign cmd_new = jg_mnt_cmd_e'(pwdata_i[2:0]);
  assign cmd_start   = write_ok && (word == RegCmd) && (cmd_new inside {MntFlush, MntInvalidate,
      MntZero, MntFormat});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      cg_force_q    <= 1'b0;
      range_base_q  <= '0;
      range_count_q <= '0;
      stt_base_q    <= '0;
      data_first_q  <= '0;
      data_last_q   <= '0;
      wm_low_q      <= '0;
      wm_crit_q     <= '0;
      gen_period_q  <= GenPeriodReset;
      sba_low_q     <= SbaLowReset;
      irq_enable_q  <= '0;
    end else if (write_ok) begin
      case (word)
        RegCtrl: begin
          enable_q   <= pwdata_i[0];
          cg_force_q <= pwdata_i[1];
        end
        RegRangeBase:  range_base_q <= pwdata_i[GranuleW-1:0];
        RegRangeCount: range_count_q <= pwdata_i[SectorW-1:0];
        RegSttBase:    stt_base_q <= pwdata_i[4:0];
        RegDataFirst:  data_first_q <= pwdata_i[SectorW-1:0];
        RegDataLast:   data_last_q <= pwdata_i[SectorW-1:0];
        RegWmLow:      wm_low_q <= pwdata_i[SectorW-1:0];
        RegWmCrit:     wm_crit_q <= pwdata_i[SectorW-1:0];
        RegGenPeriod:  gen_period_q <= pwdata_i[15:0];
        RegSbaLow:     sba_low_q <= pwdata_i[SbPtrW-1:0];
        RegIrqEnable:  irq_enable_q <= pwdata_i[NumIrq-1:0];
        default:       ;
      endcase
    end
  end

  always_comb begin
    regs_o            = '0;
    regs_o.enable     = enable_q;
    regs_o.cg_force   = cg_force_q;
    regs_o.stt_base   = stt_base_q;
    regs_o.data_first = data_first_q;
    regs_o.data_last  = data_last_q;
    regs_o.wm_low     = wm_low_q;
    regs_o.wm_crit    = wm_crit_q;
    regs_o.gen_period = gen_period_q;
    regs_o.sba_low    = sba_low_q;
  end

  // maintenance sequencer
  jg_ctl_mnt #(
      .mnt_t(mnt_t)
  ) u_mnt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(cmd_start),
      .cmd_i(cmd_new),
      .range_base_i(range_base_q),
      .range_count_i(range_count_q),
      .busy_o(busy),
      .done_o(mnt_done),
      .cmd_o(cmd_q),
      .mnt_err_o(mnt_err_q),
      .trk_hold_o(trk_hold_o),
      .claim_hold_o(claim_hold_o),
      .trk_rd_idle_i(trk_rd_idle_i),
      .trk_wr_idle_i(trk_wr_idle_i),
      .gbuf_wr_held_i(gbuf_wr_held_i),
      .gbuf_mnt_valid_o(gbuf_mnt_valid_o),
      .gbuf_mnt_ready_i(gbuf_mnt_ready_i),
      .gbuf_mnt_o(gbuf_mnt_o),
      .gbuf_mnt_done_i(gbuf_mnt_done_i),
      .tag_mnt_valid_o(tag_mnt_valid_o),
      .tag_mnt_ready_i(tag_mnt_ready_i),
      .tag_mnt_o(tag_mnt_o),
      .tag_mnt_done_i(tag_mnt_done_i),
      .tag_mnt_err_i(tag_mnt_err_i),
      .stt_mnt_valid_o(stt_mnt_valid_o),
      .stt_mnt_ready_i(stt_mnt_ready_i),
      .stt_mnt_o(stt_mnt_o),
      .stt_mnt_done_i(stt_mnt_done_i),
      .sec_mnt_valid_o(sec_mnt_valid_o),
      .sec_mnt_ready_i(sec_mnt_ready_i),
      .sec_mnt_o(sec_mnt_o),
      .sec_mnt_done_i(sec_mnt_done_i),
      .sba_pool_reset_o(sba_pool_reset_o)
  );

  // error capture, a new error in the cycle of a clear is kept
  logic    err_any;
  logic    err_many;
  jg_err_t err_first;
  logic    err_clear;

  always_comb begin
    err_first = '0;
    for (int i = NumErrSrc - 1; i >= 0; i--) begin
      if (err_valid_i[i]) begin
        err_first = err_i[i];
      end
    end
  end

  assign err_any   = |err_valid_i;
  assign err_many  = !$onehot0(err_valid_i);
  assign err_clear = write_ok && (word == RegErrStatus) && (pwdata_i[31] || (pwdata_i[3:0] != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_code_q <= ErrNone;
      err_more_q <= 1'b0;
      err_addr_q <= '0;
    end else begin
      if (err_clear) begin
        err_code_q <= ErrNone;
        err_more_q <= 1'b0;
      end
      if (err_any) begin
        if ((err_code_q == ErrNone) || err_clear) begin
          err_code_q <= err_first.code;
          err_addr_q <= err_first.addr;
          err_more_q <= err_many;
        end else begin
          err_more_q <= 1'b1;
        end
      end
    end
  end

  // interrupts
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;

  always_comb begin
    irq_set             = '0;
    irq_set[IrqLow]     = sec_low_i && !sec_low_q;
    irq_set[IrqCrit]    = sec_crit_i;
    irq_set[IrqErr]     = err_any;
    irq_set[IrqMntDone] = mnt_done;
    irq_clear           = (write_ok && (word == RegIrqStatus)) ? pwdata_i[NumIrq-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      sec_low_q    <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      sec_low_q    <= sec_low_i;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // statistics
  logic [MaxDramChannels-1:0] rd_beat;
  logic [MaxDramChannels-1:0] wr_beat;
  logic [       StatIncW-1:0] stat_inc   [NumStats];
  logic                       stat_clear;

  // only the channels of the build count
  always_comb begin
    rd_beat                       = '0;
    wr_beat                       = '0;
    rd_beat[Cfg.DramChannels-1:0] = stat_i.dram_rd_beat[Cfg.DramChannels-1:0];
    wr_beat[Cfg.DramChannels-1:0] = stat_i.dram_wr_beat[Cfg.DramChannels-1:0];
  end

  assign stat_inc[StatHostReads]    = StatIncW'(stat_i.host_rd);
  assign stat_inc[StatHostWrites]   = StatIncW'(stat_i.host_wr);
  assign stat_inc[StatGbufHits]     = StatIncW'(stat_i.gbuf_hit);
  assign stat_inc[StatTagHits]      = StatIncW'(stat_i.tag_hit);
  assign stat_inc[StatTagMisses]    = StatIncW'(stat_i.tag_miss);
  assign stat_inc[StatSttMisses]    = StatIncW'(stat_i.stt_miss);
  assign stat_inc[StatDramRdBeats]  = StatIncW'($countones(rd_beat));
  assign stat_inc[StatDramWrBeats]  = StatIncW'($countones(wr_beat));
  assign stat_inc[StatWritebacks]   = StatIncW'(stat_i.writeback);
  assign stat_inc[StatEvictions]    = StatIncW'(stat_i.eviction);
  assign stat_inc[StatDram1RdBeats] = StatIncW'(rd_beat[1]);
  assign stat_inc[StatDram1WrBeats] = StatIncW'(wr_beat[1]);
  assign stat_clear                 = write_ok && (word == RegStatClear) && pwdata_i[0];

  // Increments and the clear are registered first, so each counter adds from flops alone. A read
  // in the cycle after a clear already returns zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_clear_q <= 1'b0;
    end else begin
      stat_clear_q <= stat_clear;
    end
  end

  for (genvar i = 0; i < NumStats; i++) begin : g_stat
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stat_inc_q[i] <= '0;
      end else begin
        stat_inc_q[i] <= stat_inc[i];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stat_q[i] <= '0;
      end else if (stat_clear_q) begin
        stat_q[i] <= '0;
      end else if (stat_inc_q[i] != '0) begin
        stat_q[i] <= stat_q[i] + StatCountW'(stat_inc_q[i]);
      end
    end
  end

  // write data above the widest field, beats of a channel that the build lacks
  logic unused_inputs;
  assign unused_inputs = ^{pwdata_i[30:SectorW], stat_i.dram_rd_beat, stat_i.dram_wr_beat};

`ifndef SYNTHESIS
  // the assertions sample the reset through disable iff, which is not a logic path
  /* verilator lint_off SYNCASYNCNET */
  a_clk_en_width :
  assert property (@(posedge clk_i) NumClkEn == Cfg.NumDcmp + Cfg.NumCmp + 1);
  a_err_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_any |-> err_first.code != ErrNone);
  a_dram_channels :
  assert property (@(posedge clk_i) Cfg.DramChannels inside {[1 : MaxDramChannels]});

  // statistics cover points
  cp_stat_two_rd_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stat_inc_q[StatDramRdBeats] == 2'd2);
  cp_stat_two_wr_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stat_inc_q[StatDramWrBeats] == 2'd2);

  // interrupt cover points
  cp_irq_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set[IrqLow]);
  cp_irq_crit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set[IrqCrit]);
  cp_irq_err_more :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_any && err_many);
  cp_irq_mnt_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set[IrqMntDone]);
  cp_irq_set_and_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (irq_set & irq_clear) != '0);
  cp_irq_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(irq_o));
  cp_cmd_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && cmd_refused);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
