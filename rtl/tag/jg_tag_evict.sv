module jg_tag_evict
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter type xfer_req_t = jg_xfer_req_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          start_valid_i,
    input  ev_start_t     start_i,
    output logic          free_o,
    input  logic          ref_valid_i,
    input  jg_tag_idx_t   ref_idx_i,
    // payload array
    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output pay_req_t      pay_o,
    input  logic          pay_rvalid_i,
    input  jg_tag_pay_t   pay_rdata_i,
    // translation table
    output logic          stt_valid_o,
    input  logic          stt_ready_i,
    output jg_stt_op_e    stt_op_o,
    output jg_granule_t   stt_granule_o,
    output jg_stt_entry_t stt_entry_o,
    input  logic          stt_rsp_valid_i,
    input  jg_stt_entry_t stt_entry_i,
    input  logic          stt_err_i,
    // sectors
    output logic          sec_req_o,
    output logic          sec_more_o,
    input  logic          sec_gnt_i,
    input  jg_sector_t    sec_i,
    output logic          sec_free_valid_o,
    input  logic          sec_free_ready_i,
    output jg_sector_t    sec_free_o,
    // scatter
    output logic          scatter_valid_o,
    input  logic          scatter_ready_i,
    output xfer_req_t     scatter_o,
    input  logic          scatter_done_i,
    input  logic          scatter_err_i,
    // completion
    output logic          claim_rel_valid_o,
    input  logic          claim_rel_ready_i,
    output logic          upd_valid_o,
    input  logic          upd_ready_i,
    output tag_upd_t      upd_o,
    output logic          err_valid_o,
    input  logic          err_ready_i,
    output jg_err_t       err_o,
    output logic          drop_valid_o,
    input  logic          drop_ready_i,
    output ev_start_t     drop_o,
    output logic          done_o,
    output logic          failed_o,
    output logic          tag_valid_o,
    output jg_tag_idx_t   tag_o,
    output logic          for_alloc_o,
    output logic          alloc_start_o
);

  typedef enum logic [3:0] {
    StIdle,
    StPayRead,
    StPayRsp,
    StSttRead,
    StSttRsp,
    StSecAlloc,
    StScatter,
    StScatterWait,
    StSecUndo,
    StError,
    StSttWrite,
    StSecFree,
    StClaim,
    StRelease,
    StDrop
  } state_e;

  state_e state_q;
  ev_start_t ev_q;
  logic referenced_q;
  logic failed_q;
  jg_tag_pay_t pay_q;
  logic [2:0] old_n_q;
  logic [2:0] new_n;
  logic [2:0] sec_ptr_q;
  logic [SectorsPerGranule-1:0][SectorW-1:0] old_sector_q;
  logic [SectorsPerGranule-1:0][SectorW-1:0] sector_q;
  jg_stt_entry_t new_entry;

  assign new_n = sectors_for(pay_q.fmt, pay_q.length);

  logic unused_bits;
  assign unused_bits = ^{pay_q.dirty, stt_entry_i.rsvd, stt_entry_i.poison};

  always_comb begin
    new_entry        = '0;
    new_entry.fmt    = pay_q.fmt;
    new_entry.poison = pay_q.poison;
    case (pay_q.fmt)
      FmtTrivial: begin
        new_entry.length = LenW'(14);
        new_entry.body   = triv_to_block(jg_triv_t'(pay_q.body[$bits(jg_triv_t)-1:0]));
      end
      FmtZero: new_entry.length = '0;
      default: begin
        new_entry.length = pay_q.length;
        for (int i = 0; i < SectorsPerGranule; i++) begin
          if (3'(i) < new_n) begin
            new_entry.body[SectorW*i+:SectorW] = sector_q[i];
          end
        end
      end
    endcase
  end

  assign free_o = (state_q == StIdle);
  assign tag_valid_o = (state_q != StIdle) && (state_q != StDrop);
  assign tag_o = ev_q.idx;

  assign pay_valid_o = (state_q == StPayRead);
  assign pay_o = '{we: 1'b0, idx: ev_q.idx, data: '0};

  assign stt_valid_o = (state_q == StSttRead) || (state_q == StSttWrite);
  assign stt_op_o = (state_q == StSttWrite) ? SttWrite : SttRead;
  assign stt_granule_o = ev_q.granule;
  assign stt_entry_o = new_entry;

  assign sec_req_o = (state_q == StSecAlloc) && (sec_ptr_q < new_n);
  assign sec_more_o = (state_q == StSecAlloc) && (sec_ptr_q + 1'b1 < new_n);

  // the surplus of the old sectors, or the sectors taken for a failed attempt
  assign sec_free_valid_o = ((state_q == StSecFree) && (sec_ptr_q < old_n_q)) ||
      ((state_q == StSecUndo) && (sec_ptr_q < new_n));
  assign sec_free_o = (state_q == StSecFree) ? old_sector_q[sec_ptr_q[1:0]] : sector_q[sec_ptr_q[1:0]];

  assign scatter_valid_o = (state_q == StScatter);
  assign scatter_o = '{
          tag: ev_q.idx,
          beats: beats_for(pay_q.fmt, pay_q.length),
          sector: sector_q,
          ptr: pay_q.body
      };

  assign claim_rel_valid_o = (state_q == StClaim);

  assign upd_valid_o = (state_q == StRelease);
  assign upd_o = '{idx: ev_q.idx, busy_clr: 1'b1, dirty_set: 1'b0, dirty_clr: !failed_q};

  assign err_valid_o = (state_q == StError);
  assign err_o = '{code: ErrDramWrite, addr: (DramAddrW + 1)'({sector_q[0], 8'b0})};

  assign drop_valid_o = (state_q == StDrop);
  assign drop_o = ev_q;

  assign done_o = (state_q == StRelease) && upd_ready_i;
  assign failed_o = failed_q;

  // evictions for a waiting allocation
  logic alloc_start_q;

  assign for_alloc_o   = (state_q != StIdle) && ev_q.for_alloc;
  assign alloc_start_o = alloc_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      referenced_q  <= 1'b0;
      failed_q      <= 1'b0;
      old_n_q       <= '0;
      sec_ptr_q     <= '0;
      alloc_start_q <= 1'b0;
    end else begin
      alloc_start_q <= (state_q == StIdle) && start_valid_i && start_i.for_alloc;
      if (ref_valid_i && (ref_idx_i == ev_q.idx) && (state_q != StIdle)) begin
        referenced_q <= 1'b1;
      end
      case (state_q)
        StIdle: begin
          if (start_valid_i) begin
            state_q      <= StPayRead;
            referenced_q <= 1'b0;
            failed_q     <= 1'b0;
          end
        end
        StPayRead: begin
          if (pay_ready_i) begin
            state_q <= StPayRsp;
          end
        end
        StPayRsp: begin
          if (pay_rvalid_i) begin
            state_q <= StSttRead;
          end
        end
        StSttRead: begin
          if (stt_ready_i) begin
            state_q <= StSttRsp;
          end
        end
        StSttRsp: begin
          // without the old entry its sectors are unknown, so the attempt is abandoned
          if (stt_rsp_valid_i) begin
            old_n_q   <= stt_err_i ? 3'd0 : sectors_for(stt_entry_i.fmt, stt_entry_i.length);
            sec_ptr_q <= stt_err_i ? 3'd0 : sectors_for(stt_entry_i.fmt, stt_entry_i.length);
            if (stt_err_i) begin
              failed_q <= 1'b1;
              state_q  <= StRelease;
            end else begin
              state_q <= StSecAlloc;
            end
          end
        end
        StSecAlloc: begin
          if (sec_gnt_i) begin
            sec_ptr_q <= sec_ptr_q + 1'b1;
          end else if (sec_ptr_q >= new_n) begin
            state_q <= (new_n == '0) ? StSttWrite : StScatter;
          end
        end
        StScatter: begin
          if (scatter_ready_i) begin
            state_q <= StScatterWait;
          end
        end
        StScatterWait: begin
          if (scatter_done_i) begin
            if (scatter_err_i) begin
              failed_q  <= 1'b1;
              sec_ptr_q <= old_n_q;
              state_q   <= StSecUndo;
            end else begin
              state_q <= StSttWrite;
            end
          end
        end
        StSecUndo: begin
          if (sec_ptr_q >= new_n) begin
            state_q <= StError;
          end else if (sec_free_ready_i) begin
            sec_ptr_q <= sec_ptr_q + 1'b1;
          end
        end
        StError: begin
          if (err_ready_i) begin
            state_q <= StRelease;
          end
        end
        StSttWrite: begin
          if (stt_ready_i) begin
            sec_ptr_q <= new_n;
            state_q   <= StSecFree;
          end
        end
        StSecFree: begin
          if (sec_ptr_q >= old_n_q) begin
            state_q <= StClaim;
          end else if (sec_free_ready_i) begin
            sec_ptr_q <= sec_ptr_q + 1'b1;
          end
        end
        StClaim: begin
          if (claim_rel_ready_i) begin
            state_q <= StRelease;
          end
        end
        StRelease: begin
          if (upd_ready_i) begin
            state_q <= (ev_q.victim && !referenced_q && !failed_q) ? StDrop : StIdle;
          end
        end
        StDrop: begin
          if (drop_ready_i) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_valid_i) begin
      ev_q <= start_i;
    end
    if (state_q == StPayRsp && pay_rvalid_i) begin
      pay_q <= pay_rdata_i;
      if (pay_rdata_i.fmt == FmtRaw) begin
        pay_q.length <= LenW'(GranuleBytes);
      end
    end
    if (state_q == StSttRsp && stt_rsp_valid_i) begin
      for (int i = 0; i < SectorsPerGranule; i++) begin
        old_sector_q[i] <= stt_entry_i.body[SectorW*i+:SectorW];
        sector_q[i]     <= stt_entry_i.body[SectorW*i+:SectorW];
      end
    end
    if (state_q == StSecAlloc && sec_gnt_i) begin
      sector_q[sec_ptr_q[1:0]] <= sec_i;
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |-> state_q == StIdle);

  a_scatter_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scatter_valid_o && !scatter_ready_i |=> scatter_valid_o && $stable(
      scatter_o
  ));

  a_stt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stt_valid_o && !stt_ready_i |=> stt_valid_o && $stable(
      stt_entry_o
  ) && $stable(
      stt_op_o
  ));

  a_sector_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) old_n_q <= 3'(SectorsPerGranule));
`endif

endmodule
