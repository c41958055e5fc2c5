module jg_stt_maint
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type mnt_t = jg_mnt_req_t,
    localparam int unsigned SetW = $clog2(Cfg.SttSets),
    localparam int unsigned NumMshr = Cfg.SttMissMax + 2,
    localparam int unsigned MshrW = $clog2(NumMshr)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      mnt_valid_i,
    output logic                      mnt_ready_o,
    input  mnt_t                      mnt_i,
    output logic                      mnt_done_o,
    output logic                      step_next_o,
    // miss table
    input  logic        [NumMshr-1:0] mshr_active_i,
    input  logic                      mshr_alloc_i,
    input  logic        [  MshrW-1:0] mshr_alloc_idx_i,
    // pipeline
    input  logic                      pick_scan_i,
    input  logic                      pick_zero_i,
    input  logic                      s0_valid_i,
    input  logic                      s1_valid_i,
    input  logic                      s2_valid_i,
    input  logic                      s3_valid_i,
    input  logic                      s3_flush_i,
    input  logic                      s3_scan_done_i,
    input  logic        [   SetW-1:0] s3_set_i,
    input  logic                      s4_valid_i,
    input  logic                      s5_valid_i,
    input  logic                      fill_valid_i,
    input  logic                      writes_idle_i,
    input  logic                      write_err_i,
    input  logic                      bresp_idle_i,
    // line reads that complete unknown entries for the flush
    input  logic                      refill_alloc_i,
    input  logic        [  MshrW-1:0] refill_idx_i,
    input  logic                      refill_pending_i,
    // steps for stage 0
    output logic                      flush_scan_o,
    output logic                      drop_scan_o,
    output logic                      drop_init_o,
    output logic                      zero_issue_o,
    output logic                      hold_requests_o,
    output logic                      scan_busy_o,
    output logic        [   SetW-1:0] scan_set_o,
    output jg_granule_t               zero_granule_o
);

  localparam int unsigned Sets = Cfg.SttSets;

  typedef logic [SetW-1:0] set_t;

  typedef enum logic [2:0] {
    MntIdle,
    MntFlushWait,
    MntFlushScan,
    MntDropWait,
    MntDropScan,
    MntZeroIssue,
    MntDrain,
    MntDone
  } mnt_state_e;

  mnt_state_e                mnt_state_q;
  set_t                      scan_set_q;
  logic                      scan_busy_q;
  logic                      scan_last;
  logic                      scan_advance;
  logic        [NumMshr-1:0] flush_wait_q;
  logic        [        2:0] flush_settle_q;
  logic        [NumMshr-1:0] alloc_mask;
  jg_granule_t               zero_granule_q;
  logic                      flush_q;
  logic                      flush_err_q;
  logic                      flush_again_q;
  logic                      refill_seen_q;
  logic        [NumMshr-1:0] refill_wait_q;
  logic                      init_q;
  logic                      drain_exit;
  logic                      flush_again;
  logic                      step_known;
  logic                      ready_d;
  logic                      ready_q;
  logic                      done_q;

  assign scan_last = (scan_set_q == set_t'(Sets - 1));
  // allocations are taken a cycle late, off the path of the stage 3 decisions, and the settling
  // time covers that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_mask <= '0;
    end else begin
      alloc_mask <= mshr_alloc_i ? NumMshr'(1) << mshr_alloc_idx_i : '0;
    end
  end
  assign scan_advance = s3_flush_i && s3_scan_done_i;
  assign drain_exit = (mnt_state_q == MntDrain) && !s0_valid_i && !s1_valid_i && !s2_valid_i &&
                      !s3_valid_i && !s4_valid_i && !s5_valid_i && writes_idle_i && bresp_idle_i &&
                      !refill_pending_i && ((refill_wait_q & mshr_active_i) == '0);
  assign flush_again = flush_q && (flush_err_q || refill_seen_q) && !flush_again_q;
  assign step_known = (mnt_i.op == UnitFlush) || (mnt_i.op == UnitDrop) || (mnt_i.op == UnitZero);

  assign ready_d = ((mnt_state_q == MntIdle) && !mnt_valid_i) || (mnt_state_q == MntDone) ||
                   (drain_exit && !flush_again && init_q);
  assign step_next_o = !ready_d;

  // ready and done leave the unit, so they are flops set with the state they stand for
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      ready_q <= ready_d;
      done_q  <= ((mnt_state_q == MntIdle) && mnt_valid_i && !step_known) ||
                 (drain_exit && !flush_again && !init_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // the tag rows come out of reset unknown, so a drop pass clears them before any request
      mnt_state_q    <= MntDropScan;
      scan_set_q     <= '0;
      init_q         <= 1'b1;
      scan_busy_q    <= 1'b0;
      flush_wait_q   <= '0;
      flush_settle_q <= '0;
      zero_granule_q <= '0;
      flush_q        <= 1'b0;
      flush_err_q    <= 1'b0;
      flush_again_q  <= 1'b0;
      refill_seen_q  <= 1'b0;
      refill_wait_q  <= '0;
    end else begin
      if (write_err_i) begin
        flush_err_q <= 1'b1;
      end
      if (refill_alloc_i) begin
        refill_seen_q <= 1'b1;
      end
      refill_wait_q <= (refill_wait_q & mshr_active_i) |
                       (refill_alloc_i ? NumMshr'(1) << refill_idx_i : '0);

      if (pick_scan_i && (mnt_state_q == MntFlushScan)) begin
        scan_busy_q <= 1'b1;
      end else if (s3_flush_i) begin
        scan_busy_q <= 1'b0;
      end

      case (mnt_state_q)
        MntIdle: begin
          if (mnt_valid_i) begin
            case (mnt_i.op)
              UnitFlush: begin
                flush_q        <= 1'b1;
                flush_err_q    <= 1'b0;
                flush_again_q  <= 1'b0;
                refill_seen_q  <= 1'b0;
                flush_wait_q   <= mshr_active_i | alloc_mask;
                flush_settle_q <= 3'd5;
                mnt_state_q    <= MntFlushWait;
              end
              UnitDrop: mnt_state_q <= MntDropWait;
              UnitZero: begin
                zero_granule_q <= mnt_i.granule;
                mnt_state_q    <= MntZeroIssue;
              end
              default:  mnt_state_q <= MntDone;
            endcase
          end
        end
        // requests already in stages 0 to 3 may still miss, so their MSHRs join the wait set
        // until those stages have drained
        MntFlushWait: begin
          if (flush_settle_q != '0) begin
            flush_settle_q <= flush_settle_q - 1'b1;
            flush_wait_q   <= (flush_wait_q & mshr_active_i) | alloc_mask;
          end else begin
            flush_wait_q <= flush_wait_q & mshr_active_i;
            if ((flush_wait_q & mshr_active_i) == '0) begin
              scan_set_q  <= '0;
              mnt_state_q <= MntFlushScan;
            end
          end
        end
        MntFlushScan: begin
          if (scan_advance) begin
            if (s3_set_i == set_t'(Sets - 1)) begin
              mnt_state_q <= MntDrain;
            end else begin
              scan_set_q <= scan_set_q + 1'b1;
            end
          end
        end
        MntDropWait: begin
          if ((mshr_active_i == '0) && !s1_valid_i && !s2_valid_i && !s3_valid_i && !fill_valid_i) begin
            scan_set_q  <= '0;
            mnt_state_q <= MntDropScan;
          end
        end
        MntDropScan: begin
          if (pick_scan_i) begin
            scan_set_q <= scan_set_q + 1'b1;
            if (scan_last) begin
              mnt_state_q <= MntDrain;
            end
          end
        end
        MntZeroIssue: begin
          if (pick_zero_i) begin
            mnt_state_q <= MntDrain;
          end
        end
        MntDrain: begin
          if (drain_exit) begin
            if (flush_again) begin
              flush_err_q   <= 1'b0;
              refill_seen_q <= 1'b0;
              flush_again_q <= 1'b1;
              scan_set_q    <= '0;
              mnt_state_q   <= MntFlushScan;
            end else begin
              init_q      <= 1'b0;
              mnt_state_q <= init_q ? MntIdle : MntDone;
            end
          end
        end
        MntDone: begin
          flush_q     <= 1'b0;
          mnt_state_q <= MntIdle;
        end
        default: mnt_state_q <= MntIdle;
      endcase
    end
  end

  assign mnt_ready_o     = ready_q;
  assign mnt_done_o      = done_q;
  assign flush_scan_o    = (mnt_state_q == MntFlushScan);
  assign drop_scan_o     = (mnt_state_q == MntDropScan);
  assign drop_init_o     = init_q;
  assign zero_issue_o    = (mnt_state_q == MntZeroIssue);
  assign hold_requests_o = (mnt_state_q == MntDropWait) || (mnt_state_q == MntDropScan);
  assign scan_busy_o     = scan_busy_q;
  assign scan_set_o      = scan_set_q;
  assign zero_granule_o  = zero_granule_q;

`ifndef SYNTHESIS
  a_ready_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q == (mnt_state_q == MntIdle));
  a_done_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q == (mnt_state_q == MntDone));
  a_scan_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pick_scan_i && pick_zero_i));

  // cover points
  cp_scan_waits_pipeline :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (mnt_state_q == MntFlushScan) && !scan_busy_q && !pick_scan_i);
  cp_flush_second_pass_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    drain_exit && flush_again && refill_seen_q && !flush_err_q);
  cp_unit_spill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (mnt_state_q == MntIdle) && mnt_valid_i && (mnt_i.op == UnitSpill));
`endif

endmodule
