module jg_dcmp_parse (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         start_i,
    input  logic              [                               10:0]      length_i,
    input  logic              [                                4:0]      lines_i,
    output logic              [                                3:0]      scan_line_o,
    input  logic              [                              127:0][7:0] scan_win_i,
    output logic              [                                3:0]      check_line_o,
    input  logic              [                              127:0][7:0] check_win_i,
    input  logic              [$clog2(jg_dcmp_pkg::SeqDepth+1)-1:0]      seq_free_i,
    output logic              [        jg_dcmp_pkg::ParseSlots-1:0]      push_o,
    output jg_dcmp_pkg::seq_t [        jg_dcmp_pkg::ParseSlots-1:0]      push_seq_o,
    output logic                                                         done_o,
    output logic                                                         err_o
);

  import jg_dcmp_pkg::*;

  localparam int unsigned FreeW = $clog2(SeqDepth + 1);
  localparam logic [PosW-1:0] SplitRel = PosW'(WinBytes - 6);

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

  function automatic slot_t parse_slot(
      input logic [WinBytes-1:0][7:0] win, input logic [PosW-1:0] q, input logic [PosW-1:0] base,
      input logic [PosW-1:0] length, input logic [PosW-1:0] out_pos, input logic at_offset,
      input logic [3:0] match_code_saved);
    slot_t                     s;
    logic  [    PosW-1:0]      tok_abs;
    logic  [    PosW-1:0]      lit_rel;
    logic  [    PosW-1:0]      lit_end;
    logic  [    PosW-1:0]      lit_len;
    logic  [    PosW-1:0]      off_rel;
    logic  [    PosW-1:0]      match_start;
    logic  [    PosW-1:0]      match_len;
    logic  [         7:0]      token;
    logic  [         3:0]      lit_code;
    logic  [         3:0]      match_code;
    logic  [ExtBytes-1:0][7:0] ext;
    ext_t                      lit_ext;
    ext_t                      match_ext;
    logic  [        15:0]      offset;

    s        = '0;
    tok_abs  = base + q;
    token    = byte_at(win, q);
    lit_code = token[7:4];
    for (int i = 0; i < ExtBytes; i++) begin
      ext[i] = byte_at(win, q + PosW'(1 + i));
    end
    lit_ext = ext_decode(ext);

    // literal part
    if (at_offset) begin
      match_code    = match_code_saved;
      lit_len = '0;
      lit_rel = q;
    end else begin
      match_code = token[3:0];
      s.need_end = tok_abs + PosW'(1);
      if (tok_abs >= length) begin
        s.err = 1'b1;
      end
      if (lit_code == 4'hf) begin
        if (!lit_ext.found || (tok_abs + PosW'(lit_ext.count) + PosW'(1) >= length)) begin
          s.err = 1'b1;
        end
        lit_len    = PosW'(15) + PosW'(lit_ext.sum);
        lit_rel    = q + PosW'(lit_ext.count) + PosW'(2);
        s.need_end = tok_abs + PosW'(lit_ext.count) + PosW'(2);
      end else begin
        lit_len = PosW'(lit_code);
        lit_rel = q + PosW'(1);
      end
    end
    lit_end        = base + lit_rel + lit_len;
    off_rel        = lit_rel + lit_len;
    match_start    = out_pos + lit_len;
    s.seq.lit_addr = 10'(base + lit_rel);
    s.seq.lit_len  = 11'(lit_len);
    s.match_code   = match_code;
    s.out_next     = match_start;
    s.next_rel     = off_rel;

    if (!at_offset && lit_end > length) begin
      s.err = 1'b1;
    end

    if (!at_offset && lit_end == length) begin
      // final literals
      s.seq.last = 1'b1;
      if (match_start != PosW'(OutBytes)) begin
        s.err = 1'b1;
      end
    end else if (!at_offset && off_rel > SplitRel) begin
      // offset lies past the window, so the literals go first on their own
      s.split = 1'b1;
      if (match_start > PosW'(MatchStartMax)) begin
        s.err = 1'b1;
      end
    end else begin
      // match part
      for (int i = 0; i < ExtBytes; i++) begin
        ext[i] = byte_at(win, off_rel + PosW'(2 + i));
      end
      match_ext  = ext_decode(ext);
      offset     = {byte_at(win, off_rel + PosW'(1)), byte_at(win, off_rel)};
      s.need_end = lit_end + PosW'(2);
      if (lit_end + PosW'(2) > length) begin
        s.err = 1'b1;
      end
      if (match_code == 4'hf) begin
        if (!match_ext.found || (lit_end + PosW'(match_ext.count) + PosW'(2) >= length)) begin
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
      s.seq.match_len = 11'(match_len);
      s.seq.offset    = 10'(offset);
      s.out_next      = match_start + match_len;
    end

    s.simple = !at_offset && (lit_code != 4'hf) && (s.seq.last || match_code != 4'hf) && !s.split;
    return s;
  endfunction

  logic [PosW-1:0] length;
  logic [     4:0] lines_total;
  logic            all_arrived;
  logic [PosW-1:0] avail_end;

  assign length      = PosW'(length_i);
  assign lines_total = 5'((length + PosW'(63)) >> 6);

  // slots wait for their bytes, so an error is only taken from data that has arrived
  assign all_arrived = lines_i >= lines_total;
  assign avail_end   = all_arrived ? length : {1'b0, lines_i, 6'b0};

  // scan stage
  logic                        scan_active_q;
  logic                        scan_done_q;
  logic                        at_offset_q;
  logic  [           3:0]      match_code_q;
  logic  [      PosW-1:0]      pos_q;
  logic  [      PosW-1:0]      base;
  logic                        err_q;

  logic  [  WinBytes-1:0][7:0] next_tab;
  logic  [  WinBytes-1:0]      last_tab;
  logic  [  WinBytes-1:0]      ok_tab;
  // only the position fields of the first slot are used here
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                       first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        first_simple;
  logic  [ParseSlots-1:0]      take;
  logic  [           7:0]      scan_q        [ParseSlots];
  logic  [     FreeW-1:0]      pending;
  logic                        go;

  assign base        = {pos_q[PosW-1:6], 6'b0};
  assign scan_line_o = pos_q[9:6];

  // every byte of the window taken as the token of a short sequence
  always_comb begin
    for (int i = 0; i < WinBytes; i++) begin
      logic [3:0] lit_code;
      logic [3:0] match_code;
      logic [PosW-1:0] lit_end;
      lit_code    = scan_win_i[i][7:4];
      match_code  = scan_win_i[i][3:0];
      lit_end     = base + PosW'(i + 1) + PosW'(lit_code);
      next_tab[i] = 8'(i + 3) + 8'(lit_code);
      last_tab[i] = lit_end == length;
      if (last_tab[i]) begin
        ok_tab[i] = (lit_code != 4'hf) && (base + PosW'(i + 1) <= avail_end);
      end else begin
        ok_tab[i] = (lit_code != 4'hf) && (match_code != 4'hf) &&
                    (PosW'(i + 1) + PosW'(lit_code) <= SplitRel) && (lit_end + PosW'(2) <= avail_end);
      end
    end
  end

  // the first slot takes any sequence, but one with extension bytes goes alone
  assign first = parse_slot(
      scan_win_i, {6'b0, pos_q[5:0]}, base, length, '0, at_offset_q, match_code_q
  );
  assign first_simple = !at_offset_q && ok_tab[{1'b0, pos_q[5:0]}];
  assign go = scan_active_q && !scan_done_q && !err_q &&
              (seq_free_i >= FreeW'(ParseSlots) + pending) &&
              (first_simple || all_arrived || first.need_end <= avail_end);

  always_comb begin
    logic [7:0] at;
    logic       more;
    at   = {2'b0, pos_q[5:0]};
    more = go;
    for (int k = 0; k < ParseSlots; k++) begin
      if (k > 0) begin
        more = more && (k > 1 || first_simple) && !last_tab[at[6:0]];
        at   = next_tab[at[6:0]];
        more = more && !at[7] && ok_tab[at[6:0]];
      end
      scan_q[k] = at;
      take[k]   = more;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_active_q <= 1'b0;
      scan_done_q   <= 1'b0;
      at_offset_q   <= 1'b0;
      match_code_q  <= '0;
      pos_q         <= '0;
    end else if (start_i) begin
      scan_active_q <= 1'b1;
      scan_done_q   <= 1'b0;
      at_offset_q   <= 1'b0;
      match_code_q  <= '0;
      pos_q         <= '0;
    end else if (go) begin
      if (!first_simple) begin
        pos_q        <= base + first.next_rel;
        at_offset_q  <= first.split;
        match_code_q <= first.match_code;
        scan_done_q  <= first.seq.last;
      end else begin
        at_offset_q <= 1'b0;
        for (int k = 0; k < ParseSlots; k++) begin
          if (take[k]) begin
            pos_q       <= base + PosW'(next_tab[scan_q[k][6:0]]);
            scan_done_q <= last_tab[scan_q[k][6:0]];
          end
        end
      end
    end
  end

  // check stage, one cycle behind, stops at the first error
  logic                   check_valid_q;
  logic  [      PosW-1:0] check_base_q;
  logic  [           7:0] check_q_q          [ParseSlots];
  logic  [ParseSlots-1:0] check_take_q;
  logic                   check_offset_q;
  logic  [           3:0] check_match_code_q;
  logic  [      PosW-1:0] out_pos_q;
  logic                   done_q;

  slot_t                  slot               [ParseSlots];
  logic  [ParseSlots-1:0] bad;
  logic  [ParseSlots-1:0] push;

  assign check_line_o = check_base_q[9:6];

  always_comb begin
    pending = '0;
    if (check_valid_q) begin
      for (int k = 0; k < ParseSlots; k++) begin
        pending = pending + FreeW'(check_take_q[k]);
      end
    end
  end

  always_comb begin
    logic [PosW-1:0] out;
    logic            more;
    out  = out_pos_q;
    more = check_valid_q && !err_q;
    for (int k = 0; k < ParseSlots; k++) begin
      slot[k] = parse_slot(
        check_win_i,
        {
          4'b0, check_q_q[k]
        },
        check_base_q,
        length,
        out,
        (k == 0) && check_offset_q,
        check_match_code_q
      );
      bad[k] = check_take_q[k] && slot[k].err;
      more = more && check_take_q[k] && !bad[k];
      push[k] = more;
      push_seq_o[k] = slot[k].seq;
      out = slot[k].out_next;
    end
  end

  assign push_o = push;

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
      for (int k = 0; k < ParseSlots; k++) begin
        if (push[k]) begin
          out_pos_q <= slot[k].out_next;
          done_q    <= slot[k].seq.last;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      check_base_q <= base;
      check_take_q <= take;
      check_offset_q <= at_offset_q;
      check_match_code_q <= match_code_q;
      for (int k = 0; k < ParseSlots; k++) begin
        check_q_q[k] <= scan_q[k];
      end
    end
  end

  assign done_o = done_q;
  assign err_o  = err_q;

`ifndef SYNTHESIS
  for (genvar k = 1; k < ParseSlots; k++) begin : g_chk
    a_take_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[k] |-> take[k-1]);
    a_push_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push[k] |-> push[k-1]);
  end
  a_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_pos_q <= PosW'(OutBytes));
  a_done_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> out_pos_q == PosW'(OutBytes));
  a_no_push_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q || err_q) |-> push_o == '0);
  a_slots_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_q && check_take_q[1] && !err_q |-> slot[0].simple);
`endif

endmodule
