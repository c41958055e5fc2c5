module jg_dcmp_parse_check
  import jg_dcmp_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  logic [              PosW-1:0]           length_i,
    input  logic [          WinBytes-1:0][     7:0] win_i,
    input  logic [                   4:0]           win_line_i,
    input  logic                                    go_i,
    input  logic [        ParseSlots-1:0]           take_i,
    input  logic [          ParseSlots:0][     7:0] chain_i,
    input  logic                                    at_offset_i,
    input  logic                                    first_last_i,
    input  logic                                    first_split_i,
    input  logic [                   3:0]           match_code_i,
    input  logic [                   6:0]           pos_i,
    input  logic [                   7:0]           token_i,
    input  logic [              PosW-1:0]           lit_len_i,
    input  logic [              PosW-1:0]           lit_rel_i,
    input  ext_t                                    lit_ext_i,
    input  ext_t                                    match_ext_i,
    input  logic [              PosW-1:0]           off_i,
    input  logic [        ParseSlots-1:0][PreW-1:0] pre_i,
    output logic [$clog2(SeqDepth+1)-1:0]           pending_o,
    output logic [        ParseSlots-1:0]           push_o,
    output seq_t [        ParseSlots-1:0]           push_seq_o,
    output logic                                    done_o,
    output logic                                    err_o,
    output logic                                    last_o,
    output logic                                    accept_o
);

  localparam int unsigned FreeW = $clog2(SeqDepth + 1);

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

  function automatic slot_t parse_slot(
      input logic [WinBytes-1:0][7:0] win, input ext_t lit_ext_pre, input ext_t match_ext_pre,
      input logic [PosW-1:0] q, input logic [7:0] token, input logic [PosW-1:0] win_base,
      input logic [PosW-1:0] block_length, input logic [PosW-1:0] out_pos, input logic at_offset,
      input logic [3:0] match_code_saved, input logic short_only, input logic use_pre,
      input logic [PosW-1:0] lit_len_pre, input logic [PosW-1:0] lit_rel_pre,
      input logic [PosW-1:0] off_pre, input logic ends_pre, input logic last_pre,
      input logic split_pre);
    slot_t            s;
    logic  [PosW-1:0] tok_abs;
    logic  [PosW-1:0] lit_rel;
    logic  [PosW-1:0] lit_end;
    logic  [PosW-1:0] lit_len;
    logic  [PosW-1:0] off_rel;
    logic  [PosW-1:0] match_start;
    logic  [PosW-1:0] match_len;
    logic  [     3:0] lit_code;
    logic  [     3:0] match_code;
    ext_t             lit_ext;
    ext_t             match_ext;
    logic  [    15:0] offset;

    s        = '0;
    tok_abs  = win_base + q;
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

    if (ends_pre ? last_pre : (!at_offset && lit_end == block_length)) begin
      // final literals
      s.seq.last = 1'b1;
      if (match_start != PosW'(OutBytes)) begin
        s.err = 1'b1;
      end
    end else if (ends_pre ? split_pre :
                 (!at_offset && !short_only &&
                  ((off_rel > SplitRel) || (lit_code == 4'hf && match_code == 4'hf)))) begin
      // the offset lies past the window, or both lengths are extended, so the literals go first
      // on their own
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

  // The check stage runs one cycle behind the scan and stops at the first error. It keeps its
  // own copy of the scan window, so no line select sits in front of it, and takes the first
  // slot's token from the scan stage, which reads it anyway.
  logic  [  WinBytes-1:0][7:0] check_win_q;
  logic                        check_valid_q;
  logic  [      PosW-1:0]      check_base_q;
  logic  [           7:0]      check_q_q          [ParseSlots];
  logic  [ParseSlots-1:0]      check_take_q;
  logic                        check_offset_q;
  logic                        check_last_q;
  logic                        check_split_q;
  logic  [           3:0]      check_match_code_q;
  logic  [      PosW-1:0]      check_lit_len_q;
  logic  [      PosW-1:0]      check_lit_rel_q;
  logic  [      PosW-1:0]      out_pos_q;
  logic                        done_q;
  logic                        err_q;
  logic  [      PosW-1:0]      base;

  logic  [           7:0]      check_token_q;
  ext_t                        check_lit_ext_q;
  logic  [      PreW-1:0]      check_pre_q        [ParseSlots];
  logic  [           3:0]      check_lit_q        [ParseSlots];
  logic  [      PosW-1:0]      check_off_q        [ParseSlots];
  logic  [      PosW-1:0]      check_delta_q      [ParseSlots];
  ext_t                        check_match_ext_q;

  slot_t                       check_first;
  slot_t                       slot               [ParseSlots];
  logic  [ParseSlots-1:0]      bad;

  always_comb begin
    pending_o = '0;
    if (check_valid_q) begin
      for (int k = 0; k < ParseSlots; k++) begin
        pending_o = pending_o + FreeW'(check_take_q[k]);
      end
    end
  end

  // The first slot takes whether its literals end the block or go alone from the scan stage,
  // which compares the same positions, so the queued fields do not wait on those compares.
  assign check_first = parse_slot(
      check_win_q,
      check_lit_ext_q,
      check_match_ext_q,
      {
        4'b0, check_q_q[0]
      },
      check_token_q,
      check_base_q,
      length_i,
      out_pos_q,
      check_offset_q,
      check_match_code_q,
      1'b0,
      1'b1,
      check_lit_len_q,
      check_lit_rel_q,
      check_off_q[0],
      1'b1,
      check_last_q,
      check_split_q
  );

  // The slots after the first have no extension bytes, so their output positions follow from the
  // token lengths, which the scan stage sums. No chain runs through every slot's decode.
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
          check_win_q[check_q_q[k][6:0]],
          check_base_q,
          length_i,
          out_pos_q + PosW'(check_pre_q[k]),
          1'b0,
          check_match_code_q,
          1'b1,
          1'b1,
          PosW'(check_lit_q[k]),
          PosW'(check_q_q[k]) + PosW'(1),
          check_off_q[k],
          1'b0,
          1'b0,
          1'b0
        );
      end
      bad[k]        = check_take_q[k] && slot[k].err;
      push_seq_o[k] = slot[k].seq;
      if (k == 0) begin
        push_seq_o[k].lit_delta = 11'(check_delta_q[k] - out_pos_q);
      end else begin
        push_seq_o[k].lit_delta = 11'(check_delta_q[k] - PosW'(check_pre_q[k]) - out_pos_q);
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
      check_valid_q <= go_i;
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
  assign base = PosW'({win_line_i, 6'b0});

  always_ff @(posedge clk_i) begin
    check_win_q        <= win_i;
    check_base_q       <= base;
    check_take_q       <= take_i;
    check_offset_q     <= at_offset_i;
    check_last_q       <= first_last_i;
    check_split_q      <= first_split_i;
    check_match_code_q <= match_code_i;
    check_token_q      <= token_i;
    check_lit_len_q    <= lit_len_i;
    check_lit_rel_q    <= lit_rel_i;
    check_lit_ext_q    <= lit_ext_i;
    check_match_ext_q  <= match_ext_i;
    check_off_q[0]     <= off_i;
    check_delta_q[0]   <= base + (at_offset_i ? PosW'(pos_i) : lit_rel_i);
    // a short token's literal code is the distance to the next token less three
    for (int k = 0; k < ParseSlots; k++) begin
      check_q_q[k]   <= chain_i[k];
      check_pre_q[k] <= pre_i[k];
      check_lit_q[k] <= 4'(chain_i[k+1] - chain_i[k] - 8'd3);
      if (k > 0) begin
        check_off_q[k]   <= PosW'(chain_i[k+1]) - PosW'(2);
        check_delta_q[k] <= base + PosW'(chain_i[k]) + PosW'(1);
      end
    end
  end

  assign done_o = done_q;
  assign err_o  = err_q;

  // The block is accepted when its last sequence and every one before it pass the checks.
  // accept_o is the next value of the engine's accept flop.
  logic [ParseSlots-1:0] last_take;

  always_comb begin
    for (int k = 0; k < ParseSlots; k++) begin
      last_take[k] = check_take_q[k] && slot[k].seq.last;
    end
  end

  assign last_o   = check_valid_q && !err_q && (last_take != '0);
  assign accept_o = last_o && (bad == '0);

`ifndef SYNTHESIS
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
    check_valid_q && check_take_q[1] && !err_q && !bad[0] |->
    slot[0].out_next == out_pos_q + PosW'(check_pre_q[1]));
  a_first_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_valid_q && check_take_q[0] |->
    check_last_q == (!check_offset_q && (check_base_q + check_off_q[0] == length_i)));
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
`endif

endmodule

