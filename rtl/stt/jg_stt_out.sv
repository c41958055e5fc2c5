module jg_stt_out
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter type rsp_t = jg_stt_rsp_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter int unsigned RspDepth = 8,
    parameter int unsigned ReqQDepth = 8,
    parameter int unsigned MwDepth = 4,
    parameter int unsigned LineW = 25,
    localparam int unsigned ReqQCountW = $clog2(ReqQDepth + 1),
    localparam int unsigned EntriesPerLine = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // stage 4 op and entry read data
    input  logic                           s4_next_valid_i,
    input  out_t                           s4_next_i,
    input  logic          [           1:0] s3_idx_i,
    input  jg_stt_entry_t                  data_rdata_i   [EntriesPerLine],
    input  jg_data_t                       bypass_line_i,
    input  jg_data_t                       spare_line_i,
    input  jg_data_t                       slot_line_i    [      SttSlots],
    output logic                           s4_valid_o,
    output logic                           s5_valid_o,
    // responses and line data
    output logic                           rsp_push_o,
    output rsp_t                           rsp_data_o,
    output logic                           mw_push_o,
    output mwdata_t                        mw_data_o,
    // credits
    input  logic                           rd_issue_i,
    input  logic                           rsp_release_i,
    input  logic                           rsp_pop_i,
    input  logic                           mq_write_i,
    input  logic                           mq_write_sent_i,
    input  logic                           mw_pop_i,
    input  logic                           mb_valid_i,
    input  logic                           mb_err_i,
    input  logic          [     LineW-1:0] mq_write_line_i,
    input  logic          [           3:0] mq_write_mask_i,
    input  logic                           mq_write_slot_i,
    input  logic          [ReqQCountW-1:0] mq_count_i,
    output logic                           mq_room_o,
    output logic                           mw_room_o,
    output logic                           rsp_room_o,
    output logic                           writes_idle_o,
    output logic                           writes_out_o,
    // B responses for the tag rows of their lines
    output logic                           bresp_valid_o,
    output bresp_t                         bresp_o,
    input  logic                           bresp_pop_i
);

  localparam int unsigned EntryW = 128;
  localparam int unsigned PoisonBit = 125;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned MwCountW = $clog2(MwDepth + 1);
  localparam int unsigned WrOutW = 6;
  localparam int unsigned WlineDepth = 16;
  localparam int unsigned WlineCountW = $clog2(WlineDepth + 1);
  localparam int unsigned BrespDepth = 4;
  // ops in stages 0 to 3 and the request register that may still take a resource each
  localparam int unsigned InFlight = 5;
  // Only one install and one maintenance op can be in stages 0 to 3 at once, so at most three line
  // writes are not yet counted.
  localparam int unsigned WritesInFlight = 3;

  // stages 4 to 6: the entry arrays are read in stage 4, and the data leaves in stage 6 as a
  // response or a line write
  logic       s4_valid_q;
  out_t       s4_out_q;
  logic [1:0] s4_idx_q;
  logic       s5_valid_q;
  out_t       s5_out_q;
  logic [1:0] s5_idx_q;
  logic       s6_valid_q;
  out_t       s6_out_q;
  logic [1:0] s6_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s4_next_valid_i;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_out_q <= s4_next_i;
    s4_idx_q <= s3_idx_i;
    s5_out_q <= s4_out_q;
    s5_idx_q <= s4_idx_q;
    s6_out_q <= s5_out_q;
    s6_idx_q <= s5_idx_q;
  end

  always_comb begin
    rsp_push_o         = s6_valid_q && (s6_out_q.kind == OutRsp);
    rsp_data_o.id      = s6_out_q.id;
    rsp_data_o.granule = s6_out_q.granule;
    rsp_data_o.err     = s6_out_q.err;
    rsp_data_o.entry   = s6_out_q.bypass ? s6_out_q.entry : data_rdata_i[s6_idx_q];
    if (s6_out_q.err) begin
      rsp_data_o.entry = '0;
    end
    if (s6_out_q.poison[s6_idx_q]) begin
      rsp_data_o.entry.poison = 1'b1;
    end
    mw_push_o      = s6_valid_q && ((s6_out_q.kind == OutLine) || (s6_out_q.kind == OutZero));
    mw_data_o.last = 1'b1;
    mw_data_o.data = '0;
    if ((s6_out_q.kind == OutLine) && s6_out_q.bypass) begin
      mw_data_o.data = bypass_line_i;
    end else if (s6_out_q.kind == OutLine) begin
      for (int e = 0; e < EntriesPerLine; e++) begin
        mw_data_o.data[EntryW*e+:EntryW] = s6_out_q.spare ? spare_line_i[EntryW*e+:EntryW] :
                                           s6_out_q.refused ?
                                           slot_line_i[s6_out_q.slot][EntryW*e+:EntryW] :
                                           data_rdata_i[e];
        if (s6_out_q.poison[e]) begin
          mw_data_o.data[EntryW*e+PoisonBit] = 1'b1;
        end
      end
    end
  end

  assign s4_valid_o = s4_valid_q;
  assign s5_valid_o = s5_valid_q || s6_valid_q;

  // credits and write accounting
  logic [RspCountW:0] rsp_reserved_q;
  logic               rsp_release_q;
  logic [ MwCountW:0] wdata_pending_q;
  logic [ WrOutW-1:0] writes_queued_q;
  logic [ WrOutW-1:0] writes_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_reserved_q  <= '0;
      rsp_release_q   <= 1'b0;
      wdata_pending_q <= '0;
      writes_queued_q <= '0;
      writes_out_q    <= '0;
    end else begin
      // a stage 3 release is counted a cycle late, so the count waits on no stage 3 decision
      rsp_release_q <= rsp_release_i;
      rsp_reserved_q <= rsp_reserved_q + (RspCountW + 1)'(rd_issue_i) -
                        (RspCountW + 1)'(rsp_release_q) - (RspCountW + 1)'(rsp_pop_i);
      wdata_pending_q <= wdata_pending_q + (MwCountW + 1)'(mq_write_i) - (MwCountW + 1)'(mw_pop_i);
      writes_queued_q <= writes_queued_q + WrOutW'(mq_write_i) - WrOutW'(mq_write_sent_i);
      writes_out_q <= writes_out_q + WrOutW'(mq_write_sent_i) - WrOutW'(mb_valid_i);
    end
  end

  assign mq_room_o = (mq_count_i + ReqQCountW'(InFlight)) <= ReqQCountW'(ReqQDepth);
  assign rsp_room_o = (rsp_reserved_q < (RspCountW + 1)'(RspDepth));
  assign writes_idle_o = (writes_queued_q == '0) && (writes_out_q == '0) && (wdata_pending_q == '0);
  assign writes_out_o = (writes_out_q != '0);

  // line of every write until its B response, then every B response for the tag row
  logic                              wline_ready;
  logic                              wline_valid;
  wline_t                            wline_head;
  logic   [         WlineCountW-1:0] wline_count;
  logic                              bresp_ready;
  bresp_t                            bresp_in;
  logic   [$clog2(BrespDepth+1)-1:0] unused_bresp_count;

  jg_fifo #(
      .T(wline_t),
      .Depth(WlineDepth)
  ) u_wline (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mq_write_i),
      .push_ready_o(wline_ready),
      .push_data_i('{line: mq_write_line_i, mask: mq_write_mask_i, slot: mq_write_slot_i}),
      .pop_valid_o(wline_valid),
      .pop_ready_i(mb_valid_i),
      .pop_data_o(wline_head),
      .count_o(wline_count)
  );

  assign bresp_in = '{
          line: wline_head.line,
          mask: wline_head.mask,
          slot: wline_head.slot,
          err: mb_err_i
      };

  jg_fifo #(
      .T(bresp_t),
      .Depth(BrespDepth)
  ) u_bresp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mb_valid_i),
      .push_ready_o(bresp_ready),
      .push_data_i(bresp_in),
      .pop_valid_o(bresp_valid_o),
      .pop_ready_i(bresp_pop_i),
      .pop_data_o(bresp_o),
      .count_o(unused_bresp_count)
  );

  assign mw_room_o = ((wdata_pending_q + (MwCountW + 1)'(WritesInFlight)) <=
                      (MwCountW + 1)'(MwDepth)) &&
                     ((wline_count + WlineCountW'(WritesInFlight)) <= WlineCountW'(WlineDepth));

  logic unused_bits;
  assign unused_bits = ^{unused_bresp_count};

`ifndef SYNTHESIS
  a_wline_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mq_write_i |-> wline_ready);
  a_wline_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mb_valid_i |-> wline_valid);
  a_bresp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mb_valid_i |-> bresp_ready);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mb_valid_i |-> writes_out_q != '0);
  a_rsp_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_reserved_q <= (RspCountW + 1)'(RspDepth));
`endif

endmodule
