module jg_mem_client
  import jg_pkg::*;
#(
    parameter int unsigned ReqDepth = 4,
    parameter int unsigned RbufDepth = 8,
    parameter int unsigned WbufDepth = 2,
    parameter type mreq_t = jg_mreq_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter type mrdata_t = jg_mrdata_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // client ports
    input  logic     mreq_valid_i,
    output logic     mreq_ready_o,
    input  mreq_t    mreq_i,
    input  logic     mw_valid_i,
    output logic     mw_ready_o,
    input  mwdata_t  mw_i,
    output logic     mr_valid_o,
    input  logic     mr_ready_i,
    output mrdata_t  mr_o,
    // head request, offered to both channels
    output logic     head_valid_o,
    output mreq_t    head_o,
    input  logic     rd_full_i,
    input  logic     wr_full_i,
    output logic     rd_cand_o,
    output logic     wr_cand_o,
    input  logic     rd_issue_i,
    input  logic     wr_issue_i,
    // write beats
    output logic     wbuf_valid_o,
    output jg_data_t wbuf_data_o,
    input  logic     wbuf_pop_i,
    // read beats
    input  logic     r_push_i,
    input  jg_data_t r_data_i,
    input  logic     r_last_i,
    input  logic     r_err_i
);

  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);
  localparam int unsigned RbufCountW = $clog2(RbufDepth + 1);
  localparam int unsigned WbufCountW = $clog2(WbufDepth + 1);

  typedef struct packed {
    logic last;
    logic err;
  } rflags_t;

  // request queue, reads and writes kept in order
  logic                 head_pop;
  logic [ReqCountW-1:0] unused_req_count;

  assign head_pop = rd_issue_i || wr_issue_i;

  jg_fifo #(
      .T(mreq_t),
      .Depth(ReqDepth)
  ) u_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mreq_valid_i),
      .push_ready_o(mreq_ready_o),
      .push_data_i(mreq_i),
      .pop_valid_o(head_valid_o),
      .pop_ready_i(head_pop),
      .pop_data_o(head_o),
      .count_o(unused_req_count)
  );

  // write data, held until its whole burst is here
  mwdata_t                  wbuf_head;
  logic    [WbufCountW-1:0] wbuf_count;
  logic    [WbufCountW-1:0] wres_q;

  jg_fifo #(
      .T(mwdata_t),
      .Depth(WbufDepth)
  ) u_wbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mw_valid_i),
      .push_ready_o(mw_ready_o),
      .push_data_i(mw_i),
      .pop_valid_o(wbuf_valid_o),
      .pop_ready_i(wbuf_pop_i),
      .pop_data_o(wbuf_head),
      .count_o(wbuf_count)
  );

  assign wbuf_data_o = wbuf_head.data;

  // read data, space reserved at issue so R is never stalled
  rflags_t                  rflags;
  logic                     rbuf_ready;
  logic    [RbufCountW-1:0] rres_q;
  logic    [  RbufCountW:0] rneed;
  logic    [RbufCountW-1:0] unused_rbuf_count;
  logic                     unused_rflags_ready;
  logic                     unused_rflags_valid;
  logic    [RbufCountW-1:0] unused_rflags_count;

  jg_fifo #(
      .T(jg_data_t),
      .Depth(RbufDepth)
  ) u_rbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(r_push_i),
      .push_ready_o(rbuf_ready),
      .push_data_i(r_data_i),
      .pop_valid_o(mr_valid_o),
      .pop_ready_i(mr_ready_i),
      .pop_data_o(mr_o.data),
      .count_o(unused_rbuf_count)
  );

  jg_fifo #(
      .T(rflags_t),
      .Depth(RbufDepth)
  ) u_rflags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(r_push_i),
      .push_ready_o(unused_rflags_ready),
      .push_data_i('{last: r_last_i, err: r_err_i}),
      .pop_valid_o(unused_rflags_valid),
      .pop_ready_i(mr_ready_i),
      .pop_data_o(rflags),
      .count_o(unused_rflags_count)
  );

  assign mr_o.last = rflags.last;
  assign mr_o.err = rflags.err;

  // candidates for the two channels
  assign rneed = (RbufCountW + 1)'(rres_q) + (RbufCountW + 1)'(head_o.beats_m1) + 1'b1;
  assign rd_cand_o = head_valid_o && !head_o.we && !rd_full_i &&
                     (rneed <= (RbufCountW + 1)'(RbufDepth));
  assign wr_cand_o = head_valid_o && head_o.we && !wr_full_i &&
                     ({1'b0, wbuf_count} >= {1'b0, wres_q} + WbufCountW'(head_o.beats_m1) + 1'b1);

  // reservations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rres_q <= '0;
      wres_q <= '0;
    end else begin
      rres_q <= rres_q + (rd_issue_i ? RbufCountW'(head_o.beats_m1) + 1'b1 : '0) -
                RbufCountW'(mr_valid_o && mr_ready_i);
      wres_q <= wres_q + (wr_issue_i ? WbufCountW'(head_o.beats_m1) + 1'b1 : '0) -
                WbufCountW'(wbuf_pop_i);
    end
  end

  logic unused_bits;
  assign unused_bits = ^{wbuf_head.last, unused_req_count, unused_rbuf_count, unused_rflags_ready,
                         unused_rflags_valid, unused_rflags_count};

`ifndef SYNTHESIS
  a_r_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_push_i |-> rbuf_ready);
  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_issue_i && wr_issue_i));
`endif

endmodule
