module jg_dcmp_parse_scan
  import jg_dcmp_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic [$clog2(SeqDepth+1)-1:0]           seq_free_i,
    input  logic [$clog2(SeqDepth+1)-1:0]           pending_i,
    input  logic                                    err_i,
    output logic [                   4:0]           line_o,
    output logic [         WinCopies-1:0][     4:0] line_copy_o,
    input  logic [          WinBytes-1:0][     7:0] win_i,
    input  logic [                   4:0]           win_line_i,
    input  logic [              PosW-1:0]           length_rel_i,
    input  logic [              PosW-1:0]           avail_rel_i,
    input  logic                                    all_arrived_i,
    input  logic [          WinBytes-1:0][     7:0] next_tab_i,
    input  logic [          WinBytes-1:0][     7:0] next2_tab_i,
    input  logic [          WinBytes-1:0][     7:0] next3_tab_i,
    input  logic [          WinBytes-1:0][     7:0] first_next_tab_i,
    input  logic [          WinBytes-1:0][     5:0] olen_tab_i,
    input  logic [          WinBytes-1:0][     6:0] olen2_tab_i,
    input  logic [          WinBytes-1:0]           last_tab_i,
    input  logic [          WinBytes-1:0]           step_tab_i,
    input  logic [          WinBytes-1:0]           last_next_tab_i,
    input  logic [          WinBytes-1:0]           ok_tab_i,
    input  ext_t [          WinBytes-1:0]           lit_ext_tab_i,
    input  ext_t [          WinBytes-1:0]           match_ext_tab_i,
    input  logic [          WinBytes-1:0][PosW-1:0] rel_tab_i,
    input  logic [          WinBytes-1:0][PosW-1:0] off_tab_i,
    output logic                                    go_o,
    output logic [        ParseSlots-1:0]           take_o,
    output logic [          ParseSlots:0][     7:0] chain_o,
    output logic                                    at_offset_o,
    output logic                                    first_last_o,
    output logic                                    first_split_o,
    output logic [                   3:0]           match_code_o,
    output logic [                   6:0]           pos_o,
    output logic [                   7:0]           token_o,
    output logic [              PosW-1:0]           lit_len_o,
    output logic [              PosW-1:0]           lit_rel_o,
    output ext_t                                    lit_ext_o,
    output ext_t                                    match_ext_o,
    output logic [              PosW-1:0]           off_o,
    output logic [        ParseSlots-1:0][PreW-1:0] pre_o
);

  localparam int unsigned FreeW = $clog2(SeqDepth + 1);
  localparam int unsigned FirstEnd = WinBytes - 8;

  // copies of the window position, one for each group of table reads
  localparam int unsigned PosCopies = 7;
  localparam int unsigned PosNext = 0;
  localparam int unsigned PosNext2 = 1;
  localparam int unsigned PosNext3 = 2;
  localparam int unsigned PosFirst = 3;
  localparam int unsigned PosFlags = 4;
  localparam int unsigned PosCheck = 5;
  localparam int unsigned PosLen = 6;

  logic                       scan_active_q;
  logic                       scan_done_q;
  logic                       at_offset_q;
  logic [           3:0]      match_code_q;
  logic [           4:0]      line_q;
  logic [      PosW-1:0]      pos_q;
  logic                       win_valid_q;
  logic [ParseSlots-1:0]      chain;
  logic [           4:0]      line_next;
  logic [           4:0]      line_after;
  logic [      PosW-1:0]      pos_next;
  logic                       done_next;
  logic                       in_window;
  logic [      PosW-1:0]      first_next;
  logic [      PosW-1:0]      first_need;
  logic                       first_last;
  logic                       first_split;
  logic [           3:0]      first_match_code;
  logic                       first_simple;
  logic [ParseSlots-1:0]      take;
  logic [           7:0]      chain_at         [ParseSlots+1];
  logic                       go;
  logic [           6:0]      pos_at           [   PosCopies];

  // The line is copied for each part of the window, because one register would drive the
  // line select of every byte. The copies of the window's second line hold the line after, so
  // that no add sits in front of its select. The copies must stay apart in synthesis.
  localparam int unsigned HalfCopies = WinCopies / 2;

  (* keep = "true" *)logic [ WinCopies-1:0][4:0] line_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_copy_q <= {{HalfCopies{5'd1}}, {HalfCopies{5'd0}}};
    end else if (start_i) begin
      line_copy_q <= {{HalfCopies{5'd1}}, {HalfCopies{5'd0}}};
    end else if (go) begin
      line_copy_q <= {{HalfCopies{line_after}}, {HalfCopies{line_next}}};
    end
  end

  assign line_copy_o = line_copy_q;

  // The first slot takes any sequence, but one with extension bytes goes alone. A sequence
  // whose literal and match lengths both have extension bytes is split at its offset, so that
  // no loop reads the match extension through the offset. Each half still writes 15 B or more.
  always_comb begin
    logic [PosW-1:0] off_rel;
    logic            lit_long;
    lit_long = win_i[pos_at[PosFirst]][7:4] == 4'hf;
    if (at_offset_q) begin
      off_rel          = {5'b0, pos_at[PosFirst]};
      first_need       = '0;
      first_match_code = match_code_q;
    end else begin
      off_rel          = off_tab_i[pos_at[PosFirst]];
      first_need       = rel_tab_i[pos_at[PosFirst]];
      first_match_code = win_i[pos_at[PosFirst]][3:0];
    end
    off_o       = off_rel;
    lit_ext_o   = lit_ext_tab_i[pos_at[PosCheck]];
    match_ext_o = (off_rel < PosW'(WinBytes)) ? match_ext_tab_i[off_rel[6:0]] : ext_decode('0);
    first_last  = !at_offset_q && (off_rel == length_rel_i);
    first_split = !at_offset_q && !first_last &&
                  ((off_rel > SplitRel) || (lit_long && first_match_code == 4'hf));
    first_next  = off_rel;
    if (!first_last && !first_split) begin
      if (!at_offset_q && !lit_long) begin
        first_next = PosW'(first_next_tab_i[pos_at[PosFirst]]);
      end else if (at_offset_q && first_match_code == 4'hf) begin
        first_next = off_rel + PosW'(3) + PosW'(match_ext_tab_i[pos_at[PosFirst]].count);
      end else begin
        first_next = off_rel + PosW'(2);
      end
      first_need = first_next;
    end
  end

  // Output bytes before each slot. Slots after the first are taken only behind a short first
  // sequence, so the tables give every length, and the first slot's own length is added here
  // rather than in the check stage.
  logic [PreW-1:0] slot_pre[ParseSlots];

  always_comb begin
    logic [6:0] two;
    two = olen2_tab_i[pos_at[PosLen]];
    slot_pre[0] = '0;
    slot_pre[1] = PreW'(olen_tab_i[pos_at[PosLen]]);
    slot_pre[2] = PreW'(two);
    slot_pre[3] = PreW'(two) + PreW'(olen_tab_i[chain_at[2][6:0]]);
    slot_pre[4] = PreW'(two) + PreW'(olen2_tab_i[chain_at[2][6:0]]);
  end

  // a sequence other than a short one needs its extension bytes inside the window
  assign first_simple = !at_offset_q && ok_tab_i[pos_at[PosFlags]];
  assign in_window = (pos_q[PosW-1:7] == '0) && (first_simple || (pos_q[6:0] < 7'(FirstEnd)));
  assign go = scan_active_q && !scan_done_q && !err_i && win_valid_q && in_window &&
              (seq_free_i >= FreeW'(ParseSlots) + pending_i) &&
              (first_simple || all_arrived_i || first_need <= avail_rel_i);

  // The chain is built without go, which only arrives late through the first slot's decode. The
  // tables give the token after next and the one after that, and whether the next token can be
  // taken, so no value the chain uses is more than two lookups deep.
  always_comb begin
    logic more;
    chain_at[0] = {1'b0, pos_at[PosFlags]};
    chain_at[1] = next_tab_i[pos_at[PosNext]];
    chain_at[2] = next2_tab_i[pos_at[PosNext2]];
    chain_at[3] = next3_tab_i[pos_at[PosNext3]];
    for (int k = 4; k <= ParseSlots; k++) begin
      chain_at[k] = next3_tab_i[chain_at[k-3][6:0]];
    end
    more = 1'b1;
    for (int k = 0; k < ParseSlots; k++) begin
      if (k > 0) begin
        more = more && (k > 1 || first_simple) && step_tab_i[chain_at[k-1][6:0]];
      end
      chain[k] = more;
      take[k]  = go && more;
    end
  end

  // The next line and position are formed for every candidate before the choice, so the add
  // of the window line and the position's own line stay off the end of the loop.
  logic [4:0] line_plus[5];

  always_comb begin
    for (int n = 0; n < 5; n++) begin
      line_plus[n] = win_line_i + 5'(n);
    end
  end

  always_comb begin
    logic [PosW-7:0] pos_line;
    pos_line   = pos_q[PosW-1:6];
    line_next  = win_line_i + 5'(first_next[PosW-1:6]);
    line_after = line_plus[1] + 5'(first_next[PosW-1:6]);
    pos_next   = {first_next[PosW-1:6] - pos_line, first_next[5:0]};
    done_next  = first_last;
    if (first_simple) begin
      for (int k = 0; k < ParseSlots; k++) begin
        if (chain[k]) begin
          line_next = line_plus[3'(chain_at[k+1][7:6])];
          line_after = line_plus[3'(chain_at[k+1][7:6]) + 3'd1];
          pos_next = {(PosW - 8)'(0), chain_at[k+1][7:6] - {1'b0, pos_q[6]}, chain_at[k+1][5:0]};
          done_next = (k == 0) ? last_tab_i[chain_at[0][6:0]] : last_next_tab_i[chain_at[k-1][6:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_done_q   <= 1'b0;
      at_offset_q   <= 1'b0;
      match_code_q  <= '0;
      line_q        <= '0;
      pos_q         <= '0;
      win_valid_q   <= 1'b0;
    end else if (start_i) begin
      scan_active_q <= 1'b1;
      scan_done_q   <= 1'b0;
      at_offset_q   <= 1'b0;
      match_code_q  <= '0;
      line_q        <= '0;
      pos_q         <= '0;
      win_valid_q   <= 1'b0;
    end else begin
      win_valid_q <= 1'b1;
      if (go) begin
        line_q       <= line_next;
        pos_q        <= pos_next;
        scan_done_q  <= done_next;
        at_offset_q  <= !first_simple && first_split;
        match_code_q <= first_match_code;
      end else begin
        pos_q <= {{(PosW - 6) {1'b0}}, pos_q[5:0]};
      end
    end
  end

  // The position in the window is copied for each group of table reads, because one register
  // would drive every read of every table. The copies must stay apart in synthesis.
  (* keep = "true" *) logic [PosCopies-1:0][6:0] pos_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_copy_q <= '0;
    end else if (start_i) begin
      pos_copy_q <= '0;
    end else if (go) begin
      pos_copy_q <= {PosCopies{pos_next[6:0]}};
    end else begin
      pos_copy_q <= {PosCopies{1'b0, pos_q[5:0]}};
    end
  end

  always_comb begin
    for (int c = 0; c < PosCopies; c++) begin
      pos_at[c] = pos_copy_q[c];
    end
  end

  // values for the check stage
  assign go_o         = go;
  assign take_o       = take;
  assign at_offset_o  = at_offset_q;
  assign first_last_o  = first_last;
  assign first_split_o = first_split;
  assign match_code_o = match_code_q;
  assign pos_o        = pos_at[PosCheck];
  assign token_o      = win_i[pos_at[PosCheck]];
  assign lit_len_o    = (token_o[7:4] == 4'hf) ? PosW'(15) + PosW'(lit_ext_o.sum) :
                                                 PosW'(token_o[7:4]);
  assign lit_rel_o    = rel_tab_i[pos_at[PosCheck]];
  assign line_o       = line_q;

  always_comb begin
    for (int k = 0; k <= ParseSlots; k++) begin
      chain_o[k] = chain_at[k];
    end
    for (int k = 0; k < ParseSlots; k++) begin
      pre_o[k] = slot_pre[k];
    end
  end

`ifndef SYNTHESIS
  for (genvar k = 1; k < ParseSlots; k++) begin : g_chk
    a_take_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[k] |-> take[k-1]);
  end
  a_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_copy_q == {{HalfCopies{line_q + 5'd1}}, {HalfCopies{line_q}}} &&
    pos_copy_q == {PosCopies{pos_q[6:0]}});

  // cover points
  cp_lit_extension :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go && !at_offset_q && (win_i[pos_q[6:0]][7:4] == 4'hf));
  cp_lit_extension_255 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go && !at_offset_q && (win_i[pos_q[6:0]][7:4] == 4'hf) && (win_i[pos_q[6:0]+7'd1] == 8'hff));
  cp_match_extension :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go && !first_simple && !first_split && !first_last && (first_match_code == 4'hf));
  cp_split_literals :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && !first_simple && first_split);
  cp_window_jump :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    scan_active_q && win_valid_q && (pos_q[PosW-1:7] != '0));
`endif

endmodule
