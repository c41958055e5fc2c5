module jg_sba
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type addr_t = jg_sba_addr_t,
    parameter type wr_t = jg_sba_wr_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // gather writes from the DRAM master
    input  logic                  gw_valid_i,
    output logic                  gw_ready_o,
    input  wr_t                   gw_i,
    // insert writes from the tag unit
    input  logic                  iw_valid_i,
    output logic                  iw_ready_o,
    input  wr_t                   iw_i,
    // decoder reads
    input  logic                  dr_valid_i,
    output logic                  dr_ready_o,
    input  addr_t                 dr_addr_i,
    output logic                  dr_rsp_valid_o,
    output jg_data_t              dr_rsp_data_o,
    // scatter reads
    input  logic                  sr_valid_i,
    output logic                  sr_ready_o,
    input  addr_t                 sr_addr_i,
    output logic                  sr_rsp_valid_o,
    output jg_data_t              sr_rsp_data_o,
    // free sub-block pool
    output logic                  free_valid_o,
    input  logic                  free_ready_i,
    output jg_sb_ptr_t            free_ptr_o,
    input  logic                  ret_valid_i,
    output logic                  ret_ready_o,
    input  jg_sb_ptr_t            ret_ptr_i,
    output logic       [SbPtrW:0] free_count_o,
    input  logic                  pool_reset_i,
    output logic                  busy_o
);

  localparam int unsigned NumGroups = 8;
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned NumPorts = 4;
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned SbAddrW = $clog2(Cfg.SubBlocks);
  localparam int unsigned GroupDepth = 2 * Cfg.SubBlocks / NumGroups;
  localparam int unsigned GroupAddrW = $clog2(GroupDepth);

  // port order on the arbiters
  localparam int unsigned PortGw = 0;
  localparam int unsigned PortIw = 1;
  localparam int unsigned PortDr = 2;
  localparam int unsigned PortSr = 3;

  typedef logic [GroupW-1:0] group_t;
  typedef logic [GroupAddrW-1:0] group_addr_t;

  // the bank group of a request is decoded before it enters its skid buffer
  typedef struct packed {
    logic [NumGroups-1:0] onehot;
    wr_t                  wr;
  } port_wr_t;

  typedef struct packed {
    logic [NumGroups-1:0] onehot;
    addr_t                rd;
  } port_rd_t;

  function automatic group_addr_t row_of(addr_t addr);
    return {addr.ptr[SbAddrW-1:GroupW], addr.half};
  endfunction

  function automatic logic [NumGroups-1:0] group_of(group_t idx);
    logic [NumGroups-1:0] group;
    group      = '0;
    group[idx] = 1'b1;
    return group;
  endfunction

  // port heads, each behind a skid buffer so that every ready comes from a flop
  logic     [NumPorts-1:0]                port_valid;
  addr_t                                  port_addr  [NumPorts];
  logic     [NumPorts-1:0]                port_ready;
  logic     [NumPorts-1:0][NumGroups-1:0] port_group;
  wr_t                                    gw;
  wr_t                                    iw;
  port_wr_t                               gw_head;
  port_wr_t                               iw_head;
  port_rd_t                               dr_head;
  port_rd_t                               sr_head;

  jg_skid #(
      .T(port_wr_t)
  ) u_gw_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(gw_valid_i),
      .in_ready_o(gw_ready_o),
      .in_data_i('{onehot: group_of(gw_i.addr.ptr[GroupW-1:0]), wr: gw_i}),
      .out_valid_o(port_valid[PortGw]),
      .out_ready_i(port_ready[PortGw]),
      .out_data_o(gw_head)
  );

  jg_skid #(
      .T(port_wr_t)
  ) u_iw_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(iw_valid_i),
      .in_ready_o(iw_ready_o),
      .in_data_i('{onehot: group_of(iw_i.addr.ptr[GroupW-1:0]), wr: iw_i}),
      .out_valid_o(port_valid[PortIw]),
      .out_ready_i(port_ready[PortIw]),
      .out_data_o(iw_head)
  );

  jg_skid #(
      .T(port_rd_t)
  ) u_dr_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(dr_valid_i),
      .in_ready_o(dr_ready_o),
      .in_data_i('{onehot: group_of(dr_addr_i.ptr[GroupW-1:0]), rd: dr_addr_i}),
      .out_valid_o(port_valid[PortDr]),
      .out_ready_i(port_ready[PortDr]),
      .out_data_o(dr_head)
  );

  jg_skid #(
      .T(port_rd_t)
  ) u_sr_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(sr_valid_i),
      .in_ready_o(sr_ready_o),
      .in_data_i('{onehot: group_of(sr_addr_i.ptr[GroupW-1:0]), rd: sr_addr_i}),
      .out_valid_o(port_valid[PortSr]),
      .out_ready_i(port_ready[PortSr]),
      .out_data_o(sr_head)
  );

  assign gw = gw_head.wr;
  assign iw = iw_head.wr;
  assign port_addr[PortGw] = gw.addr;
  assign port_addr[PortIw] = iw.addr;
  assign port_addr[PortDr] = dr_head.rd;
  assign port_addr[PortSr] = sr_head.rd;
  assign port_group[PortGw] = gw_head.onehot;
  assign port_group[PortIw] = iw_head.onehot;
  assign port_group[PortDr] = dr_head.onehot;
  assign port_group[PortSr] = sr_head.onehot;

  // bank groups
  logic     [NumGroups-1:0][NumPorts-1:0] group_gnt;
  jg_data_t                               group_rdata[NumGroups];

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic        [NumPorts-1:0] req;
    logic                       write_here;
    logic        [   PortW-1:0] gnt_idx;
    logic                       ram_req;
    logic                       ram_we;
    group_addr_t                ram_addr;
    jg_data_t                   ram_wdata;

    // A read waits while a write of its group is at a port head. A write handed over before
    // a read of the same sub-block, such as the last beat of a gather, is then performed first.
    assign write_here = (port_valid[PortGw] && port_group[PortGw][g]) ||
                        (port_valid[PortIw] && port_group[PortIw][g]);

    for (genvar p = 0; p < NumPorts; p++) begin : g_req
      assign req[p] = port_valid[p] && port_group[p][g] &&
                      ((p == PortGw) || (p == PortIw) || !write_here);
    end

    jg_rr_arb #(
        .N(NumPorts)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(req),
        .advance_i(ram_req),
        .gnt_o(group_gnt[g]),
        .gnt_idx_o(gnt_idx)
    );

    assign ram_req   = |req;
    assign ram_we    = (gnt_idx == PortW'(PortGw)) || (gnt_idx == PortW'(PortIw));
    assign ram_addr  = row_of(port_addr[gnt_idx]);
    assign ram_wdata = (gnt_idx == PortW'(PortGw)) ? gw.data : iw.data;

    jg_ram_1rw #(
        .Depth(GroupDepth),
        .Width(DataW)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(ram_req),
        .we_i(ram_we),
        .addr_i(ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(group_rdata[g])
    );
  end

  always_comb begin
    port_ready = '0;
    for (int g = 0; g < NumGroups; g++) begin
      port_ready |= group_gnt[g];
    end
  end

  // read return: the wrapper output two cycles after the grant, then a response register
  logic   dr_d1_q;
  logic   dr_d2_q;
  logic   sr_d1_q;
  logic   sr_d2_q;
  group_t dr_group_d1_q;
  group_t dr_group_d2_q;
  group_t sr_group_d1_q;
  group_t sr_group_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dr_d1_q        <= 1'b0;
      dr_d2_q        <= 1'b0;
      sr_d1_q        <= 1'b0;
      sr_d2_q        <= 1'b0;
      dr_rsp_valid_o <= 1'b0;
      sr_rsp_valid_o <= 1'b0;
    end else begin
      dr_d1_q        <= port_valid[PortDr] && port_ready[PortDr];
      dr_d2_q        <= dr_d1_q;
      sr_d1_q        <= port_valid[PortSr] && port_ready[PortSr];
      sr_d2_q        <= sr_d1_q;
      dr_rsp_valid_o <= dr_d2_q;
      sr_rsp_valid_o <= sr_d2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    dr_group_d1_q <= port_addr[PortDr].ptr[GroupW-1:0];
    dr_group_d2_q <= dr_group_d1_q;
    sr_group_d1_q <= port_addr[PortSr].ptr[GroupW-1:0];
    sr_group_d2_q <= sr_group_d1_q;
    if (dr_d2_q) begin
      dr_rsp_data_o <= group_rdata[dr_group_d2_q];
    end
    if (sr_d2_q) begin
      sr_rsp_data_o <= group_rdata[sr_group_d2_q];
    end
  end

  // free pool
  logic pool_busy;

  jg_sba_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_valid_o(free_valid_o),
      .free_ready_i(free_ready_i),
      .free_ptr_o(free_ptr_o),
      .ret_valid_i(ret_valid_i),
      .ret_ready_o(ret_ready_o),
      .ret_ptr_i(ret_ptr_i),
      .free_count_o(free_count_o),
      .pool_reset_i(pool_reset_i),
      .busy_o(pool_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= 1'b0;
    end else begin
      busy_o <= (|port_valid) || dr_d1_q || dr_d2_q || sr_d1_q || sr_d2_q || dr_rsp_valid_o ||
                sr_rsp_valid_o || pool_busy || gw_valid_i || iw_valid_i || dr_valid_i || sr_valid_i;
    end
  end

`ifndef SYNTHESIS
  a_gw_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gw_valid_i |-> 32'(gw_i.addr.ptr) < Cfg.SubBlocks);
  a_iw_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iw_valid_i |-> 32'(iw_i.addr.ptr) < Cfg.SubBlocks);
  a_dr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dr_valid_i |-> 32'(dr_addr_i.ptr) < Cfg.SubBlocks);
  a_sr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sr_valid_i |-> 32'(sr_addr_i.ptr) < Cfg.SubBlocks);
  a_gw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gw_valid_i && !gw_ready_o |=> gw_valid_i && $stable(
      gw_i
  ));
  a_iw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iw_valid_i && !iw_ready_o |=> iw_valid_i && $stable(
      iw_i
  ));
  a_dr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dr_valid_i && !dr_ready_o |=> dr_valid_i && $stable(
      dr_addr_i
  ));
  a_sr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sr_valid_i && !sr_ready_o |=> sr_valid_i && $stable(
      sr_addr_i
  ));
  a_one_group_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        group_gnt[0][0],
        group_gnt[1][0],
        group_gnt[2][0],
        group_gnt[3][0],
        group_gnt[4][0],
        group_gnt[5][0],
        group_gnt[6][0],
        group_gnt[7][0]
      }
  ));
`endif

endmodule
