module jg_mem_client
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned ReqDepth = 4,
    parameter int unsigned RbufDepth = 8,
    parameter int unsigned WbufDepth = 2,
    parameter int unsigned BslotDepth = 8,
    parameter type mreq_t = jg_mreq_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter type mrdata_t = jg_mrdata_t,
    localparam int unsigned NumChan = Cfg.DramChannels
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // client ports
    input  logic                   mreq_valid_i,
    output logic                   mreq_ready_o,
    input  mreq_t                  mreq_i,
    input  logic                   mw_valid_i,
    output logic                   mw_ready_o,
    input  mwdata_t                mw_i,
    output logic                   mr_valid_o,
    input  logic                   mr_ready_i,
    output mrdata_t                mr_o,
    output logic                   mb_valid_o,
    output logic                   mb_err_o,
    // head request, offered to the channel of its sector
    output logic                   head_valid_o,
    output mreq_t                  head_o,
    output logic                   head_chan_o,
    input  logic                   rd_full_i   [NumChan],
    input  logic                   wr_full_i   [NumChan],
    output logic                   rd_cand_o,
    output logic                   wr_cand_o,
    input  logic     [NumChan-1:0] rd_issue_i,
    input  logic     [NumChan-1:0] wr_issue_i,
    output cl_slot_t               rd_slot_o,
    output cl_slot_t               wr_slot_o,
    // write beats, one buffer per channel
    output logic     [NumChan-1:0] wbuf_valid_o,
    output jg_data_t               wbuf_data_o [NumChan],
    input  logic     [NumChan-1:0] wbuf_pop_i,
    // read beats and write responses of each channel, with their reorder slots
    input  logic     [NumChan-1:0] r_push_i,
    input  cl_slot_t               r_base_i    [NumChan],
    input  logic     [        1:0] r_beat_i    [NumChan],
    input  jg_data_t               r_data_i    [NumChan],
    input  logic     [NumChan-1:0] r_last_i,
    input  logic     [NumChan-1:0] r_err_i,
    input  logic     [NumChan-1:0] b_push_i,
    input  cl_slot_t               b_slot_i    [NumChan],
    input  logic     [NumChan-1:0] b_err_i,
    output logic                   busy_o
);

  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);
  localparam int unsigned RbufCountW = $clog2(RbufDepth + 1);
  localparam int unsigned WbufCountW = $clog2(WbufDepth + 1);

  // request queue, reads and writes kept in order
  logic                 head_pop;
  logic                 rd_issue;
  logic                 wr_issue;
  logic [ReqCountW-1:0] unused_req_count;

  assign rd_issue = |rd_issue_i;
  assign wr_issue = |wr_issue_i;
  assign head_pop = rd_issue || wr_issue;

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

  assign head_chan_o = sector_chan(Cfg.DramChannels, head_o.addr[DramAddrW-1:8]);

  if (NumChan == 1) begin : g_one
    typedef struct packed {
      logic last;
      logic err;
    } rflags_t;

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
        .pop_valid_o(wbuf_valid_o[0]),
        .pop_ready_i(wbuf_pop_i[0]),
        .pop_data_o(wbuf_head),
        .count_o(wbuf_count)
    );

    assign wbuf_data_o[0] = wbuf_head.data;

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
        .push_valid_i(r_push_i[0]),
        .push_ready_o(rbuf_ready),
        .push_data_i(r_data_i[0]),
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
        .push_valid_i(r_push_i[0]),
        .push_ready_o(unused_rflags_ready),
        .push_data_i('{last: r_last_i[0], err: r_err_i[0]}),
        .pop_valid_o(unused_rflags_valid),
        .pop_ready_i(mr_ready_i),
        .pop_data_o(rflags),
        .count_o(unused_rflags_count)
    );

    assign mr_o.last = rflags.last;
    assign mr_o.err = rflags.err;

    assign rneed = (RbufCountW + 1)'(rres_q) + (RbufCountW + 1)'(head_o.beats_m1) + 1'b1;
    assign rd_cand_o = head_valid_o && !head_o.we && !rd_full_i[0] &&
                       (rneed <= (RbufCountW + 1)'(RbufDepth));
    assign wr_cand_o = head_valid_o && head_o.we && !wr_full_i[0] &&
                       ({1'b0, wbuf_count} >= {1'b0, wres_q} + WbufCountW'(head_o.beats_m1) + 1'b1);
    assign rd_slot_o = '0;
    assign wr_slot_o = '0;
    assign busy_o = wbuf_valid_o[0];

    // reservations
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rres_q <= '0;
        wres_q <= '0;
      end else begin
        rres_q <= rres_q + (rd_issue ? RbufCountW'(head_o.beats_m1) + 1'b1 : '0) -
                  RbufCountW'(mr_valid_o && mr_ready_i);
        wres_q <= wres_q + (wr_issue ? WbufCountW'(head_o.beats_m1) + 1'b1 : '0) -
                  WbufCountW'(wbuf_pop_i[0]);
      end
    end

    // write responses leave from registers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mb_valid_o <= 1'b0;
        mb_err_o   <= 1'b0;
      end else begin
        mb_valid_o <= b_push_i[0];
        mb_err_o   <= b_err_i[0];
      end
    end

    logic unused_bits;
    assign unused_bits = ^{wbuf_head.last, unused_rbuf_count, unused_rflags_ready,
                           unused_rflags_valid, unused_rflags_count, r_base_i[0], r_beat_i[0],
                           b_slot_i[0]};

`ifndef SYNTHESIS
    a_r_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_push_i[0] |-> rbuf_ready);
`endif
  end else begin : g_multi
    localparam int unsigned RptrW = $clog2(RbufDepth);
    localparam int unsigned BptrW = $clog2(BslotDepth);

    typedef struct packed {
      logic       chan;
      logic [1:0] beats_m1;
    } wdest_t;

    // Write data arrives in request order. Each write's channel is queued at its request, and
    // a mover steers its beats into that channel's buffer, so a channel's W never takes beats
    // of the other channel
    logic                                     wdest_ready;
    logic                                     wdest_valid;
    wdest_t                                   wdest_head;
    logic    [ ReqCountW-1:0]                 unused_wdest_count;
    logic                                     win_valid;
    mwdata_t                                  win_head;
    logic    [WbufCountW-1:0]                 unused_win_count;
    logic                                     mv;
    logic    [           1:0]                 mv_cnt_q;
    logic    [   NumChan-1:0]                 chq_ready;
    logic    [   NumChan-1:0][WbufCountW-1:0] chq_count;
    logic    [   NumChan-1:0][WbufCountW-1:0] wres_q;

    jg_fifo #(
        .T(wdest_t),
        .Depth(ReqDepth)
    ) u_wdest (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(mreq_valid_i && mreq_ready_o && mreq_i.we),
        .push_ready_o(wdest_ready),
        .push_data_i(
        '{
            chan: sector_chan(Cfg.DramChannels, mreq_i.addr[DramAddrW-1:8]),
            beats_m1: mreq_i.beats_m1
        }
        ),
        .pop_valid_o(wdest_valid),
        .pop_ready_i(mv && (mv_cnt_q == wdest_head.beats_m1)),
        .pop_data_o(wdest_head),
        .count_o(unused_wdest_count)
    );

    jg_fifo #(
        .T(mwdata_t),
        .Depth(WbufDepth)
    ) u_win (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(mw_valid_i),
        .push_ready_o(mw_ready_o),
        .push_data_i(mw_i),
        .pop_valid_o(win_valid),
        .pop_ready_i(mv),
        .pop_data_o(win_head),
        .count_o(unused_win_count)
    );

    assign mv = wdest_valid && win_valid && chq_ready[wdest_head.chan];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mv_cnt_q <= '0;
      end else if (mv) begin
        mv_cnt_q <= (mv_cnt_q == wdest_head.beats_m1) ? '0 : mv_cnt_q + 1'b1;
      end
    end

    for (genvar c = 0; c < NumChan; c++) begin : g_chq
      jg_fifo #(
          .T(jg_data_t),
          .Depth(WbufDepth)
      ) u_chq (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .push_valid_i(mv && (wdest_head.chan == 1'(c))),
          .push_ready_o(chq_ready[c]),
          .push_data_i(win_head.data),
          .pop_valid_o(wbuf_valid_o[c]),
          .pop_ready_i(wbuf_pop_i[c]),
          .pop_data_o(wbuf_data_o[c]),
          .count_o(chq_count[c])
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wres_q[c] <= '0;
        end else if (wr_issue_i[c] || wbuf_pop_i[c]) begin
          wres_q[c] <= wres_q[c] + (wr_issue_i[c] ? WbufCountW'(head_o.beats_m1) + 1'b1 : '0) -
                       WbufCountW'(wbuf_pop_i[c]);
        end
      end
    end

    // read data: each read reserves consecutive slots at issue and its beats land in them,
    // so the client sees read data in request order whichever channel answers first
    jg_data_t                  rdata_q    [RbufDepth];
    logic     [ RbufDepth-1:0] rfull_q;
    logic     [ RbufDepth-1:0] rlast_q;
    logic     [ RbufDepth-1:0] rerr_q;
    logic     [     RptrW-1:0] rhead_q;
    logic     [     RptrW-1:0] rtail_q;
    logic     [       RptrW:0] rused_q;
    logic     [     RptrW+1:0] rneed;
    logic     [     RptrW-1:0] rslot      [  NumChan];
    logic                      rload;
    logic                      mr_valid_q;
    mrdata_t                   mr_q;

    // write responses: each write reserves a slot at issue
    logic     [BslotDepth-1:0] bdone_q;
    logic     [BslotDepth-1:0] berr_q;
    logic     [     BptrW-1:0] bhead_q;
    logic     [     BptrW-1:0] btail_q;
    logic     [       BptrW:0] bused_q;
    logic                      bpop;

    assign rneed = (RptrW + 2)'(rused_q) + (RptrW + 2)'(head_o.beats_m1) + 1'b1;
    assign rd_cand_o = head_valid_o && !head_o.we && !rd_full_i[head_chan_o] &&
                       (rneed <= (RptrW + 2)'(RbufDepth));
    assign wr_cand_o = head_valid_o && head_o.we && !wr_full_i[head_chan_o] &&
                       (bused_q != (BptrW + 1)'(BslotDepth)) &&
                       ({1'b0, chq_count[head_chan_o]} >=
                        {1'b0, wres_q[head_chan_o]} + WbufCountW'(head_o.beats_m1) + 1'b1);
    assign rd_slot_o = ClSlotW'(rtail_q);
    assign wr_slot_o = ClSlotW'(btail_q);
    assign busy_o = win_valid || (wbuf_valid_o != '0) || (rfull_q != '0) || (bdone_q != '0);

    for (genvar c = 0; c < NumChan; c++) begin : g_rslot
      assign rslot[c] = RptrW'(r_base_i[c]) + RptrW'(r_beat_i[c]);
    end

    assign rload = rfull_q[rhead_q] && (!mr_valid_q || mr_ready_i);
    assign mr_valid_o = mr_valid_q;
    assign mr_o = mr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rfull_q    <= '0;
        rhead_q    <= '0;
        rtail_q    <= '0;
        rused_q    <= '0;
        mr_valid_q <= 1'b0;
      end else begin
        if (rload) begin
          rfull_q[rhead_q] <= 1'b0;
          rhead_q          <= rhead_q + 1'b1;
        end
        for (int c = 0; c < NumChan; c++) begin
          if (r_push_i[c]) begin
            rfull_q[rslot[c]] <= 1'b1;
          end
        end
        if (rd_issue) begin
          rtail_q <= rtail_q + RptrW'(head_o.beats_m1) + 1'b1;
        end
        if (rd_issue || rload) begin
          rused_q <= rused_q + (rd_issue ? (RptrW + 1)'(head_o.beats_m1) + 1'b1 : '0) -
                     (RptrW + 1)'(rload);
        end
        if (rload) begin
          mr_valid_q <= 1'b1;
        end else if (mr_ready_i) begin
          mr_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int c = 0; c < NumChan; c++) begin
        if (r_push_i[c]) begin
          rdata_q[rslot[c]] <= r_data_i[c];
          rlast_q[rslot[c]] <= r_last_i[c];
          rerr_q[rslot[c]]  <= r_err_i[c];
        end
      end
      if (rload) begin
        mr_q.data <= rdata_q[rhead_q];
        mr_q.last <= rlast_q[rhead_q];
        mr_q.err  <= rerr_q[rhead_q];
      end
    end

    assign bpop = bdone_q[bhead_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bdone_q    <= '0;
        berr_q     <= '0;
        bhead_q    <= '0;
        btail_q    <= '0;
        bused_q    <= '0;
        mb_valid_o <= 1'b0;
        mb_err_o   <= 1'b0;
      end else begin
        mb_valid_o <= bpop;
        if (bpop) begin
          mb_err_o         <= berr_q[bhead_q];
          bdone_q[bhead_q] <= 1'b0;
          bhead_q          <= bhead_q + 1'b1;
        end
        for (int c = 0; c < NumChan; c++) begin
          if (b_push_i[c]) begin
            bdone_q[BptrW'(b_slot_i[c])] <= 1'b1;
            berr_q[BptrW'(b_slot_i[c])]  <= b_err_i[c];
          end
        end
        if (wr_issue) begin
          btail_q <= btail_q + 1'b1;
        end
        if (wr_issue || bpop) begin
          bused_q <= bused_q + (BptrW + 1)'(wr_issue) - (BptrW + 1)'(bpop);
        end
      end
    end

    logic unused_bits;
    assign unused_bits = ^{win_head.last, unused_wdest_count, unused_win_count, wdest_ready};

`ifndef SYNTHESIS
    logic reordered;

    always_comb begin
      reordered = 1'b0;
      for (int c = 0; c < NumChan; c++) begin
        reordered |= r_push_i[c] && (rslot[c] != rhead_q) && !rfull_q[rhead_q];
        reordered |= b_push_i[c] && (BptrW'(b_slot_i[c]) != bhead_q) && !bdone_q[bhead_q];
      end
    end

    a_depth_pow2 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (RbufDepth == (1 << RptrW)) && (BslotDepth == (1 << BptrW)) &&
      (RbufDepth <= (1 << ClSlotW)) && (BslotDepth <= (1 << ClSlotW)));
    a_wdest_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mreq_valid_i && mreq_ready_o && mreq_i.we |-> wdest_ready);
    for (genvar c = 0; c < NumChan; c++) begin : g_assert
      a_r_slot_free :
      assert property (@(posedge clk_i) disable iff (!rst_ni) r_push_i[c] |-> !rfull_q[rslot[c]]);
      a_b_slot_free :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        b_push_i[c] |-> !bdone_q[BptrW'(b_slot_i[c])]);
      a_issue_own_chan :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_issue_i[c] || wr_issue_i[c] |-> head_chan_o == 1'(c));
    end
    a_rused_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rused_q <= (RptrW + 1)'(RbufDepth));
    a_bused_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bused_q <= (BptrW + 1)'(BslotDepth));

    // a younger read's beat or write's response arrives before an older one's
    cp_client_rsp_reordered :
    cover property (@(posedge clk_i) disable iff (!rst_ni) reordered);
`endif
  end

`ifndef SYNTHESIS
  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({rd_issue_i, wr_issue_i}));
`endif

endmodule
