module jg_gbuf_issue
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type rd_rsp_t = jg_rd_rsp_t,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned LineAddrW = GbufIdxW + LineIdxW
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // ready reads
    input  logic                         rdq_valid_i,
    output logic                         rdq_ready_o,
    input  logic         [  RdSlotW-1:0] rdq_slot_i,
    input  jg_gbuf_idx_t                 rdq_entry_i,
    input  jg_line_idx_t                 rdq_line_i,
    input  logic                         rdq_err_i,
    // a read answered from the line being stored
    input  logic                         fwd_valid_i,
    output logic                         fwd_ready_o,
    input  logic         [  RdSlotW-1:0] fwd_slot_i,
    input  jg_data_t                     fwd_data_i,
    // data RAM port
    output logic                         ram_req_o,
    output logic         [LineAddrW-1:0] ram_addr_o,
    input  logic                         ram_gnt_i,
    input  jg_data_t                     ram_rdata_i,
    // responses
    output logic                         rd_rsp_valid_o,
    input  logic                         rd_rsp_ready_i,
    output rd_rsp_t                      rd_rsp_o,
    // state
    output logic         [  Entries-1:0] issue_vec_o,
    output logic                         busy_o
);

  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);

  logic                         ri_valid_q;
  logic         [  RdSlotW-1:0] ri_slot_q;
  jg_gbuf_idx_t                 ri_entry_q;
  logic         [  Entries-1:0] ri_vec_q;
  jg_line_idx_t                 ri_line_q;
  logic                         ri_err_q;
  logic                         ri_room;
  logic                         ri_done;
  logic                         rp1_valid_q;
  logic         [  RdSlotW-1:0] rp1_slot_q;
  logic                         rp1_err_q;
  logic                         rp2_valid_q;
  logic         [  RdSlotW-1:0] rp2_slot_q;
  logic                         rp2_err_q;
  logic                         rp2_fwd_q;
  jg_data_t                     fwd_data_q;
  logic                         fwd_take;
  rd_rsp_t                      rsp_push;
  logic                         rsp_push_ready;
  logic         [RspCountW-1:0] rsp_count;

  assign ram_req_o = ri_valid_q && !ri_err_q && ri_room;
  assign ram_addr_o = {ri_entry_q, ri_line_q};
  assign issue_vec_o = ri_vec_q;
  assign busy_o = ri_valid_q || rp1_valid_q || rp2_valid_q || rd_rsp_valid_o;

  // read issue, with room kept in the response queue for every read in the RAM pipeline
  assign ri_room     = (RspCountW + 2)'(rsp_count) + (RspCountW + 2)'(rp1_valid_q) +
                       (RspCountW + 2)'(rp2_valid_q) < (RspCountW + 2)'(RspDepth);
  assign ri_done = ri_valid_q && ri_room && (ri_err_q || ram_gnt_i);
  assign rdq_ready_o = !ri_valid_q || ri_done;

  // A forwarded line enters the pipeline at its last stage, which is free in the next cycle when
  // no read left the issue stage in this one. Room is kept for it and a read issued beside it.
  assign fwd_ready_o = !rp1_valid_q &&
                       ((RspCountW + 2)'(rsp_count) + (RspCountW + 2)'(rp2_valid_q) +
                        (RspCountW + 2)'(2) <= (RspCountW + 2)'(RspDepth));
  assign fwd_take = fwd_valid_i && fwd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ri_valid_q  <= 1'b0;
      ri_vec_q    <= '0;
      rp1_valid_q <= 1'b0;
      rp2_valid_q <= 1'b0;
      rp2_fwd_q   <= 1'b0;
    end else begin
      if (rdq_ready_o) begin
        ri_valid_q <= rdq_valid_i;
        ri_vec_q   <= rdq_valid_i ? (Entries'(1) << rdq_entry_i) : '0;
      end
      rp1_valid_q <= ri_done;
      rp2_valid_q <= rp1_valid_q || fwd_take;
      rp2_fwd_q   <= fwd_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rdq_ready_o && rdq_valid_i) begin
      ri_slot_q  <= rdq_slot_i;
      ri_entry_q <= rdq_entry_i;
      ri_line_q  <= rdq_line_i;
      ri_err_q   <= rdq_err_i;
    end
    rp1_slot_q <= ri_slot_q;
    rp1_err_q  <= ri_err_q;
    rp2_slot_q <= fwd_take ? fwd_slot_i : rp1_slot_q;
    rp2_err_q  <= rp1_err_q && !fwd_take;
    if (fwd_take) begin
      fwd_data_q <= fwd_data_i;
    end
  end

  assign rsp_push.slot = rp2_slot_q;
  assign rsp_push.err  = rp2_err_q;
  assign rsp_push.data = rp2_err_q ? '0 : (rp2_fwd_q ? fwd_data_q : ram_rdata_i);

  jg_fifo #(
      .T(rd_rsp_t),
      .Depth(RspDepth)
  ) u_rsp_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rp2_valid_q),
      .push_ready_o(rsp_push_ready),
      .push_data_i(rsp_push),
      .pop_valid_o(rd_rsp_valid_o),
      .pop_ready_i(rd_rsp_ready_i),
      .pop_data_o(rd_rsp_o),
      .count_o(rsp_count)
  );

  // read only by the assertions
  logic unused_ready;
  assign unused_ready = rsp_push_ready;

`ifndef SYNTHESIS
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp2_valid_q |-> rsp_push_ready);
  a_fwd_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_take |-> !rp1_valid_q);
  a_ri_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ri_vec_q == (ri_valid_q ? (Entries'(1) << ri_entry_q) : '0));
`endif

endmodule
