module jg_host_trk_rd
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type rd_req_t = jg_rd_req_t,
    parameter type rd_rsp_t = jg_rd_rsp_t,
    localparam int unsigned Entries = Cfg.RdOutstanding,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned WrIdxW = $clog2(Cfg.WrOutstanding),
    localparam int unsigned LineAddrW = GranuleW + LineIdxW
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // new read from the address stage
    input  logic                            alloc_valid_i,
    input  logic    [          HostIdW-1:0] alloc_id_i,
    input  logic    [        LineAddrW-1:0] alloc_line_i,
    input  logic    [                  7:0] alloc_len_i,
    input  logic                            alloc_fake_i,
    input  logic                            alloc_wait_i,
    input  logic    [           WrIdxW-1:0] alloc_wait_idx_i,
    output logic                            room_o,
    // write hazards
    input  logic                            aw_valid_i,
    input  logic    [        LineAddrW-1:0] aw_line_i,
    input  logic    [           WrIdxW-1:0] aw_slot_i,
    input  logic    [           WrIdxW-1:0] wr_issue_idx_i,
    output logic                            wr_issue_blocked_o,
    input  logic    [Cfg.WrOutstanding-1:0] wr_clear_i,
    // granule buffer
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    output rd_req_t                         rd_req_o,
    input  logic                            rd_rsp_valid_i,
    output logic                            rd_rsp_ready_o,
    input  rd_rsp_t                         rd_rsp_i,
    // R channel
    output logic                            s_rvalid_o,
    input  logic                            s_rready_i,
    output logic    [          HostIdW-1:0] s_rid_o,
    output logic    [            DataW-1:0] s_rdata_o,
    output logic    [                  1:0] s_rresp_o,
    output logic                            s_rlast_o,
    output logic                            idle_o
);

  localparam int unsigned BeatDepth = 4;
  localparam int unsigned QueueCountW = $clog2(BeatDepth + 1);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic [1:0]         resp;
    logic               last;
    jg_data_t           data;
  } beat_t;

  typedef struct packed {
    logic [HostIdW-1:0] id;
    logic               zero;
    logic               last;
  } stage_t;

  function automatic logic [IdxW-1:0] encode(logic [Entries-1:0] onehot);
    logic [IdxW-1:0] index;
    index = '0;
    for (int i = 0; i < Entries; i++) begin
      if (onehot[i]) begin
        index = index | IdxW'(i);
      end
    end
    return index;
  endfunction

  // entry state
  logic [  Entries-1:0] valid_q;
  logic [  Entries-1:0] fake_q;
  logic [  Entries-1:0] issued_q;
  logic [  Entries-1:0] responded_q;
  logic [  Entries-1:0] err_q;
  logic [  Entries-1:0] id_tail_q;
  logic [  Entries-1:0] has_prev_q;
  logic [  Entries-1:0] wait_q;
  logic [  Entries-1:0] blocks_q;
  logic [     IdxW-1:0] prev_q         [Entries];
  logic [   WrIdxW-1:0] wait_idx_q     [Entries];
  logic [   WrIdxW-1:0] blocks_idx_q   [Entries];
  logic [  HostIdW-1:0] id_q           [Entries];
  logic [LineAddrW-1:0] line_q         [Entries];
  logic [          7:0] len_q          [Entries];
  logic [       IdxW:0] used_q;
  logic [     IdxW-1:0] free_idx_q;

  logic [  Entries-1:0] alloc_onehot;
  logic [  Entries-1:0] id_match;
  logic                 alloc_has_prev;
  logic [     IdxW-1:0] alloc_prev;
  logic                 alloc_blocks;
  logic [  Entries-1:0] rsp_onehot;
  logic [  Entries-1:0] done_onehot;
  logic [  Entries-1:0] valid_d;
  logic [       IdxW:0] used_d;
  logic [     IdxW-1:0] free_idx_d;

  // allocation and ordering links
  assign room_o = (used_q + (IdxW + 1)'(alloc_valid_i)) < (IdxW + 1)'(Entries);

  for (genvar i = 0; i < Entries; i++) begin : g_match
    assign alloc_onehot[i] = alloc_valid_i && (free_idx_q == IdxW'(i));
    assign rsp_onehot[i] = rd_rsp_valid_i && (rd_rsp_i.slot == RdSlotW'(i));
    assign id_match[i] = valid_q[i] && id_tail_q[i] && !done_onehot[i] && (id_q[i] == alloc_id_i);
  end

  assign alloc_has_prev = |id_match;
  assign alloc_prev     = encode(id_match);
  assign alloc_blocks   = aw_valid_i && !alloc_fake_i && (aw_line_i == alloc_line_i);

  // buffer request
  logic    [Entries-1:0] issue_req;
  logic    [Entries-1:0] unused_issue_gnt;
  logic    [   IdxW-1:0] issue_idx;
  logic                  issue_free;
  logic                  issue_fire;
  logic                  rd_req_valid_q;
  rd_req_t               rd_req_q;

  for (genvar i = 0; i < Entries; i++) begin : g_issue_req
    assign issue_req[i] = (valid_q[i] && !fake_q[i] && !issued_q[i] && !wait_q[i])
        || (alloc_onehot[i] && !alloc_fake_i && !alloc_wait_i);
  end

  assign issue_free = !rd_req_valid_q || rd_req_ready_i;
  assign issue_fire = issue_free && (issue_req != '0);

  jg_rr_arb #(
      .N(Entries)
  ) u_issue_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(issue_req),
      .advance_i(issue_fire),
      .gnt_o(unused_issue_gnt),
      .gnt_idx_o(issue_idx)
  );

  logic [LineAddrW-1:0] issue_line;
  logic [  RdSlotW-1:0] issue_slot;

  always_comb begin
    issue_slot           = '0;
    issue_slot[IdxW-1:0] = issue_idx;
  end
  assign issue_line = (alloc_valid_i && (issue_idx == free_idx_q)) ? alloc_line_i : line_q[issue_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
    end else if (issue_free) begin
      rd_req_valid_q <= issue_req != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      rd_req_q.slot    <= issue_slot;
      rd_req_q.granule <= issue_line[LineAddrW-1:LineIdxW];
      rd_req_q.line    <= issue_line[LineIdxW-1:0];
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o       = rd_req_q;
  assign rd_rsp_ready_o = 1'b1;

  // R scheduling
  logic     [    Entries-1:0] send_req;
  logic     [    Entries-1:0] unused_send_gnt;
  logic     [       IdxW-1:0] send_pick;
  logic                       burst_q;
  logic     [       IdxW-1:0] burst_idx_q;
  logic     [            7:0] beat_q;
  logic     [       IdxW-1:0] send_idx;
  logic     [            7:0] send_beat;
  logic                       send_last;
  logic                       send_zero;
  logic                       send_room;
  logic                       send_fire;
  logic                       stage1_valid_q;
  logic                       stage2_valid_q;
  stage_t                     stage1_q;
  stage_t                     stage2_q;
  logic     [QueueCountW-1:0] beat_count;
  logic                       beat_push;
  beat_t                      beat_in;
  beat_t                      beat_out;
  jg_data_t                   slot_rdata;
  logic                       bypass;
  logic     [       IdxW-1:0] rsp_idx;

  assign rsp_idx = rd_rsp_i.slot[IdxW-1:0];

  for (genvar i = 0; i < Entries; i++) begin : g_send_req
    assign send_req[i] = valid_q[i] && !has_prev_q[i] && (fake_q[i] || responded_q[i]);
  end

  jg_rr_arb #(
      .N(Entries)
  ) u_send_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(send_req),
      .advance_i(send_fire && !burst_q),
      .gnt_o(unused_send_gnt),
      .gnt_idx_o(send_pick)
  );

  // beats in flight through the slot read are counted against the beat queue
  assign send_room = (beat_count + QueueCountW'(stage1_valid_q) + QueueCountW'(stage2_valid_q))
      < QueueCountW'(BeatDepth);
  assign send_idx = burst_q ? burst_idx_q : send_pick;
  assign send_beat = burst_q ? beat_q : 8'd0;
  assign send_last = send_beat == len_q[send_idx];
  assign send_zero = fake_q[send_idx] || err_q[send_idx];
  assign send_fire = send_room && (burst_q || (send_req != '0));

  // a response that is next in its ID order skips the slot when nothing is ahead of it
  assign bypass = rd_rsp_valid_i && !has_prev_q[rsp_idx] && !stage1_valid_q && !stage2_valid_q
      && !burst_q && ((beat_count + QueueCountW'(send_fire)) < QueueCountW'(BeatDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q        <= 1'b0;
      burst_idx_q    <= '0;
      beat_q         <= '0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      if (send_fire) begin
        burst_q     <= !send_last;
        burst_idx_q <= send_idx;
        beat_q      <= send_last ? 8'd0 : send_beat + 8'd1;
      end
      stage1_valid_q <= send_fire;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_fire) begin
      stage1_q.id   <= id_q[send_idx];
      stage1_q.zero <= send_zero;
      stage1_q.last <= send_last;
    end
    if (stage1_valid_q) begin
      stage2_q <= stage1_q;
    end
  end

  jg_ram_1r1w #(
      .Depth(Entries),
      .Width(DataW)
  ) u_slots (
      .clk_i(clk_i),
      .re_i(send_fire && !send_zero),
      .raddr_i(send_idx),
      .rdata_o(slot_rdata),
      .we_i(rd_rsp_valid_i && !bypass && !rd_rsp_i.err),
      .waddr_i(rsp_idx),
      .wdata_i(rd_rsp_i.data)
  );

  always_comb begin
    beat_push = stage2_valid_q || bypass;
    if (stage2_valid_q) begin
      beat_in.id   = stage2_q.id;
      beat_in.resp = stage2_q.zero ? RespSlverr : RespOkay;
      beat_in.last = stage2_q.last;
      beat_in.data = stage2_q.zero ? '0 : slot_rdata;
    end else begin
      beat_in.id   = id_q[rsp_idx];
      beat_in.resp = rd_rsp_i.err ? RespSlverr : RespOkay;
      beat_in.last = 1'b1;
      beat_in.data = rd_rsp_i.err ? '0 : rd_rsp_i.data;
    end
  end

  logic beat_ready;

  jg_fifo #(
      .T(beat_t),
      .Depth(BeatDepth)
  ) u_beats (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(beat_push),
      .push_ready_o(beat_ready),
      .push_data_i(beat_in),
      .pop_valid_o(s_rvalid_o),
      .pop_ready_i(s_rready_i),
      .pop_data_o(beat_out),
      .count_o(beat_count)
  );

  assign s_rid_o   = beat_out.id;
  assign s_rdata_o = beat_out.data;
  assign s_rresp_o = beat_out.resp;
  assign s_rlast_o = beat_out.last;

  // an entry is done when its last beat leaves for the beat queue
  for (genvar i = 0; i < Entries; i++) begin : g_done
    assign done_onehot[i] = (send_fire && send_last && (send_idx == IdxW'(i)))
        || (bypass && (rsp_idx == IdxW'(i)));
  end

  // entry update
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic prev_done;
    logic aw_hit;

    assign prev_done = (send_fire && send_last && (send_idx == prev_q[i]))
        || (bypass && (rsp_idx == prev_q[i]));
    assign aw_hit = aw_valid_i && valid_q[i] && !fake_q[i] && !responded_q[i] && !rsp_onehot[i]
        && !blocks_q[i] && (line_q[i] == aw_line_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fake_q[i]       <= 1'b0;
        issued_q[i]     <= 1'b0;
        responded_q[i]  <= 1'b0;
        err_q[i]        <= 1'b0;
        id_tail_q[i]    <= 1'b0;
        has_prev_q[i]   <= 1'b0;
        wait_q[i]       <= 1'b0;
        blocks_q[i]     <= 1'b0;
        prev_q[i]       <= '0;
        wait_idx_q[i]   <= '0;
        blocks_idx_q[i] <= '0;
      end else if (alloc_onehot[i]) begin
        fake_q[i]       <= alloc_fake_i;
        issued_q[i]     <= issue_fire && (issue_idx == IdxW'(i));
        responded_q[i]  <= 1'b0;
        err_q[i]        <= 1'b0;
        id_tail_q[i]    <= 1'b1;
        has_prev_q[i]   <= alloc_has_prev;
        wait_q[i]       <= alloc_wait_i;
        blocks_q[i]     <= alloc_blocks;
        prev_q[i]       <= alloc_prev;
        wait_idx_q[i]   <= alloc_wait_idx_i;
        blocks_idx_q[i] <= aw_slot_i;
      end else begin
        if (id_match[i] && alloc_valid_i) begin
          id_tail_q[i] <= 1'b0;
        end
        if (prev_done) begin
          has_prev_q[i] <= 1'b0;
        end
        if (wr_clear_i[wait_idx_q[i]]) begin
          wait_q[i] <= 1'b0;
        end
        if (issue_fire && (issue_idx == IdxW'(i))) begin
          issued_q[i] <= 1'b1;
        end
        if (rsp_onehot[i]) begin
          responded_q[i] <= 1'b1;
          err_q[i]       <= rd_rsp_i.err;
        end
        if (aw_hit) begin
          blocks_q[i]     <= 1'b1;
          blocks_idx_q[i] <= aw_slot_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_onehot[i]) begin
        id_q[i]   <= alloc_id_i;
        line_q[i] <= alloc_line_i;
        len_q[i]  <= alloc_len_i;
      end
    end
  end

  assign valid_d = (valid_q & ~done_onehot) | alloc_onehot;
  assign used_d  = used_q + (IdxW + 1)'(alloc_valid_i) - (IdxW + 1)'(send_fire && send_last)
      - (IdxW + 1)'(bypass);

  always_comb begin
    free_idx_d = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_d[i]) begin
        free_idx_d = IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      used_q     <= '0;
      free_idx_q <= '0;
    end else begin
      valid_q    <= valid_d;
      used_q     <= used_d;
      free_idx_q <= free_idx_d;
    end
  end

  // the oldest write behind a pending read may not issue
  logic [Entries-1:0] blocking;
  for (genvar i = 0; i < Entries; i++) begin : g_blocking
    assign blocking[i] = valid_q[i] && blocks_q[i] && !responded_q[i]
        && (blocks_idx_q[i] == wr_issue_idx_i);
  end
  assign wr_issue_blocked_o = |blocking;

  assign idle_o = !alloc_valid_i && (used_q == '0) && !stage1_valid_q && !stage2_valid_q
      && (beat_count == '0);

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !valid_q[free_idx_q]);
  a_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q == ($countones(valid_q)));
  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= (IdxW + 1)'(Entries));
  a_rsp_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> valid_q[rsp_idx] && issued_q[rsp_idx] && !responded_q[rsp_idx]);
  a_rsp_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> int'(rd_rsp_i.slot) < Entries);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_beat_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_ready);
  a_bypass_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> !stage2_valid_q);
  a_send_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_fire |-> valid_q[send_idx] && !has_prev_q[send_idx]);
  a_issue_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_fire |-> !(valid_q[issue_idx] && wait_q[issue_idx]));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_rvalid_o && !s_rready_i |=> s_rvalid_o && $stable(
      {s_rid_o, s_rdata_o, s_rresp_o, s_rlast_o}
  ));
  for (genvar i = 0; i < Entries; i++) begin : g_assert_entry
    a_tail_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[i] && id_tail_q[i] |-> $countones(
        valid_q & id_tail_q & id_match_all(id_q[i])
    ) == 1);
  end
  function automatic logic [Entries-1:0] id_match_all(logic [HostIdW-1:0] id);
    logic [Entries-1:0] hit;
    for (int k = 0; k < Entries; k++) begin
      hit[k] = id_q[k] == id;
    end
    return hit;
  endfunction
`endif

endmodule
