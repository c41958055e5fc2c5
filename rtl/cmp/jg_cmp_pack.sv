module jg_cmp_pack
  import jg_cmp_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  inbuf_t                                                   inbuf_i,
    input  logic             [            Slots-1:0][LineCountW-1:0] lines_i,
    input  logic             [            Slots-1:0]                 zero_i,
    input  logic             [            Slots-1:0]                 triv_i,
    input  logic             [            Slots-1:0]                 abort_i,
    // records from the match selection
    input  logic                                                     rec_valid_i,
    output logic                                                     rec_ready_o,
    input  rec_t                                                     rec_i,
    // finished granule
    output logic                                                     done_valid_o,
    input  logic                                                     done_ready_i,
    output logic                                                     done_slot_o,
    output jg_pkg::jg_fmt_e                                          done_fmt_o,
    output jg_pkg::jg_len_t                                          done_len_o,
    // output buffer read by the tag unit and its release
    input  logic                                                     rd_valid_i,
    input  logic             [jg_pkg::ObufWordW-1:0]                 rd_word_i,
    output jg_pkg::jg_data_t                                         rd_data_o,
    output jg_pkg::jg_len_t                                          rd_len_o,
    input  logic                                                     release_i,
    output logic                                                     holding_o
);

  localparam int unsigned WordIdxW = jg_pkg::ObufWordW;
  localparam int unsigned PieceCountW = $clog2(PieceBytes + 1);
  localparam int unsigned TotalW = PosW + 1;

  typedef enum logic [2:0] {
    PackIdle,
    PackSeq,
    PackRaw,
    PackFlush,
    PackDone
  } pack_state_e;

  pack_state_e                state_q;

  // granule in progress
  logic                       slot_q;
  logic                       wslot_q;
  logic        [         1:0] seq_idx_q;
  logic                       in_seq_q;
  logic        [    PosW-1:0] lit_rem_q;
  logic        [    PosW-1:0] lit_ptr_q;
  logic        [WordIdxW-1:0] copy_q;
  logic                       raw_q;

  // output buffers
  logic                       any_free;
  logic                       free_slot;
  logic        [   Slots-1:0] handed;
  logic        [  TotalW-1:0] total;
  logic                       open;

  assign open      = (state_q == PackIdle) && rec_valid_i && any_free;
  assign holding_o = (state_q != PackIdle) || (handed != '0);

  logic emit;
  logic drop;

  assign drop = (state_q == PackSeq) && rec_valid_i && !rec_i.raw && abort_i[slot_q];
  assign emit = (state_q == PackSeq) && rec_valid_i && !rec_i.raw && !abort_i[slot_q];

  // pieces of the block
  logic [       PosW-1:0]      lit_len_eff;
  logic [       PosW-1:0]      lit_ptr_eff;
  logic [            1:0]      taken;
  logic                        seq_end;
  logic                        rec_end;
  logic                        plan_valid;
  logic                        part_valid;
  logic                        piece_valid;
  logic [ PieceBytes-1:0][7:0] piece;
  logic [PieceCountW-1:0]      piece_len;

  jg_cmp_pack_piece u_piece (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inbuf_i      (inbuf_i),
      .slot_i       (slot_q),
      .seq_i        (rec_i.seq),
      .seq_idx_i    (seq_idx_q),
      .in_seq_i     (in_seq_q),
      .lit_rem_i    (lit_rem_q),
      .lit_ptr_i    (lit_ptr_q),
      .emit_i       (emit),
      .lit_len_o    (lit_len_eff),
      .lit_ptr_o    (lit_ptr_eff),
      .taken_o      (taken),
      .seq_end_o    (seq_end),
      .rec_end_o    (rec_end),
      .plan_valid_o (plan_valid),
      .part_valid_o (part_valid),
      .piece_valid_o(piece_valid),
      .piece_o      (piece),
      .piece_len_o  (piece_len)
  );

  // raw copy of the input lines
  logic             raw_write;
  logic             raw_last;
  jg_pkg::jg_data_t raw_line;

  assign raw_write = (state_q == PackRaw) && (lines_i[slot_q] > LineCountW'(copy_q));
  assign raw_last  = raw_write && (copy_q == '1);
  assign raw_line  = inbuf_i[slot_q][WordsPerLine*copy_q+:WordsPerLine];

  // the last piece has left the pipeline
  logic drained;
  logic flush;

  assign drained = !plan_valid && !part_valid && !piece_valid;
  assign flush   = (state_q == PackFlush) && drained;

  // result
  logic finish;
  logic keep;

  assign rec_ready_o = (emit && rec_end) || drop || raw_last;
  assign done_valid_o = (state_q == PackDone) && (lines_i[slot_q] == LineCountW'(jg_pkg::LinesPerGranule));
  assign done_slot_o = slot_q;
  assign finish = done_valid_o && done_ready_i;

  always_comb begin
    if (zero_i[slot_q]) begin
      done_fmt_o = jg_pkg::FmtZero;
      done_len_o = '0;
    end else if (triv_i[slot_q]) begin
      done_fmt_o = jg_pkg::FmtTrivial;
      done_len_o = jg_pkg::jg_len_t'(14);
    end else if (raw_q) begin
      done_fmt_o = jg_pkg::FmtRaw;
      done_len_o = jg_pkg::jg_len_t'(jg_pkg::GranuleBytes);
    end else begin
      done_fmt_o = jg_pkg::FmtLz4;
      done_len_o = jg_pkg::jg_len_t'(total);
    end
  end

  assign keep = (done_fmt_o == jg_pkg::FmtLz4) || (done_fmt_o == jg_pkg::FmtRaw);

  // staging line and output buffers
  jg_cmp_pack_store u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .open_i       (open),
      .wslot_i      (wslot_q),
      .piece_valid_i(piece_valid),
      .piece_i      (piece),
      .piece_len_i  (piece_len),
      .raw_write_i  (raw_write),
      .copy_i       (copy_q),
      .raw_line_i   (raw_line),
      .flush_i      (flush),
      .finish_i     (finish),
      .keep_i       (keep),
      .len_i        (done_len_o),
      .any_free_o   (any_free),
      .free_slot_o  (free_slot),
      .handed_o     (handed),
      .total_o      (total),
      .rd_valid_i   (rd_valid_i),
      .rd_word_i    (rd_word_i),
      .rd_data_o    (rd_data_o),
      .rd_len_o     (rd_len_o),
      .release_i    (release_i)
  );

  // packer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= PackIdle;
      slot_q    <= 1'b0;
      wslot_q   <= 1'b0;
      seq_idx_q <= '0;
      in_seq_q  <= 1'b0;
      lit_rem_q <= '0;
      lit_ptr_q <= '0;
      copy_q    <= '0;
      raw_q     <= 1'b0;
    end else begin
      case (state_q)
        PackIdle: begin
          if (open) begin
            state_q   <= rec_i.raw ? PackRaw : PackSeq;
            slot_q    <= rec_i.slot;
            wslot_q   <= free_slot;
            seq_idx_q <= '0;
            in_seq_q  <= 1'b0;
            copy_q    <= '0;
            raw_q     <= rec_i.raw;
          end
        end
        PackSeq: begin
          if (rec_valid_i && rec_i.raw) begin
            state_q <= PackRaw;
            raw_q   <= 1'b1;
            copy_q  <= '0;
          end else if (drop) begin
            in_seq_q  <= 1'b0;
            seq_idx_q <= '0;
          end else if (emit) begin
            if (seq_end) begin
              in_seq_q  <= 1'b0;
              seq_idx_q <= rec_end ? '0 : seq_idx_q + taken;
              if (rec_end && rec_i.last) begin
                state_q <= PackFlush;
              end
            end else begin
              in_seq_q  <= 1'b1;
              lit_rem_q <= lit_len_eff - PosW'(2 * LitPerCycle);
              lit_ptr_q <= lit_ptr_eff + PosW'(2 * LitPerCycle);
            end
          end
        end
        PackRaw: begin
          if (raw_write) begin
            copy_q <= copy_q + 1'b1;
            if (raw_last) begin
              state_q <= PackDone;
            end
          end
        end
        PackFlush: begin
          if (drained) begin
            state_q <= PackDone;
          end
        end
        PackDone: begin
          if (finish) begin
            state_q <= PackIdle;
          end
        end
        default: state_q <= PackIdle;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_lz4_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish && (done_fmt_o == jg_pkg::FmtLz4) |-> total <= TotalW'(jg_pkg::MaxLz4Stored));
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_fmt_o
  ) && $stable(
      done_len_o
  ));

  // results and stalls
  cp_result_lz4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && (done_fmt_o == jg_pkg::FmtLz4));
  cp_result_raw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && (done_fmt_o == jg_pkg::FmtRaw));
  cp_result_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish && (done_fmt_o == jg_pkg::FmtZero));
  cp_result_trivial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    finish && (done_fmt_o == jg_pkg::FmtTrivial));
  cp_lz4_near_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    finish && (done_fmt_o == jg_pkg::FmtLz4) && (total > TotalW'(jg_pkg::MaxLz4Stored - 16)));
  cp_raw_after_sequences :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PackSeq) && rec_valid_i && rec_i.raw && (total != '0));
  cp_raw_write_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == PackRaw) && !raw_write);
  cp_finish_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && !done_ready_i);
  cp_no_free_buffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == PackIdle) && rec_valid_i && !any_free);
`endif

endmodule
