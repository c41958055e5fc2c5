module jg_cmp_eng
  import jg_cmp_pkg::*;
#(
    parameter type job_t = jg_pkg::jg_wb_job_t,
    parameter type ins_t = jg_pkg::jg_ins_req_t,
    parameter type rd_req_t = jg_pkg::jg_gbuf_rd_req_t,
    parameter type rd_rsp_t = jg_pkg::jg_gbuf_rd_rsp_t,
    parameter int unsigned EngId = 0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     job_valid_i,
    output logic                                     job_ready_o,
    input  job_t                                     job_i,
    output logic                                     rd_valid_o,
    input  logic                                     rd_ready_i,
    output rd_req_t                                  rd_o,
    input  logic                                     rsp_valid_i,
    input  rd_rsp_t                                  rsp_i,
    output logic                                     ins_valid_o,
    input  logic                                     ins_ready_i,
    output ins_t                                     ins_o,
    input  logic                                     obuf_rd_valid_i,
    input  logic             [jg_pkg::ObufWordW-1:0] obuf_rd_word_i,
    output jg_pkg::jg_data_t                         obuf_rd_data_o,
    output jg_pkg::jg_len_t                          obuf_rd_len_o,
    input  logic                                     release_i,
    output logic                                     busy_o
);

  localparam int unsigned InfoDepth = 16;
  localparam int unsigned RecDepth = 16;
  localparam int unsigned TrivTailFirst = jg_pkg::LineBytes - LastLiterals;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  // input buffers and their jobs
  inbuf_t                                 inbuf_q;
  logic   [Slots-1:0]                     busy_q;
  logic                                   alloc_q;
  job_t   [Slots-1:0]                     job_q;
  logic   [Slots-1:0][    LineCountW-1:0] req_count_q;
  logic   [Slots-1:0][    LineCountW-1:0] lines_q;
  logic                                   req_slot_q;
  logic                                   rsp_slot_q;
  logic   [Slots-1:0]                     zero_q;
  logic   [Slots-1:0]                     triv_q;
  logic   [Slots-1:0][               7:0] fill_q;
  logic   [Slots-1:0][8*LastLiterals-1:0] tail_q;

  logic                                   accept;
  logic                                   req_fire;
  logic                                   done_fire;
  logic                                   done_slot;

  assign job_ready_o = !busy_q[alloc_q];
  assign accept = job_valid_i && job_ready_o;

  // line requests, one granule after the other
  assign rd_valid_o = busy_q[req_slot_q] &&
      (req_count_q[req_slot_q] != LineCountW'(jg_pkg::LinesPerGranule));
  assign req_fire = rd_valid_o && rd_ready_i;

  always_comb begin
    rd_o       = '0;
    rd_o.entry = job_q[req_slot_q].entry;
    rd_o.line  = req_count_q[req_slot_q][jg_pkg::LineIdxW-1:0];
    rd_o.eng   = jg_pkg::CmpEngIdW'(EngId);
  end

  // line responses arrive in request order
  jg_pkg::jg_line_idx_t                              rsp_line;
  logic                 [                  7:0]      rsp_fill;
  logic                                              rsp_zero;
  logic                                              rsp_triv;
  logic                 [jg_pkg::LineBytes-1:0][7:0] rsp_bytes;

  assign rsp_line  = lines_q[rsp_slot_q][jg_pkg::LineIdxW-1:0];
  assign rsp_bytes = rsp_i.data;
  assign rsp_fill  = (rsp_line == '0) ? rsp_bytes[0] : fill_q[rsp_slot_q];
  assign rsp_zero  = (rsp_i.data == '0);

  always_comb begin
    rsp_triv = 1'b1;
    for (int b = 0; b < jg_pkg::LineBytes; b++) begin
      if ((rsp_line != '1) || (b < TrivTailFirst)) begin
        rsp_triv = rsp_triv && (rsp_bytes[b] == rsp_fill);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      alloc_q     <= 1'b0;
      req_count_q <= '0;
      lines_q     <= '0;
      req_slot_q  <= 1'b0;
      rsp_slot_q  <= 1'b0;
      zero_q      <= '0;
      triv_q      <= '0;
      fill_q      <= '0;
      tail_q      <= '0;
    end else begin
      if (accept) begin
        busy_q[alloc_q]      <= 1'b1;
        alloc_q              <= !alloc_q;
        req_count_q[alloc_q] <= '0;
        lines_q[alloc_q]     <= '0;
        zero_q[alloc_q]      <= 1'b1;
        triv_q[alloc_q]      <= 1'b1;
      end
      if (req_fire) begin
        req_count_q[req_slot_q] <= req_count_q[req_slot_q] + 1'b1;
        if (rd_o.line == '1) begin
          req_slot_q <= !req_slot_q;
        end
      end
      if (rsp_valid_i) begin
        lines_q[rsp_slot_q] <= lines_q[rsp_slot_q] + 1'b1;
        zero_q[rsp_slot_q]  <= zero_q[rsp_slot_q] && rsp_zero;
        triv_q[rsp_slot_q]  <= triv_q[rsp_slot_q] && rsp_triv;
        fill_q[rsp_slot_q]  <= rsp_fill;
        if (rsp_line == '1) begin
          tail_q[rsp_slot_q] <= rsp_i.data[jg_pkg::DataW-1-:8*LastLiterals];
          rsp_slot_q         <= !rsp_slot_q;
        end
      end
      if (done_fire) begin
        busy_q[done_slot] <= 1'b0;
      end
    end
  end

  // granule data and job fields are not reset
  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q[alloc_q] <= job_i;
    end
    if (rsp_valid_i) begin
      inbuf_q[rsp_slot_q][WordsPerLine*rsp_line+:WordsPerLine] <= rsp_i.data;
    end
  end

  // chunk issue into the hash pipeline
  logic                           hash_slot_q;
  logic [             ChunkW-1:0] hash_chunk_q;
  logic [              Slots-1:0] hashed_q;
  logic [              Slots-1:0] abort_q;
  logic [          InflightW-1:0] inflight;
  logic [$clog2(InfoDepth+1)-1:0] info_count;
  logic [               PosW-1:0] need_byte;
  logic [         LineCountW-1:0] need_lines;
  logic                           have_lines;
  logic                           issue;
  logic                           skip;
  logic                           abort;
  logic                           abort_slot;
  logic                           skipped_q;
  logic                           hash_restart;

  assign need_byte = {1'b0, hash_chunk_q, 3'b000} + PosW'(2 * WordBytes - 1);
  assign need_lines = LineCountW'(need_byte >> $clog2(jg_pkg::LineBytes)) + 1'b1;
  assign have_lines = (lines_q[hash_slot_q] >= need_lines) ||
      (lines_q[hash_slot_q] == LineCountW'(jg_pkg::LinesPerGranule));
  assign skip       = busy_q[hash_slot_q] && !hashed_q[hash_slot_q] && abort_q[hash_slot_q] &&
      (hash_chunk_q != ChunkW'(LastChunk));
  assign issue      = busy_q[hash_slot_q] && !hashed_q[hash_slot_q] && have_lines && !skip &&
      ((32'(info_count) + 32'(inflight)) < InfoDepth);

  // the parse starts afresh on the first chunk and on the last chunk after a skip
  assign hash_restart = (hash_chunk_q == '0) || skipped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_q <= 1'b0;
    end else if (skip) begin
      skipped_q <= 1'b1;
    end else if (issue) begin
      skipped_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_slot_q  <= 1'b0;
      hash_chunk_q <= '0;
      hashed_q     <= '0;
      abort_q      <= '0;
    end else begin
      if (accept) begin
        hashed_q[alloc_q] <= 1'b0;
        abort_q[alloc_q]  <= 1'b0;
      end
      if (abort) begin
        abort_q[abort_slot] <= 1'b1;
      end
      if (skip) begin
        hash_chunk_q <= ChunkW'(LastChunk);
      end else if (issue) begin
        hash_chunk_q <= hash_chunk_q + 1'b1;
        if (hash_chunk_q == ChunkW'(LastChunk)) begin
          hashed_q[hash_slot_q] <= 1'b1;
          hash_slot_q           <= !hash_slot_q;
        end
      end
    end
  end

  logic        info_valid;
  chunk_info_t info;
  logic        info_pop_valid;
  logic        info_pop_ready;
  chunk_info_t info_head;

  jg_cmp_hash u_hash (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .inbuf_i        (inbuf_q),
      .issue_i        (issue),
      .issue_slot_i   (hash_slot_q),
      .issue_restart_i(hash_restart),
      .issue_chunk_i  (hash_chunk_q),
      .inflight_o     (inflight),
      .info_valid_o   (info_valid),
      .info_o         (info)
  );

  // the issue credit keeps this fifo from filling, so its push ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  jg_fifo #(
      .T    (chunk_info_t),
      .Depth(InfoDepth)
  ) u_info_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(info_valid),
      .push_ready_o(),
      .push_data_i (info),
      .pop_valid_o (info_pop_valid),
      .pop_ready_i (info_pop_ready),
      .pop_data_o  (info_head),
      .count_o     (info_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic rec_push_valid;
  logic rec_push_ready;
  rec_t rec_push;
  logic rec_valid;
  logic rec_ready;
  rec_t rec;
  logic rec_pack_valid;
  logic rec_pack_ready;
  rec_t rec_pack;

  jg_cmp_sel u_sel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inbuf_i     (inbuf_q),
      .info_valid_i(info_pop_valid),
      .info_ready_o(info_pop_ready),
      .info_i      (info_head),
      .rec_valid_o (rec_push_valid),
      .rec_ready_i (rec_push_ready),
      .rec_o       (rec_push),
      .abort_o     (abort),
      .abort_slot_o(abort_slot)
  );

  // the fill level of the record fifo is not used, so its count pin stays open
  /* verilator lint_off PINCONNECTEMPTY */
  jg_fifo #(
      .T    (rec_t),
      .Depth(RecDepth)
  ) u_rec_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rec_push_valid),
      .push_ready_o(rec_push_ready),
      .push_data_i (rec_push),
      .pop_valid_o (rec_valid),
      .pop_ready_i (rec_ready),
      .pop_data_o  (rec),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic            done_valid;
  logic            done_ready;
  jg_pkg::jg_fmt_e done_fmt;
  jg_pkg::jg_len_t done_len;
  logic            holding;

  // register slice so the packer starts from flops, not from the fifo read mux
  jg_skid #(
      .T(rec_t)
  ) u_rec_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rec_valid),
      .in_ready_o (rec_ready),
      .in_data_i  (rec),
      .out_valid_o(rec_pack_valid),
      .out_ready_i(rec_pack_ready),
      .out_data_o (rec_pack)
  );

  jg_cmp_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inbuf_i     (inbuf_q),
      .lines_i     (lines_q),
      .zero_i      (zero_q),
      .triv_i      (triv_q),
      .abort_i     (abort_q),
      .rec_valid_i (rec_pack_valid),
      .rec_ready_o (rec_pack_ready),
      .rec_i       (rec_pack),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_slot_o (done_slot),
      .done_fmt_o  (done_fmt),
      .done_len_o  (done_len),
      .rd_valid_i  (obuf_rd_valid_i),
      .rd_word_i   (obuf_rd_word_i),
      .rd_data_o   (obuf_rd_data_o),
      .rd_len_o    (obuf_rd_len_o),
      .release_i   (release_i),
      .holding_o   (holding)
  );

  // insert requests leave in completion order, each a fixed time after its last chunk was issued
  typedef struct packed {
    logic slot;
    ins_t ins;
  } done_t;

  done_t                  done_entry;
  done_t                  ins_head;
  logic                   ins_head_valid;
  logic             [1:0] ins_count;
  jg_pkg::jg_triv_t       found_triv;

  assign done_fire  = done_valid && done_ready;
  assign found_triv = '{tail: tail_q[done_slot], fill: fill_q[done_slot]};

  always_comb begin
    done_entry             = '0;
    done_entry.slot        = done_slot;
    done_entry.ins.entry   = job_q[done_slot].entry;
    done_entry.ins.granule = job_q[done_slot].granule;
    done_entry.ins.fmt     = done_fmt;
    done_entry.ins.length  = done_len;
    done_entry.ins.triv    = (done_fmt == jg_pkg::FmtTrivial) ? found_triv : job_q[done_slot].triv;
    done_entry.ins.poison  = job_q[done_slot].poison;
    done_entry.ins.claim   = job_q[done_slot].claim;
    done_entry.ins.eng     = jg_pkg::CmpEngIdW'(EngId);
  end

  jg_fifo #(
      .T    (done_t),
      .Depth(2)
  ) u_ins_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_valid),
      .push_ready_o(done_ready),
      .push_data_i (done_entry),
      .pop_valid_o (ins_head_valid),
      .pop_ready_i (ins_ready_i && ins_valid_o),
      .pop_data_o  (ins_head),
      .count_o     (ins_count)
  );

  // the hold evens out the packer's tail, and granules leave at the pace of the hash stage
  logic [Slots-1:0][HoldW-1:0] hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if ((issue || skip) && (hash_chunk_q == ChunkW'(LastChunk)) && (hash_slot_q == 1'(s))) begin
          hold_q[s] <= HoldW'(HoldCycles);
        end else if (hold_q[s] != '0) begin
          hold_q[s] <= hold_q[s] - 1'b1;
        end
      end
    end
  end

  assign ins_valid_o = ins_head_valid && (hold_q[ins_head.slot] == '0);
  assign ins_o       = ins_head.ins;

  assign busy_o      = (busy_q != '0) || holding || (ins_count != '0);

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_o
  ));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> busy_q[rsp_slot_q] && (lines_q[rsp_slot_q] < req_count_q[rsp_slot_q]));
  a_info_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) info_valid |-> info_count < ($clog2(
      InfoDepth + 1
  ))'(InfoDepth));
  a_rsp_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> rsp_i.eng == jg_pkg::CmpEngIdW'(EngId));

  // insert pacing and hash stalls
  cp_insert_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ins_head_valid && (hold_q[ins_head.slot] != '0));
  cp_hash_credit_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q[hash_slot_q] && !hashed_q[hash_slot_q] && have_lines && !skip && !issue);
  cp_skip_to_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip);
`endif

endmodule
