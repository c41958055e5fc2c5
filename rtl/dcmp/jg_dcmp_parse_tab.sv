module jg_dcmp_parse_tab
  import jg_dcmp_pkg::*;
(
    input  logic                          clk_i,
    input  logic [    PosW-1:0]           length_i,
    input  logic [         4:0]           lines_i,
    input  logic [         4:0]           line_i,
    input  logic [       127:0][     7:0] scan_lines_i,
    output logic [WinBytes-1:0][     7:0] win_o,
    output logic [         4:0]           win_line_o,
    output logic [    PosW-1:0]           length_rel_o,
    output logic [    PosW-1:0]           avail_rel_o,
    output logic                          all_arrived_o,
    output logic [WinBytes-1:0][     7:0] next_tab_o,
    output logic [WinBytes-1:0][     7:0] next2_tab_o,
    output logic [WinBytes-1:0][     7:0] next3_tab_o,
    output logic [WinBytes-1:0][     7:0] first_next_tab_o,
    output logic [WinBytes-1:0][     5:0] olen_tab_o,
    output logic [WinBytes-1:0][     6:0] olen2_tab_o,
    output logic [WinBytes-1:0]           last_tab_o,
    output logic [WinBytes-1:0]           step_tab_o,
    output logic [WinBytes-1:0]           last_next_tab_o,
    output logic [WinBytes-1:0]           ok_tab_o,
    output ext_t [WinBytes-1:0]           lit_ext_tab_o,
    output ext_t [WinBytes-1:0]           match_ext_tab_o,
    output logic [WinBytes-1:0][PosW-1:0] rel_tab_o,
    output logic [WinBytes-1:0][PosW-1:0] off_tab_o
);

  // extension bytes decoded from every byte of a window at once, so a slot needs one lookup
  function automatic ext_t [WinBytes-1:0] ext_table(input logic [WinBytes-1:0][7:0] win);
    ext_t [WinBytes-1:0] tab;
    logic [ExtBytes-1:0][7:0] ext;
    for (int i = 0; i < WinBytes; i++) begin
      for (int b = 0; b < ExtBytes; b++) begin
        ext[b] = byte_at(win, PosW'(i + b));
      end
      tab[i] = ext_decode(ext);
    end
    return tab;
  endfunction

  function automatic ext_t ext_at(input ext_t [WinBytes-1:0] tab, input logic [PosW-1:0] idx);
    return (idx < PosW'(WinBytes)) ? tab[idx[6:0]] : ext_decode('0);
  endfunction

  function automatic logic [PosW-1:0] avail_from(input logic [4:0] lines, input logic [4:0] line,
                                                 input logic all_in, input logic [PosW-1:0] len);
    logic [PosW-1:0] win_base;
    logic [PosW-1:0] avail_end;
    win_base  = PosW'({line, 6'b0});
    avail_end = all_in ? len : PosW'({lines, 6'b0});
    return (avail_end > win_base) ? avail_end - win_base : '0;
  endfunction

  logic [4:0] lines_total;

  assign lines_total = 5'((length_i + PosW'(63)) >> 6);

  // The window is a register, loaded in every cycle from the line of the current position, so
  // the position loop starts and ends at flops and never selects lines. The window therefore
  // trails the position by a cycle, and the position can lie in its second line. A position
  // past the window, after a long literal run, waits one cycle for the window.
  logic [PosW-1:0] length_rel;
  logic [PosW-1:0] avail_rel;

  assign length_rel = length_i - PosW'({line_i, 6'b0});
  assign avail_rel  = avail_from(lines_i, line_i, lines_i >= lines_total, length_i);

  // every byte of the window taken as the token of a short sequence
  logic [WinBytes-1:0][7:0] next_tab_d;
  logic [WinBytes-1:0][7:0] next2_tab_d;
  logic [WinBytes-1:0][7:0] next3_tab_d;
  logic [WinBytes-1:0][5:0] olen_tab_d;
  logic [WinBytes-1:0][6:0] olen2_tab_d;
  logic [WinBytes-1:0]      last_tab_d;
  logic [WinBytes-1:0]      ok_tab_d;

  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      logic [3:0] lit_code;
      logic [3:0] match_code;
      logic [PosW-1:0] lit_end;
      lit_code       = scan_lines_i[i][7:4];
      match_code     = scan_lines_i[i][3:0];
      lit_end        = PosW'(i + 1) + PosW'(lit_code);
      next_tab_d[i]  = 8'(i + 3) + 8'(lit_code);
      next2_tab_d[i] = next_tab_d[i] + 8'd3;
      olen_tab_d[i]  = 6'(lit_code) + 6'(match_code) + 6'd4;
      olen2_tab_d[i] = 7'(olen_tab_d[i]) + 7'd4;
      if (i + 3 + int'(lit_code) < WinBytes) begin
        next2_tab_d[i] = next2_tab_d[i] + 8'(scan_lines_i[i+3+int'(lit_code)][7:4]);
        olen2_tab_d[i] = olen2_tab_d[i] + 7'(scan_lines_i[i+3+int'(lit_code)][7:4]) +
                         7'(scan_lines_i[i+3+int'(lit_code)][3:0]);
      end
      last_tab_d[i] = lit_end == length_rel;
      if (last_tab_d[i]) begin
        ok_tab_d[i] = (lit_code != 4'hf) && (PosW'(i + 1) <= avail_rel);
      end else begin
        ok_tab_d[i] = (lit_code != 4'hf) && (match_code != 4'hf) && (lit_end <= SplitRel) &&
                      (lit_end + PosW'(2) <= avail_rel);
      end
    end
  end

  // The token three ahead is the one two ahead of the next token, two short selects deep. The
  // flags of the next token are looked up here as well, so the chain reads them one step early.
  logic [WinBytes-1:0] step_tab_d;
  logic [WinBytes-1:0] last_next_tab_d;

  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      next3_tab_d[i]     = 8'hff;
      step_tab_d[i]      = 1'b0;
      last_next_tab_d[i] = 1'b0;
      if (i + 3 + int'(scan_lines_i[i][7:4]) < WinBytes) begin
        next3_tab_d[i]     = next2_tab_d[i+3+int'(scan_lines_i[i][7:4])];
        step_tab_d[i]      = !last_tab_d[i] && ok_tab_d[i+3+int'(scan_lines_i[i][7:4])];
        last_next_tab_d[i] = last_tab_d[i+3+int'(scan_lines_i[i][7:4])];
      end
    end
  end

  // literal start and offset for a token at every position, so the first slot only looks up
  // where its offset lies, and the check stage takes both over
  ext_t [WinBytes-1:0]           scan_ext_d;
  logic [WinBytes-1:0][PosW-1:0] rel_tab_d;
  logic [WinBytes-1:0][PosW-1:0] off_tab_d;
  ext_t [WinBytes-1:0]           lit_ext_tab_d;
  ext_t [WinBytes-1:0]           match_ext_tab_d;

  assign scan_ext_d = ext_table(scan_lines_i);

  // The offset of an extended run is i + 17 + 256 * count + the last extension byte, because
  // each byte of 255 adds 255 to the length and 1 to the start. It is added up for every count
  // before the count picks one, which keeps the scan tables shallow.
  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      logic [1:0] count;
      logic [ExtBytes-1:0][PosW-1:0] off_at;
      count = ext_at(scan_ext_d, PosW'(i + 1)).count;
      for (int c = 0; c < ExtBytes; c++) begin
        off_at[c] = PosW'(i + 17 + 256 * c) + PosW'(byte_at(scan_lines_i, PosW'(i + 1 + c)));
      end
      if (scan_lines_i[i][7:4] == 4'hf) begin
        rel_tab_d[i] = PosW'(i + 2) + PosW'(count);
        off_tab_d[i] = off_at[count];
      end else begin
        rel_tab_d[i] = PosW'(i + 1);
        off_tab_d[i] = PosW'(i + 1) + PosW'(scan_lines_i[i][7:4]);
      end
      lit_ext_tab_d[i]   = ext_at(scan_ext_d, PosW'(i + 1));
      match_ext_tab_d[i] = ext_at(scan_ext_d, PosW'(i + 2));
    end
  end

  // Next token after a token with short literals, read by the first slot alone. The extension
  // count of the match is looked up here, so the loop reads one table for it.
  logic [WinBytes-1:0][7:0] first_next_tab_d;

  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      first_next_tab_d[i] = next_tab_d[i];
      if (scan_lines_i[i][3:0] == 4'hf) begin
        first_next_tab_d[i] = next_tab_d[i] + 8'd1 +
                              8'(ext_at(scan_ext_d, PosW'(next_tab_d[i])).count);
      end
    end
  end

  // the tables are registered with the window, so the position loop starts from them
  always_ff @(posedge clk_i) begin
    win_o            <= scan_lines_i;
    win_line_o       <= line_i;
    length_rel_o     <= length_rel;
    avail_rel_o      <= avail_rel;
    all_arrived_o    <= lines_i >= lines_total;
    next_tab_o       <= next_tab_d;
    next2_tab_o      <= next2_tab_d;
    next3_tab_o      <= next3_tab_d;
    first_next_tab_o <= first_next_tab_d;
    olen_tab_o       <= olen_tab_d;
    olen2_tab_o      <= olen2_tab_d;
    last_tab_o       <= last_tab_d;
    step_tab_o       <= step_tab_d;
    last_next_tab_o  <= last_next_tab_d;
    ok_tab_o         <= ok_tab_d;
    lit_ext_tab_o    <= lit_ext_tab_d;
    match_ext_tab_o  <= match_ext_tab_d;
    rel_tab_o        <= rel_tab_d;
    off_tab_o        <= off_tab_d;
  end

endmodule
