module jg_dcmp_parse (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         start_i,
    input  logic              [                               10:0]      length_i,
    input  logic              [                                4:0]      lines_i,
    input  logic                                                         arrive_i,
    output logic              [         jg_dcmp_pkg::WinCopies-1:0][4:0] scan_line_o,
    input  logic              [                              127:0][7:0] scan_lines_i,
    input  logic              [$clog2(jg_dcmp_pkg::SeqDepth+1)-1:0]      seq_free_i,
    output logic              [        jg_dcmp_pkg::ParseSlots-1:0]      push_o,
    output jg_dcmp_pkg::seq_t [        jg_dcmp_pkg::ParseSlots-1:0]      push_seq_o,
    output logic                                                         done_o,
    output logic                                                         err_o
);

  import jg_dcmp_pkg::*;

  localparam int unsigned FreeW = $clog2(SeqDepth + 1);
  localparam logic [PosW-1:0] SplitRel = PosW'(WinBytes - 6);
  localparam int unsigned FirstEnd = WinBytes - 8;

  // copies of the window position, one for each group of table reads
  localparam int unsigned PosCopies = 6;
  localparam int unsigned PosNext = 0;
  localparam int unsigned PosNext2 = 1;
  localparam int unsigned PosNext3 = 2;
  localparam int unsigned PosFirst = 3;
  localparam int unsigned PosFlags = 4;
  localparam int unsigned PosCheck = 5;

  typedef struct packed {
    logic       found;
    logic [1:0] count;
    logic [9:0] sum;
  } ext_t;

  typedef struct packed {
    logic            err;
    logic            split;
    logic            simple;
    logic [PosW-1:0] next_rel;
    logic [PosW-1:0] out_next;
    logic [PosW-1:0] need_end;
    logic [3:0]      match_code;
    seq_t            seq;
  } slot_t;

  function automatic logic [7:0] byte_at(input logic [WinBytes-1:0][7:0] win,
                                         input logic [PosW-1:0] idx);
    return (idx < PosW'(WinBytes)) ? win[idx[6:0]] : 8'h00;
  endfunction

  // extension bytes end at the first one below 255
  function automatic ext_t ext_decode(input logic [ExtBytes-1:0][7:0] ext);
    ext_t x;
    x = '0;
    for (int i = ExtBytes - 1; i >= 0; i--) begin
      if (ext[i] != 8'hff) begin
        x.found = 1'b1;
        x.count = 2'(i);
      end
    end
    case (x.count)
      2'd0: x.sum = 10'(ext[0]);
      2'd1: x.sum = 10'd255 + 10'(ext[1]);
      2'd2: x.sum = 10'd510 + 10'(ext[2]);
      default: x.sum = 10'd765 + 10'(ext[3]);
    endcase
    return x;
  endfunction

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

  function automatic slot_t parse_slot(
      input logic [WinBytes-1:0][7:0] win, input ext_t lit_ext_pre, input ext_t match_ext_pre,
      input logic [PosW-1:0] q, input logic [PosW-1:0] win_base,
      input logic [PosW-1:0] block_length, input logic [PosW-1:0] out_pos, input logic at_offset,
      input logic [3:0] match_code_saved, input logic short_only, input logic use_pre,
      input logic [PosW-1:0] lit_len_pre, input logic [PosW-1:0] lit_rel_pre,
      input logic [PosW-1:0] off_pre);
    slot_t            s;
    logic  [PosW-1:0] tok_abs;
    logic  [PosW-1:0] lit_rel;
    logic  [PosW-1:0] lit_end;
    logic  [PosW-1:0] lit_len;
    logic  [PosW-1:0] off_rel;
    logic  [PosW-1:0] match_start;
    logic  [PosW-1:0] match_len;
    logic  [     7:0] token;
    logic  [     3:0] lit_code;
    logic  [     3:0] match_code;
    ext_t             lit_ext;
    ext_t             match_ext;
    logic  [    15:0] offset;

    s        = '0;
    tok_abs  = win_base + q;
    token    = byte_at(win, q);
    lit_code = token[7:4];
    lit_ext  = lit_ext_pre;

    // literal part
    if (at_offset) begin
      match_code    = match_code_saved;
      lit_len = '0;
      lit_rel = q;
    end else begin
      match_code = token[3:0];
      s.need_end = tok_abs + PosW'(1);
      if (tok_abs >= block_length) begin
        s.err = 1'b1;
      end
      if (lit_code == 4'hf && !short_only) begin
        if (!lit_ext.found || (tok_abs + PosW'(lit_ext.count) + PosW'(1) >= block_length)) begin
          s.err = 1'b1;
        end
        lit_len    = PosW'(15) + PosW'(lit_ext.sum);
        lit_rel    = q + PosW'(lit_ext.count) + PosW'(2);
        s.need_end = tok_abs + PosW'(lit_ext.count) + PosW'(2);
      end else begin
        lit_len = PosW'(lit_code);
        lit_rel = q + PosW'(1);
      end
      if (use_pre) begin
        lit_len = lit_len_pre;
        lit_rel = lit_rel_pre;
      end
    end
    off_rel           = (use_pre && !at_offset) ? off_pre : lit_rel + lit_len;
    lit_end           = win_base + off_rel;
    match_start       = out_pos + lit_len;
    s.seq.lit_end     = 11'(lit_end);
    s.seq.match_start = 11'(match_start);
    s.seq.out_end     = 11'(match_start);
    s.match_code      = match_code;
    s.out_next        = match_start;
    s.next_rel        = off_rel;

    if (!at_offset && lit_end > block_length) begin
      s.err = 1'b1;
    end

    if (!at_offset && lit_end == block_length) begin
      // final literals
      s.seq.last = 1'b1;
      if (match_start != PosW'(OutBytes)) begin
        s.err = 1'b1;
      end
    end else if (!at_offset && off_rel > SplitRel && !short_only) begin
      // offset lies past the window, so the literals go first on their own
      s.split = 1'b1;
      if (match_start > PosW'(MatchStartMax)) begin
        s.err = 1'b1;
      end
    end else begin
      // match part
      match_ext  = match_ext_pre;
      offset     = {byte_at(win, off_rel + PosW'(1)), byte_at(win, off_rel)};
      s.need_end = lit_end + PosW'(2);
      if (lit_end + PosW'(2) > block_length) begin
        s.err = 1'b1;
      end
      if (match_code == 4'hf && !short_only) begin
        if (!match_ext.found || (lit_end + PosW'(match_ext.count) + PosW'(2) >= block_length)) begin
          s.err = 1'b1;
        end
        match_len  = PosW'(19) + PosW'(match_ext.sum);
        s.next_rel = off_rel + PosW'(match_ext.count) + PosW'(3);
        s.need_end = lit_end + PosW'(match_ext.count) + PosW'(3);
      end else begin
        match_len  = PosW'(match_code) + PosW'(4);
        s.next_rel = off_rel + PosW'(2);
      end
      if (match_start > PosW'(MatchStartMax) || offset == '0 || offset > 16'(match_start) ||
          match_start + match_len > PosW'(MatchEndMax)) begin
        s.err = 1'b1;
      end
      s.seq.offset  = 10'(offset);
      s.out_next    = match_start + match_len;
      s.seq.out_end = 11'(s.out_next);
    end

    s.simple = !at_offset && (lit_code != 4'hf) &&
               (s.seq.last || (match_code != 4'hf && off_rel <= SplitRel));
    return s;
  endfunction

  logic [PosW-1:0] length;
  logic [     4:0] lines_total;

  assign length      = PosW'(length_i);
  assign lines_total = 5'((length + PosW'(63)) >> 6);

  function automatic logic [PosW-1:0] avail_from(input logic [4:0] lines, input logic [4:0] line,
                                                 input logic all_in, input logic [PosW-1:0] len);
    logic [PosW-1:0] win_base;
    logic [PosW-1:0] avail_end;
    win_base  = PosW'({line, 6'b0});
    avail_end = all_in ? len : PosW'({lines, 6'b0});
    return (avail_end > win_base) ? avail_end - win_base : '0;
  endfunction

  // scan stage
  logic                       scan_active_q;
  logic                       scan_done_q;
  logic                       at_offset_q;
  logic [           3:0]      match_code_q;
  logic [           4:0]      line_q;
  logic [           4:0]      win_line_q;
  logic [      PosW-1:0]      pos_q;
  logic                       win_valid_q;
  logic [  WinBytes-1:0][7:0] win_q;
  logic [      PosW-1:0]      length_rel_q;
  logic [      PosW-1:0]      avail_rel_q;
  logic                       all_arrived_q;
  logic [      PosW-1:0]      base;
  logic                       err_q;

  logic [  WinBytes-1:0][7:0] next_tab;
  logic [  WinBytes-1:0][7:0] next2_tab;
  logic [  WinBytes-1:0][7:0] next3_tab;
  logic [  WinBytes-1:0][5:0] olen_tab;
  logic [  WinBytes-1:0][5:0] olen2_tab;
  logic [  WinBytes-1:0]      last_tab;
  logic [  WinBytes-1:0]      step_tab;
  logic [  WinBytes-1:0]      last_next_tab;
  logic [  WinBytes-1:0]      ok_tab;
  ext_t [  WinBytes-1:0]      lit_ext_tab;
  ext_t [  WinBytes-1:0]      match_ext_tab;
  logic [ParseSlots-1:0]      chain;
  logic [           4:0]      line_next;
  logic [      PosW-1:0]      pos_next;
  logic                       done_next;
  logic                       in_window;
  logic [      PosW-1:0]      len_tab          [  WinBytes];
  logic [      PosW-1:0]      rel_tab          [  WinBytes];
  logic [      PosW-1:0]      off_tab          [  WinBytes];
  logic [      PosW-1:0]      first_next;
  logic [      PosW-1:0]      first_need;
  logic                       first_last;
  logic                       first_split;
  ext_t                       first_lit_ext;
  logic [      PosW-1:0]      first_off;
  ext_t                       first_ext;
  logic [      PosW-1:0]      first_out_len;
  logic [           3:0]      first_match_code;
  logic                       first_simple;
  logic [ParseSlots-1:0]      take;
  logic [           7:0]      scan_q           [ParseSlots];
  logic [           7:0]      chain_at         [ParseSlots+1];
  logic [     FreeW-1:0]      pending;
  logic                       go;
  logic [           6:0]      pos_at           [PosCopies];

  assign base        = PosW'({win_line_q, 6'b0});

  // The line is copied for each part of the window, because one register would drive the
  // line select of every byte. The copies must stay apart in synthesis.
  (* keep = "true" *) logic [WinCopies-1:0][4:0] line_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_copy_q <= '0;
    end else if (start_i) begin
      line_copy_q <= '0;
    end else if (go) begin
      line_copy_q <= {WinCopies{line_next}};
    end
  end

  assign scan_line_o = line_copy_q;

  // The window is a register, loaded in every cycle from the line of the current position, so
  // the position loop starts and ends at flops and never selects lines. The window therefore
  // trails the position by a cycle, and the position can lie in its second line. A position
  // past the window, after a long literal run, waits one cycle for the window.
  logic [PosW-1:0] length_rel;
  logic [PosW-1:0] avail_rel;
  logic [PosW-1:0] avail_now;
  logic [PosW-1:0] avail_next;
  logic [     4:0] lines_next;

  assign length_rel = length - PosW'({line_q, 6'b0});
  assign lines_next = lines_i + 5'd1;
  assign avail_now  = avail_from(lines_i, line_q, lines_i >= lines_total, length);
  assign avail_next = avail_from(lines_next, line_q, lines_next >= lines_total, length);
  assign avail_rel  = arrive_i ? avail_next : avail_now;

  // every byte of the window taken as the token of a short sequence
  logic [WinBytes-1:0][7:0] next_tab_d;
  logic [WinBytes-1:0][7:0] next2_tab_d;
  logic [WinBytes-1:0][7:0] next3_tab_d;
  logic [WinBytes-1:0][5:0] olen_tab_d;
  logic [WinBytes-1:0][5:0] olen2_tab_d;
  logic [WinBytes-1:0]      last_tab_d;
  logic [WinBytes-1:0]      ok_tab_d;

  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      logic [3:0] lit_code;
      logic [3:0] match_code;
      logic [PosW-1:0] lit_end;
      lit_code      = scan_lines_i[i][7:4];
      match_code    = scan_lines_i[i][3:0];
      lit_end       = PosW'(i + 1) + PosW'(lit_code);
      next_tab_d[i] = 8'(i + 3) + 8'(lit_code);
      next2_tab_d[i] = next_tab_d[i] + 8'd3;
      olen_tab_d[i] = 6'(lit_code) + 6'(match_code) + 6'd4;
      olen2_tab_d[i] = olen_tab_d[i] + 6'd4;
      if (i + 3 + int'(lit_code) < WinBytes) begin
        next2_tab_d[i] = next2_tab_d[i] + 8'(scan_lines_i[i+3+int'(lit_code)][7:4]);
        olen2_tab_d[i] = olen2_tab_d[i] + 6'(scan_lines_i[i+3+int'(lit_code)][7:4]) +
                         6'(scan_lines_i[i+3+int'(lit_code)][3:0]);
      end
      last_tab_d[i] = lit_end == length_rel;
      // formed for both arrival cases, so the response valid only picks one at the end
      if (last_tab_d[i]) begin
        ok_tab_d[i] = (lit_code != 4'hf) &&
                      (PosW'(i + 1) <= (arrive_i ? avail_next : avail_now));
      end else begin
        ok_tab_d[i] = (lit_code != 4'hf) && (match_code != 4'hf) && (lit_end <= SplitRel) &&
                      (arrive_i ? (lit_end + PosW'(2) <= avail_next) :
                                  (lit_end + PosW'(2) <= avail_now));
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

  // literal length and start for a token at every position, so the first slot only looks up
  // where its offset lies, and the check stage takes both over
  ext_t [WinBytes-1:0] scan_ext_d;
  logic [    PosW-1:0] len_tab_d  [WinBytes];
  logic [    PosW-1:0] rel_tab_d  [WinBytes];
  logic [    PosW-1:0] off_tab_d  [WinBytes];
  ext_t [WinBytes-1:0]      lit_ext_tab_d;
  ext_t [WinBytes-1:0]      match_ext_tab_d;

  assign scan_ext_d = ext_table(scan_lines_i);

  // The offset of an extended run is i + 17 + 256 * count + the last extension byte, because
  // each byte of 255 adds 255 to the length and 1 to the start. The sum is written that way to
  // keep the scan tables shallow.
  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      logic [1:0] count;
      logic [7:0] last_ext;
      count    = ext_at(scan_ext_d, PosW'(i + 1)).count;
      last_ext = byte_at(scan_lines_i, PosW'(i + 1) + PosW'(count));
      if (scan_lines_i[i][7:4] == 4'hf) begin
        len_tab_d[i] = PosW'(15) + PosW'(ext_at(scan_ext_d, PosW'(i + 1)).sum);
        rel_tab_d[i] = PosW'(i + 2) + PosW'(count);
        off_tab_d[i] = PosW'(i + 17) + PosW'(last_ext) + PosW'({count, 8'b0});
      end else begin
        len_tab_d[i] = PosW'(scan_lines_i[i][7:4]);
        rel_tab_d[i] = PosW'(i + 1);
        off_tab_d[i] = PosW'(i + 1) + PosW'(scan_lines_i[i][7:4]);
      end
      lit_ext_tab_d[i]   = ext_at(scan_ext_d, PosW'(i + 1));
      match_ext_tab_d[i] = ext_at(scan_ext_d, PosW'(i + 2));
    end
  end

  // the tables are registered with the window, so the position loop starts from them
  always_ff @(posedge clk_i) begin
    win_q         <= scan_lines_i;
    win_line_q    <= line_q;
    length_rel_q  <= length_rel;
    avail_rel_q   <= avail_rel;
    all_arrived_q <= arrive_i ? (lines_next >= lines_total) : (lines_i >= lines_total);
    next_tab      <= next_tab_d;
    next2_tab     <= next2_tab_d;
    next3_tab     <= next3_tab_d;
    olen_tab      <= olen_tab_d;
    olen2_tab     <= olen2_tab_d;
    last_tab      <= last_tab_d;
    step_tab      <= step_tab_d;
    last_next_tab <= last_next_tab_d;
    ok_tab        <= ok_tab_d;
    lit_ext_tab   <= lit_ext_tab_d;
    match_ext_tab <= match_ext_tab_d;
    len_tab       <= len_tab_d;
    rel_tab       <= rel_tab_d;
    off_tab       <= off_tab_d;
  end

  // the first slot takes any sequence, but one with extension bytes goes alone
  always_comb begin
    logic [PosW-1:0] off_rel;
    if (at_offset_q) begin
      off_rel          = {5'b0, pos_at[PosFirst]};
      first_need       = '0;
      first_match_code = match_code_q;
    end else begin
      off_rel          = off_tab[pos_at[PosFirst]];
      first_need       = rel_tab[pos_at[PosFirst]];
      first_match_code = win_q[pos_at[PosFirst]][3:0];
    end
    first_off     = off_rel;
    first_lit_ext = lit_ext_tab[pos_at[PosCheck]];
    first_ext     = (off_rel < PosW'(WinBytes)) ? match_ext_tab[off_rel[6:0]] : ext_decode('0);
    first_last  = !at_offset_q && (off_rel == length_rel_q);
    first_split = !at_offset_q && !first_last && (off_rel > SplitRel);
    first_next  = off_rel;
    // the loop reads only the extension count of the match, from a table of its own
    if (!first_last && !first_split) begin
      if (first_match_code == 4'hf) begin
        first_next = off_rel + PosW'(3) +
                     ((off_rel < PosW'(WinBytes)) ? PosW'(match_ext_tab[off_rel[6:0]].count) : '0);
      end else begin
        first_next = off_rel + PosW'(2);
      end
      first_need = first_next;
    end
  end

  // Output bytes of the short slots before each slot, which the tables give for one token and for
  // two in a row. The check stage adds them and the first slot's output length to its position.
  logic [PosW-1:0] slot_pre[ParseSlots];

  always_comb begin
    logic [5:0] one;
    logic [6:0] two;
    one = olen_tab[chain_at[1][6:0]];
    two = 7'(olen2_tab[chain_at[1][6:0]]);
    for (int k = 0; k < ParseSlots; k++) begin
      case (k)
        0, 1: slot_pre[k] = '0;
        2: slot_pre[k] = PosW'(one);
        3: slot_pre[k] = PosW'(two);
        default: slot_pre[k] = PosW'(one) + PosW'(olen2_tab[chain_at[2][6:0]]);
      endcase
    end
  end

  // output bytes of the first slot's sequence, literals and match
  always_comb begin
    logic [PosW-1:0] lit_len;
    logic [PosW-1:0] match_len;
    lit_len   = at_offset_q ? '0 : len_tab[pos_at[PosCheck]];
    match_len = (first_match_code == 4'hf) ? PosW'(19) + PosW'(first_ext.sum) :
                PosW'(first_match_code) + PosW'(4);
    first_out_len = (first_last || first_split) ? lit_len : lit_len + match_len;
  end

  // a sequence other than a short one needs its extension bytes inside the window
  assign first_simple = !at_offset_q && ok_tab[pos_at[PosFlags]];
  assign in_window    = (pos_q[PosW-1:7] == '0) &&
                        (first_simple || (pos_q[6:0] < 7'(FirstEnd)));
  assign go = scan_active_q && !scan_done_q && !err_q && win_valid_q && in_window &&
              (seq_free_i >= FreeW'(ParseSlots) + pending) &&
              (first_simple || all_arrived_q || first_need <= avail_rel_q);

  // The chain is built without go, which only arrives late through the first slot's decode. The
  // tables give the token after next and the one after that, and whether the next token can be
  // taken, so no value the chain uses is more than two lookups deep.
  always_comb begin
    logic more;
    chain_at[0] = {1'b0, pos_at[PosFlags]};
    chain_at[1] = next_tab[pos_at[PosNext]];
    chain_at[2] = next2_tab[pos_at[PosNext2]];
    chain_at[3] = next3_tab[pos_at[PosNext3]];
    for (int k = 4; k <= ParseSlots; k++) begin
      chain_at[k] = next3_tab[chain_at[k-3][6:0]];
    end
    more = 1'b1;
    for (int k = 0; k < ParseSlots; k++) begin
      if (k > 0) begin
        more = more && (k > 1 || first_simple) && step_tab[chain_at[k-1][6:0]];
      end
      scan_q[k] = chain_at[k];
      chain[k]  = more;
      take[k]   = go && more;
    end
  end

  // The next line and position are formed for every candidate before the choice, so the add
  // of the window line and the position's own line stay off the end of the loop.
  logic [4:0] line_plus[4];

  always_comb begin
    for (int n = 0; n < 4; n++) begin
      line_plus[n] = win_line_q + 5'(n);
    end
  end

  always_comb begin
    logic [PosW-7:0] pos_line;
    pos_line  = pos_q[PosW-1:6];
    line_next = win_line_q + 5'(first_next[PosW-1:6]);
    pos_next  = {first_next[PosW-1:6] - pos_line, first_next[5:0]};
    done_next = first_last;
    if (first_simple) begin
      for (int k = 0; k < ParseSlots; k++) begin
        if (chain[k]) begin
          line_next = line_plus[chain_at[k+1][7:6]];
          pos_next  = {(PosW - 8)'(0), chain_at[k+1][7:6] - {1'b0, pos_q[6]}, chain_at[k+1][5:0]};
          done_next = (k == 0) ? last_tab[chain_at[0][6:0]] : last_next_tab[chain_at[k-1][6:0]];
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

  // check stage, one cycle behind, stops at the first error
  // the check stage keeps its own copy of the scan window, so no line select sits in front of it
  logic  [  WinBytes-1:0][7:0] check_win_q;
  logic                        check_valid_q;
  logic  [      PosW-1:0]      check_base_q;
  logic  [           7:0]      check_q_q          [ParseSlots];
  logic  [ParseSlots-1:0]      check_take_q;
  logic                        check_offset_q;
  logic  [           3:0]      check_match_code_q;
  logic  [      PosW-1:0]      check_lit_len_q;
  logic  [      PosW-1:0]      check_lit_rel_q;
  logic  [      PosW-1:0]      out_pos_q;
  logic                        done_q;

  ext_t                        check_lit_ext_q;
  logic  [      PosW-1:0]      check_out_len_q;
  logic  [      PosW-1:0]      check_pre_q        [ParseSlots];
  logic  [           3:0]      check_lit_q        [ParseSlots];
  logic  [      PosW-1:0]      check_off_q        [ParseSlots];
  logic  [      PosW-1:0]      check_delta_q      [ParseSlots];
  ext_t                        check_match_ext_q;

  slot_t                       check_first;
  slot_t                       slot               [ParseSlots];
  logic  [ParseSlots-1:0]      bad;

  always_comb begin
    pending = '0;
    if (check_valid_q) begin
      for (int k = 0; k < ParseSlots; k++) begin
        pending = pending + FreeW'(check_take_q[k]);
      end
    end
  end

  assign check_first = parse_slot(
      check_win_q,
      check_lit_ext_q,
      check_match_ext_q,
      {
        4'b0, check_q_q[0]
      },
      check_base_q,
      length,
      out_pos_q,
      check_offset_q,
      check_match_code_q,
      1'b0,
      1'b1,
      check_lit_len_q,
      check_lit_rel_q,
      check_off_q[0]
  );

  // The slots after the first have no extension bytes, so their output positions follow from the
  // first slot's output length, which the scan stage works out, and their token lengths. No
  // chain runs through every slot's decode.
  always_comb begin
    for (int k = 0; k < ParseSlots; k++) begin
      if (k == 0) begin
        slot[k] = check_first;
      end else begin
        slot[k] = parse_slot(
          check_win_q,
          '0,
          '0,
          {
            4'b0, check_q_q[k]
          },
          check_base_q,
          length,
          out_pos_q + check_out_len_q + check_pre_q[k],
          1'b0,
          check_match_code_q,
          1'b1,
          1'b1,
          PosW'(check_lit_q[k]),
          PosW'(check_q_q[k]) + PosW'(1),
          check_off_q[k]
        );
      end
      bad[k]        = check_take_q[k] && slot[k].err;
      push_seq_o[k] = slot[k].seq;
      if (k == 0) begin
        push_seq_o[k].lit_delta = 11'(check_delta_q[k] - out_pos_q);
      end else begin
        push_seq_o[k].lit_delta = 11'(check_delta_q[k] - check_pre_q[k] - out_pos_q -
                                      check_out_len_q);
      end
    end
  end

  // every taken sequence goes to the queue, the bad one included, because the copy stage sees the
  // error in the same cycle as that sequence and never reads it, which keeps the checks off the
  // queue count
  assign push_o = (check_valid_q && !err_q) ? check_take_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      err_q         <= 1'b0;
      out_pos_q     <= '0;
      done_q        <= 1'b0;
    end else if (start_i) begin
      check_valid_q <= 1'b0;
      err_q         <= 1'b0;
      out_pos_q     <= '0;
      done_q        <= 1'b0;
    end else begin
      check_valid_q <= go;
      if (check_valid_q && !err_q && (bad != '0)) begin
        err_q <= 1'b1;
      end
      // follows the queue, so a bad sequence can leave any value here once err_q is set
      for (int k = 0; k < ParseSlots; k++) begin
        if (push_o[k]) begin
          out_pos_q <= slot[k].out_next;
          done_q    <= slot[k].seq.last;
        end
      end
    end
  end

  // loaded in every cycle, because the check stage only acts under check_valid_q
  always_ff @(posedge clk_i) begin
    check_win_q        <= win_q;
    check_base_q       <= base;
    check_take_q       <= take;
    check_offset_q     <= at_offset_q;
    check_match_code_q <= match_code_q;
    check_lit_len_q    <= len_tab[pos_at[PosCheck]];
    check_lit_rel_q    <= rel_tab[pos_at[PosCheck]];
    check_lit_ext_q    <= first_lit_ext;
    check_match_ext_q  <= first_ext;
    check_out_len_q    <= first_out_len;
    check_pre_q        <= slot_pre;
    check_off_q[0]     <= first_off;
    check_delta_q[0]   <= base + (at_offset_q ? PosW'(pos_at[PosCheck]) :
                                                 rel_tab[pos_at[PosCheck]]);
    // a short token's literal code is the distance to the next token less three
    for (int k = 0; k < ParseSlots; k++) begin
      check_lit_q[k] <= 4'(chain_at[k+1] - chain_at[k] - 8'd3);
      if (k > 0) begin
        check_off_q[k]   <= PosW'(chain_at[k+1]) - PosW'(2);
        check_delta_q[k] <= base + PosW'(chain_at[k]) + PosW'(1);
      end
    end
    for (int k = 0; k < ParseSlots; k++) begin
      check_q_q[k] <= scan_q[k];
    end
  end

  assign done_o = done_q;
  assign err_o  = err_q;

`ifndef SYNTHESIS
  for (genvar k = 1; k < ParseSlots; k++) begin : g_chk
    a_take_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[k] |-> take[k-1]);
  end
  a_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_copy_q == {WinCopies{line_q}} && pos_copy_q == {PosCopies{pos_q[6:0]}});
  a_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !err_q |-> out_pos_q <= PosW'(OutBytes));
  a_done_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_q && !err_q |-> out_pos_q == PosW'(OutBytes));
  a_no_push_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q || err_q) |-> push_o == '0);
  for (genvar k = 0; k < ParseSlots; k++) begin : g_delta
    a_lit_delta :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_o[k] && !bad[k] |->
      push_seq_o[k].lit_delta == push_seq_o[k].lit_end - push_seq_o[k].match_start);
  end
  a_first_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_q && !err_q && !bad[0] |-> slot[0].out_next == out_pos_q + check_out_len_q);
  a_slots_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_q && check_take_q[1] && !err_q |-> slot[0].simple);
  // slots after the first are decoded without extension bytes or a split
  for (genvar k = 1; k < ParseSlots; k++) begin : g_short
    a_short_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_q && check_take_q[k] && !err_q |-> slot[k].simple);
  end

  // cover points
  logic [ParseSlots-1:0] cover_overlap;
  logic [ParseSlots-1:0] cover_start_limit;
  logic [ParseSlots-1:0] cover_end_limit;

  always_comb begin
    for (int k = 0; k < ParseSlots; k++) begin
      logic [10:0] match_len;
      match_len = slot[k].seq.out_end - slot[k].seq.match_start;
      cover_overlap[k] = push_o[k] && !bad[k] && (slot[k].seq.offset != '0) &&
                         (11'(slot[k].seq.offset) < match_len);
      cover_start_limit[k] = push_o[k] && !bad[k] && (match_len != '0) &&
                             (slot[k].seq.match_start == 11'(MatchStartMax));
      cover_end_limit[k] = push_o[k] && !bad[k] && !slot[k].seq.last &&
                           (slot[k].seq.out_end == 11'(MatchEndMax));
    end
  end

  cp_overlap_match :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |cover_overlap);
  cp_match_start_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |cover_start_limit);
  cp_match_end_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |cover_end_limit);
  cp_block_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid_q && !err_q && (bad != '0));
  cp_lit_extension :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go && !at_offset_q && (win_q[pos_q[6:0]][7:4] == 4'hf));
  cp_lit_extension_255 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    go && !at_offset_q && (win_q[pos_q[6:0]][7:4] == 4'hf) && (win_q[pos_q[6:0]+7'd1] == 8'hff));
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
