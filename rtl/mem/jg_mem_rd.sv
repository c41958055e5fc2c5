module jg_mem_rd
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned NumCls = 3,
    parameter int unsigned Chan = 0,
    localparam int unsigned ChanAddrW = dram_chan_addr_w(Cfg)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       active_i,
    // candidates, one per class
    input  logic       [   NumCls-1:0] req_i,
    input  addr_beat_t                 burst_i       [NumCls],
    output logic                       issue_o,
    output logic       [   NumCls-1:0] push_o,
    output logic       [          1:0] gnt_idx_o,
    // AXI4 read channels
    output logic                       m_arvalid_o,
    input  logic                       m_arready_i,
    output logic       [  DramIdW-1:0] m_arid_o,
    output logic       [ChanAddrW-1:0] m_araddr_o,
    output logic       [          7:0] m_arlen_o,
    output logic       [          2:0] m_arsize_o,
    output logic       [          1:0] m_arburst_o,
    input  logic                       m_rvalid_i,
    output logic                       m_rready_o,
    input  logic       [  DramIdW-1:0] m_rid_i,
    input  logic       [          1:0] m_rresp_i,
    input  logic                       m_rlast_i,
    // beats to the clients
    input  logic                       gather_ready_i,
    output logic                       r_fire_o,
    output logic                       r_err_o,
    output logic                       stt_push_o,
    output logic                       lst_push_o,
    output logic                       gather_push_o,
    output logic       [          1:0] r_beat_o,
    output logic       [   NumCls-1:0] pop_o,
    output logic                       busy_o
);

  localparam int unsigned RdCountW = $clog2(Cfg.DramRdMax + 1);
  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [1:0] AxiIncr = 2'b01;

  logic                      rd_done;
  logic       [RdCountW-1:0] rd_out_q;
  logic       [  NumCls-1:0] gnt;
  logic                      ar_in_ready;
  addr_beat_t                pick_burst;
  addr_beat_t                ar_out;

  // arbitration
  assign issue_o = (|req_i) && ar_in_ready && (rd_out_q < RdCountW'(Cfg.DramRdMax));

  jg_rr_arb #(
      .N(NumCls)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .advance_i(issue_o),
      .gnt_o(gnt),
      .gnt_idx_o(gnt_idx_o)
  );

  assign push_o = issue_o ? gnt : '0;

  always_comb begin
    pick_burst = burst_i[0];
    for (int c = 1; c < NumCls; c++) begin
      if (gnt_idx_o == 2'(c)) begin
        pick_burst = burst_i[c];
      end
    end
  end

  // AR, registered; an idle channel holds its last burst, so its flops do not follow the
  // candidates of the other channel
  jg_skid #(
      .T(addr_beat_t)
  ) u_ar (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(issue_o),
      .in_ready_o(ar_in_ready),
      .in_data_i(issue_o ? pick_burst : ar_out),
      .out_valid_o(m_arvalid_o),
      .out_ready_i(m_arready_i),
      .out_data_o(ar_out)
  );

  assign m_arid_o    = ar_out.id;
  assign m_araddr_o  = ChanAddrW'(chan_local_addr(Cfg.DramChannels, ar_out.addr));
  assign m_arlen_o   = 8'(ar_out.beats_m1);
  assign m_arsize_o  = AxiSize64;
  assign m_arburst_o = AxiIncr;

  // R: the table and list classes have room reserved at issue, gathers drain to the
  // sub-block array and hold R only while their buffer is full. Each class counts the beats of
  // its current burst, which is the oldest of its class on this channel
  class_e                   r_cls;
  logic   [NumCls-1:0]      r_cls_hit;
  logic   [NumCls-1:0][1:0] rbeat_q;

  assign m_rready_o    = active_i && gather_ready_i;
  assign r_fire_o      = m_rvalid_i && m_rready_o;
  assign r_cls         = class_e'(m_rid_i[1:0]);
  assign r_err_o       = (m_rresp_i != 2'b00);
  assign stt_push_o    = r_fire_o && (r_cls == ClsStt);
  assign lst_push_o    = r_fire_o && (r_cls == ClsLst);
  assign gather_push_o = r_fire_o && (r_cls == ClsGather);
  always_comb begin
    case (r_cls)
      ClsStt:  r_beat_o = rbeat_q[0];
      ClsLst:  r_beat_o = rbeat_q[1];
      default: r_beat_o = rbeat_q[NumCls-1];
    endcase
  end

  assign pop_o[0] = stt_push_o && m_rlast_i;
  assign pop_o[1] = lst_push_o && m_rlast_i;
  assign pop_o[2] = gather_push_o && m_rlast_i;
  assign rd_done  = r_fire_o && m_rlast_i;

  always_comb begin
    for (int c = 0; c < NumCls; c++) begin
      r_cls_hit[c] = r_fire_o && (r_cls == class_e'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbeat_q <= '0;
    end else begin
      for (int c = 0; c < NumCls; c++) begin
        if (r_cls_hit[c]) begin
          rbeat_q[c] <= m_rlast_i ? '0 : rbeat_q[c] + 1'b1;
        end
      end
    end
  end

  // outstanding bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
    end else begin
      rd_out_q <= rd_out_q + RdCountW'(issue_o) - RdCountW'(rd_done);
    end
  end

  assign busy_o = (rd_out_q != '0);

  logic unused_bits;
  assign unused_bits = ^{m_rid_i[DramIdW-1:2]};

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable(
      ar_out
  ));
  a_rd_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_out_q <= RdCountW'(Cfg.DramRdMax));
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire_o |-> (r_cls != ClsScatter) && (rd_out_q != '0));
  a_burst_in_sector :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o |-> 32'(ar_out.addr[7:6]) + 32'(ar_out.beats_m1) < 4);
  a_ar_chan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_arvalid_o |-> sector_chan(
      Cfg.DramChannels, ar_out.addr[DramAddrW-1:8]
  ) == 1'(Chan));
`endif

endmodule
