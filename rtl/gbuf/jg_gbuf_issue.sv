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
    input  logic                         fwd_oldest_i,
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

  // one place more than the RAM pipeline needs, kept for a forward of the oldest fill
  localparam int unsigned RspDepth = 5;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned RspPtrW = $clog2(RspDepth);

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
  logic                         fq_valid_q;
  logic         [  RdSlotW-1:0] fq_slot_q;
  jg_data_t                     fwd_data_q;
  logic                         fwd_take;
  logic         [RspCountW+1:0] in_flight;
  rd_rsp_t                      rsp_mem_q    [RspDepth];
  rd_rsp_t                      rsp_head_q;
  rd_rsp_t                      rsp_ram;
  rd_rsp_t                      rsp_fwd;
  rd_rsp_t                      rsp_first;
  logic         [  RspPtrW-1:0] rsp_wr_q;
  logic         [  RspPtrW-1:0] rsp_rd_q;
  logic         [  RspPtrW-1:0] rsp_rd_next;
  logic         [  RspPtrW-1:0] rsp_fwd_at;
  logic         [RspCountW-1:0] rsp_count_q;
  logic         [RspCountW-1:0] rsp_left;
  logic                         rsp_filled_q;
  logic                         rsp_pop;
  logic         [          1:0] rsp_pushes;

  assign ram_req_o = ri_valid_q && !ri_err_q && ri_room;
  assign ram_addr_o = {ri_entry_q, ri_line_q};
  assign issue_vec_o = ri_vec_q;
  assign busy_o = ri_valid_q || rp1_valid_q || rp2_valid_q || fq_valid_q || rd_rsp_valid_o;

  // room is kept in the response queue for every read in the RAM pipeline and every forward
  assign in_flight = (RspCountW + 2)'(rsp_count_q) + (RspCountW + 2)'(rp1_valid_q) +
                     (RspCountW + 2)'(rp2_valid_q) + (RspCountW + 2)'(fq_valid_q);
  assign ri_room = in_flight < (RspCountW + 2)'(RspDepth - 1);
  assign ri_done = ri_valid_q && ri_room && (ri_err_q || ram_gnt_i);
  assign rdq_ready_o = !ri_valid_q || ri_done;

  // A forwarded line has a queue input of its own beside the RAM pipeline. A line of the oldest
  // fill is forwarded in any cycle, into the place that the issue leaves free. Any other forward
  // takes a cycle in which no read left the issue stage, so that the reads an accept makes ready
  // are not held back behind the lines of newer fills.
  assign fwd_ready_o = fwd_oldest_i ? (in_flight < (RspCountW + 2)'(RspDepth)) :
                       (!rp1_valid_q && (in_flight < (RspCountW + 2)'(RspDepth - 1)));
  assign fwd_take = fwd_valid_i && fwd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ri_valid_q  <= 1'b0;
      ri_vec_q    <= '0;
      rp1_valid_q <= 1'b0;
      rp2_valid_q <= 1'b0;
      fq_valid_q  <= 1'b0;
    end else begin
      if (rdq_ready_o) begin
        ri_valid_q <= rdq_valid_i;
        ri_vec_q   <= rdq_valid_i ? (Entries'(1) << rdq_entry_i) : '0;
      end
      rp1_valid_q <= ri_done;
      rp2_valid_q <= rp1_valid_q;
      fq_valid_q  <= fwd_take;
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
    rp2_slot_q <= rp1_slot_q;
    rp2_err_q  <= rp1_err_q;
    if (fwd_take) begin
      fq_slot_q  <= fwd_slot_i;
      fwd_data_q <= fwd_data_i;
    end
  end

  // response queue, written from the RAM pipeline and then the forward, read from a register
  function automatic logic [RspPtrW-1:0] rsp_step(logic [RspPtrW-1:0] ptr, logic [1:0] steps);
    logic [RspPtrW:0] sum;
    sum = (RspPtrW + 1)'(ptr) + (RspPtrW + 1)'(steps);
    return (sum >= (RspPtrW + 1)'(RspDepth)) ? RspPtrW'(sum - (RspPtrW + 1)'(RspDepth)) :
        RspPtrW'(sum);
  endfunction

  assign rsp_ram.slot   = rp2_slot_q;
  assign rsp_ram.err    = rp2_err_q;
  assign rsp_ram.data   = rp2_err_q ? '0 : ram_rdata_i;
  assign rsp_fwd.slot   = fq_slot_q;
  assign rsp_fwd.err    = 1'b0;
  assign rsp_fwd.data   = fwd_data_q;
  assign rsp_first      = rp2_valid_q ? rsp_ram : rsp_fwd;
  assign rsp_pushes     = 2'(rp2_valid_q) + 2'(fq_valid_q);
  assign rsp_fwd_at     = rp2_valid_q ? rsp_step(rsp_wr_q, 2'd1) : rsp_wr_q;
  assign rd_rsp_valid_o = rsp_filled_q;
  assign rd_rsp_o       = rsp_head_q;
  assign rsp_pop        = rsp_filled_q && rd_rsp_ready_i;
  assign rsp_left       = rsp_count_q - RspCountW'(rsp_pop);
  assign rsp_rd_next    = rsp_pop ? rsp_step(rsp_rd_q, 2'd1) : rsp_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wr_q     <= '0;
      rsp_rd_q     <= '0;
      rsp_count_q  <= '0;
      rsp_filled_q <= 1'b0;
    end else begin
      rsp_wr_q     <= rsp_step(rsp_wr_q, rsp_pushes);
      rsp_rd_q     <= rsp_rd_next;
      rsp_count_q  <= rsp_left + RspCountW'(rsp_pushes);
      rsp_filled_q <= (rsp_left + RspCountW'(rsp_pushes)) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < RspDepth; k++) begin
      if (rp2_valid_q && rsp_wr_q == RspPtrW'(k)) begin
        rsp_mem_q[k] <= rsp_ram;
      end else if (fq_valid_q && rsp_fwd_at == RspPtrW'(k)) begin
        rsp_mem_q[k] <= rsp_fwd;
      end
    end
    if ((rsp_pushes != '0) && (rsp_left == '0)) begin
      rsp_head_q <= rsp_first;
    end else if (rsp_pop) begin
      rsp_head_q <= rsp_mem_q[rsp_rd_next];
    end
  end

`ifndef SYNTHESIS
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= (RspCountW + 2)'(RspDepth));
  a_rsp_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_o |-> rd_rsp_o == rsp_mem_q[rsp_rd_q]);
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_o && !rd_rsp_ready_i |=> rd_rsp_valid_o && $stable(rd_rsp_o));
  a_ri_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ri_vec_q == (ri_valid_q ? (Entries'(1) << ri_entry_q) : '0));
`endif

endmodule
