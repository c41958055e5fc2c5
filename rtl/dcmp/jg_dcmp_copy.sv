module jg_dcmp_copy
  import jg_dcmp_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  logic                               abort_i,
    input  logic [          CopySeqs-1:0]      head_valid_i,
    input  seq_t [          CopySeqs-1:0]      head_i,
    output logic [$clog2(CopySeqs+1)-1:0]      pop_count_o,
    input  logic [                   4:0]      lines_i,
    output logic [                   3:0]      lit_line_o,
    input  logic [          WinBytes-1:0][7:0] lit_win_i,
    input  logic                               line_room_i,
    output logic                               line_valid_o,
    output logic [                   3:0]      line_idx_o,
    output logic [                 511:0]      line_data_o,
    output logic                               busy_o,
    output logic                               done_o
);

  localparam int unsigned PopW = $clog2(CopySeqs + 1);
  localparam int unsigned PortW = $clog2(CopySeqs);
  localparam int unsigned SW = 13;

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
  logic                        active_q;
  logic        [         10:0] consumed_q;
  logic        [          6:0] word_q;

  logic signed [       SW-1:0] seq_end       [ CopySeqs];
  logic signed [       SW-1:0] lit_bound     [ CopySeqs];
  logic        [          9:0] lit_base      [ CopySeqs];
  logic        [          9:0] match_src     [ CopySeqs];
  logic        [ CopySeqs-1:0] reach;
  logic        [ CopySeqs-1:0] done_seq;
  logic                        covered;
  logic        [     PopW-1:0] pop_count;
  logic        [     PopW-1:0] byte_seq      [WordBytes];
  logic        [          9:0] byte_addr     [WordBytes];
  logic        [WordBytes-1:0] byte_lit;
  desc_t                       desc          [WordBytes];
  desc_t                       desc_next     [WordBytes];
  logic        [          3:0] lit_line;
  logic                        lit_ok;
  logic                        go;
  logic        [         10:0] consumed_next;

  always_comb begin
    logic signed [SW-1:0] pos;
    pos = -SW'(signed'({1'b0, consumed_q}));
    for (int i = 0; i < CopySeqs; i++) begin
      lit_bound[i] = pos + SW'(signed'({1'b0, head_i[i].lit_len}));
      seq_end[i]   = lit_bound[i] + SW'(signed'({1'b0, head_i[i].match_len}));
      lit_base[i]  = head_i[i].lit_addr - 10'(pos);
      match_src[i] = {word_q[5:0], 4'b0} - head_i[i].offset;
      reach[i]     = head_valid_i[i] && (seq_end[i] >= SW'(WordBytes) || head_i[i].last);
      done_seq[i]  = head_valid_i[i] && (seq_end[i] <= SW'(WordBytes));
      pos          = seq_end[i];
    end
  end

  always_comb begin
    covered   = |reach;
    pop_count = '0;
    for (int i = 0; i < CopySeqs; i++) begin
      if (done_seq[i]) begin
        pop_count = PopW'(i + 1);
      end
    end
    if (pop_count == '0) begin
      consumed_next = consumed_q + 11'(WordBytes);
    end else begin
      consumed_next = 11'(SW'(WordBytes) - seq_end[pop_count-1]);
    end
  end

  // source of every output byte
  always_comb begin
    lit_line = '0;
    lit_ok   = 1'b1;
    for (int j = WordBytes - 1; j >= 0; j--) begin
      byte_seq[j] = '0;
      for (int i = 0; i < CopySeqs; i++) begin
        if (head_valid_i[i] && seq_end[i] <= SW'(j)) begin
          byte_seq[j] = PopW'(i + 1);
        end
      end
      if (byte_seq[j] >= PopW'(CopySeqs)) begin
        byte_seq[j] = PopW'(CopySeqs - 1);
      end
      byte_lit[j]  = SW'(j) < lit_bound[byte_seq[j]];
      byte_addr[j] = lit_base[byte_seq[j]] + 10'(j);
      if (byte_lit[j]) begin
        desc[j].kind = SrcLit;
        desc[j].sel  = 7'(byte_addr[j][5:0]);
        lit_line     = byte_addr[j][9:6];
      end else if (10'(j) >= head_i[byte_seq[j]].offset) begin
        desc[j].kind = SrcFwd;
        desc[j].sel  = 7'(4'(10'(j) - head_i[byte_seq[j]].offset));
      end else begin
        desc[j].kind = SrcHist;
        desc[j].sel  = {PortW'(byte_seq[j]), 4'(10'(j) - head_i[byte_seq[j]].offset)};
      end
    end
    for (int j = 0; j < WordBytes; j++) begin
      if (byte_lit[j]) begin
        if (5'(byte_addr[j][9:6]) >= lines_i) begin
          lit_ok = 1'b0;
        end
        desc[j].sel[6] = byte_addr[j][9:6] != lit_line;
      end
    end
  end

  // overlapping matches copy from earlier bytes of the same word, resolved by pointer doubling
  always_comb begin
    desc_next = desc;
    for (int round = 0; round < 4; round++) begin
      for (int j = WordBytes - 1; j >= 0; j--) begin
        if (desc_next[j].kind == SrcFwd) begin
          desc_next[j] = desc_next[desc_next[j].sel[3:0]];
        end
      end
    end
  end

  assign go = active_q && !abort_i && (word_q < 7'(WordsPerGranule)) && covered && lit_ok &&
              ((word_q[1:0] != 2'd3) || line_room_i);
  assign pop_count_o = go ? pop_count : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      consumed_q <= '0;
      word_q     <= '0;
    end else if (start_i) begin
      active_q   <= 1'b1;
      consumed_q <= '0;
      word_q     <= '0;
    end else if (go) begin
      consumed_q <= consumed_next;
      word_q     <= word_q + 7'd1;
    end
  end

  // copy back
  logic                        c2_valid_q;
  logic  [       WordIdxW-1:0] c2_word_q;
  desc_t                       c2_desc_q  [WordBytes];
  logic  [                5:0] c2_row_q   [ CopySeqs];
  logic  [                3:0] c2_bnd_q   [ CopySeqs];
  logic  [                3:0] c2_line_q;
  logic                        done_q;
  // history in flops, because every match slot reads its own row in each bank
  word_t [WordsPerGranule-1:0] hist_q;
  word_t                       line_q     [        3];
  word_t                       port_data  [ CopySeqs];
  word_t                       out_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
      done_q     <= 1'b0;
    end else if (start_i) begin
      c2_valid_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      c2_valid_q <= go;
      if (c2_valid_q && c2_word_q == WordIdxW'(WordsPerGranule - 1)) begin
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      c2_word_q <= word_q[5:0];
      c2_desc_q <= desc_next;
      c2_line_q <= lit_line;
      for (int i = 0; i < CopySeqs; i++) begin
        c2_row_q[i] <= match_src[i][9:4];
        c2_bnd_q[i] <= match_src[i][3:0];
      end
    end
  end

  // each match slot reads one byte from every bank, with the row rolled over past its start
  always_comb begin
    for (int i = 0; i < CopySeqs; i++) begin
      for (int b = 0; b < WordBytes; b++) begin
        logic [5:0] row;
        row = (4'(b) < c2_bnd_q[i]) ? c2_row_q[i] + 6'd1 : c2_row_q[i];
        port_data[i][b] = hist_q[row][b];
      end
    end
    for (int j = 0; j < WordBytes; j++) begin
      if (c2_desc_q[j].kind == SrcLit) begin
        out_word[j] = lit_win_i[c2_desc_q[j].sel];
      end else begin
        out_word[j] = port_data[c2_desc_q[j].sel[6:4]][c2_desc_q[j].sel[3:0]];
      end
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
  assign line_valid_o = c2_valid_q && (c2_word_q[1:0] == 2'd3);
  assign line_idx_o   = c2_word_q[5:2];
  assign line_data_o  = {out_word, line_q[2], line_q[1], line_q[0]};
  assign busy_o       = c2_valid_q;
  assign done_o       = done_q;

`ifndef SYNTHESIS
  for (genvar j = 0; j < WordBytes; j++) begin : g_chk
    a_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && c2_desc_q[j].kind == SrcHist |-> c2_desc_q[j].sel[6:4] < 3'(CopySeqs));
    a_resolved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q |-> c2_desc_q[j].kind != SrcFwd);
    a_lit_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      go && byte_lit[j] |-> byte_addr[j][9:6] - lit_line <= 4'd1);
  end
  for (genvar i = 0; i < CopySeqs; i++) begin : g_last
    a_last_ends_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      go && head_valid_i[i] && head_i[i].last |-> seq_end[i] >= SW'(WordBytes));
  end
  a_word_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_q <= 7'(WordsPerGranule));
`endif

endmodule
