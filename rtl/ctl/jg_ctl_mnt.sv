module jg_ctl_mnt
  import jg_pkg::*;
#(
    parameter type mnt_t = jg_mnt_req_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // command from the register file
    input  logic                       start_i,
    input  jg_mnt_cmd_e                cmd_i,
    input  logic        [GranuleW-1:0] range_base_i,
    input  logic        [ SectorW-1:0] range_count_i,
    output logic                       busy_o,
    output logic                       done_o,
    output jg_mnt_cmd_e                cmd_o,
    output logic                       mnt_err_o,
    // host tracker hold and drain
    output logic                       trk_hold_o,
    output logic                       claim_hold_o,
    input  logic                       trk_rd_idle_i,
    input  logic                       trk_wr_idle_i,
    input  logic                       gbuf_wr_held_i,
    // unit steps
    output logic                       gbuf_mnt_valid_o,
    input  logic                       gbuf_mnt_ready_i,
    output mnt_t                       gbuf_mnt_o,
    input  logic                       gbuf_mnt_done_i,
    output logic                       tag_mnt_valid_o,
    input  logic                       tag_mnt_ready_i,
    output mnt_t                       tag_mnt_o,
    input  logic                       tag_mnt_done_i,
    input  logic                       tag_mnt_err_i,
    output logic                       stt_mnt_valid_o,
    input  logic                       stt_mnt_ready_i,
    output mnt_t                       stt_mnt_o,
    input  logic                       stt_mnt_done_i,
    output logic                       sec_mnt_valid_o,
    input  logic                       sec_mnt_ready_i,
    output mnt_t                       sec_mnt_o,
    input  logic                       sec_mnt_done_i,
    output logic                       sba_pool_reset_o
);

  localparam int unsigned NumUnits = 4;
  localparam int unsigned Gbuf = 0;
  localparam int unsigned Tag = 1;
  localparam int unsigned Stt = 2;
  localparam int unsigned Sec = 3;
  localparam int unsigned RemainLowW = 8;
  localparam int unsigned RemainHighW = SectorW - RemainLowW;

  typedef enum logic [3:0] {
    StIdle,
    StDrain,
    StGbufFlush,
    StTagFlush,
    StSttFlush,
    StSecSpill,
    StGbufDrop,
    StTagDrop,
    StSbaReset,
    StSttDrop,
    StSecDrop,
    StGbufZero,
    StTagZero,
    StGbufRezero,
    StSttZero,
    StDone
  } step_e;

  step_e                         step_q;
  logic                          sent_q;
  jg_mnt_cmd_e                   cmd_q;
  logic                          hold_q;
  logic                          claim_hold_q;
  logic                          mnt_err_q;
  jg_granule_t                   item_q;
  logic        [    SectorW-1:0] remain_q;
  // The low byte of the count takes the decrement, and its borrow loads the high part from a
  // register that holds it minus one. That register follows the high part one cycle later,
  // which is soon enough because items end at least three cycles apart.
  logic        [ RemainLowW-1:0] remain_low_q;
  logic        [RemainHighW-1:0] remain_high_q;
  logic        [RemainHighW-1:0] remain_high_m1_q;
  // The last-item flag is kept beside the count, so the step decision reads a flop
  // instead of comparing the whole count.
  logic                          last_item_q;
  logic        [    SectorW-1:0] line_count_q;
  logic        [   NumUnits-1:0] unit_q;
  logic        [   NumUnits-1:0] valid_q;
  logic        [   NumUnits-1:0] done_q;
  mnt_t                          mnt_q;
  logic                          pool_reset_q;

  logic                          range_empty;
  logic        [   NumUnits-1:0] ready;
  logic                          step_fire;
  logic                          drain_end;
  logic                          unit_end;
  logic                          item_end;
  logic                          step_end;
  step_e                         step_next;

  assign range_empty = range_count_i == '0;
  assign remain_q = {remain_high_q, remain_low_q};
  assign ready = {sec_mnt_ready_i, stt_mnt_ready_i, tag_mnt_ready_i, gbuf_mnt_ready_i};

  // Unit dones are registered, so a done in the handshake cycle ends the step one cycle later,
  // when sent_q is already set. The granule and count updates then start from flops alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= {sec_mnt_done_i, stt_mnt_done_i, tag_mnt_done_i, gbuf_mnt_done_i};
    end
  end

  // table lines covered by the range, rounded out to whole lines of four granules
  logic [SectorW:0] line_span;
  assign line_span = {1'b0, range_count_i} + (SectorW + 1)'(range_base_i[1:0]) + (SectorW + 1)'(3);

  // line count and its last-item flag
  logic line_count_one_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_count_q     <= '0;
      line_count_one_q <= 1'b0;
    end else begin
      line_count_q     <= SectorW'(line_span[SectorW:2]);
      line_count_one_q <= line_span[SectorW:2] == (SectorW - 1)'(1);
    end
  end

  // step ends
  assign step_fire = (valid_q & ready) != '0;
  assign drain_end = (step_q == StDrain) && trk_rd_idle_i && (trk_wr_idle_i || gbuf_wr_held_i);
  assign unit_end  = sent_q && ((unit_q & done_q) != '0);
  assign item_end  = unit_end && ((step_q == StGbufRezero) || (step_q == StSttZero));
  assign step_end  = drain_end || unit_end || (step_q == StSbaReset) || (step_q == StDone);

  // A tag that the flush gave up on still holds the only copy of its data, so INVALIDATE then
  // keeps the whole compressed cache and its sub-block pool rather than drop that tag.
  always_comb begin
    step_next = StIdle;
    case (step_q)
      StDrain:      step_next = (cmd_q == MntFormat) ? StGbufDrop : StGbufFlush;
      StGbufFlush:  step_next = StTagFlush;
      StTagFlush:   step_next = StSttFlush;
      StSttFlush:   step_next = StSecSpill;
      StSecSpill:   step_next = (cmd_q == MntInvalidate) ? StGbufDrop : StDone;
      StGbufDrop:   step_next = (mnt_err_q && (cmd_q == MntInvalidate)) ? StSttDrop : StTagDrop;
      StTagDrop:    step_next = StSbaReset;
      StSbaReset:   step_next = StSttDrop;
      StSttDrop:    step_next = (cmd_q == MntFormat) ? StSecDrop : StDone;
      StSecDrop:    step_next = StSttZero;
      StGbufZero:   step_next = StTagZero;
      StTagZero:    step_next = StGbufRezero;
      StGbufRezero: step_next = last_item_q ? StDone : StGbufZero;
      StSttZero:    step_next = last_item_q ? StDone : StSttZero;
      default:      step_next = StIdle;
    endcase
  end

  // next state
  step_e                     step_d;
  logic                      sent_d;
  jg_mnt_cmd_e               cmd_d;
  logic                      hold_d;
  logic                      claim_hold_d;
  jg_granule_t               item_d;
  logic        [SectorW-1:0] remain_d;
  logic                      last_item_d;

  always_comb begin
    step_d       = step_q;
    sent_d       = sent_q;
    cmd_d        = cmd_q;
    hold_d       = hold_q;
    claim_hold_d = claim_hold_q;
    item_d       = item_q;
    remain_d     = remain_q;
    last_item_d  = last_item_q;
    if (start_i) begin
      cmd_d  = cmd_i;
      sent_d = 1'b0;
      hold_d = (cmd_i == MntInvalidate) || ((cmd_i == MntFormat) && !range_empty);
      case (cmd_i)
        MntFlush:      step_d = StGbufFlush;
        MntInvalidate: step_d = StDrain;
        MntZero:       step_d = range_empty ? StDone : StGbufZero;
        default:       step_d = range_empty ? StDone : StDrain;
      endcase
      if (cmd_i == MntFormat) begin
        item_d      = {range_base_i[GranuleW-1:2], 2'b00};
        remain_d    = line_count_q;
        last_item_d = line_count_one_q;
      end else begin
        item_d      = range_base_i;
        remain_d    = range_count_i;
        last_item_d = range_count_i == SectorW'(1);
      end
    end else begin
      if (step_fire) begin
        sent_d = 1'b1;
      end
      if (step_end) begin
        step_d = step_next;
        sent_d = 1'b0;
      end
      if (item_end) begin
        item_d = item_q + ((step_q == StSttZero) ? GranuleW'(4) : GranuleW'(1));
        remain_d = {
          (remain_low_q == '0) ? remain_high_m1_q : remain_high_q, remain_low_q - RemainLowW'(1)
        };
        last_item_d = remain_q == SectorW'(2);
      end
      if (drain_end) begin
        claim_hold_d = 1'b1;
      end
      if (step_q == StDone) begin
        cmd_d        = MntNone;
        hold_d       = 1'b0;
        claim_hold_d = 1'b0;
      end
    end
  end

  // unit request of the next step
  logic unit_gbuf;
  logic unit_tag;
  logic unit_stt;
  logic unit_sec;
  jg_unit_op_e unit_op;
  jg_granule_t unit_granule;

  always_comb begin
    unit_gbuf    = 1'b0;
    unit_tag     = 1'b0;
    unit_stt     = 1'b0;
    unit_sec     = 1'b0;
    unit_op      = UnitFlush;
    unit_granule = '0;
    case (step_d)
      StGbufFlush: unit_gbuf = 1'b1;
      StTagFlush:  unit_tag = 1'b1;
      StSttFlush:  unit_stt = 1'b1;
      StSecSpill: begin
        unit_sec = 1'b1;
        unit_op  = UnitSpill;
      end
      StGbufDrop: begin
        unit_gbuf = 1'b1;
        unit_op   = UnitDrop;
      end
      StTagDrop: begin
        unit_tag = 1'b1;
        unit_op  = UnitDrop;
      end
      StSttDrop: begin
        unit_stt = 1'b1;
        unit_op  = UnitDrop;
      end
      StSecDrop: begin
        unit_sec = 1'b1;
        unit_op  = UnitDrop;
      end
      StGbufZero: begin
        unit_gbuf    = 1'b1;
        unit_op      = UnitZero;
        unit_granule = item_d;
      end
      StTagZero: begin
        unit_tag     = 1'b1;
        unit_op      = UnitZero;
        unit_granule = item_d;
      end
      StGbufRezero: begin
        unit_gbuf    = 1'b1;
        unit_op      = UnitZero;
        unit_granule = item_d;
      end
      StSttZero: begin
        unit_stt     = 1'b1;
        unit_op      = UnitZero;
        unit_granule = item_d;
      end
      default:     ;
    endcase
  end

  mnt_t mnt_d;

  always_comb begin
    mnt_d         = '0;
    mnt_d.op      = unit_op;
    mnt_d.granule = unit_granule;
  end

  // state and registered unit outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q           <= StIdle;
      sent_q           <= 1'b0;
      cmd_q            <= MntNone;
      hold_q           <= 1'b0;
      claim_hold_q     <= 1'b0;
      mnt_err_q        <= 1'b0;
      item_q           <= '0;
      remain_low_q     <= '0;
      remain_high_q    <= '0;
      remain_high_m1_q <= '0;
      last_item_q      <= 1'b0;
      unit_q           <= '0;
      valid_q          <= '0;
      mnt_q            <= '0;
      pool_reset_q     <= 1'b0;
    end else begin
      step_q           <= step_d;
      sent_q           <= sent_d;
      cmd_q            <= cmd_d;
      hold_q           <= hold_d;
      claim_hold_q     <= claim_hold_d;
      item_q           <= item_d;
      remain_low_q     <= remain_d[RemainLowW-1:0];
      remain_high_q    <= remain_d[SectorW-1:RemainLowW];
      remain_high_m1_q <= remain_high_q - RemainHighW'(1);
      last_item_q      <= last_item_d;
      unit_q           <= {unit_sec, unit_stt, unit_tag, unit_gbuf};
      valid_q          <= sent_d ? '0 : {unit_sec, unit_stt, unit_tag, unit_gbuf};
      mnt_q            <= mnt_d;
      pool_reset_q     <= step_d == StSbaReset;
      if (start_i) begin
        mnt_err_q <= 1'b0;
      end else if (tag_mnt_err_i && (step_q != StIdle)) begin
        mnt_err_q <= 1'b1;
      end
    end
  end

  assign gbuf_mnt_valid_o = valid_q[Gbuf];
  assign tag_mnt_valid_o  = valid_q[Tag];
  assign stt_mnt_valid_o  = valid_q[Stt];
  assign sec_mnt_valid_o  = valid_q[Sec];
  assign gbuf_mnt_o       = mnt_q;
  assign tag_mnt_o        = mnt_q;
  assign stt_mnt_o        = mnt_q;
  assign sec_mnt_o        = mnt_q;
  assign sba_pool_reset_o = pool_reset_q;

  // A write held on sectors at the end of the drain must stay held until the command ends,
  // because the flush frees sectors and the drop would discard the write once it is taken.
  // The tracker also parks the reads ordered behind it for as long.
  assign trk_hold_o       = hold_q;
  assign claim_hold_o     = claim_hold_q;

  assign busy_o           = step_q != StIdle;
  assign done_o           = step_q == StDone;
  assign cmd_o            = cmd_q;
  assign mnt_err_o        = mnt_err_q;

  // rounding bits of the line count
  logic unused_span;
  assign unused_span = ^line_span[1:0];

`ifndef SYNTHESIS
  // the assertions sample the reset through disable iff, which is not a logic path
  /* verilator lint_off SYNCASYNCNET */
  a_one_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(valid_q));
  a_valid_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & ~unit_q) == '0);
  for (genvar u = 0; u < NumUnits; u++) begin : g_unit_assert
    a_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[u] && !ready[u] |=> valid_q[u] && $stable(
        mnt_q
    ));
  end
  a_gbuf_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gbuf_mnt_done_i |-> unit_q[Gbuf] && (sent_q || step_fire));
  a_tag_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_mnt_done_i |-> unit_q[Tag] && (sent_q || step_fire));
  a_stt_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stt_mnt_done_i |-> unit_q[Stt] && (sent_q || step_fire));
  a_sec_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sec_mnt_done_i |-> unit_q[Sec] && (sent_q || step_fire));
  a_hold_commands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_q |-> (cmd_q == MntInvalidate) || (cmd_q == MntFormat));
  a_claim_hold_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_hold_q |-> hold_q);
  a_pool_reset_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_reset_q |=> !pool_reset_q);
  a_remain_high_m1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_end |-> remain_high_m1_q == remain_high_q - RemainHighW'(1));
  a_remain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_q inside {StGbufZero, StTagZero, StGbufRezero, StSttZero}) |-> remain_q != '0);
  a_last_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_item_q == (remain_q == SectorW'(1)));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> step_q == StIdle);

  // maintenance cover points
  cp_cmd_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && (cmd_i == MntFlush));
  cp_cmd_invalidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && (cmd_i == MntInvalidate));
  cp_cmd_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && (cmd_i == MntZero));
  cp_cmd_format :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && (cmd_i == MntFormat));
  cp_cmd_empty_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && (cmd_i inside {MntZero, MntFormat}) && range_empty);
  cp_drain_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (step_q == StDrain) && !drain_end);
  cp_drain_held_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    drain_end && !trk_wr_idle_i && gbuf_wr_held_i);
  cp_done_in_handshake :
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_fire && (({
      sec_mnt_done_i, stt_mnt_done_i, tag_mnt_done_i, gbuf_mnt_done_i
  } & valid_q) != '0));
  cp_mnt_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tag_mnt_err_i && (step_q != StIdle));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
