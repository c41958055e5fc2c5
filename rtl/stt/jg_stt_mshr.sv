module jg_stt_mshr #(
    parameter int unsigned NumMshr = 10,
    parameter int unsigned ParkDepth = 16,
    parameter int unsigned LineW = 25,
    parameter int unsigned SetW = 9,
    parameter int unsigned Ways = 4,
    parameter type park_t = logic,
    localparam int unsigned MshrW = $clog2(NumMshr),
    localparam int unsigned ParkW = $clog2(ParkDepth),
    localparam int unsigned WayW = $clog2(Ways)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // lookup of the line in stage 3
    input  logic  [  LineW-1:0] lookup_line_i,
    output logic                match_o,
    output logic  [  MshrW-1:0] match_idx_o,
    // allocation of a new miss
    input  logic                alloc_i,
    input  logic  [  LineW-1:0] alloc_line_i,
    output logic  [  MshrW-1:0] alloc_idx_o,
    output logic  [    MshrW:0] free_count_o,
    // parking a request behind its miss
    input  logic                park_i,
    input  logic  [  MshrW-1:0] park_idx_i,
    input  park_t               park_data_i,
    output logic  [    ParkW:0] park_free_o,
    // replay of parked requests once the line is in
    output logic                replay_valid_o,
    output logic  [  MshrW-1:0] replay_idx_o,
    output park_t               replay_data_o,
    output logic                replay_failed_o,
    output logic  [  LineW-1:0] replay_line_o,
    input  logic                replay_pop_i,
    input  logic                replay_done_i,
    input  logic  [  MshrW-1:0] replay_done_idx_i,
    output logic                replay_last_o,
    output logic                replay_none_o,
    // fill result
    input  logic                fill_i,
    input  logic  [  MshrW-1:0] fill_idx_i,
    input  logic                fill_failed_i,
    input  logic  [   WayW-1:0] fill_way_i,
    input  logic  [  MshrW-1:0] install_idx_i,
    output logic  [  LineW-1:0] install_line_o,
    // ways held by lines that still have requests to replay
    input  logic  [   SetW-1:0] pin_set_i,
    output logic  [   Ways-1:0] pin_ways_o,
    output logic  [NumMshr-1:0] active_o
);

  // A park takes effect a cycle after stage 3, off its path. The MSHR it names is active by then,
  // and a replay that frees an MSHR in that cycle sees the park.
  logic              park_pend_valid;
  logic  [MshrW-1:0] park_pend_idx;
  park_t             park_pend_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_pend_valid <= 1'b0;
    end else begin
      park_pend_valid <= park_i;
    end
  end

  always_ff @(posedge clk_i) begin
    park_pend_idx  <= park_idx_i;
    park_pend_data <= park_data_i;
  end

  logic  [  NumMshr-1:0] active_q;
  logic  [  NumMshr-1:0] filled_q;
  logic  [  NumMshr-1:0] failed_q;
  logic  [    LineW-1:0] line_q          [  NumMshr];
  logic  [     WayW-1:0] way_q           [  NumMshr];
  logic  [      ParkW:0] pending_q       [  NumMshr];
  logic  [      ParkW:0] len_q           [  NumMshr];
  logic  [    ParkW-1:0] head_q          [  NumMshr];
  logic  [    ParkW-1:0] tail_q          [  NumMshr];

  park_t                 park_q          [ParkDepth];
  logic  [    ParkW-1:0] next_q          [ParkDepth];
  logic  [ParkDepth-1:0] park_used_q;
  logic  [    ParkW-1:0] park_slot;
  logic                  park_slot_valid;

  // line compare over every MSHR in parallel
  always_comb begin
    match_o     = 1'b0;
    match_idx_o = '0;
    for (int m = NumMshr - 1; m >= 0; m--) begin
      if (active_q[m] && (line_q[m] == lookup_line_i)) begin
        match_o     = 1'b1;
        match_idx_o = MshrW'(m);
      end
    end
  end

  logic alloc_idx_valid;

  always_comb begin
    alloc_idx_o     = '0;
    alloc_idx_valid = 1'b0;
    free_count_o    = '0;
    for (int m = NumMshr - 1; m >= 0; m--) begin
      if (!active_q[m]) begin
        alloc_idx_o     = MshrW'(m);
        alloc_idx_valid = 1'b1;
      end
    end
    for (int m = 0; m < NumMshr; m++) begin
      free_count_o += (MshrW + 1)'(!active_q[m]);
    end
  end

  always_comb begin
    park_slot       = '0;
    park_slot_valid = 1'b0;
    park_free_o     = '0;
    for (int e = ParkDepth - 1; e >= 0; e--) begin
      if (!park_used_q[e]) begin
        park_slot       = ParkW'(e);
        park_slot_valid = 1'b1;
      end
    end
    for (int e = 0; e < ParkDepth; e++) begin
      park_free_o += (ParkW + 1)'(!park_used_q[e]);
    end
  end

  // replay pick: lowest filled MSHR with parked requests
  always_comb begin
    replay_valid_o = 1'b0;
    replay_idx_o   = '0;
    for (int m = NumMshr - 1; m >= 0; m--) begin
      if (active_q[m] && filled_q[m] && (len_q[m] != '0)) begin
        replay_valid_o = 1'b1;
        replay_idx_o   = MshrW'(m);
      end
    end
  end

  // table reads by index, as muxes over the entries that exist
  logic [ParkW-1:0] replay_head;
  logic [  ParkW:0] park_len;
  logic [ParkW-1:0] park_tail;

  always_comb begin
    replay_head     = '0;
    replay_failed_o = 1'b0;
    replay_line_o   = '0;
    install_line_o  = '0;
    park_len        = '0;
    park_tail       = '0;
    for (int m = 0; m < NumMshr; m++) begin
      if (replay_idx_o == MshrW'(m)) begin
        replay_head     = head_q[m];
        replay_failed_o = failed_q[m];
        replay_line_o   = line_q[m];
      end
      if (install_idx_i == MshrW'(m)) begin
        install_line_o = line_q[m];
      end
      if (park_pend_idx == MshrW'(m)) begin
        park_len  = len_q[m];
        park_tail = tail_q[m];
      end
    end
  end

  assign replay_data_o = park_q[replay_head];

  always_comb begin
    pin_ways_o = '0;
    for (int m = 0; m < NumMshr; m++) begin
      if (active_q[m] && filled_q[m] && (line_q[m][SetW-1:0] == pin_set_i)) begin
        pin_ways_o[way_q[m]] = 1'b1;
      end
    end
  end

  assign active_o = active_q;

  // the replay in stage 3 is the last of its list unless a park lands beside it, and a fill in
  // stage 3 has nothing to replay only if no park lands either
  always_comb begin
    replay_last_o = 1'b0;
    replay_none_o = 1'b0;
    for (int m = 0; m < NumMshr; m++) begin
      if (replay_done_idx_i == MshrW'(m)) begin
        replay_last_o = (pending_q[m] == (ParkW + 1)'(1)) &&
                        !(park_pend_valid && (park_pend_idx == MshrW'(m)));
        replay_none_o = (pending_q[m] == '0) && !(park_pend_valid && (park_pend_idx == MshrW'(m)));
      end
    end
  end

  // table and lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      filled_q    <= '0;
      failed_q    <= '0;
      park_used_q <= '0;
      for (int m = 0; m < NumMshr; m++) begin
        line_q[m]    <= '0;
        way_q[m]     <= '0;
        pending_q[m] <= '0;
        len_q[m]     <= '0;
        head_q[m]    <= '0;
        tail_q[m]    <= '0;
      end
    end else begin
      // The free entry takes the line of every stage 3 op, so the write needs no decision. An
      // entry's line is read only while it is active.
      if (alloc_idx_valid) begin
        line_q[alloc_idx_o] <= alloc_line_i;
      end
      if (alloc_i) begin
        active_q[alloc_idx_o] <= 1'b1;
        filled_q[alloc_idx_o] <= 1'b0;
        failed_q[alloc_idx_o] <= 1'b0;
      end

      if (fill_i) begin
        filled_q[fill_idx_i] <= 1'b1;
        failed_q[fill_idx_i] <= fill_failed_i;
        way_q[fill_idx_i]    <= fill_way_i;
      end

      for (int m = 0; m < NumMshr; m++) begin
        logic park_here;
        logic pop_here;
        logic done_here;
        park_here = park_pend_valid && (park_pend_idx == MshrW'(m));
        pop_here  = replay_pop_i && (replay_idx_o == MshrW'(m));
        done_here = replay_done_i && (replay_done_idx_i == MshrW'(m));

        pending_q[m] <= pending_q[m] + (ParkW + 1)'(park_here) - (ParkW + 1)'(done_here);
        len_q[m]     <= len_q[m] + (ParkW + 1)'(park_here) - (ParkW + 1)'(pop_here);

        if (pop_here && (len_q[m] != (ParkW + 1)'(1))) begin
          head_q[m] <= next_q[head_q[m]];
        end
        if (park_here) begin
          tail_q[m] <= park_slot;
          if ((len_q[m] == '0) || (pop_here && (len_q[m] == (ParkW + 1)'(1)))) begin
            head_q[m] <= park_slot;
          end
        end

        // the last replay leaves the pipeline, so later requests to the line go straight in
        if (done_here && !park_here && (pending_q[m] == (ParkW + 1)'(1)) && filled_q[m]) begin
          active_q[m] <= 1'b0;
        end

        // a refill has no requests parked, so its fill ends it
        if (fill_i && (fill_idx_i == MshrW'(m)) && !park_here && (pending_q[m] == '0)) begin
          active_q[m] <= 1'b0;
        end
      end

      if (replay_pop_i) begin
        park_used_q[replay_head] <= 1'b0;
      end
      if (park_pend_valid) begin
        park_used_q[park_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_pend_valid) begin
      park_q[park_slot] <= park_pend_data;
      if (!((park_len == '0) ||
            (replay_pop_i && (replay_idx_o == park_pend_idx) && (park_len == (ParkW + 1)'(1))))) begin
        next_q[park_tail] <= park_slot;
      end
    end
  end

`ifndef SYNTHESIS
  a_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_pend_valid |-> park_slot_valid);
  a_park_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_pend_valid |-> active_q[park_pend_idx]);
  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !active_q[alloc_idx_o]);
  a_fill_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_i |-> active_q[fill_idx_i] && !filled_q[fill_idx_i]);
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_pop_i |-> replay_valid_o);
  a_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    replay_done_i |-> pending_q[replay_done_idx_i] != '0);
  a_one_line_per_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !match_o);

  // cover points
  cp_misses_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      active_q & ~filled_q
  ) >= (NumMshr - 2));
`endif

endmodule
