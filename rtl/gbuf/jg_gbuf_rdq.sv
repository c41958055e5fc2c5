module jg_gbuf_rdq
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    localparam int unsigned Slots = Cfg.RdOutstanding,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned CountW = $clog2(Slots + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // park a looked-up read
    input  logic                       park_valid_i,
    input  logic         [RdSlotW-1:0] park_slot_i,
    input  jg_gbuf_idx_t               park_entry_i,
    input  jg_line_idx_t               park_line_i,
    input  logic                       park_ready_i,
    input  logic                       park_err_i,
    input  logic                       park_held_i,
    // tracker slots whose reads are next in their ID order
    input  logic         [  Slots-1:0] head_i,
    // entries whose fill lines may be read
    input  logic         [Entries-1:0] show_i,
    input  logic                       wake_show_i,
    // a line was stored, or a fill failed
    input  logic                       wake_valid_i,
    input  jg_gbuf_idx_t               wake_entry_i,
    input  jg_line_idx_t               wake_line_i,
    input  logic                       fail_valid_i,
    input  jg_gbuf_idx_t               fail_entry_i,
    // a waiting read answered from the stored line itself
    output logic                       fwd_valid_o,
    input  logic                       fwd_ready_i,
    output logic         [RdSlotW-1:0] fwd_slot_o,
    // reads ready for the data RAM
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic         [RdSlotW-1:0] out_slot_o,
    output jg_gbuf_idx_t               out_entry_o,
    output jg_line_idx_t               out_line_o,
    output logic                       out_err_o,
    input  logic         [Entries-1:0] issued_vec_i,
    // entry use
    output logic         [Entries-1:0] pending_o,
    output logic                       empty_o
);

  logic         [  Slots-1:0] used_q;
  logic         [  Slots-1:0] ready_q;
  logic         [  Slots-1:0] err_q;
  logic         [  Slots-1:0] held_q;
  jg_gbuf_idx_t [  Slots-1:0] entry_q;
  jg_line_idx_t [  Slots-1:0] line_q;
  logic         [  Slots-1:0] head_q;
  logic         [  Slots-1:0] ready_head;
  logic         [  Slots-1:0] pick_req;
  logic         [  Slots-1:0] pick;
  logic         [RdSlotW-1:0] pick_idx;
  logic                       take;
  logic         [ CountW-1:0] count_q    [Entries];
  logic         [Entries-1:0] park_vec_q;
  logic                       took_q;
  logic         [  Slots-1:0] waiting;
  logic         [  Slots-1:0] waiting_head;
  logic         [  Slots-1:0] fwd_pool;
  logic                       fwd_take;
  logic         [Entries-1:0] fwd_vec_q;

  // The head vector crosses from the tracker and is registered before the pick. A read that is
  // next in its ID order goes first, so the read that the R channel waits for does not queue
  // behind younger reads that an accept makes ready in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else begin
      head_q <= head_i;
    end
  end

  assign ready_head = ready_q & head_q;
  assign pick_req   = (ready_head != '0) ? ready_head : ready_q;

  jg_rr_arb #(
      .N(Slots)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(pick_req),
      .advance_i(take),
      .gnt_o(pick),
      .gnt_idx_o(pick_idx)
  );

  assign out_valid_o = |pick;
  assign take        = out_valid_o && out_ready_i;
  assign out_slot_o  = pick_idx;
  assign out_entry_o = entry_q[pick_idx];
  assign out_line_o  = line_q[pick_idx];
  assign out_err_o   = err_q[pick_idx];
  assign empty_o     = (used_q == '0);

  // One read waiting for the line being stored takes the line from the fill stage in the cycle
  // it is stored, when the issue stage has room. It is the lowest such read that is next in its
  // ID order, or else the lowest one. Other reads of that line are woken.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      waiting[s] = used_q[s] && !ready_q[s] && entry_q[s] == wake_entry_i &&
                   line_q[s] == wake_line_i;
    end
    waiting_head = waiting & head_q;
    fwd_pool = (waiting_head != '0) ? waiting_head : waiting;
    fwd_slot_o = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (fwd_pool[s]) begin
        fwd_slot_o = RdSlotW'(s);
      end
    end
  end

  // a read of a line stored before its block was accepted is held until the accept
  assign fwd_valid_o = wake_valid_i && wake_show_i && !fail_valid_i && (waiting != '0);
  assign fwd_take    = fwd_valid_o && fwd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      ready_q <= '0;
      err_q   <= '0;
      held_q  <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        // A failed fill answers the reads still waiting on it, held ones included. A ready read
        // is of a line that the host wrote or an accepted block stored, which the failure keeps.
        if (used_q[s] && !ready_q[s] && fail_valid_i && entry_q[s] == fail_entry_i) begin
          ready_q[s] <= 1'b1;
          err_q[s]   <= 1'b1;
          held_q[s]  <= 1'b0;
        end else if (used_q[s] && held_q[s] && show_i[entry_q[s]]) begin
          ready_q[s] <= 1'b1;
          held_q[s]  <= 1'b0;
        end else if (wake_valid_i && waiting[s]) begin
          ready_q[s] <= wake_show_i;
          held_q[s]  <= !wake_show_i;
        end
      end
      if (fwd_take) begin
        used_q[fwd_slot_o]  <= 1'b0;
        ready_q[fwd_slot_o] <= 1'b0;
      end
      if (take) begin
        used_q[pick_idx]  <= 1'b0;
        ready_q[pick_idx] <= 1'b0;
      end
      if (park_valid_i) begin
        used_q[park_slot_i]  <= 1'b1;
        ready_q[park_slot_i] <= park_ready_i;
        err_q[park_slot_i]   <= park_err_i;
        held_q[park_slot_i]  <= park_held_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_valid_i) begin
      entry_q[park_slot_i] <= park_entry_i;
      line_q[park_slot_i]  <= park_line_i;
    end
  end

  // Parked reads are counted per entry, so the pin of an entry comes from a few flops. The
  // count follows a park and a take one cycle late. A new read pins its entry through a one-hot
  // register meanwhile, and a taken one through the issue stage's copy of its entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_vec_q <= '0;
      took_q     <= 1'b0;
      fwd_vec_q  <= '0;
      for (int e = 0; e < Entries; e++) begin
        count_q[e] <= '0;
      end
    end else begin
      park_vec_q <= park_valid_i ? (Entries'(1) << park_entry_i) : '0;
      took_q     <= take;
      fwd_vec_q  <= fwd_take ? (Entries'(1) << wake_entry_i) : '0;
      for (int e = 0; e < Entries; e++) begin
        count_q[e] <= count_q[e] + CountW'(park_vec_q[e]) - CountW'(took_q && issued_vec_i[e]) -
                      CountW'(fwd_vec_q[e]);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      pending_o[e] = (count_q[e] != '0) || park_vec_q[e];
    end
  end

`ifndef SYNTHESIS
  a_park_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_valid_i |-> !used_q[park_slot_i]);
  a_pick_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_q & ~used_q) == '0);
  jg_gbuf_idx_t took_entry_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      took_entry_q <= out_entry_o;
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_count
    logic [CountW-1:0] parked;
    always_comb begin
      parked = CountW'(took_q && took_entry_q == jg_gbuf_idx_t'(e)) + CountW'(fwd_vec_q[e]);
      for (int s = 0; s < Slots; s++) begin
        parked = parked + CountW'(used_q[s] && entry_q[s] == jg_gbuf_idx_t'(e));
      end
    end
    a_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q[e] + CountW'(park_vec_q[e]) == parked);
  end
  a_held_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_q & (ready_q | ~used_q)) == '0);
  a_fwd_not_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_take |-> !(take && pick_idx == fwd_slot_o));
  a_fwd_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fwd_vec_q));
  a_pick_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ready_head != '0) |-> head_q[pick_idx] && ready_q[pick_idx]);
  a_fwd_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_o && (waiting_head != '0) |-> head_q[fwd_slot_o]);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o);
`endif

endmodule
