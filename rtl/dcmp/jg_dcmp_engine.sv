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
    output logic             idle_next_o,
    input  logic             line_held_i,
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
    input  logic             done_take_i
);

  import jg_pkg::*;
  import jg_dcmp_pkg::*;

  localparam int unsigned LineDepth = 2;
  localparam int unsigned LineCountW = $clog2(LineDepth + 1);
  localparam int unsigned FreeW = $clog2(SeqDepth + 1);
  localparam int unsigned PopW = $clog2(CopySeqs + 1);

  typedef enum logic [1:0] {
    EngIdle = 2'd0,
    EngRun  = 2'd1,
    EngDone = 2'd2
  } eng_state_e;

  typedef logic [LineBytes-1:0][7:0] line_data_t;
  typedef logic [GbufIdxW-1:0] gbuf_idx_t;
  typedef logic [TagIdxW-1:0] tag_idx_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [SbPerGranule-1:0][SbPtrW-1:0] ptr_t;

  eng_state_e                       state_q;
  gbuf_idx_t                        entry_q;
  tag_idx_t                         tag_q;
  len_t                             length_q;
  ptr_t                             ptr_q;
  logic                             lz4_q;
  logic                             bad_q;
  logic       [                4:0] lines_total_q;
  logic       [                4:0] req_count_q;
  logic       [                4:0] rsp_count_q;
  logic       [                4:0] raw_count_q;
  logic                             err_q;

  // the whole block is kept in flops, so the parser and the copy stage read any two lines at once
  line_data_t [LinesPerGranule-1:0] inbuf_q;

  logic                             job_lz4;
  logic                             job_bad;
  logic                             parse_start;
  logic                             parse_done;
  logic                             parse_err;
  logic                             fail;
  logic                             finished;
  logic                             drained;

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

  assign parse_start = start_i && job_lz4 && !job_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= EngIdle;
      entry_q       <= '0;
      tag_q         <= '0;
      length_q      <= '0;
      ptr_q         <= '0;
      lz4_q         <= 1'b0;
      bad_q         <= 1'b0;
      lines_total_q <= '0;
      err_q         <= 1'b0;
    end else begin
      case (state_q)
        EngIdle: begin
          if (start_i) begin
            state_q       <= EngRun;
            entry_q       <= job_i.entry;
            tag_q         <= job_i.tag;
            length_q      <= job_i.length;
            ptr_q         <= job_i.ptr;
            lz4_q         <= job_lz4;
            bad_q         <= job_bad;
            lines_total_q <= job_bad ? 5'd0 : 5'((job_i.length + LenW'(LineBytes - 1)) >> 6);
          end
        end
        EngRun: begin
          if ((fail || finished) && drained) begin
            state_q <= EngDone;
            err_q   <= fail;
          end
        end
        EngDone: begin
          if (done_take_i) begin
            state_q <= EngIdle;
          end
        end
        default: state_q <= EngIdle;
      endcase
    end
  end

  // sub-block reads
  logic [3:0] req_half;

  // the first half is requested in the cycle the job is taken, straight from the job
  assign req_half = req_count_q[3:0];
  assign req_valid_o     = ((state_q == EngRun) && !fail && (req_count_q < lines_total_q)) ||
                           (start_i && !job_bad);
  assign req_addr_o.ptr = start_i ? job_i.ptr[0] : ptr_q[req_half[3:1]];
  assign req_addr_o.half = !start_i && req_half[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_count_q <= '0;
      rsp_count_q <= '0;
    end else if (start_i) begin
      req_count_q <= 5'(req_take_i);
      rsp_count_q <= '0;
    end else begin
      if (req_take_i) begin
        req_count_q <= req_count_q + 5'd1;
      end
      if (rsp_valid_i) begin
        rsp_count_q <= rsp_count_q + 5'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      inbuf_q[rsp_count_q[3:0]] <= rsp_data_i;
    end
  end

  // parser and sequence queue
  logic [           4:0]      parse_line;
  logic [           4:0]      parse_lines;
  logic [  WinBytes-1:0][7:0] parse_win;
  logic [ParseSlots-1:0]      push;
  seq_t [ParseSlots-1:0]      push_seq;
  logic [     FreeW-1:0]      seq_free;
  logic [  CopySeqs-1:0]      head_valid;
  seq_t [  CopySeqs-1:0]      head;
  logic [      PopW-1:0]      pop_count;

  // The parser loads its window register from two lines at its line register. A line that
  // arrives in this cycle is taken from the response, and lines not yet written read as zero,
  // so the parser never sees stale bytes.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [4:0] line;
      line = parse_line + 5'(k);
      parse_win[k*LineBytes+:LineBytes] = '0;
      if (line < 5'(LinesPerGranule)) begin
        if (rsp_valid_i && rsp_count_q == line) begin
          parse_win[k*LineBytes+:LineBytes] = rsp_data_i;
        end else if (line < rsp_count_q) begin
          parse_win[k*LineBytes+:LineBytes] = inbuf_q[line[3:0]];
        end
      end
    end
  end

  assign parse_lines = rsp_count_q + 5'(rsp_valid_i);

  jg_dcmp_parse u_parse (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(parse_start),
      .length_i(length_q),
      .lines_i(parse_lines),
      .scan_line_o(parse_line),
      .scan_lines_i(parse_win),
      .seq_free_i(seq_free),
      .push_o(push),
      .push_seq_o(push_seq),
      .done_o(parse_done),
      .err_o(parse_err)
  );

  jg_dcmp_seq_fifo #(
      .Depth(SeqDepth),
      .PushW(ParseSlots),
      .PopW (CopySeqs)
  ) u_seq_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(start_i),
      .push_i(push),
      .push_data_i(push_seq),
      .pop_count_i(pop_count),
      .head_valid_o(head_valid),
      .head_data_o(head),
      .free_o(seq_free)
  );

  // copy stage
  logic [           3:0]      lit_line;
  logic [  WinBytes-1:0][7:0] lit_win;
  logic                       line_room;
  logic                       copy_line_valid;
  logic [           3:0]      copy_line_idx;
  logic [         511:0]      copy_line_data;
  logic                       copy_busy;
  logic                       copy_done;
  logic [LineCountW-1:0]      line_count;

  assign lit_win   = {inbuf_q[lit_line+4'd1], inbuf_q[lit_line]};
  assign line_room = (line_count + LineCountW'(copy_line_valid)) < LineCountW'(LineDepth);

  jg_dcmp_copy u_copy (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(parse_start),
      .abort_i(parse_err),
      .head_valid_i(head_valid),
      .head_i(head),
      .pop_count_o(pop_count),
      .lines_i(rsp_count_q),
      .lit_line_o(lit_line),
      .lit_win_i(lit_win),
      .line_room_i(line_room),
      .line_valid_o(copy_line_valid),
      .line_idx_o(copy_line_idx),
      .line_data_o(copy_line_data),
      .busy_o(copy_busy),
      .done_o(copy_done)
  );

  // raw copy path
  logic  raw_push;
  logic  line_push_ready;
  line_t line_push_data;

  assign raw_push = (state_q == EngRun) && !lz4_q && !bad_q && (raw_count_q < rsp_count_q) &&
                    line_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_count_q <= '0;
    end else if (start_i) begin
      raw_count_q <= '0;
    end else if (raw_push) begin
      raw_count_q <= raw_count_q + 5'd1;
    end
  end

  always_comb begin
    line_push_data       = '0;
    line_push_data.entry = entry_q;
    if (lz4_q) begin
      line_push_data.line = copy_line_idx;
      line_push_data.data = copy_line_data;
    end else begin
      line_push_data.line = raw_count_q[3:0];
      line_push_data.data = inbuf_q[raw_count_q[3:0]];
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

  // completion
  assign fail     = bad_q || (lz4_q && parse_err);
  assign finished = lz4_q ? copy_done : (raw_count_q == 5'(LinesPerGranule));
  assign drained  = (rsp_count_q == req_count_q) && (line_count == '0) && !copy_busy && !line_held_i;

  always_comb begin
    done_o       = '0;
    done_o.entry = entry_q;
    done_o.tag   = tag_q;
    done_o.err   = err_q;
  end

  assign done_valid_o = state_q == EngDone;
  assign busy_o       = state_q != EngIdle;
  assign idle_next_o  = ((state_q == EngIdle) && !start_i) || ((state_q == EngDone) && done_take_i);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == EngIdle);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_count_q < req_count_q);
  a_line_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_line_valid |-> line_push_ready);
  a_one_line_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(copy_line_valid && raw_push));
  a_req_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take_i |-> req_valid_o);
  a_parse_before_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lz4_q && copy_done |-> parse_done);

  // cover points
  cp_raw_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    raw_push && (raw_count_q == 5'(LinesPerGranule - 1)));
  cp_job_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && job_bad);
  cp_error_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == EngRun) && fail && !drained);
`endif

endmodule
