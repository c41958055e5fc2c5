module jg_stt_pick
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter type op_t = logic,
    parameter type req_t = jg_stt_req_t,
    parameter int unsigned LineW = 25,
    parameter int unsigned SetW = 9,
    parameter int unsigned MshrW = 3,
    localparam int unsigned ParkW = $clog2(16)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  req_t                    req_i,
    input  logic                    mq_room_i,
    input  logic                    mw_room_i,
    input  logic                    rsp_room_i,
    input  logic                    fill_valid_i,
    input  logic                    order_valid_i,
    input  logic        [MshrW-1:0] order_head_i,
    input  logic        [LineW-1:0] install_line_i,
    input  logic        [  MshrW:0] mshr_free_i,
    input  logic        [  ParkW:0] park_free_i,
    input  logic                    replay_valid_i,
    input  logic        [MshrW-1:0] replay_idx_i,
    input  park_t                   replay_data_i,
    input  logic                    replay_failed_i,
    input  logic        [LineW-1:0] replay_line_i,
    output logic                    replay_pop_o,
    input  logic                    refill_valid_i,
    input  jg_granule_t             refill_granule_i,
    input  logic                    flush_scan_i,
    input  logic                    drop_scan_i,
    input  logic                    drop_init_i,
    input  logic                    zero_issue_i,
    input  logic                    hold_requests_i,
    input  logic                    scan_busy_i,
    input  logic        [ SetW-1:0] scan_set_i,
    input  jg_granule_t             zero_granule_i,
    input  logic                    bresp_valid_i,
    input  bresp_t                  bresp_i,
    output logic                    bresp_pop_o,
    // bypass state and the install slot
    input  logic                    bypass_active_i,
    input  logic        [MshrW-1:0] bypass_mshr_i,
    input  logic                    bypass_write_ahead_i,
    input  logic                    slot_bypass_room_i,
    input  logic                    slot_pending_i,
    input  logic                    install_done_i,
    // the picked op
    output logic                    s0_valid_o,
    output op_t                     s0_op_o,
    output logic                    pick_scan_o,
    output logic                    pick_zero_o,
    output logic                    pick_refill_o,
    output logic                    rd_issue_o
);

  // ops in stages 0 to 3 that may still take a resource each
  localparam int unsigned InFlight = 4;

  logic bubble_q;
  logic install_busy_q;
  logic pick_bresp;
  logic pick_install;
  logic pick_replay;
  logic pick_req;
  logic req_is_read;
  logic bypass_replay;

  assign req_is_read   = (req_i.op == SttRead);
  assign bypass_replay = bypass_active_i && (replay_idx_i == bypass_mshr_i);

  // one op a cycle, and the slot after an install is left empty for its data write
  always_comb begin
    pick_bresp    = 1'b0;
    pick_install  = 1'b0;
    pick_replay   = 1'b0;
    pick_scan_o   = 1'b0;
    pick_zero_o   = 1'b0;
    pick_req      = 1'b0;
    pick_refill_o = 1'b0;
    if (!bubble_q) begin
      if (bresp_valid_i) begin
        pick_bresp = 1'b1;
      end else if (fill_valid_i && order_valid_i && !install_busy_q && !bypass_active_i &&
                   mq_room_i && mw_room_i) begin
        pick_install = 1'b1;
      end else if (replay_valid_i && (replay_data_i.write || rsp_room_i) &&
                   (!bypass_replay || !replay_data_i.write ||
                    (mq_room_i && mw_room_i && !bypass_write_ahead_i &&
                     (slot_bypass_room_i || !slot_pending_i)))) begin
        pick_replay = 1'b1;
      end else if (refill_valid_i && mq_room_i && (mshr_free_i >= (MshrW + 1)'(InFlight))) begin
        pick_refill_o = 1'b1;
      end else if (flush_scan_i && !scan_busy_i && mq_room_i && mw_room_i) begin
        pick_scan_o = 1'b1;
      end else if (drop_scan_i) begin
        pick_scan_o = 1'b1;
      end else if (zero_issue_i && mq_room_i && mw_room_i) begin
        pick_zero_o = 1'b1;
      end else if (!hold_requests_i && mq_room_i &&
                   (mshr_free_i >= (MshrW + 1)'(InFlight)) &&
                   (park_free_i >= (ParkW + 1)'(InFlight + 1)) &&
                   (rsp_room_i || !req_is_read)) begin
        pick_req = 1'b1;
      end
    end
  end

  assign req_ready_o = pick_req;
  assign replay_pop_o = pick_replay;
  assign bresp_pop_o = pick_bresp;
  assign s0_valid_o   = pick_bresp || pick_install || pick_replay || pick_refill_o || pick_scan_o ||
                        pick_zero_o || (pick_req && req_valid_i);
  assign rd_issue_o   = (pick_req && req_valid_i && req_is_read) ||
                        (pick_replay && !replay_data_i.write);

  always_comb begin
    s0_op_o         = '0;
    s0_op_o.kind    = req_is_read ? OpRead : OpWrite;
    s0_op_o.id      = req_i.id;
    s0_op_o.granule = req_i.granule;
    s0_op_o.entry   = req_i.entry;
    if (pick_bresp) begin
      // the id of a B response tells whether it answers a slot write
      s0_op_o.kind    = OpBresp;
      s0_op_o.id      = SttReqIdW'(bresp_i.slot);
      s0_op_o.failed  = bresp_i.err;
      s0_op_o.granule = {bresp_i.line, 2'b00};
      s0_op_o.entry   = jg_stt_entry_t'(bresp_i.mask);
    end else if (pick_install) begin
      s0_op_o.kind    = OpInstall;
      s0_op_o.mshr    = order_head_i;
      s0_op_o.granule = {install_line_i, 2'b00};
    end else if (pick_replay) begin
      s0_op_o.kind    = replay_data_i.write ? OpWrite : OpRead;
      s0_op_o.replay  = 1'b1;
      s0_op_o.failed  = replay_failed_i;
      s0_op_o.mshr    = replay_idx_i;
      s0_op_o.id      = replay_data_i.id;
      s0_op_o.granule = {replay_line_i, replay_data_i.idx};
      s0_op_o.entry   = replay_data_i.entry;
    end else if (pick_refill_o) begin
      s0_op_o.kind    = OpRefill;
      s0_op_o.granule = refill_granule_i;
    end else if (pick_scan_o) begin
      s0_op_o.kind    = drop_scan_i ? OpDrop : OpFlush;
      s0_op_o.failed  = drop_scan_i && drop_init_i;
      s0_op_o.granule = jg_granule_t'({scan_set_i, 2'b00});
    end else if (pick_zero_o) begin
      s0_op_o.kind    = OpZero;
      s0_op_o.granule = zero_granule_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_q       <= 1'b0;
      install_busy_q <= 1'b0;
    end else begin
      bubble_q <= pick_install;
      if (pick_install) begin
        install_busy_q <= 1'b1;
      end else if (install_done_i) begin
        install_busy_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pick_bresp, pick_install, pick_replay, pick_refill_o, pick_scan_o, pick_zero_o, pick_req}
  ));
`endif

endmodule
