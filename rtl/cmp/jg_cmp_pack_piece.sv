module jg_cmp_pack_piece
  import jg_cmp_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  inbuf_t                                 inbuf_i,
    input  logic                                   slot_i,
    input  seq_t   [           SeqPerRec-1:0]      seq_i,
    input  logic   [                     1:0]      seq_idx_i,
    input  logic                                   in_seq_i,
    input  logic   [                PosW-1:0]      lit_rem_i,
    input  logic   [                PosW-1:0]      lit_ptr_i,
    input  logic                                   emit_i,
    output logic   [                PosW-1:0]      lit_len_o,
    output logic   [                PosW-1:0]      lit_ptr_o,
    output logic   [                     1:0]      taken_o,
    output logic                                   seq_end_o,
    output logic                                   rec_end_o,
    output logic                                   plan_valid_o,
    output logic                                   part_valid_o,
    output logic                                   piece_valid_o,
    output logic   [          PieceBytes-1:0][7:0] piece_o,
    output logic   [$clog2(PieceBytes+1)-1:0]      piece_len_o
);

  localparam int unsigned PieceCountW = $clog2(PieceBytes + 1);

  seq_t       seq;
  logic [1:0] seq_sel;

  assign seq_sel = seq_idx_i;

  always_comb begin
    seq = seq_i[0];
    for (int s = 1; s < SeqPerRec; s++) begin
      if (seq_sel == 2'(s)) begin
        seq = seq_i[s];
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
  logic                        split;
  logic                        split_done;
  logic [            4:0]      lit_take_split;
  logic [            2:0]      tail_len_split;
  logic [       ExtMax:0][7:0] head;
  logic [     ExtMax+1:0][7:0] tail;
  logic [ PieceBytes-1:0][7:0] piece;
  logic [PieceCountW-1:0]      piece_len;

  assign lit_len_eff = in_seq_i ? lit_rem_i : seq.lit_len;
  assign lit_ptr_eff = in_seq_i ? lit_ptr_i : seq.lit_start;
  assign match_code = seq.match_len - PosW'(MinMatch);
  assign lit_take = (lit_len_eff > PosW'(LitPerCycle)) ? 5'(LitPerCycle) : lit_len_eff[4:0];
  assign lits_done = (lit_len_eff <= PosW'(LitPerCycle));

  // a literal run longer than one lane also fills the second half of the piece, and the sequence
  // ends there when the rest fits
  assign split = !lits_done;
  assign split_done = (lit_len_eff <= PosW'(2 * LitPerCycle));
  assign lit_take_split = split_done ? 5'(lit_len_eff - PosW'(LitPerCycle)) : 5'(LitPerCycle);

  always_comb begin
    logic [3:0] lit_nibble;
    logic [3:0] match_nibble;

    lit_nibble       = (seq.lit_len >= PosW'(15)) ? 4'hf : seq.lit_len[3:0];
    match_nibble     = !seq.has_match ? 4'h0 : (match_code >= PosW'(15)) ? 4'hf : match_code[3:0];
    head[0]          = {lit_nibble, match_nibble};
    head[ExtMax:1]   = ext_bytes(seq.lit_len);
    head_len         = in_seq_i ? 3'd0 : 3'd1 + ext_count(seq.lit_len);

    tail[0]          = seq.off[7:0];
    tail[1]          = 8'(seq.off >> 8);
    tail[ExtMax+1:2] = ext_bytes(match_code);
    tail_len         = (lits_done && seq.has_match) ? 3'd2 + ext_count(match_code) : 3'd0;
    tail_len_split   = (split_done && seq.has_match) ? 3'd2 + ext_count(match_code) : 3'd0;
  end

  // the next sequence of the record goes into the same cycle when its literals fit, and up to two
  // more after it when they are bare matches of three bytes (no literals, no length bytes)
  seq_t                   seq_b;
  // bare matches have no literals, so their literal start is never read
  /* verilator lint_off UNUSEDSIGNAL */
  seq_t                   seq_c;
  seq_t                   seq_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       3:0]      follow_valid;
  logic                   next_valid;
  logic                   take_b;
  logic                   take_c;
  logic                   take_d;
  logic [       2:0]      taken;
  logic [  PosW-1:0]      match_code_b;
  logic [       2:0]      tail_len_b;
  logic                   lit_ext_b;
  logic [       4:0]      lit_take_b;
  logic [ExtMax+1:0][7:0] tail_b;


  always_comb begin
    seq_b        = '0;
    seq_c        = '0;
    seq_d        = '0;
    follow_valid = '0;
    for (int s = 1; s < SeqPerRec; s++) begin
      if (seq_sel == 2'(s - 1)) begin
        seq_b           = seq_i[s];
        follow_valid[1] = seq_i[s].valid;
      end
      if ((s >= 2) && (seq_sel == 2'(s - 2))) begin
        seq_c           = seq_i[s];
        follow_valid[2] = seq_i[s].valid;
      end
      if ((s >= 3) && (seq_sel == 2'(s - 3))) begin
        seq_d           = seq_i[s];
        follow_valid[3] = seq_i[s].valid;
      end
    end
  end

  assign next_valid = seq_b.valid;
  assign take_b = lits_done && next_valid && (seq_b.lit_len <= PosW'(LitPerCycle));
  assign take_c = take_b && seq_c.valid && seq_c.has_match && (seq_c.lit_len == '0) &&
      (seq_c.match_len < PosW'(MinMatch + 15));
  assign take_d = take_c && seq_d.valid && seq_d.has_match && (seq_d.lit_len == '0) &&
      (seq_d.match_len < PosW'(MinMatch + 15));
  assign taken = 3'd1 + 3'(take_b) + 3'(take_c) + 3'(take_d);
  assign match_code_b = seq_b.match_len - PosW'(MinMatch);
  assign lit_take_b = seq_b.lit_len[4:0];
  assign lit_ext_b = (seq_b.lit_len >= PosW'(15));
  assign tail_b[0] = seq_b.off[7:0];
  assign tail_b[1] = 8'(seq_b.off >> 8);
  assign tail_b[ExtMax+1:2] = ext_bytes(match_code_b);
  assign tail_len_b = seq_b.has_match ? 3'd2 + ext_count(match_code_b) : 3'd0;

  logic [3:0] lit_nibble_b;
  logic [3:0] match_nibble_b;

  assign lit_nibble_b = lit_ext_b ? 4'hf : seq_b.lit_len[3:0];
  assign match_nibble_b = !seq_b.has_match ? 4'h0 :
      (match_code_b >= PosW'(15)) ? 4'hf : match_code_b[3:0];

  assign piece_len = PieceCountW'(head_len) + PieceCountW'(lit_take) + PieceCountW'(tail_len) +
      (take_b ? PieceCountW'(1) + PieceCountW'(lit_ext_b) + PieceCountW'(lit_take_b) +
      PieceCountW'(tail_len_b) : '0) + (take_c ? PieceCountW'(3) : '0) +
      (take_d ? PieceCountW'(3) : '0) +
      (split ? PieceCountW'(lit_take_split) + PieceCountW'(tail_len_split) : '0);

  // everything the piece is built from is registered first, so that the sequence choice and the
  // byte placement fall into separate cycles
  typedef struct packed {
    logic [ExtMax:0][7:0]   head;
    logic [2:0]             head_len;
    logic [ChunkW-1:0]      lit_word;
    logic [ExtMax+1:0][7:0] tail;
    logic                   take_b;
    logic [7:0]             token_b;
    logic                   lit_ext_b;
    logic [7:0]             ext_b;
    logic [ChunkW-1:0]      lit_word_b;
    logic [ExtMax+1:0][7:0] tail_b;
    logic [2:0][7:0]        bare_c;
    logic [2:0][7:0]        bare_d;
    logic [4:0]             a_tail_at;
    logic [4:0]             a_len;
    logic [3:0]             a_shift;
    logic [1:0]             b_lit_at;
    logic [4:0]             b_tail_at;
    logic [4:0]             b_c_at;
    logic [4:0]             b_d_at;
    logic [4:0]             b_len;
    logic [3:0]             b_shift;
  } plan_t;

  plan_t plan;
  plan_t plan_q;
  logic  plan_valid_q;

  always_comb begin
    logic [4:0] take_b_lits;
    logic [2:0] take_b_tail;

    take_b_lits = take_b ? lit_take_b : split ? lit_take_split : '0;
    take_b_tail = take_b ? tail_len_b : split ? tail_len_split : '0;

    plan = '0;
    plan.head = head;
    plan.head_len = head_len;
    plan.lit_word = lit_ptr_eff[PosW-2:3];
    plan.tail = tail;
    plan.take_b = take_b;
    plan.token_b = {lit_nibble_b, match_nibble_b};
    plan.lit_ext_b = take_b && lit_ext_b;
    plan.ext_b = 8'(seq_b.lit_len - PosW'(15));
    plan.lit_word_b = split ? lit_ptr_eff[PosW-2:3] + ChunkW'(LitPerCycle / WordBytes) :
        seq_b.lit_start[PosW-2:3];
    plan.tail_b = split ? tail : tail_b;
    plan.bare_c = {8'(seq_c.off >> 8), seq_c.off[7:0], 4'h0, 4'(seq_c.match_len - PosW'(MinMatch))};
    plan.bare_d = {8'(seq_d.off >> 8), seq_d.off[7:0], 4'h0, 4'(seq_d.match_len - PosW'(MinMatch))};

    // byte positions inside the two halves, so that the next stage only selects
    plan.a_tail_at = 5'(head_len) + lit_take;
    plan.a_len = plan.a_tail_at + 5'(tail_len);
    plan.a_shift = 4'(lit_ptr_eff[2:0]) - 4'(head_len) + 4'd8;
    plan.b_lit_at = take_b ? 2'd1 + 2'(lit_ext_b) : 2'd0;
    plan.b_tail_at = 5'(plan.b_lit_at) + take_b_lits;
    plan.b_c_at = plan.b_tail_at + 5'(take_b_tail);
    plan.b_d_at = plan.b_c_at + (take_c ? 5'd3 : 5'd0);
    plan.b_len = plan.b_d_at + (take_d ? 5'd3 : 5'd0);
    plan.b_shift = split ? 4'(lit_ptr_eff[2:0]) + 4'd2 :
        4'(seq_b.lit_start[2:0]) - 4'(plan.b_lit_at) + 4'd2;
  end

  // second stage: the literals are fetched and each of the two halves of the piece is built
  localparam int unsigned PartABytes = 2 * ExtMax + 3 + LitPerCycle;
  localparam int unsigned PartBBytes = PieceBytes - PartABytes;
  localparam int unsigned PartACountW = $clog2(PartABytes + 1);
  localparam int unsigned PartBCountW = $clog2(PartBBytes + 1);

  // sources are padded with zeros to a power of two, and no 5-bit or 3-bit select runs past the end
  logic [4*WordBytes-1:0][7:0] window;
  logic [4*WordBytes-1:0][7:0] window_b;
  logic [            7:0][7:0] tail_a_pad;
  logic [            7:0][7:0] tail_b_pad;
  logic [            3:0][7:0] bare_c_pad;
  logic [            3:0][7:0] bare_d_pad;
  logic [ PartABytes-1:0][7:0] part_a;
  logic [ PartBBytes-1:0][7:0] part_b;
  logic [PartACountW-1:0]      part_a_len;
  logic [PartBCountW-1:0]      part_b_len;

  for (genvar w = 0; w < 3; w++) begin : g_window
    assign window[w*WordBytes+:WordBytes]   = inbuf_i[slot_i][plan_q.lit_word+ChunkW'(w)];
    assign window_b[w*WordBytes+:WordBytes] = inbuf_i[slot_i][plan_q.lit_word_b+ChunkW'(w)];
  end

  assign window[4*WordBytes-1:3*WordBytes] = '0;
  assign window_b[4*WordBytes-1:3*WordBytes] = '0;
  assign tail_a_pad = 64'(plan_q.tail);
  assign tail_b_pad = 64'(plan_q.tail_b);
  assign bare_c_pad = 32'(plan_q.bare_c);
  assign bare_d_pad = 32'(plan_q.bare_d);

  always_comb begin
    for (int i = 0; i < PartABytes; i++) begin
      if (5'(i) < 5'(plan_q.head_len)) begin
        part_a[i] = plan_q.head[(i<=ExtMax)?i : 0];
      end else if (5'(i) < plan_q.a_tail_at) begin
        part_a[i] = window[5'(i)+5'(plan_q.a_shift)-5'd8];
      end else if (5'(i) < plan_q.a_len) begin
        part_a[i] = tail_a_pad[3'(5'(i)-plan_q.a_tail_at)];
      end else begin
        part_a[i] = '0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PartBBytes; i++) begin
      if ((i == 0) && plan_q.take_b) begin
        part_b[i] = plan_q.token_b;
      end else if ((i == 1) && plan_q.lit_ext_b) begin
        part_b[i] = plan_q.ext_b;
      end else if (5'(i) < 5'(plan_q.b_lit_at)) begin
        part_b[i] = '0;
      end else if (5'(i) < plan_q.b_tail_at) begin
        part_b[i] = window_b[5'(i)+5'(plan_q.b_shift)-5'd2];
      end else if (5'(i) < plan_q.b_c_at) begin
        part_b[i] = tail_b_pad[3'(5'(i)-plan_q.b_tail_at)];
      end else if (5'(i) < plan_q.b_d_at) begin
        part_b[i] = bare_c_pad[2'(5'(i)-plan_q.b_c_at)];
      end else if (5'(i) < plan_q.b_len) begin
        part_b[i] = bare_d_pad[2'(5'(i)-plan_q.b_d_at)];
      end else begin
        part_b[i] = '0;
      end
    end
  end

  assign part_a_len = PartACountW'(plan_q.a_len);
  assign part_b_len = PartBCountW'(plan_q.b_len);

  logic                        part_valid_q;
  logic [ PartABytes-1:0][7:0] part_a_q;
  logic [ PartBBytes-1:0][7:0] part_b_q;
  logic [PartACountW-1:0]      part_a_len_q;
  logic [PartBCountW-1:0]      part_b_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= plan_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_valid_q) begin
      part_a_q     <= part_a;
      part_b_q     <= part_b;
      part_a_len_q <= part_a_len;
      part_b_len_q <= part_b_len;
    end
  end

  // third stage: the second half is placed behind the first
  always_comb begin
    piece = '0;
    for (int i = 0; i < PartABytes; i++) begin
      piece[i] = part_a_q[i];
    end
    for (int i = 0; i < PartBBytes; i++) begin
      if (PartBCountW'(i) < part_b_len_q) begin
        piece[int'(part_a_len_q)+i] = part_b_q[i];
      end
    end
  end

  // piece register
  logic                        piece_valid_q;
  logic [ PieceBytes-1:0][7:0] piece_q;
  logic [PieceCountW-1:0]      piece_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q  <= 1'b0;
      piece_valid_q <= 1'b0;
    end else begin
      plan_valid_q  <= emit_i;
      piece_valid_q <= part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_i) begin
      plan_q <= plan;
    end
    if (part_valid_q) begin
      piece_q     <= piece;
      piece_len_q <= PieceCountW'(part_a_len_q) + PieceCountW'(part_b_len_q);
    end
  end

  logic seq_end;
  logic rec_end;

  assign seq_end       = split_done;
  assign rec_end       = seq_end && ((taken == 3'd4) || !follow_valid[taken[1:0]]);

  assign lit_len_o     = lit_len_eff;
  assign lit_ptr_o     = lit_ptr_eff;
  assign taken_o       = taken[1:0];
  assign seq_end_o     = seq_end;
  assign rec_end_o     = rec_end;
  assign plan_valid_o  = plan_valid_q;
  assign part_valid_o  = part_valid_q;
  assign piece_valid_o = piece_valid_q;
  assign piece_o       = piece_q;
  assign piece_len_o   = piece_len_q;

`ifndef SYNTHESIS
  a_piece_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_i |-> seq.valid && (piece_len <= PieceCountW'(PieceBytes)));

  cp_four_sequences :
  cover property (@(posedge clk_i) disable iff (!rst_ni) emit_i && take_d);
`endif

endmodule
