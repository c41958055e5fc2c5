module jg_tag_maint
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type mnt_t = jg_mnt_req_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        mnt_valid_i,
    output logic                        mnt_ready_o,
    input  mnt_t                        mnt_i,
    output logic                        mnt_done_o,
    output logic                        mnt_err_o,
    // lookup pipeline
    output logic                        op_valid_o,
    input  logic                        op_ready_i,
    output tag_op_t                     op_o,
    input  logic                        rsp_valid_i,
    input  tag_result_t                 rsp_i,
    input  logic          [NumTags-1:0] busy_i,
    // flush and drop of the whole store
    output logic                        flush_start_o,
    input  logic                        flush_done_i,
    input  logic                        flush_err_i,
    input  logic                        quiet_i,
    output logic                        clear_start_o,
    input  logic                        clear_done_i,
    // zeroing one granule
    output logic                        zero_hold_o,
    output jg_granule_t                 zero_granule_o,
    input  logic                        zero_wait_i,
    output logic                        claim_rel_valid_o,
    input  logic                        claim_rel_ready_i,
    output logic                        stt_valid_o,
    input  logic                        stt_ready_i,
    output jg_stt_op_e                  stt_op_o,
    output jg_granule_t                 stt_granule_o,
    input  logic                        stt_rsp_valid_i,
    input  jg_stt_entry_t               stt_entry_i,
    input  logic                        stt_err_i,
    output logic                        sec_free_valid_o,
    input  logic                        sec_free_ready_i,
    output jg_sector_t                  sec_free_o,
    output logic                        err_valid_o,
    input  logic                        err_ready_i,
    output jg_err_t                     err_o,
    output logic                        busy_o
);

  localparam int unsigned IdxW = $clog2(NumTags);
  localparam int unsigned ZeroReads = 4;
  localparam int unsigned ReadCountW = $clog2(ZeroReads);
  localparam logic [ReadCountW-1:0] LastRead = ReadCountW'(ZeroReads - 1);

  typedef enum logic [4:0] {
    StIdle,
    StFlush,
    StDropWait,
    StClear,
    StZeroHold,
    StZeroFills,
    StZeroOp,
    StZeroRsp,
    StZeroWait,
    StClaim,
    StSttRead,
    StSttRsp,
    StSttWrite,
    StSecFree,
    StError,
    StDone
  } state_e;

  state_e state_q;
  logic idle_q;
  logic done_q;
  logic done_err_q;
  jg_granule_t granule_q;
  logic [IdxW-1:0] wait_idx_q;
  logic err_q;
  logic hold_q;
  logic [2:0] sec_n_q;
  logic [2:0] sec_ptr_q;
  logic [ReadCountW-1:0] read_count_q;
  logic [SectorsPerGranule-1:0][SectorW-1:0] sector_q;

  logic unused_bits;
  assign unused_bits = ^{stt_entry_i.rsvd, stt_entry_i.poison, rsp_i.idx};

  // ready, done and error leave the unit from flops
  assign mnt_ready_o = idle_q;
  assign busy_o = (state_q != StIdle);

  assign flush_start_o = (state_q == StIdle) && mnt_valid_i && (mnt_i.op == UnitFlush);
  assign clear_start_o = (state_q == StDropWait) && quiet_i;

  assign op_valid_o = (state_q == StZeroOp);
  assign op_o = '{kind: OpZero, granule: granule_q, target: '0, victim: 1'b0};

  assign claim_rel_valid_o = (state_q == StClaim);

  assign stt_valid_o = (state_q == StSttRead) || (state_q == StSttWrite);
  assign stt_op_o = (state_q == StSttWrite) ? SttWrite : SttRead;
  assign stt_granule_o = granule_q;

  assign sec_free_valid_o = (state_q == StSecFree) && (sec_ptr_q < sec_n_q);
  assign sec_free_o = sector_q[sec_ptr_q[1:0]];

  assign zero_hold_o = hold_q;
  assign zero_granule_o = granule_q;

  assign err_valid_o = (state_q == StError);
  assign err_o = host_err(ErrZeroRead, granule_q);

  assign mnt_done_o = done_q;
  assign mnt_err_o = done_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q     <= 1'b1;
      done_q     <= 1'b0;
      done_err_q <= 1'b0;
    end else begin
      idle_q     <= (state_q == StIdle) ? !mnt_valid_i : (state_q == StDone);
      done_q     <= (state_q == StDone);
      done_err_q <= (state_q == StDone) && err_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      err_q        <= 1'b0;
      hold_q       <= 1'b0;
      sec_n_q      <= '0;
      sec_ptr_q    <= '0;
      read_count_q <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          err_q        <= 1'b0;
          read_count_q <= '0;
          if (mnt_valid_i) begin
            case (mnt_i.op)
              UnitFlush: state_q <= StFlush;
              UnitDrop:  state_q <= StDropWait;
              UnitZero: begin
                hold_q  <= 1'b1;
                state_q <= StZeroHold;
              end
              default:   state_q <= StDone;
            endcase
          end
        end
        StFlush: begin
          if (flush_done_i) begin
            err_q   <= flush_err_i;
            state_q <= StDone;
          end
        end

        // drop everything once no sequencer holds a tag
        StDropWait: begin
          if (quiet_i) begin
            state_q <= StClear;
          end
        end
        StClear: begin
          if (clear_done_i) begin
            state_q <= StDone;
          end
        end

        // Fills of the granule that miss from here on wait for the ZERO entry. Fills and an insert
        // that got ahead of the hold first put their tag in place, so the drop below finds it.
        // The fills see the hold a cycle late.
        StZeroHold: state_q <= StZeroFills;
        StZeroFills: begin
          if (!zero_wait_i) begin
            state_q <= StZeroOp;
          end
        end

        // drop the tag once it is not busy, then the table entry
        StZeroOp: begin
          if (op_ready_i) begin
            state_q <= StZeroRsp;
          end
        end
        StZeroRsp: begin
          if (rsp_valid_i) begin
            wait_idx_q <= rsp_i.idx[IdxW-1:0];
            case (rsp_i.code)
              RspWait: state_q <= StZeroWait;
              RspDropped: state_q <= rsp_i.dirty ? StClaim : StSttRead;
              default: state_q <= StSttRead;
            endcase
          end
        end
        StZeroWait: begin
          if (!busy_i[wait_idx_q]) begin
            state_q <= StZeroOp;
          end
        end
        StClaim: begin
          if (claim_rel_ready_i) begin
            state_q <= StSttRead;
          end
        end
        StSttRead: begin
          if (stt_ready_i) begin
            state_q <= StSttRsp;
          end
        end
        // A failed read is retried, because ZERO written over an unknown entry would lose its
        // sectors. The retries are bounded so that a table in the fatal state cannot hold the
        // command, and after the last one the entry and its sectors are left as they are.
        StSttRsp: begin
          if (stt_rsp_valid_i) begin
            sec_n_q   <= sectors_for(stt_entry_i.fmt, stt_entry_i.length);
            sec_ptr_q <= '0;
            for (int i = 0; i < SectorsPerGranule; i++) begin
              sector_q[i] <= stt_entry_i.body[SectorW*i+:SectorW];
            end
            if (!stt_err_i) begin
              state_q <= StSttWrite;
            end else if (read_count_q != LastRead) begin
              read_count_q <= read_count_q + 1'b1;
              state_q      <= StSttRead;
            end else begin
              err_q   <= 1'b1;
              state_q <= StError;
            end
          end
        end
        StSttWrite: begin
          if (stt_ready_i) begin
            hold_q  <= 1'b0;
            state_q <= StSecFree;
          end
        end
        StSecFree: begin
          if (sec_ptr_q >= sec_n_q) begin
            state_q <= StDone;
          end else if (sec_free_ready_i) begin
            sec_ptr_q <= sec_ptr_q + 1'b1;
          end
        end
        StError: begin
          if (err_ready_i) begin
            state_q <= StDone;
          end
        end
        StDone: begin
          hold_q  <= 1'b0;
          state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && mnt_valid_i) begin
      granule_q <= mnt_i.granule;
    end
  end

`ifndef SYNTHESIS
  a_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_q == (state_q == StIdle));

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_done_o |=> !mnt_done_o);

  // ZERO is never written over an entry that could not be read
  a_zero_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSttRsp && stt_rsp_valid_i && stt_err_i |=> state_q inside {StSttRead, StError});

  // the table entry is read and written only while fills of the granule are held
  a_zero_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {StZeroOp, StZeroRsp, StZeroWait, StClaim, StSttRead, StSttRsp, StSttWrite}
      |-> hold_q);

  a_stt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stt_valid_o && !stt_ready_i |=> stt_valid_o && $stable(
      stt_op_o
  ));
`endif

endmodule
