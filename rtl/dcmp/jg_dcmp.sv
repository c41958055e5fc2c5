module jg_dcmp #(
    parameter jg_pkg::jg_cfg_t Cfg        = jg_pkg::JgCfgFull,
    parameter type             job_t      = jg_pkg::jg_dcmp_job_t,
    parameter type             done_t     = jg_pkg::jg_dcmp_done_t,
    parameter type             line_t     = jg_pkg::jg_line_wr_t,
    parameter type             sba_addr_t = jg_pkg::jg_sba_addr_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               cg_force_i,
    // jobs from the tag unit
    input  logic                               job_valid_i,
    output logic                               job_ready_o,
    input  job_t                               job_i,
    // sub-block reads
    output logic                               sba_rd_valid_o,
    input  logic                               sba_rd_ready_i,
    output sba_addr_t                          sba_rd_addr_o,
    input  logic                               sba_rd_rsp_valid_i,
    input  jg_pkg::jg_data_t                   sba_rd_rsp_data_i,
    // decoded lines to the granule buffer
    output logic                               line_valid_o,
    input  logic                               line_ready_i,
    output line_t                              line_o,
    // job completion to the tag unit
    output logic                               done_valid_o,
    input  logic                               done_ready_i,
    output done_t                              done_o,
    // block of each engine's job accepted by its check stage
    output logic             [Cfg.NumDcmp-1:0] accept_valid_o,
    output jg_pkg::jg_gbuf_idx_t [Cfg.NumDcmp-1:0] accept_entry_o,
    output logic             [Cfg.NumDcmp-1:0] clk_en_o
);

  localparam int unsigned NumEng = Cfg.NumDcmp;
  localparam int unsigned EngIdxW = (NumEng > 1) ? $clog2(NumEng) : 1;
  localparam int unsigned TrackDepth = 16;
  localparam int unsigned TrackCountW = $clog2(TrackDepth + 1);

  typedef logic [EngIdxW-1:0] eng_idx_t;

  // an engine number past the last engine, possible when the count is not a power of two, reads
  // engine 0
  function automatic eng_idx_t eng_of(input eng_idx_t idx);
    return (int'(idx) < NumEng) ? idx : '0;
  endfunction

  logic      [NumEng-1:0] eng_clk;
  logic      [NumEng-1:0] eng_en;
  logic      [NumEng-1:0] busy;
  logic      [NumEng-1:0] ready_next;
  logic      [NumEng-1:0] empty_next;
  logic      [NumEng-1:0] early_next;
  logic      [NumEng-1:0] early_q;
  logic      [NumEng-1:0] empty_q;
  logic      [NumEng-1:0] line_last;
  logic      [NumEng-1:0] line_held;
  logic      [NumEng-1:0] start;
  logic      [NumEng-1:0] req_valid;
  sba_addr_t              req_addr       [NumEng];
  logic      [NumEng-1:0] req_take;
  logic      [NumEng-1:0] rsp_valid;
  logic      [NumEng-1:0] line_valid;
  line_t                  line           [NumEng];
  logic      [NumEng-1:0] line_take;
  logic      [NumEng-1:0] done_valid;
  done_t                  done           [NumEng];
  logic      [NumEng-1:0] done_take;

  // no job is taken in the cycle that reset ends
  logic                   out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Dispatch goes to the lowest empty engine, else to the engine that took its last job longest
  // ago among those that can take a second one. Every engine copies at the same rate, so that
  // engine is the first to reach its next job. Ready and the engine flags are registered from the
  // engines' acceptance, so ready leaves the unit from a flop. Ready is low in reset and in the
  // first cycle after it.
  logic              job_ready_q;
  logic [NumEng-1:0] older_q     [NumEng];
  logic [NumEng-1:0] pick;

  always_comb begin
    pick = '0;
    if (empty_q != '0) begin
      for (int e = NumEng - 1; e >= 0; e--) begin
        if (empty_q[e]) begin
          pick    = '0;
          pick[e] = 1'b1;
        end
      end
    end else begin
      for (int e = 0; e < NumEng; e++) begin
        pick[e] = early_q[e] && ((early_q & ~older_q[e] & ~(NumEng'(1) << e)) == '0);
      end
    end
    start = (job_valid_i && job_ready_q) ? pick : '0;
  end

  // start order of the engines, older_q[a][b] set when engine a last started before engine b
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < NumEng; a++) begin
        for (int b = 0; b < NumEng; b++) begin
          older_q[a][b] <= (a < b);
        end
      end
    end else if (start != '0) begin
      for (int a = 0; a < NumEng; a++) begin
        for (int b = 0; b < NumEng; b++) begin
          if (start[a] && (a != b)) begin
            older_q[a][b] <= 1'b0;
          end else if (start[b] && (a != b)) begin
            older_q[a][b] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q     <= '0;
      early_q     <= '0;
      job_ready_q <= 1'b0;
    end else begin
      empty_q     <= empty_next;
      early_q     <= early_next;
      job_ready_q <= |early_next;
    end
  end

  // an engine past word 56 of its copy is past word 16 as well, so its own flag adds nothing
  logic unused_ready;
  assign unused_ready = ^ready_next;

  assign job_ready_o  = job_ready_q;

  // engines and their clock gates
  for (genvar e = 0; e < NumEng; e++) begin : g_eng
    // The engine clock also runs through reset and its first cycle after. A check on the engine
    // clock that spans a reset is then closed by an edge with reset low, even in simulators that
    // apply disable iff only at clock edges.
    assign eng_en[e] = busy[e] || start[e] || cg_force_i || !out_of_reset_q;

    jg_clk_gate u_clk_gate (
        .clk_i(clk_i),
        .en_i(eng_en[e]),
        .test_en_i(1'b0),
        .clk_o(eng_clk[e])
    );

    jg_dcmp_engine #(
        .job_t(job_t),
        .done_t(done_t),
        .line_t(line_t),
        .sba_addr_t(sba_addr_t)
    ) u_engine (
        .clk_i(eng_clk[e]),
        .rst_ni(rst_ni),
        .start_i(start[e]),
        .job_i(job_i),
        .busy_o(busy[e]),
        .ready_next_o(ready_next[e]),
        .empty_next_o(empty_next[e]),
        .early_next_o(early_next[e]),
        .line_held_i(line_held[e]),
        .line_last_i(line_last[e]),
        .req_valid_o(req_valid[e]),
        .req_addr_o(req_addr[e]),
        .req_take_i(req_take[e]),
        .rsp_valid_i(rsp_valid[e]),
        .rsp_data_i(sba_rd_rsp_data_i),
        .line_valid_o(line_valid[e]),
        .line_o(line[e]),
        .line_take_i(line_take[e]),
        .done_valid_o(done_valid[e]),
        .done_o(done[e]),
        .done_take_i(done_take[e]),
        .accept_valid_o(accept_valid_o[e]),
        .accept_entry_o(accept_entry_o[e])
    );
  end

  logic [NumEng-1:0] clk_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= '1;
    end else begin
      clk_en_q <= eng_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // sub-block requests, with the engine of every read kept until its response
  logic     [     NumEng-1:0] req_gnt;
  eng_idx_t                   req_idx;
  logic                       req_skid_ready;
  logic                       track_ready;
  logic                       req_push;
  logic                       track_valid;
  eng_idx_t                   track_idx;
  logic     [TrackCountW-1:0] track_count;

  jg_rr_arb #(
      .N(NumEng)
  ) u_req_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_valid),
      .advance_i(req_push),
      .gnt_o(req_gnt),
      .gnt_idx_o(req_idx)
  );

  assign req_push = (|req_valid) && req_skid_ready && track_ready;
  assign req_take = req_push ? req_gnt : '0;

  jg_skid #(
      .T(sba_addr_t)
  ) u_req_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(req_push),
      .in_ready_o(req_skid_ready),
      .in_data_i(req_addr[eng_of(req_idx)]),
      .out_valid_o(sba_rd_valid_o),
      .out_ready_i(sba_rd_ready_i),
      .out_data_o(sba_rd_addr_o)
  );

  jg_fifo #(
      .T(eng_idx_t),
      .Depth(TrackDepth)
  ) u_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(req_push),
      .push_ready_o(track_ready),
      .push_data_i(req_idx),
      .pop_valid_o(track_valid),
      .pop_ready_i(sba_rd_rsp_valid_i),
      .pop_data_o(track_idx),
      .count_o(track_count)
  );

  always_comb begin
    rsp_valid = '0;
    rsp_valid[eng_of(track_idx)] = sba_rd_rsp_valid_i;
  end

  // decoded lines, through a register slice with the engine of each line kept beside it
  typedef struct packed {
    eng_idx_t eng;
    line_t    line;
  } line_slot_t;

  localparam int unsigned HeldW = 2;

  logic       [NumEng-1:0] line_gnt;
  eng_idx_t                line_idx;
  logic                    line_skid_ready;
  logic                    line_push;
  line_slot_t              line_in;
  line_slot_t              line_out;
  logic                    line_accept;
  logic       [ HeldW-1:0] held_q          [NumEng];

  jg_rr_arb #(
      .N(NumEng)
  ) u_line_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(line_valid),
      .advance_i(line_push),
      .gnt_o(line_gnt),
      .gnt_idx_o(line_idx)
  );

  assign line_push = (|line_valid) && line_skid_ready;
  assign line_take = line_push ? line_gnt : '0;
  assign line_in   = '{eng: line_idx, line: line[eng_of(line_idx)]};

  jg_skid #(
      .T(line_slot_t)
  ) u_line_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(line_push),
      .in_ready_o(line_skid_ready),
      .in_data_i(line_in),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o(line_out)
  );

  assign line_o      = line_out.line;
  assign line_accept = line_valid_o && line_ready_i;

  // lines of each engine still in the slice, so its done waits for them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NumEng; e++) begin
        held_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NumEng; e++) begin
        held_q[e] <= held_q[e] + HeldW'(line_take[e]) -
                     HeldW'(line_accept && line_out.eng == eng_idx_t'(e));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEng; e++) begin
      line_held[e] = held_q[e] != '0;
      line_last[e] = line_accept && (line_out.eng == eng_idx_t'(e)) &&
                     (line_out.line.line == 4'(jg_pkg::LinesPerGranule - 1));
    end
  end

  // completions
  logic     [NumEng-1:0] done_gnt;
  eng_idx_t              done_idx;
  logic                  done_skid_ready;
  logic                  done_push;

  jg_rr_arb #(
      .N(NumEng)
  ) u_done_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(done_valid),
      .advance_i(done_push),
      .gnt_o(done_gnt),
      .gnt_idx_o(done_idx)
  );

  assign done_push = (|done_valid) && done_skid_ready;
  assign done_take = done_push ? done_gnt : '0;

  jg_skid #(
      .T(done_t)
  ) u_done_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(done_push),
      .in_ready_o(done_skid_ready),
      .in_data_i(done[eng_of(done_idx)]),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o(done_o)
  );

`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));
  a_sba_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sba_rd_valid_o && !sba_rd_ready_i |=> sba_rd_valid_o && $stable(
      sba_rd_addr_o
  ));
  a_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_o
  ));
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  for (genvar e = 0; e < NumEng; e++) begin : g_held
    a_held_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[e] <= HeldW'(2));
  end
  a_ready_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_ready_o |-> (early_q != '0));
  a_rsp_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sba_rd_rsp_valid_i |-> track_valid);
  a_rsp_to_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sba_rd_rsp_valid_i |-> busy[eng_of(
      track_idx
  )]);
  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start));
  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start & ~early_q) == '0);
  a_empty_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (empty_q & ~early_q) == '0);
  for (genvar a = 0; a < NumEng; a++) begin : g_order
    for (genvar b = 0; b < NumEng; b++) begin : g_pair
      if (a != b) begin : g_other
        a_order_total :
        assert property (@(posedge clk_i) disable iff (!rst_ni) older_q[a][b] != older_q[b][a]);
      end
    end
  end
  a_track_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_count <= TrackCountW'(TrackDepth));
`endif

endmodule
