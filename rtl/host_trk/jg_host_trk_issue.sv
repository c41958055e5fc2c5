module jg_host_trk_issue
  import jg_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter int unsigned LineAddrW = GranuleW + LineIdxW,
    parameter type rd_req_t = jg_rd_req_t,
    localparam int unsigned IdxW = $clog2(Entries)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // new read and the entry it takes
    input  logic                    alloc_valid_i,
    input  logic                    alloc_fake_i,
    input  logic                    alloc_wait_i,
    input  logic    [LineAddrW-1:0] alloc_line_i,
    input  logic    [     IdxW-1:0] free_idx_i,
    input  logic                    park_i,
    // reads that waited for a write, any of them ready and those free to go now
    input  logic                    late_pending_i,
    input  logic    [  Entries-1:0] late_req_i,
    input  logic    [LineAddrW-1:0] line_i        [Entries],
    // the entry issued, old or new
    output logic                    take_o,
    output logic                    new_o,
    output logic                    fire_o,
    output logic    [  Entries-1:0] onehot_o,
    output logic    [       IdxW:0] order_count_o,
    output logic                    taken_o,
    output logic    [     IdxW-1:0] taken_idx_o,
    // granule buffer
    output logic                    rd_req_valid_o,
    input  logic                    rd_req_ready_i,
    output rd_req_t                 rd_req_o
);

  logic                    issue_late;
  logic                    late_go;
  logic                    issue_old;
  logic                    issue_free;
  logic    [  Entries-1:0] late_gnt;
  logic    [     IdxW-1:0] late_idx;
  logic                    order_push;
  logic                    order_room;
  logic                    order_valid;
  logic    [     IdxW-1:0] order_head;
  logic                    rd_req_valid_q;
  rd_req_t                 rd_req_q;
  logic    [LineAddrW-1:0] issue_line;
  logic    [  RdSlotW-1:0] issue_slot;
  logic                    taken_q;
  logic    [     IdxW-1:0] taken_idx_q;

  // Reads that need no write go to the buffer in arrival order, from a queue of entry numbers,
  // and a new read skips the queue when it is empty. A read that waited for a write is picked
  // round robin once the write clears, ahead of the queue, so a stream of new reads cannot
  // hold it back. A read that waited for a write and is held behind an older read of its ID
  // still holds the queue, because a younger read of its line may be waiting there.
  for (genvar i = 0; i < Entries; i++) begin : g_onehot
    assign onehot_o[i] = issue_late ? late_gnt[i] : (order_head == IdxW'(i));
  end

  assign issue_late = late_pending_i;
  assign late_go = late_req_i != '0;
  assign issue_old = order_valid || issue_late;
  assign new_o = alloc_valid_i && !alloc_fake_i && !alloc_wait_i && !issue_old;
  assign issue_free = !rd_req_valid_q || rd_req_ready_i;
  assign take_o = issue_free && !park_i && (issue_late ? late_go : order_valid);
  assign fire_o = take_o || (issue_free && !park_i && new_o);
  assign order_push = alloc_valid_i && !alloc_fake_i && !alloc_wait_i && !(fire_o && new_o);

  jg_fifo #(
      .T(logic [IdxW-1:0]),
      .Depth(Entries)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(order_push),
      .push_ready_o(order_room),
      .push_data_i(free_idx_i),
      .pop_valid_o(order_valid),
      .pop_ready_i(take_o && !issue_late),
      .pop_data_o(order_head),
      .count_o(order_count_o)
  );

  jg_rr_arb #(
      .N(Entries)
  ) u_issue_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(late_req_i),
      .advance_i(take_o),
      .gnt_o(late_gnt),
      .gnt_idx_o(late_idx)
  );

  // request register
  always_comb begin
    issue_line = '0;
    for (int i = 0; i < Entries; i++) begin
      issue_line = issue_line | (onehot_o[i] ? line_i[i] : '0);
    end
    if (!issue_old) begin
      issue_line = alloc_line_i;
    end
    issue_slot = '0;
    if (issue_late) begin
      issue_slot[IdxW-1:0] = late_idx;
    end else if (order_valid) begin
      issue_slot[IdxW-1:0] = order_head;
    end else begin
      issue_slot[IdxW-1:0] = free_idx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
    end else if (issue_free) begin
      rd_req_valid_q <= fire_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_o) begin
      rd_req_q.slot    <= issue_slot;
      rd_req_q.granule <= issue_line[LineAddrW-1:LineIdxW];
      rd_req_q.line    <= issue_line[LineIdxW-1:0];
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o       = rd_req_q;

  // entry taken last cycle
  // The slot is copied here so that the request register, which drives the buffer, takes no
  // extra load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_o) begin
      taken_idx_q <= issue_slot[IdxW-1:0];
    end
  end

  assign taken_o     = taken_q;
  assign taken_idx_o = taken_idx_q;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_issue_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(onehot_o));
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push |-> order_room);
  a_issue_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_i |-> !fire_o);
  a_late_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_go |-> late_pending_i);

  cp_issue_backlog :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && !alloc_fake_i && !alloc_wait_i && issue_old);
  cp_late_before_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_late && order_valid);
  cp_late_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_late && !late_go && order_valid);
`endif

endmodule
