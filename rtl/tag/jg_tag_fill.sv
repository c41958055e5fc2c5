module jg_tag_fill
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type fill_req_t = jg_fill_req_t,
    parameter type fill_rsp_t = jg_fill_rsp_t,
    parameter type dcmp_job_t = jg_dcmp_job_t,
    parameter type xfer_req_t = jg_xfer_req_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_valid_i,
    output logic                        start_ready_o,
    input  fill_req_t                   start_i,
    // lookup pipeline
    output logic                        op_valid_o,
    input  logic                        op_ready_i,
    output tag_op_t                     op_o,
    input  logic                        rsp_valid_i,
    input  tag_result_t                 rsp_i,
    input  logic          [NumTags-1:0] busy_i,
    input  logic                        kick_i,
    // zeroing of one granule by maintenance
    input  logic                        zero_hold_i,
    input  jg_granule_t                 zero_granule_i,
    output logic                        zero_wait_o,
    // payload array
    output logic                        pay_valid_o,
    input  logic                        pay_ready_i,
    output pay_req_t                    pay_o,
    input  logic                        pay_rvalid_i,
    input  jg_tag_pay_t                 pay_rdata_i,
    // translation table
    output logic                        stt_valid_o,
    input  logic                        stt_ready_i,
    output jg_granule_t                 stt_granule_o,
    input  logic                        stt_rsp_valid_i,
    input  jg_stt_entry_t               stt_entry_i,
    input  logic                        stt_err_i,
    // sub-blocks
    output logic                        sb_req_o,
    output logic                        sb_more_o,
    input  logic                        sb_gnt_i,
    input  jg_sb_ptr_t                  sb_ptr_i,
    input  logic                        sb_empty_i,
    // evictions started for a waiting allocation
    input  logic                        vic_evict_i,
    input  logic                        vic_done_i,
    input  ev_slots_t                   ev_for_alloc_i,
    input  ev_slots_t                   ev_alloc_start_i,
    output logic                        sb_ret_valid_o,
    input  logic                        sb_ret_ready_i,
    output jg_sb_ptr_t                  sb_ret_ptr_o,
    // gather
    output logic                        gather_valid_o,
    input  logic                        gather_ready_i,
    output xfer_req_t                   gather_o,
    input  logic                        gather_done_i,
    input  logic                        gather_err_i,
    // decoder
    output logic                        job_valid_o,
    input  logic                        job_ready_i,
    output dcmp_job_t                   job_o,
    input  logic                        done_i,
    input  logic                        done_err_i,
    // busy release
    output logic                        upd_valid_o,
    input  logic                        upd_ready_i,
    output tag_upd_t                    upd_o,
    // answer to the buffer
    output logic                        fill_rsp_valid_o,
    input  logic                        fill_rsp_ready_i,
    output fill_rsp_t                   fill_rsp_o,
    output logic                        err_valid_o,
    input  logic                        err_ready_i,
    output jg_err_t                     err_o,
    output logic                        tag_valid_o,
    output jg_tag_idx_t                 tag_o,
    output logic                        hit_o,
    output logic                        miss_o,
    output logic                        wait_res_o,
    output logic                        busy_o
);

  localparam int unsigned IdxW = $clog2(NumTags);

  typedef enum logic [4:0] {
    StIdle,
    StLookup,
    StLookupRsp,
    StWaitTag,
    StSttReq,
    StSttRsp,
    StAlloc,
    StAllocRsp,
    StWaitRes,
    StPayRsp,
    StSbAlloc,
    StGather,
    StGatherWait,
    StSbReturn,
    StPayWrite,
    StJob,
    StJobWait,
    StRelease,
    StDrop,
    StDropRsp,
    StError,
    StAnswer
  } state_e;

  state_e state_q;
  fill_req_t req_q;
  jg_tag_idx_t tag_q;
  logic [IdxW-1:0] wait_idx_q;
  logic tag_held_q;
  logic alloc_q;
  jg_fmt_e fmt_q;
  jg_len_t length_q;
  logic [SbPerGranule-1:0][SbPtrW-1:0] ptr_q;
  logic [SectorsPerGranule-1:0][SectorW-1:0] sector_q;
  logic [3:0] sb_need_q;
  logic [3:0] sb_count_q;
  jg_fill_kind_e kind_q;
  jg_triv_t triv_q;
  jg_err_code_e err_code_q;
  logic gather_failed_q;
  logic zero_block_q;
  logic stt_hold_q;
  logic ev_hold;

  jg_stt_entry_t stt_entry;
  logic stt_malformed;
  jg_tag_pay_t pay_new;
  logic pay_job;

  assign stt_entry = stt_entry_i;

  // stored entries that cannot be a valid granule
  always_comb begin
    stt_malformed = 1'b0;
    case (stt_entry.fmt)
      FmtTrivial: stt_malformed = !block_is_triv(stt_entry.body);
      FmtLz4: stt_malformed = (stt_entry.length == '0) || (stt_entry.length > LenW'(GranuleBytes));
      default: ;
    endcase
  end

  // reserved table bits and the stored dirty flag mean nothing to a fill
  logic unused_bits;
  assign unused_bits = ^{stt_entry.rsvd, pay_rdata_i.dirty, rsp_i.dirty};

  always_comb begin
    pay_new        = '0;
    pay_new.fmt    = fmt_q;
    pay_new.length = length_q;
    pay_new.body   = ptr_q;
    if (gather_failed_q) begin
      pay_new = '0;
    end
  end

  assign start_ready_o = (state_q == StIdle);
  assign busy_o = (state_q != StIdle);
  assign wait_res_o = (state_q == StWaitRes);

  assign op_valid_o = (state_q == StLookup) || (state_q == StAlloc) || (state_q == StDrop);
  always_comb begin
    op_o         = '0;
    op_o.granule = req_q.granule;
    op_o.target  = tag_q;
    case (state_q)
      StLookup: op_o.kind = OpFill;
      StAlloc:  op_o.kind = OpAlloc;
      default:  op_o.kind = OpDrop;
    endcase
  end

  assign pay_valid_o = (state_q == StPayWrite) && !ev_hold;
  assign pay_o = '{we: 1'b1, idx: tag_q, data: pay_new};

  assign stt_valid_o = (state_q == StSttReq) && !stt_hold_q;
  assign stt_granule_o = req_q.granule;

  assign sb_req_o = (state_q == StSbAlloc) && (sb_count_q != sb_need_q);
  assign sb_more_o = (state_q == StSbAlloc) && (sb_count_q + 1'b1 < sb_need_q);

  assign sb_ret_valid_o = (state_q == StSbReturn) && (sb_count_q != '0);
  assign sb_ret_ptr_o = ptr_q[3'(sb_count_q-1'b1)];

  assign gather_valid_o = (state_q == StGather);
  assign gather_o = '{
          tag: tag_q,
          beats: beats_for(fmt_q, length_q),
          sector: sector_q,
          ptr: ptr_q
      };

  // a hit sends its job in the cycle the payload arrives
  assign pay_job = (state_q == StPayRsp) && pay_rvalid_i && !pay_rdata_i.poison &&
      (pay_rdata_i.fmt == FmtLz4 || pay_rdata_i.fmt == FmtRaw);
  assign job_valid_o = (state_q == StJob) || pay_job;
  always_comb begin
    job_o = '{entry: req_q.entry, tag: tag_q, fmt: fmt_q, length: length_q, ptr: ptr_q};
    if (state_q == StPayRsp) begin
      job_o.fmt    = pay_rdata_i.fmt;
      job_o.length = pay_rdata_i.length;
      job_o.ptr    = pay_rdata_i.body;
    end
  end

  assign upd_valid_o = (state_q == StRelease);
  assign upd_o = '{idx: tag_q, busy_clr: 1'b1, dirty_set: 1'b0, dirty_clr: 1'b0};

  assign err_valid_o = (state_q == StError);
  assign err_o = host_err(err_code_q, req_q.granule);

  assign fill_rsp_valid_o = (state_q == StAnswer);
  assign fill_rsp_o = '{entry: req_q.entry, kind: kind_q, triv: triv_q};

  // a table read under way or a table entry not yet in a busy tag, which maintenance must not miss
  assign zero_wait_o = zero_block_q && (((state_q == StSttReq) && !stt_hold_q) ||
      (state_q inside {StSttRsp, StAlloc, StAllocRsp, StWaitRes}) ||
      ((state_q == StWaitTag) && alloc_q));

  assign tag_valid_o = tag_held_q;
  assign tag_o = tag_q;

  assign hit_o = (state_q == StLookupRsp) && rsp_valid_i && (rsp_i.code == RspHit);
  assign miss_o = (state_q == StLookupRsp) && rsp_valid_i && (rsp_i.code == RspMiss);

  // A fill that waited for an entry or a sub-block writes its payload, and so sends its decode job
  // or its error, only once the evictions started for it are done. The hold cannot rise again once
  // the write is offered.
  jg_tag_evict_wait u_evict_wait (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .idle_i(state_q == StIdle),
      .waiting_i((state_q == StWaitRes) || (sb_req_o && sb_empty_i)),
      .vic_evict_i(vic_evict_i),
      .vic_done_i(vic_done_i),
      .ev_for_alloc_i(ev_for_alloc_i),
      .ev_alloc_start_i(ev_alloc_start_i),
      .hold_o(ev_hold)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      tag_held_q      <= 1'b0;
      alloc_q         <= 1'b0;
      sb_count_q      <= '0;
      sb_need_q       <= '0;
      gather_failed_q <= 1'b0;
      err_code_q      <= ErrNone;
      kind_q          <= FillError;
      zero_block_q    <= 1'b0;
      stt_hold_q      <= 1'b0;
    end else begin
      zero_block_q <= zero_hold_i && (zero_granule_i == req_q.granule);
      // A miss answered while a ZERO of the granule runs holds its table read until the entry is
      // written. The hold is taken in every cycle of the lookup, so it stays off the answer path.
      stt_hold_q   <= (state_q == StLookupRsp) ? zero_block_q : (stt_hold_q && zero_block_q);
      case (state_q)
        StIdle: begin
          if (start_valid_i) begin
            state_q         <= StLookup;
            tag_held_q      <= 1'b0;
            alloc_q         <= 1'b0;
            gather_failed_q <= 1'b0;
            err_code_q      <= ErrNone;
          end
        end

        // tag lookup
        StLookup, StAlloc: begin
          if (op_ready_i) begin
            state_q <= (state_q == StLookup) ? StLookupRsp : StAllocRsp;
          end
        end
        StLookupRsp, StAllocRsp: begin
          if (rsp_valid_i) begin
            case (rsp_i.code)
              RspHit: begin
                state_q    <= StPayRsp;
                tag_held_q <= 1'b1;
              end
              RspAlloc: begin
                state_q    <= StSbAlloc;
                tag_held_q <= 1'b1;
                alloc_q    <= 1'b1;
                sb_count_q <= '0;
                sb_need_q  <= subblocks_for(fmt_q, length_q);
              end
              RspWait: state_q <= StWaitTag;
              RspWaitRes: state_q <= StWaitRes;
              default: state_q <= StSttReq;
            endcase
          end
        end
        StWaitTag: begin
          if (!busy_i[wait_idx_q]) begin
            state_q <= alloc_q ? StAlloc : StLookup;
          end
        end
        StWaitRes: begin
          if (kick_i) begin
            state_q <= StAlloc;
          end
        end

        // miss: read the table entry
        StSttReq: begin
          if (stt_ready_i) begin
            state_q <= StSttRsp;
          end
        end
        StSttRsp: begin
          if (stt_rsp_valid_i) begin
            triv_q <= block_to_triv(stt_entry.body);
            if (stt_err_i) begin
              kind_q  <= FillError;
              state_q <= StAnswer;
            end else if (stt_entry.poison) begin
              kind_q     <= FillError;
              err_code_q <= ErrPoisonRead;
              state_q    <= StError;
            end else if (stt_malformed) begin
              kind_q     <= FillError;
              err_code_q <= ErrMalformed;
              state_q    <= StError;
            end else if (stt_entry.fmt == FmtZero) begin
              kind_q  <= FillZero;
              state_q <= StAnswer;
            end else if (stt_entry.fmt == FmtTrivial) begin
              kind_q  <= FillTrivial;
              state_q <= StAnswer;
            end else begin
              state_q <= StAlloc;
              alloc_q <= 1'b1;
            end
          end
        end

        // hit: the lookup has read the payload, and a decode job goes out with it
        StPayRsp: begin
          if (pay_rvalid_i) begin
            triv_q <= jg_triv_t'(pay_rdata_i.body[$bits(jg_triv_t)-1:0]);
            if (pay_rdata_i.poison) begin
              kind_q     <= FillError;
              err_code_q <= ErrPoisonRead;
              state_q    <= StRelease;
            end else if (pay_rdata_i.fmt == FmtZero) begin
              kind_q  <= FillZero;
              state_q <= StRelease;
            end else if (pay_rdata_i.fmt == FmtTrivial) begin
              kind_q  <= FillTrivial;
              state_q <= StRelease;
            end else begin
              state_q <= job_ready_i ? StJobWait : StJob;
            end
          end
        end

        // miss on LZ4 or RAW: sub-blocks, then gather
        StSbAlloc: begin
          if (sb_gnt_i) begin
            sb_count_q <= sb_count_q + 1'b1;
            if (!sb_more_o) begin
              state_q <= StGather;
            end
          end
        end
        StGather: begin
          if (gather_ready_i) begin
            state_q <= StGatherWait;
          end
        end
        StGatherWait: begin
          if (gather_done_i) begin
            if (gather_err_i) begin
              gather_failed_q <= 1'b1;
              err_code_q      <= ErrGather;
              kind_q          <= FillError;
              state_q         <= StSbReturn;
            end else begin
              state_q <= StPayWrite;
            end
          end
        end
        StSbReturn: begin
          if (sb_count_q == '0) begin
            state_q <= StPayWrite;
          end else if (sb_ret_ready_i) begin
            sb_count_q <= sb_count_q - 1'b1;
          end
        end
        StPayWrite: begin
          if (pay_ready_i) begin
            state_q <= gather_failed_q ? StRelease : StJob;
          end
        end

        // decode
        StJob: begin
          if (job_ready_i) begin
            state_q <= StJobWait;
          end
        end
        StJobWait: begin
          if (done_i) begin
            if (done_err_i) begin
              kind_q     <= FillError;
              err_code_q <= ErrMalformed;
            end else begin
              kind_q <= FillDecoded;
            end
            state_q <= StRelease;
          end
        end

        // give the tag back, and drop it if its gather failed
        StRelease: begin
          if (upd_ready_i) begin
            tag_held_q <= 1'b0;
            state_q    <= gather_failed_q ? StDrop : (err_code_q != ErrNone) ? StError : StAnswer;
          end
        end
        StDrop: begin
          if (op_ready_i) begin
            state_q <= StDropRsp;
          end
        end
        StDropRsp: begin
          if (rsp_valid_i) begin
            state_q <= StError;
          end
        end

        StError: begin
          if (err_ready_i) begin
            state_q <= StAnswer;
          end
        end
        StAnswer: begin
          if (fill_rsp_ready_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // request data
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_valid_i) begin
      req_q <= start_i;
    end
    if ((state_q == StLookupRsp || state_q == StAllocRsp) && rsp_valid_i) begin
      wait_idx_q <= rsp_i.idx[IdxW-1:0];
      if (rsp_i.code == RspHit || rsp_i.code == RspAlloc) begin
        tag_q <= rsp_i.idx;
      end
    end
    if (state_q == StSttRsp && stt_rsp_valid_i) begin
      fmt_q    <= stt_entry.fmt;
      length_q <= (stt_entry.fmt == FmtRaw) ? LenW'(GranuleBytes) : stt_entry.length;
      for (int i = 0; i < SectorsPerGranule; i++) begin
        sector_q[i] <= stt_entry.body[SectorW*i+:SectorW];
      end
    end
    if (state_q == StPayRsp && pay_rvalid_i) begin
      fmt_q    <= pay_rdata_i.fmt;
      length_q <= pay_rdata_i.length;
      ptr_q    <= pay_rdata_i.body;
    end
    if (state_q == StSbAlloc && sb_gnt_i) begin
      ptr_q[sb_count_q[2:0]] <= sb_ptr_i;
    end
  end

`ifndef SYNTHESIS
  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ));

  a_fill_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_rsp_valid_o && !fill_rsp_ready_i |=> fill_rsp_valid_o && $stable(
      fill_rsp_o
  ));

  a_gather_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_o && !gather_ready_i |=> gather_valid_o && $stable(
      gather_o
  ));

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  // the busy flag is set a cycle after the answer that hands out the tag
  a_tag_busy_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_held_q && $past(
      tag_held_q
  ) && (state_q != StRelease) |-> busy_i[tag_q[IdxW-1:0]]);

  // a held table read is never offered, so no port arbiter sees it withdrawn
  a_stt_hold_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSttReq && $past(state_q) == StSttReq && stt_hold_q |-> $past(stt_hold_q));

  a_pay_write_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pay_valid_o && !pay_ready_i |=> pay_valid_o);

  a_sb_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_need_q <= 4'(SbPerGranule));

  // the last take leaves the state
  a_sb_need :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSbAlloc |-> sb_count_q < sb_need_q);
`endif

endmodule
