module jg_host_trk_wr
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type wr_req_t = jg_wr_req_t,
    parameter type wr_rsp_t = jg_wr_rsp_t,
    localparam int unsigned Entries = Cfg.WrOutstanding,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned LineAddrW = GranuleW + LineIdxW
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_i,
    // new write from the address stage
    input  logic                    alloc_valid_i,
    input  logic    [  HostIdW-1:0] alloc_id_i,
    input  logic    [LineAddrW-1:0] alloc_line_i,
    input  logic    [          7:0] alloc_len_i,
    input  logic                    alloc_fake_i,
    output logic    [     IdxW-1:0] alloc_slot_o,
    output logic                    room_o,
    // hazard query of a new read
    input  logic                    ar_fire_i,
    input  logic    [LineAddrW-1:0] ar_fire_line_i,
    input  logic                    ar_valid_i,
    output logic                    ar_wait_o,
    output logic    [     IdxW-1:0] ar_wait_idx_o,
    output logic    [     IdxW-1:0] issue_idx_o,
    input  logic                    issue_blocked_i,
    output logic    [  Entries-1:0] clear_o,
    output logic    [  Entries-1:0] cleared_o,
    // W and B channels
    input  logic                    s_wvalid_i,
    output logic                    s_wready_o,
    input  logic    [    DataW-1:0] s_wdata_i,
    input  logic    [    StrbW-1:0] s_wstrb_i,
    input  logic                    s_wlast_i,
    output logic                    s_bvalid_o,
    input  logic                    s_bready_i,
    output logic    [  HostIdW-1:0] s_bid_o,
    output logic    [          1:0] s_bresp_o,
    // granule buffer
    output logic                    wr_req_valid_o,
    input  logic                    wr_req_ready_i,
    output wr_req_t                 wr_req_o,
    input  logic                    wr_rsp_valid_i,
    input  wr_rsp_t                 wr_rsp_i,
    output logic                    idle_o
);

  localparam int unsigned DataDepth = 4;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef struct packed {
    logic     last;
    jg_strb_t strb;
    jg_data_t data;
  } wbeat_t;

  function automatic logic [IdxW-1:0] next_ptr(logic [IdxW-1:0] ptr);
    return (ptr == IdxW'(Entries - 1)) ? '0 : ptr + 1'b1;
  endfunction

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

  // queue state, oldest at head, next to issue at issue_q, newest before tail_q
  logic [  Entries-1:0] valid_q;
  logic [  Entries-1:0] fake_q;
  logic [  Entries-1:0] issued_q;
  logic [  Entries-1:0] responded_q;
  logic [  Entries-1:0] err_q;
  logic [  Entries-1:0] line_tail_q;
  logic [  Entries-1:0] has_prev_q;
  logic [  Entries-1:0] cleared_q;
  logic [     IdxW-1:0] prev_q      [Entries];
  logic [  HostIdW-1:0] id_q        [Entries];
  logic [LineAddrW-1:0] line_q      [Entries];
  logic [          7:0] len_q       [Entries];
  logic [     IdxW-1:0] head_q;
  logic [     IdxW-1:0] issue_q;
  logic [     IdxW-1:0] tail_q;
  logic [       IdxW:0] used_q;
  logic [          7:0] drain_q;

  logic [  Entries-1:0] rsp_onehot;
  logic [  Entries-1:0] line_hit;
  logic [  Entries-1:0] ar_hit_d;
  logic [  Entries-1:0] ar_hit_q;
  logic                 ar_wait_q;
  logic [  Entries-1:0] aw_hit;
  logic [  Entries-1:0] clear;

  assign room_o       = (used_q + (IdxW + 1)'(alloc_valid_i)) < (IdxW + 1)'(Entries);
  assign alloc_slot_o = tail_q;
  assign issue_idx_o  = issue_q;
  assign clear_o      = clear;
  assign cleared_o    = cleared_q;

  // Responses to one line may return in any order, so a write counts as cleared only once it
  // and every older write to its line have been answered. A read that links to a write
  // clearing in the same cycle drops the wait on cleared_o in the next cycle.
  for (genvar i = 0; i < Entries; i++) begin : g_match
    assign rsp_onehot[i] = wr_rsp_valid_i && (wr_rsp_i.slot == WrSlotW'(i));
    assign clear[i]      = valid_q[i] && !fake_q[i] && !cleared_q[i] && !has_prev_q[i]
        && (responded_q[i] || rsp_onehot[i]);
    assign line_hit[i] = valid_q[i] && !fake_q[i] && (line_q[i] == alloc_line_i);
    assign aw_hit[i]     = alloc_valid_i && !alloc_fake_i && line_hit[i] && line_tail_q[i]
        && !cleared_q[i] && !clear[i];
    assign ar_hit_d[i]   = (alloc_valid_i && (tail_q == IdxW'(i)))
        ? (!alloc_fake_i && (alloc_line_i == ar_fire_line_i))
        : (valid_q[i] && !fake_q[i] && (line_q[i] == ar_fire_line_i) && line_tail_q[i]
            && !(alloc_valid_i && !alloc_fake_i && line_hit[i]) && !cleared_q[i] && !clear[i]);
  end

  // The hazard of a read is found in the cycle of its AR handshake, against each entry as it
  // will stand in the allocation cycle, so the wait that gates its buffer issue comes from flops.
  // An entry freed now needs no term, because only a cleared or malformed write is freed.
  always_ff @(posedge clk_i) begin
    if (ar_fire_i) begin
      ar_hit_q  <= ar_hit_d;
      ar_wait_q <= ar_hit_d != '0;
    end
  end

  assign ar_wait_o     = ar_valid_i && ar_wait_q;
  assign ar_wait_idx_o = encode(ar_hit_q);

  // write data queue
  wbeat_t wbeat_in;
  wbeat_t wbeat;
  logic wbeat_valid;
  logic wbeat_pop;
  logic wbeat_push_ready;
  logic [$clog2(DataDepth+1)-1:0] wbeat_count;

  assign wbeat_in.last = s_wlast_i;
  assign wbeat_in.strb = s_wstrb_i;
  assign wbeat_in.data = s_wdata_i;
  assign s_wready_o    = run_i && wbeat_push_ready;

  jg_fifo #(
      .T(wbeat_t),
      .Depth(DataDepth)
  ) u_wdata (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(s_wvalid_i && s_wready_o),
      .push_ready_o(wbeat_push_ready),
      .push_data_i(wbeat_in),
      .pop_valid_o(wbeat_valid),
      .pop_ready_i(wbeat_pop),
      .pop_data_o(wbeat),
      .count_o(wbeat_count)
  );

  // issue in AW order
  logic    head_pending;
  logic    req_free;
  logic    issue_fire;
  logic    drain_fire;
  logic    drain_last;
  logic    wr_req_valid_q;
  wr_req_t wr_req_q;
  logic [WrSlotW-1:0] issue_slot;

  always_comb begin
    issue_slot           = '0;
    issue_slot[IdxW-1:0] = issue_q;
  end

  assign head_pending = valid_q[issue_q] && !issued_q[issue_q];
  assign req_free = !wr_req_valid_q || wr_req_ready_i;
  assign issue_fire   = head_pending && !fake_q[issue_q] && wbeat_valid && !issue_blocked_i
      && req_free;
  assign drain_fire = head_pending && fake_q[issue_q] && wbeat_valid;
  assign drain_last = drain_q == len_q[issue_q];
  assign wbeat_pop = issue_fire || drain_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_valid_q <= 1'b0;
    end else if (req_free) begin
      wr_req_valid_q <= issue_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      wr_req_q.slot    <= issue_slot;
      wr_req_q.granule <= line_q[issue_q][LineAddrW-1:LineIdxW];
      wr_req_q.line    <= line_q[issue_q][LineIdxW-1:0];
      wr_req_q.strb    <= wbeat.strb;
      wr_req_q.data    <= wbeat.data;
    end
  end

  assign wr_req_valid_o = wr_req_valid_q;
  assign wr_req_o       = wr_req_q;

  // B in AW order
  logic               b_valid_q;
  logic [HostIdW-1:0] b_id_q;
  logic [        1:0] b_resp_q;
  logic               b_load;

  assign b_load = valid_q[head_q] && responded_q[head_q] && (fake_q[head_q] || cleared_q[head_q])
      && (!b_valid_q || s_bready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || s_bready_i) begin
      b_valid_q <= b_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      b_id_q   <= id_q[head_q];
      b_resp_q <= err_q[head_q] ? RespSlverr : RespOkay;
    end
  end

  assign s_bvalid_o = b_valid_q;
  assign s_bid_o    = b_id_q;
  assign s_bresp_o  = b_resp_q;

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      issue_q <= '0;
      tail_q  <= '0;
      used_q  <= '0;
      drain_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        tail_q <= next_ptr(tail_q);
      end
      if (issue_fire || (drain_fire && drain_last)) begin
        issue_q <= next_ptr(issue_q);
      end
      if (drain_fire) begin
        drain_q <= drain_last ? 8'd0 : drain_q + 8'd1;
      end
      if (b_load) begin
        head_q <= next_ptr(head_q);
      end
      used_q <= used_q + (IdxW + 1)'(alloc_valid_i) - (IdxW + 1)'(b_load);
    end
  end

  // entry update
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic alloc;
    logic issue_here;
    assign alloc      = alloc_valid_i && (tail_q == IdxW'(i));
    assign issue_here = issue_q == IdxW'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i]     <= 1'b0;
        fake_q[i]      <= 1'b0;
        issued_q[i]    <= 1'b0;
        responded_q[i] <= 1'b0;
        err_q[i]       <= 1'b0;
        line_tail_q[i] <= 1'b0;
        has_prev_q[i]  <= 1'b0;
        cleared_q[i]   <= 1'b0;
        prev_q[i]      <= '0;
      end else if (alloc) begin
        valid_q[i]     <= 1'b1;
        fake_q[i]      <= alloc_fake_i;
        issued_q[i]    <= 1'b0;
        responded_q[i] <= 1'b0;
        err_q[i]       <= 1'b0;
        line_tail_q[i] <= !alloc_fake_i;
        has_prev_q[i]  <= |aw_hit;
        cleared_q[i]   <= 1'b0;
        prev_q[i]      <= encode(aw_hit);
      end else begin
        if (has_prev_q[i] && clear[prev_q[i]]) begin
          has_prev_q[i] <= 1'b0;
        end
        if (clear[i]) begin
          cleared_q[i] <= 1'b1;
        end
        if (alloc_valid_i && !alloc_fake_i && line_hit[i]) begin
          line_tail_q[i] <= 1'b0;
        end
        if (issue_here && issue_fire) begin
          issued_q[i] <= 1'b1;
        end
        if (issue_here && drain_fire && drain_last) begin
          issued_q[i]    <= 1'b1;
          responded_q[i] <= 1'b1;
          err_q[i]       <= 1'b1;
        end
        if (rsp_onehot[i]) begin
          responded_q[i] <= 1'b1;
          err_q[i]       <= wr_rsp_i.err;
        end
        if (b_load && (head_q == IdxW'(i))) begin
          valid_q[i] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc) begin
        id_q[i]   <= alloc_id_i;
        line_q[i] <= alloc_line_i;
        len_q[i]  <= alloc_len_i;
      end
    end
  end

  assign idle_o = !alloc_valid_i && (used_q == '0) && !b_valid_q;

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !valid_q[tail_q]);
  a_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q == ($countones(valid_q)));
  a_rsp_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i |-> valid_q[wr_rsp_i.slot] && issued_q[wr_rsp_i.slot]
      && !fake_q[wr_rsp_i.slot] && !responded_q[wr_rsp_i.slot]);
  a_aw_prev_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(aw_hit));
  a_rsp_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i |-> int'(wr_rsp_i.slot) < Entries);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_bvalid_o && !s_bready_i |=> s_bvalid_o && $stable(
      {s_bid_o, s_bresp_o}
  ));
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbeat_pop |-> wbeat.last == (fake_q[issue_q] ? drain_last : 1'b1));
  a_ar_wait_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_i |-> $onehot0(ar_hit_q));
  a_wdata_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wbeat_count) <= DataDepth);
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[head_q] || (used_q == '0));

  // write queue cover points
  cp_same_line_writes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i && (aw_hit != '0));
  cp_response_before_older :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i && has_prev_q[wr_rsp_i.slot]);
  cp_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wbeat_valid && !head_pending);
  cp_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) used_q == (IdxW + 1)'(Entries));
`endif

endmodule
