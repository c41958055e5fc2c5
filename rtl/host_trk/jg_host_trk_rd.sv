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
    input  logic    [Cfg.WrOutstanding-1:0] wr_cleared_i,
    input  logic                            park_i,
    // granule buffer
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    output rd_req_t                         rd_req_o,
    input  logic                            rd_rsp_valid_i,
    output logic                            rd_rsp_ready_o,
    input  rd_rsp_t                         rd_rsp_i,
    output logic    [          Entries-1:0] rd_head_o,
    // R channel
    output logic                            s_rvalid_o,
    input  logic                            s_rready_i,
    output logic    [          HostIdW-1:0] s_rid_o,
    output logic    [            DataW-1:0] s_rdata_o,
    output logic    [                  1:0] s_rresp_o,
    output logic                            s_rlast_o,
    output logic                            quiet_o
);

  localparam int unsigned BeatDepth = 4;
  localparam int unsigned PickSize = (Entries < 16) ? Entries : 16;
  localparam int unsigned PickGroups = Entries / PickSize;
  localparam int unsigned PickPosW = $clog2(PickSize);
  localparam int unsigned PickGroupW = (PickGroups > 1) ? $clog2(PickGroups) : 1;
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
  logic [  Entries-1:0] single_q;
  logic [  Entries-1:0] prev_single_q;
  logic [  Entries-1:0] issued_q;
  logic [  Entries-1:0] responded_q;
  logic [  Entries-1:0] err_q;
  logic [  Entries-1:0] id_tail_q;
  logic [  Entries-1:0] has_prev_q;
  logic [  Entries-1:0] recheck_q;
  logic [  Entries-1:0] wait_q;
  logic [  Entries-1:0] late_q;
  logic [  Entries-1:0] wait_tail_q;
  logic [  Entries-1:0] ahead_q;
  logic [  Entries-1:0] blocks_q;
  logic [  Entries-1:0] lead_q;
  logic [  Entries-1:0] head_q;
  logic [     IdxW-1:0] prev_q          [Entries];
  logic [   WrIdxW-1:0] wait_idx_q      [Entries];
  logic [     IdxW-1:0] ahead_idx_q     [Entries];
  logic [   WrIdxW-1:0] blocks_idx_q    [Entries];
  logic [  HostIdW-1:0] id_q            [Entries];
  logic [LineAddrW-1:0] line_q          [Entries];
  logic [          7:0] len_q           [Entries];
  logic [       IdxW:0] used_q;
  logic [     IdxW-1:0] free_idx_q;

  logic [  Entries-1:0] alloc_onehot;
  logic [  Entries-1:0] id_same;
  logic [  Entries-1:0] id_match;
  logic [  Entries-1:0] wait_match;
  logic                 alloc_ahead;
  logic [     IdxW-1:0] alloc_ahead_idx;
  logic [  Entries-1:0] ahead_done;
  logic                 alloc_has_prev;
  logic [     IdxW-1:0] alloc_prev;
  logic                 alloc_prev_done;
  logic                 alloc_blocks;
  logic                 alloc_lead;
  logic                 rsp_lead;
  logic [  Entries-1:0] rsp_onehot;
  logic [  Entries-1:0] done_onehot;
  logic [  Entries-1:0] wait_clear;
  logic [  Entries-1:0] valid_d;
  logic [  Entries-1:0] head_d;
  logic [       IdxW:0] used_d;
  logic [     IdxW-1:0] free_idx_d;

  // allocation and ordering links
  assign room_o = (used_q + (IdxW + 1)'(alloc_valid_i)) < (IdxW + 1)'(Entries);

  // The same-ID link is taken from the tail bits alone. A tail that sends its last beat in the
  // allocation cycle is still linked, and the new entry drops the link one cycle later.
  for (genvar i = 0; i < Entries; i++) begin : g_match
    assign alloc_onehot[i] = alloc_valid_i && (free_idx_q == IdxW'(i));
    assign rsp_onehot[i] = rd_rsp_valid_i && (rd_rsp_i.slot == RdSlotW'(i));
    assign id_same[i] = id_q[i] == alloc_id_i;
    assign id_match[i] = valid_q[i] && id_tail_q[i] && id_same[i];
    assign wait_clear[i] = wr_clear_i[wait_idx_q[i]] || wr_cleared_i[wait_idx_q[i]];
  end

  assign alloc_has_prev = |id_match;
  assign alloc_prev     = encode(id_match);
  assign alloc_blocks   = aw_valid_i && !alloc_fake_i && (aw_line_i == alloc_line_i);

  // reads of one ID behind one write
  // The write clears for all of them at once, and the round-robin pick would then issue them in
  // any order. Each such read is linked to the youngest older one of its ID that waits for the
  // same write, found through a tail bit, and is held until that read has been issued.
  for (genvar i = 0; i < Entries; i++) begin : g_wait_match
    assign wait_match[i] = valid_q[i] && wait_q[i] && wait_tail_q[i] && id_same[i]
        && (wait_idx_q[i] == alloc_wait_idx_i);
  end

  assign alloc_ahead     = alloc_wait_i && (wait_match != '0);
  assign alloc_ahead_idx = encode(wait_match);

  // buffer request
  logic [Entries-1:0] late_ready;
  logic [Entries-1:0] late_soon;
  logic [Entries-1:0] late_req;
  logic [Entries-1:0] issue_onehot;
  logic               issue_take;
  logic               issue_taken;
  logic    [IdxW-1:0] issue_taken_idx;
  logic               issue_new;
  logic               issue_fire;
  logic [     IdxW:0] order_count;

  // The link is released from a register a cycle after the read ahead is taken, which keeps
  // the compare off the pick.
  // A read whose write clears in this cycle already holds new reads back, because one of its ID
  // and line that needs no write may be accepted now and would otherwise be issued ahead of it.
  for (genvar i = 0; i < Entries; i++) begin : g_late_req
    assign late_ready[i] = valid_q[i] && late_q[i] && !issued_q[i] && !wait_q[i];
    assign late_soon[i] = valid_q[i] && late_q[i] && !issued_q[i] && (!wait_q[i] || wait_clear[i]);
    assign late_req[i] = late_ready[i] && !ahead_q[i];
    assign ahead_done[i] = issue_taken && (issue_taken_idx == ahead_idx_q[i]);
  end

  jg_host_trk_issue #(
      .Entries  (Entries),
      .LineAddrW(LineAddrW),
      .rd_req_t (rd_req_t)
  ) u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_fake_i(alloc_fake_i),
      .alloc_wait_i(alloc_wait_i),
      .alloc_line_i(alloc_line_i),
      .free_idx_i(free_idx_q),
      .park_i(park_i),
      .late_pending_i(late_soon != '0),
      .late_req_i(late_req),
      .line_i(line_q),
      .take_o(issue_take),
      .new_o(issue_new),
      .fire_o(issue_fire),
      .onehot_o(issue_onehot),
      .order_count_o(order_count),
      .taken_o(issue_taken),
      .taken_idx_o(issue_taken_idx),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o(rd_req_o)
  );

  assign rd_rsp_ready_o = 1'b1;

  // R scheduling
  // Only SLVERR reads have more than one beat, so a burst always sends zero data.
  logic     [    Entries-1:0] send_req;
  logic     [    Entries-1:0] send_req_next;
  logic                       send_valid;
  logic     [    Entries-1:0] send_gnt;
  logic     [    Entries-1:0] send_cand;
  logic     [ PickGroups-1:0] send_group;
  logic     [   PickPosW-1:0] cand_pos        [PickGroups];
  logic     [    Entries-1:0] last_gnt;
  logic                       burst_end;
  logic     [       IdxW-1:0] send_pick;
  logic                       burst_q;
  logic     [       IdxW-1:0] burst_idx_q;
  logic     [            7:0] burst_len_q;
  logic     [            7:0] beat_q;
  logic     [       IdxW-1:0] send_idx;
  logic     [    Entries-1:0] send_onehot;
  logic     [    HostIdW-1:0] send_id;
  logic     [            7:0] pick_len;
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
  logic                       bypass_ok;
  logic     [       IdxW-1:0] rsp_idx;

  assign rsp_idx = rd_rsp_i.slot[IdxW-1:0];

  for (genvar i = 0; i < Entries; i++) begin : g_send_req
    assign send_req[i] = valid_q[i] && !has_prev_q[i] && (fake_q[i] || responded_q[i]);
  end

  jg_host_trk_pick #(
      .N(Entries),
      .GroupSize(PickSize)
  ) u_send_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_next_i(send_req_next),
      .advance_i(send_fire && !burst_q),
      .valid_o(send_valid),
      .gnt_o(send_gnt),
      .idx_o(send_pick),
      .cand_o(send_cand),
      .group_o(send_group)
  );

  // beats in flight through the slot read are counted against the beat queue
  assign send_room = (beat_count + QueueCountW'(stage1_valid_q) + QueueCountW'(stage2_valid_q))
      < QueueCountW'(BeatDepth);
  assign burst_end = beat_q == burst_len_q;
  assign send_idx = burst_q ? burst_idx_q : send_pick;
  assign send_last = burst_q ? burst_end : ((send_gnt & single_q) != '0);
  assign send_zero = burst_q || ((send_gnt & (fake_q | err_q)) != '0);
  assign send_fire = send_room && (burst_q || send_valid);

  // The ID and length are selected by the one-hot grant, whose bits each drive a few loads. The
  // encoded index would drive the fields of every entry.
  for (genvar i = 0; i < Entries; i++) begin : g_send_onehot
    assign send_onehot[i] = burst_q ? (burst_idx_q == IdxW'(i)) : send_gnt[i];
  end

  always_comb begin
    send_id  = '0;
    pick_len = '0;
    for (int i = 0; i < Entries; i++) begin
      send_id  = send_id | (send_onehot[i] ? id_q[i] : '0);
      pick_len = pick_len | (send_gnt[i] ? len_q[i] : '0);
    end
  end

  // position of each group candidate
  always_comb begin
    for (int g = 0; g < PickGroups; g++) begin
      cand_pos[g] = '0;
      for (int p = 0; p < PickSize; p++) begin
        if (send_cand[g*PickSize+p]) begin
          cand_pos[g] = cand_pos[g] | PickPosW'(p);
        end
      end
    end
  end

  // a response that is next in its ID order skips the slot when nothing is ahead of it
  assign bypass_ok = !stage1_valid_q && !stage2_valid_q && !burst_q
      && ((beat_count + QueueCountW'(send_fire)) < QueueCountW'(BeatDepth));
  assign bypass = rd_rsp_valid_i && !has_prev_q[rsp_idx] && bypass_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q        <= 1'b0;
      burst_idx_q    <= '0;
      burst_len_q    <= '0;
      beat_q         <= '0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      if (send_fire && !burst_q) begin
        burst_idx_q <= send_pick;
        burst_len_q <= pick_len;
      end
      if (send_fire) begin
        burst_q <= !send_last;
        beat_q  <= send_last ? 8'd0 : beat_q + 8'd1;
      end
      stage1_valid_q <= send_fire;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_fire) begin
      stage1_q.id   <= send_id;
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
  // The bypass terms of each entry test the flags of the entry itself, or of the one it waits
  // for, rather than those picked by the response slot. The response arrives late in the cycle,
  // and the send pick of the next cycle depends on these terms.
  for (genvar i = 0; i < Entries; i++) begin : g_done
    assign last_gnt[i] = send_fire && send_onehot[i] && (burst_q ? burst_end : single_q[i]);
    assign done_onehot[i] = last_gnt[i] || (rsp_onehot[i] && !has_prev_q[i] && bypass_ok);
  end

  assign alloc_prev_done = (id_match & done_onehot) != '0;

  // reads next in their ID order
  // An entry leads once every older read of its ID has its buffer response or needs none. The
  // response of a leading entry passes the lead on at once. Otherwise the lead passes when the
  // entry ahead sends its last beat, which is later only where one ID is answered out of order.
  // Leading entries that still wait for the buffer are marked on rd_head_o.
  assign rsp_lead = lead_q[rsp_idx];
  assign alloc_lead = !alloc_has_prev
      || ((id_match & lead_q & (responded_q | fake_q | rsp_onehot)) != '0);
  assign rd_head_o = head_q;

  // entry update
  // The send pick is made a cycle ahead, so each entry also gives whether it can send next cycle.
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic [PickGroupW-1:0] prev_group;
    logic [  PickPosW-1:0] prev_pos;
    logic prev_sent;
    logic prev_done;
    logic aw_hit;
    logic fake_next;
    logic has_prev_next;
    logic responded_next;
    logic lead_pass;
    logic lead_set;

    assign fake_next = alloc_onehot[i] ? alloc_fake_i : fake_q[i];
    assign has_prev_next = alloc_onehot[i] ? alloc_has_prev
        : (has_prev_q[i] && !prev_done && !recheck_q[i]);
    assign responded_next = !alloc_onehot[i] && (responded_q[i] || rsp_onehot[i]);
    assign send_req_next[i] = valid_d[i] && !has_prev_next && (fake_next || responded_next);

    // The entry ahead is compared with the candidate of its group, which is held in flops, so
    // only the group grant arrives late. A compare with the sent index would put the whole pick
    // in series.
    assign prev_group = PickGroupW'(prev_q[i] >> PickPosW);
    assign prev_pos = PickPosW'(prev_q[i]);
    assign prev_sent = send_fire && (burst_q ? (burst_end && (burst_idx_q == prev_q[i]))
        : (prev_single_q[i] && send_group[prev_group] && (cand_pos[prev_group] == prev_pos)));
    assign prev_done = prev_sent
        || (rd_rsp_valid_i && (rsp_idx == prev_q[i]) && !has_prev_q[prev_q[i]] && bypass_ok);
    assign lead_pass = rd_rsp_valid_i && (rsp_idx == prev_q[i]) && rsp_lead;
    assign lead_set = prev_done || recheck_q[i] || lead_pass;

    // A lead that comes from the send of the entry ahead reaches the mark one cycle late, which
    // keeps the send pick out of the mark's input.
    assign head_d[i] = alloc_onehot[i] ? (alloc_lead && !alloc_fake_i)
        : (valid_q[i] && !fake_q[i] && !responded_q[i] && !rsp_onehot[i]
           && (lead_q[i] || lead_pass));

    assign aw_hit = aw_valid_i && valid_q[i] && !fake_q[i] && !responded_q[i] && !rsp_onehot[i]
        && !blocks_q[i] && (line_q[i] == aw_line_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fake_q[i]        <= 1'b0;
        single_q[i]      <= 1'b0;
        prev_single_q[i] <= 1'b0;
        issued_q[i]      <= 1'b0;
        responded_q[i]   <= 1'b0;
        err_q[i]         <= 1'b0;
        id_tail_q[i]     <= 1'b0;
        has_prev_q[i]    <= 1'b0;
        recheck_q[i]     <= 1'b0;
        wait_q[i]        <= 1'b0;
        late_q[i]        <= 1'b0;
        wait_tail_q[i]   <= 1'b0;
        ahead_q[i]       <= 1'b0;
        blocks_q[i]      <= 1'b0;
        lead_q[i]        <= 1'b0;
        prev_q[i]        <= '0;
        wait_idx_q[i]    <= '0;
        ahead_idx_q[i]   <= '0;
        blocks_idx_q[i]  <= '0;
      end else if (alloc_onehot[i]) begin
        fake_q[i]        <= alloc_fake_i;
        single_q[i]      <= alloc_len_i == 8'd0;
        prev_single_q[i] <= (id_match & single_q) != '0;
        issued_q[i]      <= issue_fire && issue_new;
        responded_q[i]   <= 1'b0;
        err_q[i]         <= 1'b0;
        id_tail_q[i]     <= 1'b1;
        has_prev_q[i]    <= alloc_has_prev;
        recheck_q[i]     <= alloc_has_prev && alloc_prev_done;
        wait_q[i]        <= alloc_wait_i;
        late_q[i]        <= alloc_wait_i && !alloc_fake_i;
        wait_tail_q[i]   <= alloc_wait_i;
        ahead_q[i]       <= alloc_ahead;
        blocks_q[i]      <= alloc_blocks;
        lead_q[i]        <= alloc_lead;
        prev_q[i]        <= alloc_prev;
        wait_idx_q[i]    <= alloc_wait_idx_i;
        ahead_idx_q[i]   <= alloc_ahead_idx;
        blocks_idx_q[i]  <= aw_slot_i;
      end else begin
        recheck_q[i] <= 1'b0;
        if (id_match[i] && alloc_valid_i) begin
          id_tail_q[i] <= 1'b0;
        end
        if (prev_done || recheck_q[i]) begin
          has_prev_q[i] <= 1'b0;
        end
        if (lead_set) begin
          lead_q[i] <= 1'b1;
        end
        if (wait_clear[i]) begin
          wait_q[i] <= 1'b0;
        end
        if (alloc_ahead && wait_match[i]) begin
          wait_tail_q[i] <= 1'b0;
        end
        if (ahead_done[i]) begin
          ahead_q[i] <= 1'b0;
        end
        if (issue_take && issue_onehot[i]) begin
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

  // An entry that completes now is taken next, which keeps the streaming rate up. Otherwise the
  // lowest entry free now is taken. Both searches run on flops, with and without the entry that
  // a read takes in this cycle, and the allocation only picks between them.
  logic [Entries-1:0] skip_next;
  logic [   IdxW-1:0] free_first;
  logic [   IdxW-1:0] free_second;

  always_comb begin
    skip_next = '0;
    skip_next[free_idx_q] = 1'b1;
    free_first = '0;
    free_second = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_first = IdxW'(i);
      end
      if (!valid_q[i] && !skip_next[i]) begin
        free_second = IdxW'(i);
      end
    end
    free_idx_d = alloc_valid_i ? free_second : free_first;
    if (bypass) begin
      free_idx_d = rsp_idx;
    end
    if (send_fire && send_last) begin
      free_idx_d = send_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      used_q     <= '0;
      free_idx_q <= '0;
      head_q     <= '0;
    end else begin
      valid_q    <= valid_d;
      used_q     <= used_d;
      free_idx_q <= free_idx_d;
      head_q     <= head_d;
    end
  end

  // the oldest write behind a pending read may not issue
  logic [Entries-1:0] blocking;
  for (genvar i = 0; i < Entries; i++) begin : g_blocking
    assign blocking[i] = valid_q[i] && blocks_q[i] && !responded_q[i]
        && (blocks_idx_q[i] == wr_issue_idx_i);
  end
  assign wr_issue_blocked_o = |blocking;

  // drain state for maintenance
  // Every read left is waiting for a write, or has its data and waits behind such a read of its
  // ID. Nothing can then send or issue, so the state holds into the next cycle unless a write
  // clears now.
  logic [Entries-1:0] parked;
  for (genvar i = 0; i < Entries; i++) begin : g_parked
    assign parked[i] = !valid_q[i] || (wait_q[i] && !wait_clear[i])
        || (has_prev_q[i] && !recheck_q[i] && (fake_q[i] || responded_q[i]));
  end

  assign quiet_o = (parked == '1) && !alloc_valid_i && !stage1_valid_q && !stage2_valid_q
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
  a_beat_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_ready);
  a_bypass_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> done_onehot[rsp_idx] == (bypass || (send_fire && send_last
        && (send_idx == rsp_idx))));
  a_bypass_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass |-> !stage2_valid_q);
  a_send_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (send_valid == (send_req != '0)) && ((send_gnt & ~send_req) == '0));
  a_send_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_fire |-> valid_q[send_idx] && !has_prev_q[send_idx]);
  a_issue_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_take |-> (issue_onehot & valid_q & ~fake_q & ~wait_q & ~issued_q) != '0);
  a_order_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count <= used_q);
  a_burst_fake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_q |-> fake_q[burst_idx_q]);
  a_send_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_fire |-> send_last == ((burst_q ? beat_q : 8'd0) == len_q[send_idx]));
  a_recheck_prev :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recheck_q != '0 |-> $onehot(recheck_q));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_rvalid_o && !s_rready_i |=> s_rvalid_o && $stable(
      {s_rid_o, s_rdata_o, s_rresp_o, s_rlast_o}
  ));
  for (genvar i = 0; i < Entries; i++) begin : g_assert_entry
    a_head_lead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q[i] |-> valid_q[i] && lead_q[i] && !fake_q[i] && !responded_q[i]);
    a_lead_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[i] && lead_q[i] && !fake_q[i] && !responded_q[i] && !rsp_onehot[i]
        |=> head_q[i]);
    a_lead_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[i] && !has_prev_q[i] |-> lead_q[i]);
    a_lead_prev :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[i] && has_prev_q[i] && !recheck_q[i] && lead_q[i]
        |-> lead_q[prev_q[i]] && (responded_q[prev_q[i]] || fake_q[prev_q[i]]));
    a_tail_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[i] && id_tail_q[i] |-> $countones(
        valid_q & id_tail_q & id_match_all(id_q[i])
    ) == 1);
  end

  // reads of one ID and line reach the buffer in AR order
  logic [  Entries-1:0] older_q     [Entries];
  logic [     IdxW-1:0] fire_idx;
  logic [  HostIdW-1:0] fire_id;
  logic [LineAddrW-1:0] fire_line;
  logic [  Entries-1:0] fire_older;
  logic                 fire_passes;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        if (alloc_onehot[i]) begin
          older_q[i][j] <= valid_q[j];
        end else if (alloc_onehot[j]) begin
          older_q[i][j] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    fire_idx    = issue_take ? encode(issue_onehot) : free_idx_q;
    fire_id     = issue_take ? id_q[fire_idx] : alloc_id_i;
    fire_line   = issue_take ? line_q[fire_idx] : alloc_line_i;
    fire_older  = issue_take ? older_q[fire_idx] : valid_q;
    fire_passes = 1'b0;
    for (int j = 0; j < Entries; j++) begin
      if (fire_older[j] && valid_q[j] && !fake_q[j] && !issued_q[j] && (id_q[j] == fire_id)
          && (line_q[j] == fire_line)) begin
        fire_passes = 1'b1;
      end
    end
  end

  a_issue_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_fire |-> !fire_passes);
  a_ahead_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_ahead |-> $onehot(wait_match));

  function automatic logic [Entries-1:0] id_match_all(logic [HostIdW-1:0] id);
    logic [Entries-1:0] hit;
    for (int k = 0; k < Entries; k++) begin
      hit[k] = id_q[k] == id;
    end
    return hit;
  endfunction

  // tracker cover points
  cp_same_id_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && alloc_has_prev);
  cp_same_id_tail_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && alloc_has_prev && alloc_prev_done);
  cp_read_behind_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && !alloc_fake_i && alloc_wait_i);
  cp_chain_behind_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && alloc_has_prev && valid_q[alloc_prev] && wait_q[alloc_prev]);
  cp_same_cycle_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && alloc_blocks);
  cp_write_blocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_issue_blocked_o);
  cp_half_busy_r_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (used_q >= (IdxW + 1)'(Entries / 2)) && s_rvalid_o && !s_rready_i);
  cp_bypass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bypass);
  cp_same_id_behind_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && alloc_ahead);
  cp_ahead_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (late_ready & ahead_q) != '0);
  cp_read_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) park_i && ((valid_q & wait_q) != '0));
`endif

endmodule
