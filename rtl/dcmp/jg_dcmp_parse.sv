module jg_dcmp_parse (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         start_i,
    input  logic              [                               10:0]      length_i,
    input  logic              [                                4:0]      lines_i,
    output logic              [         jg_dcmp_pkg::WinCopies-1:0][4:0] scan_line_o,
    input  logic              [                              127:0][7:0] scan_lines_i,
    input  logic              [$clog2(jg_dcmp_pkg::SeqDepth+1)-1:0]      seq_free_i,
    output logic              [        jg_dcmp_pkg::ParseSlots-1:0]      push_o,
    output jg_dcmp_pkg::seq_t [        jg_dcmp_pkg::ParseSlots-1:0]      push_seq_o,
    output logic                                                         done_o,
    output logic                                                         err_o,
    output logic                                                         last_o,
    output logic                                                         accept_o
);

  import jg_dcmp_pkg::*;

  localparam int unsigned FreeW = $clog2(SeqDepth + 1);

  logic [PosW-1:0] length;

  assign length = PosW'(length_i);

  // window and tables
  logic [WinBytes-1:0][7:0] win;
  logic [4:0] win_line;
  logic [PosW-1:0] length_rel;
  logic [PosW-1:0] avail_rel;
  logic all_arrived;
  logic [WinBytes-1:0][7:0] next_tab;
  logic [WinBytes-1:0][7:0] next2_tab;
  logic [WinBytes-1:0][7:0] next3_tab;
  logic [WinBytes-1:0][7:0] first_next_tab;
  logic [WinBytes-1:0][5:0] olen_tab;
  logic [WinBytes-1:0][6:0] olen2_tab;
  logic [WinBytes-1:0] last_tab;
  logic [WinBytes-1:0] step_tab;
  logic [WinBytes-1:0] last_next_tab;
  logic [WinBytes-1:0] ok_tab;
  ext_t [WinBytes-1:0] lit_ext_tab;
  ext_t [WinBytes-1:0] match_ext_tab;
  logic [WinBytes-1:0][PosW-1:0] rel_tab;
  logic [WinBytes-1:0][PosW-1:0] off_tab;

  // scan stage
  logic [4:0] line;
  logic go;
  logic [ParseSlots-1:0] take;
  logic [ParseSlots:0][7:0] chain;
  logic at_offset;
  logic first_last;
  logic first_split;
  logic [3:0] match_code;
  logic [6:0] pos;
  logic [7:0] token;
  logic [PosW-1:0] lit_len;
  logic [PosW-1:0] lit_rel;
  ext_t lit_ext;
  ext_t match_ext;
  logic [PosW-1:0] off;
  logic [ParseSlots-1:0][PreW-1:0] pre;

  // check stage
  logic [FreeW-1:0] pending;
  logic err;

  jg_dcmp_parse_tab u_tab (
      .clk_i(clk_i),
      .length_i(length),
      .lines_i(lines_i),
      .line_i(line),
      .scan_lines_i(scan_lines_i),
      .win_o(win),
      .win_line_o(win_line),
      .length_rel_o(length_rel),
      .avail_rel_o(avail_rel),
      .all_arrived_o(all_arrived),
      .next_tab_o(next_tab),
      .next2_tab_o(next2_tab),
      .next3_tab_o(next3_tab),
      .first_next_tab_o(first_next_tab),
      .olen_tab_o(olen_tab),
      .olen2_tab_o(olen2_tab),
      .last_tab_o(last_tab),
      .step_tab_o(step_tab),
      .last_next_tab_o(last_next_tab),
      .ok_tab_o(ok_tab),
      .lit_ext_tab_o(lit_ext_tab),
      .match_ext_tab_o(match_ext_tab),
      .rel_tab_o(rel_tab),
      .off_tab_o(off_tab)
  );

  jg_dcmp_parse_scan u_scan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .seq_free_i(seq_free_i),
      .pending_i(pending),
      .err_i(err),
      .line_o(line),
      .line_copy_o(scan_line_o),
      .win_i(win),
      .win_line_i(win_line),
      .length_rel_i(length_rel),
      .avail_rel_i(avail_rel),
      .all_arrived_i(all_arrived),
      .next_tab_i(next_tab),
      .next2_tab_i(next2_tab),
      .next3_tab_i(next3_tab),
      .first_next_tab_i(first_next_tab),
      .olen_tab_i(olen_tab),
      .olen2_tab_i(olen2_tab),
      .last_tab_i(last_tab),
      .step_tab_i(step_tab),
      .last_next_tab_i(last_next_tab),
      .ok_tab_i(ok_tab),
      .lit_ext_tab_i(lit_ext_tab),
      .match_ext_tab_i(match_ext_tab),
      .rel_tab_i(rel_tab),
      .off_tab_i(off_tab),
      .go_o(go),
      .take_o(take),
      .chain_o(chain),
      .at_offset_o(at_offset),
      .first_last_o(first_last),
      .first_split_o(first_split),
      .match_code_o(match_code),
      .pos_o(pos),
      .token_o(token),
      .lit_len_o(lit_len),
      .lit_rel_o(lit_rel),
      .lit_ext_o(lit_ext),
      .match_ext_o(match_ext),
      .off_o(off),
      .pre_o(pre)
  );

  jg_dcmp_parse_check u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .length_i(length),
      .win_i(win),
      .win_line_i(win_line),
      .go_i(go),
      .take_i(take),
      .chain_i(chain),
      .at_offset_i(at_offset),
      .first_last_i(first_last),
      .first_split_i(first_split),
      .match_code_i(match_code),
      .pos_i(pos),
      .token_i(token),
      .lit_len_i(lit_len),
      .lit_rel_i(lit_rel),
      .lit_ext_i(lit_ext),
      .match_ext_i(match_ext),
      .off_i(off),
      .pre_i(pre),
      .pending_o(pending),
      .push_o(push_o),
      .push_seq_o(push_seq_o),
      .done_o(done_o),
      .err_o(err),
      .last_o(last_o),
      .accept_o(accept_o)
  );

  assign err_o = err;

endmodule
