module jg_cmp #(
    parameter jg_pkg::jg_cfg_t Cfg = jg_pkg::JgCfgFull,
    parameter type job_t = jg_pkg::jg_wb_job_t,
    parameter type ins_t = jg_pkg::jg_ins_req_t,
    parameter type rd_req_t = jg_pkg::jg_gbuf_rd_req_t,
    parameter type rd_rsp_t = jg_pkg::jg_gbuf_rd_rsp_t,
    parameter type obuf_req_t = jg_pkg::jg_obuf_rd_req_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     cg_force_i,
    // write-back jobs from the granule buffer
    input  logic                                     job_valid_i,
    output logic                                     job_ready_o,
    input  job_t                                     job_i,
    // granule buffer line reads; responses carry eng, no backpressure
    output logic                                     gbuf_rd_valid_o,
    input  logic                                     gbuf_rd_ready_i,
    output rd_req_t                                  gbuf_rd_o,
    input  logic                                     gbuf_rd_rsp_valid_i,
    input  rd_rsp_t                                  gbuf_rd_rsp_i,
    // insert requests to the tag unit
    output logic                                     ins_valid_o,
    input  logic                                     ins_ready_i,
    output ins_t                                     ins_o,
    // output-buffer reads by the tag unit; responses in request order, no backpressure
    input  logic                                     obuf_rd_valid_i,
    output logic                                     obuf_rd_ready_o,
    input  obuf_req_t                                obuf_rd_i,
    output logic                                     obuf_rsp_valid_o,
    output jg_pkg::jg_data_t                         obuf_rsp_data_o,
    // output buffer released after the insert
    input  logic                                     release_valid_i,
    input  logic             [jg_pkg::CmpEngIdW-1:0] release_eng_i,
    output logic             [       Cfg.NumCmp-1:0] clk_en_o
);

  localparam int unsigned NumEng = Cfg.NumCmp;
  localparam int unsigned EngIdxW = (NumEng > 1) ? $clog2(NumEng) : 1;
  localparam int unsigned SrcW = $clog2(NumEng + 1);
  localparam int unsigned OrderDepth = 1 << $clog2(4 * NumEng + 4);
  localparam int unsigned PassSrc = NumEng;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);

  // per-engine handshakes
  logic             [ NumEng-1:0] eng_job_valid;
  logic             [ NumEng-1:0] eng_job_ready;
  logic             [ NumEng-1:0] eng_rd_valid;
  logic             [ NumEng-1:0] eng_rd_ready;
  rd_req_t          [ NumEng-1:0] eng_rd;
  logic             [ NumEng-1:0] eng_rsp_valid;
  logic             [ NumEng-1:0] eng_ins_valid;
  logic             [ NumEng-1:0] eng_ins_ready;
  ins_t             [ NumEng-1:0] eng_ins;
  logic             [ NumEng-1:0] eng_obuf_rd;
  logic             [ NumEng-1:0] gate_obuf_rd;
  jg_pkg::jg_data_t [ NumEng-1:0] eng_obuf_data;
  jg_pkg::jg_len_t  [ NumEng-1:0] eng_obuf_len;
  logic             [ NumEng-1:0] eng_release;
  logic             [ NumEng-1:0] eng_busy;
  logic             [ NumEng-1:0] eng_clk;
  logic             [ NumEng-1:0] clk_en;
  logic             [ NumEng-1:0] clk_en_q;

  // job dispatch
  logic                           order_push_ready;
  logic                           order_push;
  logic             [   SrcW-1:0] order_src;
  logic                           order_head_valid;
  logic             [   SrcW-1:0] order_head;
  logic                           order_pop;
  logic                           pass_push_ready;
  logic                           pass_valid;
  ins_t                           pass_head;
  ins_t                           pass_ins;
  logic                           compress;
  logic             [ NumEng-1:0] eng_pick;
  logic             [EngIdxW-1:0] next_eng_q;
  logic                           job_take;

  // no transfer is accepted while the unit is in reset or in the cycle it leaves it
  logic                           active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // job input register with a registered ready
  logic                 job_ready_q;
  logic                 job_push;
  logic                 job_valid;
  job_t                 job;
  logic [JobCountW-1:0] job_count;
  logic [JobCountW-1:0] job_count_next;

  assign job_ready_o = job_ready_q;
  assign job_push = job_valid_i && job_ready_q;
  assign job_count_next = job_count + JobCountW'(job_push) - JobCountW'(job_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ready_q <= 1'b0;
    end else begin
      job_ready_q <= active_q && (job_count_next < JobCountW'(JobDepth));
    end
  end

  // the registered ready keeps pushes within the room, so the push ready pin stays open
  /* verilator lint_off PINCONNECTEMPTY */
  jg_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_job (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_push),
      .push_ready_o(),
      .push_data_i (job_i),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_take),
      .pop_data_o  (job),
      .count_o     (job_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // compress jobs go to the engines in turn, so that inserts in job order never wait long for
  // an engine that fell behind
  assign compress = (job.kind == jg_pkg::WbCompress);

  for (genvar e = 0; e < NumEng; e++) begin : g_pick
    assign eng_pick[e] = (next_eng_q == EngIdxW'(e));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_eng_q <= '0;
    end else if (job_take && compress) begin
      next_eng_q <= (next_eng_q == EngIdxW'(NumEng - 1)) ? '0 : next_eng_q + 1'b1;
    end
  end

  assign job_take = job_valid && order_push_ready &&
      (compress ? ((eng_job_ready & eng_pick) != '0) : pass_push_ready);
  assign eng_job_valid = (job_valid && order_push_ready && compress) ? eng_pick : '0;
  assign order_push = job_take;
  assign order_src = compress ? SrcW'(next_eng_q) : SrcW'(PassSrc);

  always_comb begin
    pass_ins         = '0;
    pass_ins.entry   = job.entry;
    pass_ins.granule = job.granule;
    pass_ins.fmt     = (job.kind == jg_pkg::WbZero) ? jg_pkg::FmtZero : jg_pkg::FmtTrivial;
    pass_ins.length  = (job.kind == jg_pkg::WbZero) ? '0 : jg_pkg::jg_len_t'(14);
    pass_ins.triv    = job.triv;
    pass_ins.poison  = job.poison;
    pass_ins.claim   = job.claim;
  end

  // inserts leave in job order, so two write-backs of one granule cannot swap
  // (the fill levels of these two fifos are not used, so their count pins stay open)
  /* verilator lint_off PINCONNECTEMPTY */
  jg_fifo #(
      .T    (logic [SrcW-1:0]),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(order_push),
      .push_ready_o(order_push_ready),
      .push_data_i (order_src),
      .pop_valid_o (order_head_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_head),
      .count_o     ()
  );

  jg_fifo #(
      .T    (ins_t),
      .Depth(2)
  ) u_pass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_take && !compress),
      .push_ready_o(pass_push_ready),
      .push_data_i (pass_ins),
      .pop_valid_o (pass_valid),
      .pop_ready_i (order_pop && (order_head == SrcW'(PassSrc))),
      .pop_data_o  (pass_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // insert port
  logic ins_in_valid;
  logic ins_in_ready;
  ins_t ins_in;

  always_comb begin
    ins_in_valid  = 1'b0;
    ins_in        = pass_head;
    eng_ins_ready = '0;
    if (order_head_valid) begin
      if (order_head == SrcW'(PassSrc)) begin
        ins_in_valid = pass_valid;
      end else begin
        for (int e = 0; e < NumEng; e++) begin
          if (order_head == SrcW'(e)) begin
            ins_in_valid     = eng_ins_valid[e];
            ins_in           = eng_ins[e];
            eng_ins_ready[e] = ins_in_ready;
          end
        end
      end
    end
  end

  assign order_pop = ins_in_valid && ins_in_ready;

  jg_skid #(
      .T(ins_t)
  ) u_ins_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ins_in_valid),
      .in_ready_o (ins_in_ready),
      .in_data_i  (ins_in),
      .out_valid_o(ins_valid_o),
      .out_ready_i(ins_ready_i),
      .out_data_o (ins_o)
  );

  // granule buffer reads
  logic [ NumEng-1:0] rd_gnt;
  logic [EngIdxW-1:0] rd_gnt_idx;
  logic               rd_in_ready;
  logic               rd_in_valid;

  jg_rr_arb #(
      .N(NumEng)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eng_rd_valid),
      .advance_i(rd_in_valid && rd_in_ready),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_gnt_idx)
  );

  assign rd_in_valid  = (eng_rd_valid != '0);
  assign eng_rd_ready = rd_in_ready ? rd_gnt : '0;

  jg_skid #(
      .T(rd_req_t)
  ) u_rd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_in_valid),
      .in_ready_o (rd_in_ready),
      .in_data_i  (eng_rd[rd_gnt_idx]),
      .out_valid_o(gbuf_rd_valid_o),
      .out_ready_i(gbuf_rd_ready_i),
      .out_data_o (gbuf_rd_o)
  );

  for (genvar e = 0; e < NumEng; e++) begin : g_route
    assign eng_rsp_valid[e] = gbuf_rd_rsp_valid_i && (gbuf_rd_rsp_i.eng == jg_pkg::CmpEngIdW'(e));
    assign eng_obuf_rd[e] = obuf_rd_valid_i && active_q && (obuf_rd_i.eng == jg_pkg::CmpEngIdW'(e));
    assign gate_obuf_rd[e] = obuf_rd_valid_i && (obuf_rd_i.eng == jg_pkg::CmpEngIdW'(e));
    assign eng_release[e] = release_valid_i && (release_eng_i == jg_pkg::CmpEngIdW'(e));
  end

  // output buffer reads: fixed latency of two, bytes past the length read as zero
  logic                                    obuf_v1_q;
  logic                                    obuf_v2_q;
  logic            [          EngIdxW-1:0] obuf_eng1_q;
  logic            [          EngIdxW-1:0] obuf_eng2_q;
  logic            [jg_pkg::ObufWordW-1:0] obuf_word1_q;
  logic            [jg_pkg::ObufWordW-1:0] obuf_word2_q;
  jg_pkg::jg_len_t                         obuf_len1_q;
  jg_pkg::jg_len_t                         obuf_len2_q;
  logic            [           NumEng-1:0] obuf_pending;

  assign obuf_rd_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obuf_v1_q <= 1'b0;
      obuf_v2_q <= 1'b0;
    end else begin
      obuf_v1_q <= obuf_rd_valid_i && active_q;
      obuf_v2_q <= obuf_v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (obuf_rd_valid_i && active_q) begin
      obuf_eng1_q  <= EngIdxW'(obuf_rd_i.eng);
      obuf_word1_q <= obuf_rd_i.word;
      obuf_len1_q  <= eng_obuf_len[EngIdxW'(obuf_rd_i.eng)];
    end
    if (obuf_v1_q) begin
      obuf_eng2_q  <= obuf_eng1_q;
      obuf_word2_q <= obuf_word1_q;
      obuf_len2_q  <= obuf_len1_q;
    end
  end

  for (genvar e = 0; e < NumEng; e++) begin : g_pending
    assign obuf_pending[e] = obuf_v1_q && (obuf_eng1_q == EngIdxW'(e));
  end

  // the response is registered after the engine select and the length mask
  logic                                          obuf_v3_q;
  jg_pkg::jg_data_t                              obuf_data3_q;
  logic             [jg_pkg::LineBytes-1:0][7:0] obuf_bytes;

  always_comb begin
    logic [jg_pkg::LenW:0] limit;
    obuf_bytes = eng_obuf_data[obuf_eng2_q];
    limit = {1'b0, obuf_len2_q} - {1'b0, obuf_word2_q, 6'b000000};
    for (int b = 0; b < jg_pkg::LineBytes; b++) begin
      if (limit[jg_pkg::LenW] || (limit <= (jg_pkg::LenW + 1)'(b))) begin
        obuf_bytes[b] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obuf_v3_q <= 1'b0;
    end else begin
      obuf_v3_q <= obuf_v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (obuf_v2_q) begin
      obuf_data3_q <= obuf_bytes;
    end
  end

  assign obuf_rsp_valid_o = obuf_v3_q;
  assign obuf_rsp_data_o  = obuf_data3_q;

  // the enables leave the unit as status, one cycle after the gates see them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= '1;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // engines, each on its own gated clock
  for (genvar e = 0; e < NumEng; e++) begin : g_eng
    // the engines are also clocked in reset, so that checks in flight see the reset at an edge
    // the read term leaves out active_q, whose low already forces the enable, so that the gate
    // does not wait behind the heavily loaded enable of the read registers
    assign clk_en[e] = eng_busy[e] || eng_job_valid[e] || gate_obuf_rd[e] || obuf_pending[e] ||
        !active_q || cg_force_i;

    jg_clk_gate u_clk_gate (
        .clk_i    (clk_i),
        .en_i     (clk_en[e]),
        .test_en_i(1'b0),
        .clk_o    (eng_clk[e])
    );

    jg_cmp_eng #(
        .job_t   (job_t),
        .ins_t   (ins_t),
        .rd_req_t(rd_req_t),
        .rd_rsp_t(rd_rsp_t),
        .EngId   (e)
    ) u_eng (
        .clk_i          (eng_clk[e]),
        .rst_ni         (rst_ni),
        .job_valid_i    (eng_job_valid[e]),
        .job_ready_o    (eng_job_ready[e]),
        .job_i          (job),
        .rd_valid_o     (eng_rd_valid[e]),
        .rd_ready_i     (eng_rd_ready[e]),
        .rd_o           (eng_rd[e]),
        .rsp_valid_i    (eng_rsp_valid[e]),
        .rsp_i          (gbuf_rd_rsp_i),
        .ins_valid_o    (eng_ins_valid[e]),
        .ins_ready_i    (eng_ins_ready[e]),
        .ins_o          (eng_ins[e]),
        .obuf_rd_valid_i(eng_obuf_rd[e]),
        .obuf_rd_word_i (obuf_rd_i.word),
        .obuf_rd_data_o (eng_obuf_data[e]),
        .obuf_rd_len_o  (eng_obuf_len[e]),
        .release_i      (eng_release[e]),
        .busy_o         (eng_busy[e])
    );
  end

`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  a_job_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i |-> job_i.kind inside {jg_pkg::WbCompress, jg_pkg::WbZero, jg_pkg::WbTrivial});
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gbuf_rd_valid_o && !gbuf_rd_ready_i |=> gbuf_rd_valid_o && $stable(
      gbuf_rd_o
  ));
  a_ins_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ins_valid_o && !ins_ready_i |=> ins_valid_o && $stable(
      ins_o
  ));
  a_rsp_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gbuf_rd_rsp_valid_i |-> 32'(gbuf_rd_rsp_i.eng) < NumEng);
  a_obuf_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    obuf_rd_valid_i |-> 32'(obuf_rd_i.eng) < NumEng);
  a_release_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_i |-> 32'(release_eng_i) < NumEng);
  a_order_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_head_valid && (order_head != SrcW'(PassSrc)) |-> 32'(order_head) < NumEng);

  a_job_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_push |-> job_count < JobCountW'(JobDepth));

  // job kinds and port stalls
  cp_pass_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) job_take && (job.kind == jg_pkg::WbZero));
  cp_pass_trivial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_take && (job.kind == jg_pkg::WbTrivial));
  cp_engine_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid && compress && ((eng_job_ready & eng_pick) == '0));
  cp_insert_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ins_valid_o && !ins_ready_i);
  cp_insert_order_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    order_head_valid && !ins_in_valid && (eng_ins_valid != '0));
`endif

endmodule
