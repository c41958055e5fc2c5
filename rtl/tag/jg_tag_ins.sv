module jg_tag_ins
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type ins_t = jg_ins_req_t,
    parameter type obuf_req_t = jg_obuf_rd_req_t,
    parameter type ins_done_t = jg_ins_done_t,
    parameter type sba_wr_t = jg_sba_wr_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        ins_valid_i,
    output logic                        ins_ready_o,
    input  ins_t                        ins_i,
    // lookup pipeline
    output logic                        op_valid_o,
    input  logic                        op_ready_i,
    output tag_op_t                     op_o,
    input  logic                        rsp_valid_i,
    input  tag_result_t                 rsp_i,
    input  logic        [  NumTags-1:0] busy_i,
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
    // encoder output buffer and sub-block writes
    output logic                        obuf_rd_valid_o,
    input  logic                        obuf_rd_ready_i,
    output obuf_req_t                   obuf_rd_o,
    input  logic                        obuf_rsp_valid_i,
    input  jg_data_t                    obuf_rsp_data_i,
    output logic                        sba_wr_valid_o,
    input  logic                        sba_wr_ready_i,
    output sba_wr_t                     sba_wr_o,
    output logic                        release_valid_o,
    output logic        [CmpEngIdW-1:0] release_eng_o,
    // claim and tag state
    output logic                        claim_rel_valid_o,
    input  logic                        claim_rel_ready_i,
    output logic                        upd_valid_o,
    input  logic                        upd_ready_i,
    output tag_upd_t                    upd_o,
    output logic                        ins_done_valid_o,
    output ins_done_t                   ins_done_o,
    output logic                        wait_res_o,
    output logic                        busy_o
);

  localparam int unsigned IdxW = $clog2(NumTags);
  localparam int unsigned RspDepth = 4;

  typedef enum logic [3:0] {
    StIdle,
    StLookup,
    StLookupRsp,
    StWaitTag,
    StWaitRes,
    StPayRsp,
    StSbAlloc,
    StData,
    StSbReturn,
    StPayWrite,
    StClaim,
    StRelease,
    StHold,
    StDone
  } state_e;

  state_e state_q;
  logic idle_q;
  ins_t ins_q;
  jg_tag_idx_t tag_q;
  logic old_dirty_q;
  logic [3:0] new_sb;
  logic [3:0] sb_count_q;
  logic [SbPerGranule-1:0][SbPtrW-1:0] ptr_q;
  logic [BeatCountW-1:0] words;
  logic [BeatCountW-1:0] rd_count_q;
  logic [BeatCountW-1:0] wr_count_q;
  logic [2:0] inflight_q;
  logic rsp_pop_valid;
  jg_data_t rsp_pop_data;
  logic [$clog2(RspDepth+1)-1:0] rsp_count;
  logic rd_fire;
  logic rsp_room;
  logic wr_fire;
  jg_tag_pay_t pay_new;
  logic rd_valid;
  logic rd_ready;
  obuf_req_t rd_req;
  logic wr_ready;
  sba_wr_t wr_req;
  logic release_valid;
  logic release_q;
  logic [CmpEngIdW-1:0] release_eng_q;
  logic done_q;
  ins_done_t done_data_q;
  logic zero_match_q;
  logic ev_hold;

  assign new_sb = subblocks_for(ins_q.fmt, ins_q.length);

  logic unused_bits;
  assign unused_bits = ^{pay_rdata_i.dirty, pay_rdata_i.poison};
  assign words = beats_for(ins_q.fmt, ins_q.length);

  always_comb begin
    pay_new        = '0;
    pay_new.fmt    = ins_q.fmt;
    pay_new.length = ins_q.length;
    pay_new.dirty  = 1'b1;
    pay_new.poison = ins_q.poison;
    case (ins_q.fmt)
      FmtTrivial: pay_new.body = $bits(pay_new.body)'(ins_q.triv);
      FmtZero:    pay_new.body = '0;
      default:    pay_new.body = ptr_q;
    endcase
  end

  assign ins_ready_o = idle_q;
  assign zero_wait_o = zero_match_q && (state_q != StIdle);
  assign busy_o = (state_q != StIdle);
  assign wait_res_o = (state_q == StWaitRes);

  assign op_valid_o = (state_q == StLookup);
  assign op_o = '{kind: OpInsert, granule: ins_q.granule, target: '0, victim: 1'b0};

  assign pay_valid_o = (state_q == StPayWrite);
  assign pay_o = '{we: 1'b1, idx: tag_q, data: pay_new};

  assign sb_req_o = (state_q == StSbAlloc) && (sb_count_q < new_sb);
  assign sb_more_o = (state_q == StSbAlloc) && (sb_count_q + 1'b1 < new_sb);
  assign sb_ret_valid_o = (state_q == StSbReturn) && (sb_count_q > new_sb);
  assign sb_ret_ptr_o = ptr_q[sb_count_q[2:0]-1'b1];

  // output-buffer reads run ahead of the sub-block writes by the response buffer depth
  assign rd_valid = (state_q == StData) && (rd_count_q != words) &&
      (inflight_q + rsp_count < 3'(RspDepth));
  assign rd_req = '{eng: ins_q.eng, word: ObufWordW'(rd_count_q)};
  assign rd_fire = rd_valid && rd_ready;

  jg_skid #(
      .T(obuf_req_t)
  ) u_rd_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(rd_valid),
      .in_ready_o(rd_ready),
      .in_data_i(rd_req),
      .out_valid_o(obuf_rd_valid_o),
      .out_ready_i(obuf_rd_ready_i),
      .out_data_o(obuf_rd_o)
  );

  jg_fifo #(
      .T(jg_data_t),
      .Depth(RspDepth)
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(obuf_rsp_valid_i),
      .push_ready_o(rsp_room),
      .push_data_i(obuf_rsp_data_i),
      .pop_valid_o(rsp_pop_valid),
      .pop_ready_i(wr_ready),
      .pop_data_o(rsp_pop_data),
      .count_o(rsp_count)
  );

  assign wr_req  = '{addr: '{ptr: ptr_q[wr_count_q[3:1]], half: wr_count_q[0]}, data: rsp_pop_data};
  assign wr_fire = rsp_pop_valid && wr_ready;

  jg_skid #(
      .T(sba_wr_t)
  ) u_wr_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(rsp_pop_valid),
      .in_ready_o(wr_ready),
      .in_data_i(wr_req),
      .out_valid_o(sba_wr_valid_o),
      .out_ready_i(sba_wr_ready_i),
      .out_data_o(sba_wr_o)
  );

  assign release_valid = (state_q == StClaim) && (ins_q.fmt == FmtLz4 || ins_q.fmt == FmtRaw) &&
      (!claim_rel_valid_o || claim_rel_ready_i);
  assign release_valid_o = release_q;
  assign release_eng_o = release_eng_q;

  assign claim_rel_valid_o = (state_q == StClaim) && ins_q.claim && old_dirty_q;

  assign upd_valid_o = (state_q == StRelease);
  assign upd_o = '{idx: tag_q, busy_clr: 1'b1, dirty_set: !old_dirty_q, dirty_clr: 1'b0};

  assign ins_done_valid_o = done_q;
  assign ins_done_o = done_data_q;

  // an insert that waited for an entry or a sub-block gives its tag back, then waits as a fill does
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

  // ready, release and done leave the unit from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q       <= 1'b1;
      release_q    <= 1'b0;
      done_q       <= 1'b0;
      zero_match_q <= 1'b0;
    end else begin
      idle_q       <= (state_q == StIdle) ? !ins_valid_i : (state_q == StDone);
      release_q    <= release_valid;
      done_q       <= (state_q == StDone);
      zero_match_q <= zero_hold_i && (zero_granule_i == ins_q.granule);
    end
  end

  always_ff @(posedge clk_i) begin
    release_eng_q <= ins_q.eng;
    done_data_q   <= '{entry: ins_q.entry, granule: ins_q.granule};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      old_dirty_q <= 1'b0;
      sb_count_q  <= '0;
      rd_count_q  <= '0;
      wr_count_q  <= '0;
      inflight_q  <= '0;
    end else begin
      inflight_q <= inflight_q + 3'(rd_fire) - 3'(obuf_rsp_valid_i);
      case (state_q)
        StIdle: begin
          if (ins_valid_i) begin
            state_q <= StLookup;
          end
        end
        StLookup: begin
          if (op_ready_i) begin
            state_q <= StLookupRsp;
          end
        end
        StLookupRsp: begin
          if (rsp_valid_i) begin
            case (rsp_i.code)
              RspHit: begin
                old_dirty_q <= rsp_i.dirty;
                state_q     <= StPayRsp;
              end
              RspAlloc: begin
                old_dirty_q <= 1'b0;
                sb_count_q  <= '0;
                state_q     <= StSbAlloc;
              end
              RspWait: state_q <= StWaitTag;
              default: state_q <= StWaitRes;
            endcase
          end
        end
        StWaitTag: begin
          if (!busy_i[tag_q[IdxW-1:0]]) begin
            state_q <= StLookup;
          end
        end
        StWaitRes: begin
          if (kick_i) begin
            state_q <= StLookup;
          end
        end

        // reuse the sub-blocks the tag already holds, read by the lookup on the hit
        StPayRsp: begin
          if (pay_rvalid_i) begin
            sb_count_q <= subblocks_for(pay_rdata_i.fmt, pay_rdata_i.length);
            state_q    <= StSbAlloc;
          end
        end
        StSbAlloc: begin
          if (sb_gnt_i) begin
            sb_count_q <= sb_count_q + 1'b1;
          end else if (sb_count_q >= new_sb) begin
            state_q    <= StData;
            rd_count_q <= '0;
            wr_count_q <= '0;
          end
        end
        StData: begin
          if (rd_fire) begin
            rd_count_q <= rd_count_q + 1'b1;
          end
          if (wr_fire) begin
            wr_count_q <= wr_count_q + 1'b1;
          end
          // the last sub-block write must have left the skid before the tag is given back
          if ((wr_count_q == words) && !sba_wr_valid_o) begin
            state_q <= StSbReturn;
          end
        end
        StSbReturn: begin
          if (sb_count_q <= new_sb) begin
            state_q <= StPayWrite;
          end else if (sb_ret_ready_i) begin
            sb_count_q <= sb_count_q - 1'b1;
          end
        end
        StPayWrite: begin
          if (pay_ready_i) begin
            state_q <= StClaim;
          end
        end
        StClaim: begin
          if (!claim_rel_valid_o || claim_rel_ready_i) begin
            state_q <= StRelease;
          end
        end
        StRelease: begin
          if (upd_ready_i) begin
            state_q <= ev_hold ? StHold : StDone;
          end
        end
        StHold: begin
          if (!ev_hold) begin
            state_q <= StDone;
          end
        end
        StDone:  state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && ins_valid_i) begin
      ins_q <= ins_i;
    end
    if (state_q == StLookupRsp && rsp_valid_i) begin
      tag_q <= rsp_i.idx;
    end
    if (state_q == StPayRsp && pay_rvalid_i) begin
      ptr_q <= pay_rdata_i.body;
    end
    if (state_q == StSbAlloc && sb_gnt_i) begin
      ptr_q[sb_count_q[2:0]] <= sb_ptr_i;
    end
  end

`ifndef SYNTHESIS
  a_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_q == (state_q == StIdle));

  a_obuf_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    obuf_rd_valid_o && !obuf_rd_ready_i |=> obuf_rd_valid_o && $stable(
      obuf_rd_o
  ));

  a_sba_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sba_wr_valid_o && !sba_wr_ready_i |=> sba_wr_valid_o && $stable(
      sba_wr_o
  ));

  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) obuf_rsp_valid_i |-> rsp_room);

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) obuf_rsp_valid_i |-> inflight_q != '0);

  // the busy flag is set a cycle after the answer that hands out the tag
  a_tag_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {StPayRsp, StSbAlloc, StData, StSbReturn, StPayWrite, StClaim} &&
    $past(
      state_q
  ) != StLookupRsp |-> busy_i[tag_q[IdxW-1:0]]);
`endif

endmodule
