module jg_dcmp_engine #(
    parameter type job_t      = jg_pkg::jg_dcmp_job_t,
    parameter type done_t     = jg_pkg::jg_dcmp_done_t,
    parameter type line_t     = jg_pkg::jg_line_wr_t,
    parameter type sba_addr_t = jg_pkg::jg_sba_addr_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  job_t             job_i,
    output logic             busy_o,
    output logic             ready_next_o,
    output logic             empty_next_o,
    output logic             early_next_o,
    input  logic             line_held_i,
    input  logic             line_last_i,
    output logic             req_valid_o,
    output sba_addr_t        req_addr_o,
    input  logic             req_take_i,
    input  logic             rsp_valid_i,
    input  jg_pkg::jg_data_t rsp_data_i,
    output logic             line_valid_o,
    output line_t            line_o,
    input  logic             line_take_i,
    output logic             done_valid_o,
    output done_t            done_o,
    input  logic             done_take_i,
    output logic             accept_valid_o,
    output jg_pkg::jg_gbuf_idx_t accept_entry_o
);

  import jg_pkg::*;
  import jg_dcmp_pkg::*;

  localparam int unsigned LineDepth = 2;
  localparam int unsigned LineCountW = $clog2(LineDepth + 1);
  localparam int unsigned FreeW = $clog2(SeqDepth + 1);
  localparam int unsigned PopW = $clog2(CopySeqs + 1);
  localparam int unsigned Banks = 2;
  localparam int unsigned CopyBytes = 2 * LineBytes / WinCopies;

  typedef logic [LineBytes-1:0][7:0] line_data_t;
  typedef logic [GbufIdxW-1:0] gbuf_idx_t;
  typedef logic [TagIdxW-1:0] tag_idx_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [SbPerGranule-1:0][SbPtrW-1:0] ptr_t;

  // A job is loaded and parsed in the front while the job before it is copied in the back, each
  // with its own bank of the input buffer. The front job is the newer one.
  typedef struct packed {
    gbuf_idx_t  entry;
    tag_idx_t   tag;
    len_t       length;
    ptr_t       ptr;
    logic       lz4;
    logic       bad;
    logic [4:0] lines_total;
  } slot_t;

  slot_t                                       slot_q          [Banks];
  logic       [Banks-1:0]                      slot_busy_q;
  logic       [Banks-1:0]                      slot_err_q;
  logic       [Banks-1:0]                      handed_q;
  logic       [Banks-1:0]                      copied_q;
  logic       [      4:0]                      req_count_q     [Banks];
  logic       [      4:0]                      rsp_count_q     [Banks];
  logic                                        front_q;
  logic                                        back_q;
  logic       [      4:0]                      raw_count_q;
  logic       [      1:0]                      lasts_q;
  logic                                        done_valid_q;
  done_t                                       done_q;

  // the whole block is kept in flops, so the parser and the copy stage read any two lines at once
  line_data_t [Banks-1:0][LinesPerGranule-1:0] inbuf_q;

  logic                                        job_lz4;
  logic                                        job_bad;
  logic                                        start_bank;
  logic                                        parse_start;
  logic                                        parse_done;
  logic                                        parse_err;
  logic                                        parse_last;
  logic                                        parse_accept;
  logic                                        front_done;
  logic                                        front_err;
  logic                                        parse_bank_q;
  logic       [Banks-1:0]                      parse_started_q;
  logic                                        parse_bank;
  logic                                        parse_err_here;
  logic                                        accept;
  logic                                        rsp_bank;
  logic                                        back_fail;
  logic                                        back_ok;
  logic                                        back_drained;
  logic                                        finish;
  logic                                        seq_clear;

  // job checks
  always_comb begin
    job_lz4 = job_i.fmt == FmtLz4;
    job_bad = 1'b0;
    if (job_i.fmt == FmtLz4) begin
      job_bad = (job_i.length == '0) || (job_i.length > LenW'(GranuleBytes));
    end else if (job_i.fmt == FmtRaw) begin
      job_bad = job_i.length != LenW'(GranuleBytes);
    end else begin
      job_bad = 1'b1;
    end
  end

  // a new job takes the free bank, the back bank when the engine is empty
  assign start_bank = (slot_busy_q == '0) ? back_q : !front_q;
  // The parser takes the LZ4 jobs in order. A job started on an empty engine is parsed from its
  // first cycle, and a job loaded behind another one waits until that parse has ended.
  logic parse_active;
  logic [Banks-1:0] parse_ready;

  assign parse_active = parse_started_q[parse_bank_q] && slot_busy_q[parse_bank_q] &&
                        !parse_done && !parse_err;

  always_comb begin
    logic back_parsed;
    back_parsed = !slot_q[back_q].lz4 || slot_q[back_q].bad ||
                  (parse_started_q[back_q] && !parse_active && !parse_err);
    for (int b = 0; b < Banks; b++) begin
      parse_ready[b] = slot_busy_q[b] && slot_q[b].lz4 && !slot_q[b].bad &&
                       !parse_started_q[b] && !parse_active &&
                       ((1'(b) == back_q) || back_parsed);
    end
  end

  always_comb begin
    parse_start = 1'b0;
    parse_bank  = parse_bank_q;
    if (start_i && (slot_busy_q == '0)) begin
      parse_start = job_lz4 && !job_bad;
      parse_bank  = start_bank;
    end else if (parse_ready[back_q]) begin
      parse_start = 1'b1;
      parse_bank  = back_q;
    end else if (parse_ready[front_q]) begin
      parse_start = 1'b1;
      parse_bank  = front_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_bank_q    <= 1'b0;
      parse_started_q <= '0;
    end else begin
      if (finish) begin
        parse_started_q[back_q] <= 1'b0;
      end
      if (start_i) begin
        parse_started_q[start_bank] <= 1'b0;
      end
      if (parse_start) begin
        parse_bank_q <= parse_bank;
        parse_started_q[parse_bank] <= 1'b1;
      end
    end
  end

  assign parse_err_here = parse_err && parse_started_q[parse_bank_q] && slot_busy_q[parse_bank_q];

  // The front is done once every read is issued and, for LZ4, its copy has passed word 56, so
  // the next job can load into the other bank. A job taken earlier would wait long for the copy,
  // where an engine about to empty would serve it sooner.
  logic copy_late;
  logic copy_early;
  logic front_done_early;
  logic copy_front_bank;

  assign front_err = slot_err_q[front_q] || (parse_err_here && (parse_bank_q == front_q));
  assign front_done = (req_count_q[front_q] == slot_q[front_q].lines_total) && !front_err &&
                      (!slot_q[front_q].lz4 || slot_q[front_q].bad ||
                       (copy_late && (copy_front_bank == front_q)));

  // Acceptance only turns true through state, and false through a start or a parse error of the
  // front job, so a ready registered from this cycle's value still finds a free bank in the next.
  assign accept = (slot_busy_q == '0) || ((slot_busy_q != '1) && front_done);
  assign ready_next_o = accept && !start_i;
  assign empty_next_o = (slot_busy_q == '0) && !start_i;

  // a job that has waited may also take the second bank of an engine early in its copy
  assign front_done_early = (req_count_q[front_q] == slot_q[front_q].lines_total) && !front_err &&
                            (!slot_q[front_q].lz4 || slot_q[front_q].bad ||
                             (copy_early && (copy_front_bank == front_q)));
  assign early_next_o = ((slot_busy_q == '0) || ((slot_busy_q != '1) && front_done_early)) && !start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_err_q  <= '0;
      front_q     <= 1'b0;
      back_q      <= 1'b0;
      for (int b = 0; b < Banks; b++) begin
        slot_q[b] <= '0;
      end
    end else begin
      if (finish) begin
        slot_busy_q[back_q] <= 1'b0;
        slot_err_q[back_q]  <= 1'b0;
        back_q              <= !back_q;
      end
      if (parse_err_here) begin
        slot_err_q[parse_bank_q] <= 1'b1;
      end
      if (start_i) begin
        slot_busy_q[start_bank] <= 1'b1;
        slot_err_q[start_bank]  <= 1'b0;
        front_q                 <= start_bank;
        if (slot_busy_q == '0) begin
          back_q <= start_bank;
        end
        slot_q[start_bank].entry <= job_i.entry;
        slot_q[start_bank].tag <= job_i.tag;
        slot_q[start_bank].length <= job_i.length;
        slot_q[start_bank].ptr <= job_i.ptr;
        slot_q[start_bank].lz4 <= job_lz4;
        slot_q[start_bank].bad <= job_bad;
        slot_q[start_bank].lines_total <=
            job_bad ? 5'd0 : 5'((job_i.length + LenW'(LineBytes - 1)) >> 6);
      end
    end
  end

  // sub-block reads, all of the front job
  logic [3:0] req_half;

  assign req_half = req_count_q[front_q][3:0];

  // the first half is requested in the cycle the job is taken, straight from the job
  assign req_valid_o = (slot_busy_q[front_q] && !slot_err_q[front_q] &&
                        !front_err &&
                        (req_count_q[front_q] < slot_q[front_q].lines_total)) ||
                       (start_i && !job_bad);
  assign req_addr_o.ptr = start_i ? job_i.ptr[0] : slot_q[front_q].ptr[req_half[3:1]];
  assign req_addr_o.half = !start_i && req_half[0];

  // responses come in request order, so they fill the back job before the front one
  assign rsp_bank = (slot_busy_q[back_q] && (rsp_count_q[back_q] != req_count_q[back_q])) ?
      back_q : front_q;

  logic [4:0] rsp_count_next[Banks];
  len_t       length_next   [Banks];

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      rsp_count_next[b] = rsp_count_q[b];
      length_next[b]    = slot_q[b].length;
      if (rsp_valid_i && (rsp_bank == 1'(b))) begin
        rsp_count_next[b] = rsp_count_q[b] + 5'd1;
      end
      if (start_i && (start_bank == 1'(b))) begin
        rsp_count_next[b] = '0;
        length_next[b]    = job_i.length;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < Banks; b++) begin
        req_count_q[b] <= '0;
        rsp_count_q[b] <= '0;
      end
    end else begin
      if (req_take_i && !start_i) begin
        req_count_q[front_q] <= req_count_q[front_q] + 5'd1;
      end
      if (start_i) begin
        req_count_q[start_bank] <= 5'(req_take_i);
      end
      for (int b = 0; b < Banks; b++) begin
        rsp_count_q[b] <= rsp_count_next[b];
      end
    end
  end

  // The parse bank's length, response count and select are kept apart from the bank number,
  // because they fan out to every byte of the scan window and its tables. The select is copied
  // once per quarter line, and the copies must stay apart in synthesis.
  logic                              parse_bank_next;
  len_t                              parse_length_q;
  logic                        [4:0] parse_count_q;
  (* keep = "true" *) logic [WinCopies-1:0] parse_sel_q;

  assign parse_bank_next = parse_start ? parse_bank : parse_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_length_q <= '0;
      parse_count_q  <= '0;
      parse_sel_q    <= '0;
    end else begin
      parse_length_q <= length_next[parse_bank_next];
      parse_count_q  <= rsp_count_next[parse_bank_next];
      parse_sel_q    <= {WinCopies{parse_bank_next}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      inbuf_q[rsp_bank][rsp_count_q[rsp_bank][3:0]] <= rsp_data_i;
    end
  end

  // parser and sequence queue
  logic [ WinCopies-1:0][4:0] parse_line;
  logic [           4:0]      parse_lines;
  logic [  WinBytes-1:0][7:0] parse_win;
  logic [ParseSlots-1:0]      push;
  seq_t [ParseSlots-1:0]      push_seq;
  logic [     FreeW-1:0]      seq_free;
  logic [  CopySeqs-1:0]      head_valid;
  seq_t [  CopySeqs-1:0]      head;
  logic [      PopW-1:0]      pop_count;

  // The parser loads its window register from two lines of the input buffer, each 4 bytes
  // through their own copy of the line and bank select. A line is read from the buffer only,
  // in the cycle after it arrives, because the response port in front of the window tables
  // did not meet the clock. The parser reads no byte past the lines that have arrived, so
  // stale or unset bytes there are never used.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < WinCopies / 2; c++) begin
        logic [4:0] line;
        logic       sel;
        int unsigned at;
        at   = k * LineBytes + c * CopyBytes;
        line = parse_line[k*WinCopies/2+c];
        sel  = parse_sel_q[k*WinCopies/2+c];
        parse_win[at+:CopyBytes] = '0;
        for (int b = 0; b < Banks; b++) begin
          for (int j = 0; j < LinesPerGranule; j++) begin
            if (sel == 1'(b) && line == 5'(j)) begin
              parse_win[at+:CopyBytes] |= inbuf_q[b][j][c*CopyBytes+:CopyBytes];
            end
          end
        end
      end
    end
  end

  assign parse_lines = parse_count_q;

  jg_dcmp_parse u_parse (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(parse_start),
      .length_i(parse_length_q),
      .lines_i(parse_lines),
      .scan_line_o(parse_line),
      .scan_lines_i(parse_win),
      .seq_free_i(seq_free),
      .push_o(push),
      .push_seq_o(push_seq),
      .done_o(parse_done),
      .err_o(parse_err),
      .last_o(parse_last),
      .accept_o(parse_accept)
  );

  jg_dcmp_seq_fifo #(
      .Depth(SeqDepth),
      .PushW(ParseSlots),
      .PopW (CopySeqs)
  ) u_seq_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(seq_clear),
      .push_i(push),
      .push_data_i(push_seq),
      .pop_count_i(pop_count),
      .head_valid_o(head_valid),
      .head_data_o(head),
      .free_o(seq_free)
  );

  // copy stage, handed the LZ4 jobs in order
  logic                       copy_valid;
  logic                       copy_bank;
  logic                       copy_take;
  logic                       copy_abort;
  logic [           3:0]      lit_line;
  logic                       lit_bank;
  logic [  WinBytes-1:0][7:0] lit_win;
  logic                       line_room;
  logic                       copy_line_valid;
  logic [           3:0]      copy_line_idx;
  logic [         511:0]      copy_line_data;
  logic                       copy_busy;
  logic                       copy_done;
  logic                       copy_done_bank;
  logic [LineCountW-1:0]      line_count;

  // nothing is handed over while a failed back job waits to end, because its end clears the copy
  logic [     Banks-1:0]      copyable;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      copyable[b] = slot_busy_q[b] && slot_q[b].lz4 && !slot_q[b].bad && !slot_err_q[b];
    end
    copy_valid = 1'b0;
    copy_bank  = back_q;
    if (slot_busy_q[back_q] && back_fail) begin
      copy_valid = 1'b0;
    end else if (!handed_q[back_q]) begin
      copy_valid = copyable[back_q];
    end else if (front_q != back_q && !handed_q[front_q] && slot_q[back_q].lz4) begin
      copy_valid = copyable[front_q];
      copy_bank  = front_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
      copied_q <= '0;
    end else begin
      if (finish) begin
        handed_q[back_q] <= 1'b0;
        copied_q[back_q] <= 1'b0;
      end
      if (copy_take) begin
        handed_q[copy_bank] <= 1'b1;
      end
      if (copy_done) begin
        copied_q[copy_done_bank] <= 1'b1;
      end
    end
  end

  // the error of a job stops its copy in the cycle its bad sequence is queued
  assign copy_abort = slot_err_q[copy_front_bank] ||
                      (parse_err_here && (copy_front_bank == parse_bank_q));
  assign lit_win = {inbuf_q[lit_bank][lit_line+4'd1], inbuf_q[lit_bank][lit_line]};
  assign line_room = (line_count + LineCountW'(copy_line_valid)) < LineCountW'(LineDepth);

  jg_dcmp_copy u_copy (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(seq_clear),
      .job_valid_i(copy_valid),
      .job_bank_i(copy_bank),
      .job_take_o(copy_take),
      .bank_o(copy_front_bank),
      .late_o(copy_late),
      .early_o(copy_early),
      .abort_i(copy_abort),
      .head_valid_i(head_valid),
      .head_i(head),
      .pop_count_o(pop_count),
      .lines_i(rsp_count_q[copy_front_bank]),
      .lit_line_o(lit_line),
      .lit_bank_o(lit_bank),
      .lit_win_i(lit_win),
      .line_room_i(line_room),
      .line_valid_o(copy_line_valid),
      .line_idx_o(copy_line_idx),
      .line_data_o(copy_line_data),
      .busy_o(copy_busy),
      .done_o(copy_done),
      .done_bank_o(copy_done_bank)
  );

  // raw copy path, for the back job only
  logic  raw_push;
  logic  line_push_ready;
  line_t line_push_data;

  assign raw_push = slot_busy_q[back_q] && !slot_q[back_q].lz4 && !slot_q[back_q].bad &&
                    (raw_count_q < rsp_count_q[back_q]) && line_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_count_q <= '0;
    end else if (finish) begin
      raw_count_q <= '0;
    end else if (raw_push) begin
      raw_count_q <= raw_count_q + 5'd1;
    end
  end

  always_comb begin
    line_push_data = '0;
    if (copy_line_valid) begin
      line_push_data.entry = slot_q[lit_bank].entry;
      line_push_data.line  = copy_line_idx;
      line_push_data.data  = copy_line_data;
    end else begin
      line_push_data.entry = slot_q[back_q].entry;
      line_push_data.line  = raw_count_q[3:0];
      line_push_data.data  = inbuf_q[back_q][raw_count_q[3:0]];
    end
  end

  jg_fifo #(
      .T(line_t),
      .Depth(LineDepth)
  ) u_line_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(copy_line_valid || raw_push),
      .push_ready_o(line_push_ready),
      .push_data_i(line_push_data),
      .pop_valid_o(line_valid_o),
      .pop_ready_i(line_take_i),
      .pop_data_o(line_o),
      .count_o(line_count)
  );

  // completion of the back job
  // Lines leave in order, so the line 15 accepted at the port first since the back job began is
  // its last. The count holds a second one when the next job ends while a done waits. A failed
  // job has no next job behind it and drains every line instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lasts_q <= '0;
    end else begin
      lasts_q <= lasts_q + 2'(line_last_i) - 2'(finish && !back_fail);
    end
  end

  assign back_fail = slot_q[back_q].bad || slot_err_q[back_q];
  assign back_ok = slot_q[back_q].lz4 ? copied_q[back_q] : (raw_count_q == 5'(LinesPerGranule));
  assign back_drained = back_fail ?
      ((rsp_count_q[back_q] == req_count_q[back_q]) && (line_count == '0) && !copy_busy &&
       !line_held_i) :
      (lasts_q != '0);
  assign finish = slot_busy_q[back_q] && (back_fail || back_ok) && back_drained && !done_valid_q;

  // a failed job leaves its sequences queued and the copy stopped, so both are cleared
  assign seq_clear = finish && back_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else if (finish) begin
      done_valid_q <= 1'b1;
      done_q.entry <= slot_q[back_q].entry;
      done_q.tag   <= slot_q[back_q].tag;
      done_q.err   <= back_fail;
    end else if (done_take_i) begin
      done_valid_q <= 1'b0;
    end
  end

  // Block accepted, from a flop. A RAW job is accepted once it has started, and waits a cycle
  // when the last sequence of an LZ4 job is checked in the same cycle. The parse bank still
  // holds the checked job, because the next parse only starts once the last one is done.
  logic      raw_accept_q;
  gbuf_idx_t raw_entry_q;
  logic      accept_q;
  gbuf_idx_t accept_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_accept_q   <= 1'b0;
      raw_entry_q    <= '0;
      accept_q       <= 1'b0;
      accept_entry_q <= '0;
    end else begin
      accept_q <= parse_accept || (raw_accept_q && !parse_last);
      if (parse_last) begin
        accept_entry_q <= slot_q[parse_bank_q].entry;
      end else if (raw_accept_q) begin
        accept_entry_q <= raw_entry_q;
      end
      if (!parse_last) begin
        raw_accept_q <= 1'b0;
      end
      if (start_i && !job_lz4 && !job_bad) begin
        raw_accept_q <= 1'b1;
        raw_entry_q  <= job_i.entry;
      end
    end
  end

  assign accept_valid_o = accept_q;
  assign accept_entry_o = accept_entry_q;

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;
  assign busy_o       = (slot_busy_q != '0) || done_valid_q;

`ifndef SYNTHESIS
  // an error found in the cycle after acceptance can meet a start, which is then queued behind it
  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> slot_busy_q != '1);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> rsp_count_q[rsp_bank] < req_count_q[rsp_bank]);
  a_line_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_line_valid |-> line_push_ready);
  a_one_line_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(copy_line_valid && raw_push));
  a_req_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take_i |-> req_valid_o);
  a_back_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_busy_q != '0 |-> slot_busy_q[back_q]);
  a_copy_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_line_valid |-> slot_busy_q[lit_bank] && handed_q[lit_bank]);
  a_lasts_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lasts_q <= 2'd2);
  a_parse_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    parse_count_q == rsp_count_q[parse_bank_q] && parse_length_q == slot_q[parse_bank_q].length &&
    parse_sel_q == {WinCopies{parse_bank_q}});
  // the engine clock must run in the cycle after an accept, or the flop would stay set
  a_accept_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_q |-> busy_o);
  a_raw_accept_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && !job_lz4 && !job_bad |-> !raw_accept_q || !parse_last);
  a_done_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> !done_valid_q);

  // cover points
  cp_raw_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    raw_push && (raw_count_q == 5'(LinesPerGranule - 1)));
  cp_job_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && job_bad);
  cp_error_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    slot_busy_q[back_q] && back_fail && !back_drained);
  cp_job_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) copy_take && copy_bank == front_q &&
    front_q != back_q);
`endif

endmodule
