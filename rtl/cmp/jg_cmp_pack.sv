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

  localparam int unsigned LineW = jg_pkg::DataW;
  localparam int unsigned WordIdxW = jg_pkg::ObufWordW;
  localparam int unsigned ObufDepth = Slots * jg_pkg::LinesPerGranule;
  localparam int unsigned FillW = $clog2(jg_pkg::LineBytes);
  localparam int unsigned PieceCountW = $clog2(PieceBytes + 1);
  localparam int unsigned TotalW = PosW + 1;

  typedef enum logic [2:0] {
    PackIdle,
    PackSeq,
    PackRaw,
    PackFlush,
    PackDone
  } pack_state_e;

  pack_state_e                               state_q;

  // output buffer slots: one being written, the others handed to the tag unit in order
  logic        [Slots-1:0]                   used_q;
  logic        [Slots-1:0]                   handed_q;
  logic                                      head_q;
  logic                                      wslot_q;
  logic        [Slots-1:0][jg_pkg::LenW-1:0] length_q;
  logic                                      free_slot;
  logic                                      any_free;
  logic                                      open;

  assign any_free  = (used_q != '1);
  assign free_slot = used_q[0];
  assign open      = (state_q == PackIdle) && rec_valid_i && any_free;
  assign holding_o = (state_q != PackIdle) || (handed_q != '0);

  // granule in progress
  logic                       slot_q;
  logic [           1:0]      seq_idx_q;
  logic                       in_seq_q;
  logic [      PosW-1:0]      lit_rem_q;
  logic [      PosW-1:0]      lit_ptr_q;
  logic [  WordIdxW-1:0]      word_q;
  logic [  WordIdxW-1:0]      copy_q;
  logic [     FillW-1:0]      fill_q;
  logic [StageBytes-1:0][7:0] stage_q;
  logic [    TotalW-1:0]      total_q;
  logic                       raw_q;

  seq_t                       seq;
  logic [           1:0]      seq_sel;

  assign seq_sel = seq_idx_q;
  always_comb begin
    seq = rec_i.seq[0];
    for (int s = 1; s < SeqPerRec; s++) begin
      if (seq_sel == 2'(s)) begin
        seq = rec_i.seq[s];
      end
    end
  end

  // piece of the block for this cycle
  logic [       PosW-1:0]      lit_len_eff;
  logic [       PosW-1:0]      lit_ptr_eff;
  logic [       PosW-1:0]      match_code;
  logic [            2:0]      head_len;
  logic [            2:0]      tail_len;
  logic [            4:0]      lit_take;
  logic                        lits_done;
  logic [       ExtMax:0][7:0] head;
  logic [     ExtMax+1:0][7:0] tail;
  logic [LitPerCycle-1:0][7:0] literals;
  logic [3*WordBytes-1:0][7:0] literal_pair;
  logic [     ChunkW-1:0]      lit_word;
  logic [ PieceBytes-1:0][7:0] piece;
  logic [PieceCountW-1:0]      piece_len;

  assign lit_len_eff = in_seq_q ? lit_rem_q : seq.lit_len;
  assign lit_ptr_eff = in_seq_q ? lit_ptr_q : seq.lit_start;
  assign match_code = seq.match_len - PosW'(MinMatch);
  assign lit_word = lit_ptr_eff[PosW-2:3];
  assign literal_pair[WordBytes-1:0] = inbuf_i[slot_q][lit_word];
  assign literal_pair[2*WordBytes-1:WordBytes] = inbuf_i[slot_q][lit_word+ChunkW'(1)];
  assign literal_pair[3*WordBytes-1:2*WordBytes] = inbuf_i[slot_q][lit_word+ChunkW'(2)];
  assign literals = literal_pair[lit_ptr_eff[2:0]+:LitPerCycle];
  assign lit_take = (lit_len_eff > PosW'(LitPerCycle)) ? 5'(LitPerCycle) : lit_len_eff[4:0];
  assign lits_done = (lit_len_eff <= PosW'(LitPerCycle));

  always_comb begin
    logic [3:0] lit_nibble;
    logic [3:0] match_nibble;

    lit_nibble       = (seq.lit_len >= PosW'(15)) ? 4'hf : seq.lit_len[3:0];
    match_nibble     = !seq.has_match ? 4'h0 : (match_code >= PosW'(15)) ? 4'hf : match_code[3:0];
    head[0]          = {lit_nibble, match_nibble};
    head[ExtMax:1]   = ext_bytes(seq.lit_len);
    head_len         = in_seq_q ? 3'd0 : 3'd1 + ext_count(seq.lit_len);

    tail[0]          = seq.off[7:0];
    tail[1]          = 8'(seq.off >> 8);
    tail[ExtMax+1:2] = ext_bytes(match_code);
    tail_len         = (lits_done && seq.has_match) ? 3'd2 + ext_count(match_code) : 3'd0;
  end

  // the next sequence of the record goes into the same cycle when its literals fit
  seq_t                        seq_b;
  logic                        next_valid;
  logic                        after_next_valid;
  logic                        take_b;
  logic [       PosW-1:0]      match_code_b;
  logic [            2:0]      tail_len_b;
  logic [            3:0]      lit_take_b;
  logic [     ExtMax+1:0][7:0] tail_b;
  logic [  WordBytes-1:0][7:0] literals_b;
  logic [2*WordBytes-1:0][7:0] literal_pair_b;
  logic [     ChunkW-1:0]      lit_word_b;

  always_comb begin
    seq_b            = '0;
    after_next_valid = 1'b0;
    for (int s = 1; s < SeqPerRec; s++) begin
      if (seq_sel == 2'(s - 1)) begin
        seq_b = rec_i.seq[s];
      end
      if ((s >= 2) && (seq_sel == 2'(s - 2))) begin
        after_next_valid = rec_i.seq[s].valid;
      end
    end
  end

  assign next_valid = seq_b.valid;
  assign take_b = lits_done && next_valid && (seq_b.lit_len <= PosW'(WordBytes));
  assign match_code_b = seq_b.match_len - PosW'(MinMatch);
  assign lit_word_b = seq_b.lit_start[PosW-2:3];
  assign literal_pair_b[WordBytes-1:0] = inbuf_i[slot_q][lit_word_b];
  assign literal_pair_b[2*WordBytes-1:WordBytes] = inbuf_i[slot_q][lit_word_b+1'b1];
  assign literals_b = literal_pair_b[seq_b.lit_start[2:0]+:WordBytes];
  assign lit_take_b = seq_b.lit_len[3:0];
  assign tail_b[0] = seq_b.off[7:0];
  assign tail_b[1] = 8'(seq_b.off >> 8);
  assign tail_b[ExtMax+1:2] = ext_bytes(match_code_b);
  assign tail_len_b = seq_b.has_match ? 3'd2 + ext_count(match_code_b) : 3'd0;

  logic [3:0] match_nibble_b;

  assign match_nibble_b = !seq_b.has_match ? 4'h0 :
      (match_code_b >= PosW'(15)) ? 4'hf : match_code_b[3:0];

  always_comb begin
    int unsigned index;
    piece = '0;
    index = 0;
    for (int h = 0; h <= ExtMax; h++) begin
      if (3'(h) < head_len) begin
        piece[index] = head[h];
        index        = index + 1;
      end
    end
    for (int l = 0; l < LitPerCycle; l++) begin
      if (5'(l) < lit_take) begin
        piece[index] = literals[l];
        index        = index + 1;
      end
    end
    for (int t = 0; t <= ExtMax + 1; t++) begin
      if (3'(t) < tail_len) begin
        piece[index] = tail[t];
        index        = index + 1;
      end
    end
    if (take_b) begin
      piece[index] = {lit_take_b, match_nibble_b};
      index = index + 1;
      for (int l = 0; l < WordBytes; l++) begin
        if (4'(l) < lit_take_b) begin
          piece[index] = literals_b[l];
          index        = index + 1;
        end
      end
      for (int t = 0; t <= ExtMax + 1; t++) begin
        if (3'(t) < tail_len_b) begin
          piece[index] = tail_b[t];
          index        = index + 1;
        end
      end
    end
  end

  assign piece_len = PieceCountW'(head_len) + PieceCountW'(lit_take) + PieceCountW'(tail_len) +
      (take_b ? PieceCountW'(1) + PieceCountW'(lit_take_b) + PieceCountW'(tail_len_b) : '0);

  logic emit;
  logic drop;

  assign drop = (state_q == PackSeq) && rec_valid_i && !rec_i.raw && abort_i[slot_q];
  assign emit = (state_q == PackSeq) && rec_valid_i && !rec_i.raw && !abort_i[slot_q];

  // the piece is registered, then appended to the staging bytes; a full line goes to the buffer
  logic                        piece_valid_q;
  logic [ PieceBytes-1:0][7:0] piece_q;
  logic [PieceCountW-1:0]      piece_len_q;
  logic [ StageBytes-1:0][7:0] stage_n;
  logic [        FillW:0]      fill_sum;
  logic                        line_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
    end else begin
      piece_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      piece_q     <= piece;
      piece_len_q <= piece_len;
    end
  end

  assign fill_sum  = (FillW + 1)'(fill_q) + (FillW + 1)'(piece_len_q);
  assign line_full = piece_valid_q && fill_sum[FillW];

  always_comb begin
    stage_n = stage_q;
    for (int i = 0; i < PieceBytes; i++) begin
      if (PieceCountW'(i) < piece_len_q) begin
        stage_n[int'(fill_q)+i] = piece_q[i];
      end
    end
  end

  logic seq_end;
  logic rec_end;

  assign seq_end = lits_done;
  assign rec_end = seq_end && (take_b ? !after_next_valid : !next_valid);

  // raw copy of the input lines
  logic raw_write;
  logic raw_last;

  assign raw_write = (state_q == PackRaw) && (lines_i[slot_q] > LineCountW'(copy_q));
  assign raw_last  = raw_write && (copy_q == '1);

  // buffer writes
  logic                         obuf_we;
  logic [$clog2(ObufDepth)-1:0] obuf_waddr;
  logic [            LineW-1:0] obuf_wdata;

  // the raw copy wins over a last piece of the same granule, which it overwrites anyway
  logic                         flush_write;

  assign flush_write = (state_q == PackFlush) && !piece_valid_q && (fill_q != '0);

  always_comb begin
    obuf_we    = 1'b0;
    obuf_waddr = {wslot_q, word_q};
    obuf_wdata = stage_n[jg_pkg::LineBytes-1:0];
    if (raw_write) begin
      obuf_we    = 1'b1;
      obuf_waddr = {wslot_q, copy_q};
      obuf_wdata = inbuf_i[slot_q][WordsPerLine*copy_q+:WordsPerLine];
    end else if (line_full) begin
      obuf_we = 1'b1;
    end else if (flush_write) begin
      obuf_we    = 1'b1;
      obuf_wdata = stage_q[jg_pkg::LineBytes-1:0];
    end
  end

  jg_ram_1r1w #(
      .Depth(ObufDepth),
      .Width(LineW)
  ) u_obuf (
      .clk_i  (clk_i),
      .re_i   (rd_valid_i),
      .raddr_i({head_q, rd_word_i}),
      .rdata_o(rd_data_o),
      .we_i   (obuf_we),
      .waddr_i(obuf_waddr),
      .wdata_i(obuf_wdata)
  );

  assign rd_len_o = length_q[head_q];

  // result
  logic finish;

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
      done_len_o = jg_pkg::jg_len_t'(total_q);
    end
  end

  logic keep;
  assign keep = (done_fmt_o == jg_pkg::FmtLz4) || (done_fmt_o == jg_pkg::FmtRaw);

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
      total_q   <= '0;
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
            total_q   <= '0;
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
            total_q <= total_q + TotalW'(piece_len);
            if (seq_end) begin
              in_seq_q  <= 1'b0;
              seq_idx_q <= rec_end ? '0 : seq_idx_q + (take_b ? 2'd2 : 2'd1);
              if (rec_end && rec_i.last) begin
                state_q <= PackFlush;
              end
            end else begin
              in_seq_q  <= 1'b1;
              lit_rem_q <= lit_len_eff - PosW'(lit_take);
              lit_ptr_q <= lit_ptr_eff + PosW'(lit_take);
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
          if (!piece_valid_q) begin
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

  // staging bytes, cleared when a granule opens
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      fill_q  <= '0;
      stage_q <= '0;
    end else if (open) begin
      word_q  <= '0;
      fill_q  <= '0;
      stage_q <= '0;
    end else if (piece_valid_q) begin
      fill_q <= fill_sum[FillW-1:0];
      if (fill_sum[FillW]) begin
        stage_q <= {{jg_pkg::LineBytes{8'h00}}, stage_n[StageBytes-1:jg_pkg::LineBytes]};
        word_q  <= word_q + 1'b1;
      end else begin
        stage_q <= stage_n;
      end
    end
  end

  // output buffer ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      handed_q <= '0;
      head_q   <= 1'b0;
      length_q <= '0;
    end else begin
      if (open) begin
        used_q[free_slot] <= 1'b1;
      end
      if (finish) begin
        if (keep) begin
          handed_q[wslot_q] <= 1'b1;
          length_q[wslot_q] <= done_len_o;
          if (handed_q == '0) begin
            head_q <= wslot_q;
          end
        end else begin
          used_q[wslot_q] <= 1'b0;
        end
      end
      if (release_i) begin
        used_q[head_q]   <= 1'b0;
        handed_q[head_q] <= 1'b0;
        head_q           <= !head_q;
      end
    end
  end

`ifndef SYNTHESIS
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> handed_q[head_q]);
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> handed_q[head_q]);
  a_lz4_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish && (done_fmt_o == jg_pkg::FmtLz4) |-> total_q <= TotalW'(jg_pkg::MaxLz4Stored));
  a_piece_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> seq.valid && (piece_len <= PieceCountW'(PieceBytes)));
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_fmt_o
  ) && $stable(
      done_len_o
  ));
`endif

endmodule
