module jg_dcmp_copy
  import jg_dcmp_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               job_valid_i,
    input  logic                               job_bank_i,
    output logic                               job_take_o,
    output logic                               bank_o,
    output logic                               late_o,
    output logic                               early_o,
    input  logic                               abort_i,
    input  logic [          CopySeqs-1:0]      head_valid_i,
    input  seq_t [          CopySeqs-1:0]      head_i,
    output logic [$clog2(CopySeqs+1)-1:0]      pop_count_o,
    input  logic [                   4:0]      lines_i,
    output logic [                   3:0]      lit_line_o,
    output logic                               lit_bank_o,
    input  logic [          WinBytes-1:0][7:0] lit_win_i,
    input  logic                               line_room_i,
    output logic                               line_valid_o,
    output logic [                   3:0]      line_idx_o,
    output logic [                 511:0]      line_data_o,
    output logic                               busy_o,
    output logic                               done_o,
    output logic                               done_bank_o
);

  localparam int unsigned PopW = $clog2(CopySeqs + 1);
  localparam int unsigned PortW = $clog2(CopySeqs);
  localparam int unsigned LinkRounds = $clog2(WordBytes);
  localparam int unsigned LateWord = 56;
  localparam int unsigned EarlyWord = 16;

  typedef enum logic [1:0] {
    SrcLit  = 2'd0,
    SrcHist = 2'd1,
    SrcFwd  = 2'd2
  } src_e;

  typedef struct packed {
    src_e       kind;
    logic [6:0] sel;
  } desc_t;

  typedef logic [WordBytes-1:0][7:0] word_t;

  // copy front
  logic                  active_q;
  logic                  bank_q;
  logic  [          6:0] word_q;

  logic  [         10:0] word_base;
  logic  [ CopySeqs-1:0] end_here;
  logic  [ CopySeqs-1:0] match_here;
  logic  [ CopySeqs-1:0] match_after;
  logic  [ CopySeqs-1:0] lit_first;
  logic  [ CopySeqs-1:0] match_later;
  logic  [         10:0] lit_base    [ CopySeqs];
  logic  [          9:0] match_src   [ CopySeqs];
  logic  [ CopySeqs-1:0] in_word;
  logic  [ CopySeqs-1:0] reach;
  logic  [ CopySeqs-1:0] done_seq;
  logic  [ CopySeqs-1:0] lit_wait;
  logic                  covered;
  logic  [     PopW-1:0] pop_count;
  logic  [     PopW-1:0] byte_seq    [WordBytes];
  logic  [          9:0] byte_addr   [WordBytes];
  logic  [WordBytes-1:0] byte_lit;
  logic  [WordBytes-1:0] byte_fwd;
  logic  [          3:0] link_first  [WordBytes];
  logic  [          3:0] link_second [WordBytes];
  desc_t                 desc        [WordBytes];
  logic  [          3:0] lit_line;
  logic                  lit_ok;
  logic                  go;

  assign word_base = {word_q, 4'b0};

  // the next job's sequences can follow the last one in the queue and are not seen
  logic [CopySeqs-1:0] head_valid;

  always_comb begin
    logic after_last;
    after_last = 1'b0;
    for (int i = 0; i < CopySeqs; i++) begin
      head_valid[i] = head_valid_i[i] && !after_last;
      after_last    = after_last || head_i[i].last;
    end
  end

  // Every queued sequence carries its absolute positions, so no running sums are needed. The
  // comparisons with the word's bounds use the word number, which is ready early.
  logic [10:0] word_next_base;

  assign word_next_base = {word_q + 7'd1, 4'b0};

  always_comb begin
    for (int i = 0; i < CopySeqs; i++) begin
      logic [10:0] need;
      logic        match_past;
      end_here[i] = head_i[i].out_end[10:4] == word_q;
      match_here[i] = head_i[i].match_start[10:4] == word_q;
      match_after[i] = head_i[i].match_start[10:4] > word_q;
      lit_base[i] = head_i[i].lit_delta + word_base;
      match_src[i] = word_base[9:0] - head_i[i].offset;
      reach[i] = head_valid[i] && (!end_here[i] || head_i[i].last);
      done_seq[i] = head_valid[i] && (end_here[i] || (head_i[i].out_end == word_next_base));
      match_later[i] = match_after[i] || (match_here[i] && (head_i[i].match_start[3:0] != '0));
      match_past = (head_i[i].match_start[10:4] > word_q + 7'd1) ||
                   ((head_i[i].match_start[10:4] == word_q + 7'd1) &&
                    (head_i[i].match_start[3:0] != '0));
      need = match_past ? head_i[i].lit_delta + word_next_base : head_i[i].lit_end;
      lit_wait[i] = match_later[i] && (need > {lines_i, 6'b0});
    end
    in_word[0] = head_valid[0];
    for (int i = 1; i < CopySeqs; i++) begin
      in_word[i] = head_valid[i] && end_here[i-1];
    end
  end

  always_comb begin
    covered   = |reach;
    lit_ok    = (lit_wait & in_word) == '0;
    pop_count = '0;
    for (int i = 0; i < CopySeqs; i++) begin
      if (done_seq[i]) begin
        pop_count = PopW'(i + 1);
      end
    end
  end

  // line of the first literal of the word, from the first sequence with literals in it
  always_comb begin
    logic [3:0] first_line;
    lit_line = '0;
    for (int i = CopySeqs - 1; i >= 0; i--) begin
      if (i == 0) begin
        first_line   = lit_base[0][9:6];
        lit_first[i] = in_word[0] && match_later[0];
      end else begin
        first_line   = 4'((head_i[i].lit_delta + head_i[i-1].out_end) >> 6);
        lit_first[i] = in_word[i] && (head_i[i].match_start != head_i[i-1].out_end);
      end
      if (lit_first[i]) begin
        lit_line = first_line;
      end
    end
  end

  // source of every output byte
  always_comb begin
    for (int j = WordBytes - 1; j >= 0; j--) begin
      byte_seq[j] = '0;
      for (int i = 0; i < CopySeqs; i++) begin
        if (head_valid[i] && end_here[i] && head_i[i].out_end[3:0] <= 4'(j)) begin
          byte_seq[j] = PopW'(i + 1);
        end
      end
      if (byte_seq[j] >= PopW'(CopySeqs)) begin
        byte_seq[j] = PopW'(CopySeqs - 1);
      end
      byte_lit[j]  = match_after[byte_seq[j]] ||
                     (match_here[byte_seq[j]] && (head_i[byte_seq[j]].match_start[3:0] > 4'(j)));
      byte_addr[j] = lit_base[byte_seq[j]][9:0] + 10'(j);
      byte_fwd[j] = !byte_lit[j] && (10'(j) >= head_i[byte_seq[j]].offset);
      link_first[j] = byte_fwd[j] ? 4'(10'(j) - head_i[byte_seq[j]].offset) : 4'(j);
      if (byte_lit[j]) begin
        desc[j].kind = SrcLit;
        desc[j].sel  = {byte_addr[j][9:6] != lit_line, byte_addr[j][5:0]};
      end else if (byte_fwd[j]) begin
        desc[j].kind = SrcFwd;
        desc[j].sel  = 7'(link_first[j]);
      end else begin
        desc[j].kind = SrcHist;
        desc[j].sel  = {PortW'(byte_seq[j]), 4'(10'(j) - head_i[byte_seq[j]].offset)};
      end
    end
  end

  // the first round of pointer doubling is taken in the front step to shorten the back step
  always_comb begin
    for (int j = 0; j < WordBytes; j++) begin
      link_second[j] = link_first[link_first[j]];
    end
  end

  assign go = active_q && !abort_i && (word_q < 7'(WordsPerGranule)) && covered && lit_ok &&
              ((word_q[1:0] != 2'd3) || line_room_i);
  assign pop_count_o = go ? pop_count : '0;

  // The next job is taken in the cycle the last word of the current one goes, so jobs follow
  // each other with no gap. Each job's literals come from its own input buffer bank.
  assign job_take_o = job_valid_i && (!active_q || (go && (word_q == 7'(WordsPerGranule - 1))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      bank_q   <= 1'b0;
      word_q   <= '0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      word_q   <= '0;
    end else if (job_take_o) begin
      active_q <= 1'b1;
      bank_q   <= job_bank_i;
      word_q   <= '0;
    end else if (go) begin
      active_q <= word_q != 7'(WordsPerGranule - 1);
      word_q   <= word_q + 7'd1;
    end
  end

  assign bank_o  = bank_q;
  assign late_o  = active_q && (word_q >= 7'(LateWord));
  assign early_o = active_q && (word_q >= 7'(EarlyWord));

  // copy back
  logic                        c2_valid_q;
  logic  [       WordIdxW-1:0] c2_word_q;
  desc_t                       c2_desc_q   [WordBytes];
  logic  [                3:0] c2_link_q   [WordBytes];
  logic  [                3:0] link        [WordBytes];
  logic  [                5:0] c2_row_q    [ CopySeqs];
  logic  [                5:0] c2_row1_q   [ CopySeqs];
  logic  [      WordBytes-1:0] c2_roll_q   [ CopySeqs];
  logic  [                3:0] c2_line_q;
  logic                        c2_bank_q;
  logic                        done_q;
  logic                        done_bank_q;
  // history in flops, because every match slot reads its own row in each bank
  word_t [WordsPerGranule-1:0] hist_q;
  word_t                       line_q      [        3];
  word_t                       port_data   [ CopySeqs];
  word_t                       out_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
      done_q     <= 1'b0;
    end else if (clear_i) begin
      c2_valid_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      c2_valid_q <= go;
      done_q     <= c2_valid_q && (c2_word_q == WordIdxW'(WordsPerGranule - 1));
    end
  end

  // loaded in every cycle, because the back step only uses them under c2_valid_q and the stall
  // condition is late
  always_ff @(posedge clk_i) begin
    c2_word_q   <= word_q[5:0];
    c2_desc_q   <= desc;
    c2_link_q   <= link_second;
    c2_line_q   <= lit_line;
    c2_bank_q   <= bank_q;
    done_bank_q <= c2_bank_q;
    for (int i = 0; i < CopySeqs; i++) begin
      c2_row_q[i]  <= match_src[i][9:4];
      c2_row1_q[i] <= match_src[i][9:4] + 6'd1;
      for (int b = 0; b < WordBytes; b++) begin
        c2_roll_q[i][b] <= 4'(b) < match_src[i][3:0];
      end
    end
  end

  // A match that overlaps its own word copies an earlier byte of it. The chain of such copies
  // is followed by pointer doubling on the byte index, one round in the front step and the rest
  // in the back step, and every byte's own source is read beside it, so the doubling only picks
  // one of the word's bytes at the end.
  word_t direct;

  always_comb begin
    logic [3:0] hop[WordBytes];
    link = c2_link_q;
    for (int round = 1; round < LinkRounds; round++) begin
      hop = link;
      for (int j = 0; j < WordBytes; j++) begin
        link[j] = hop[hop[j]];
      end
    end
  end

  // each match slot reads one byte from every bank, with the row rolled over past its start
  always_comb begin
    for (int i = 0; i < CopySeqs; i++) begin
      for (int b = 0; b < WordBytes; b++) begin
        logic [5:0] row;
        row = c2_roll_q[i][b] ? c2_row1_q[i] : c2_row_q[i];
        port_data[i][b] = hist_q[row][b];
      end
    end
    for (int j = 0; j < WordBytes; j++) begin
      logic [PortW-1:0] port;
      port = PortW'(c2_desc_q[j].sel[6:4]);
      if (c2_desc_q[j].kind == SrcLit) begin
        direct[j] = lit_win_i[c2_desc_q[j].sel];
      end else if (c2_desc_q[j].sel[6:4] < 3'(CopySeqs)) begin
        direct[j] = port_data[port][c2_desc_q[j].sel[3:0]];
      end else begin
        direct[j] = '0;
      end
    end
    for (int j = 0; j < WordBytes; j++) begin
      out_word[j] = direct[link[j]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      hist_q[c2_word_q] <= out_word;
      if (c2_word_q[1:0] != 2'd3) begin
        line_q[c2_word_q[1:0]] <= out_word;
      end
    end
  end

  assign lit_line_o   = c2_line_q;
  assign lit_bank_o   = c2_bank_q;
  assign line_valid_o = c2_valid_q && (c2_word_q[1:0] == 2'd3);
  assign line_idx_o   = c2_word_q[5:2];
  assign line_data_o  = {out_word, line_q[2], line_q[1], line_q[0]};
  assign busy_o       = c2_valid_q;
  assign done_o       = done_q;
  assign done_bank_o  = done_bank_q;

`ifndef SYNTHESIS
  desc_t desc_next[WordBytes];

  always_comb begin
    for (int j = 0; j < WordBytes; j++) begin
      desc_next[j] = c2_desc_q[link[j]];
    end
  end

  for (genvar j = 0; j < WordBytes; j++) begin : g_chk
    a_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && desc_next[j].kind == SrcHist |-> desc_next[j].sel[6:4] < 3'(CopySeqs));
    a_resolved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q |-> desc_next[j].kind != SrcFwd);
    a_lit_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      go && byte_lit[j] |-> byte_addr[j][9:6] - lit_line <= 4'd1);
  end
  for (genvar i = 0; i < CopySeqs; i++) begin : g_last
    a_last_ends_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      go && head_valid[i] && head_i[i].last |-> !end_here[i]);
  end
  a_word_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_q <= 7'(WordsPerGranule));

  // cover points
  cp_overlap_in_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && (byte_fwd != '0));
  cp_five_sequences :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && (in_word == '1));
`endif

endmodule
