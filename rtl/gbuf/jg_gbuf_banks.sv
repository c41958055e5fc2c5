module jg_gbuf_banks
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned NumPorts = 4,
    localparam int unsigned LineAddrW = GbufIdxW + LineIdxW
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic     [NumPorts-1:0]                req_i,
    input  logic     [NumPorts-1:0]                we_i,
    input  logic     [NumPorts-1:0][LineAddrW-1:0] addr_i,
    input  jg_data_t [NumPorts-1:0]                wdata_i,
    output logic     [NumPorts-1:0]                gnt_o,
    output logic     [NumPorts-1:0]                rvalid_o,
    output jg_data_t [NumPorts-1:0]                rdata_o
);

  localparam int unsigned Banks = Cfg.GbufBanks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned BankDepth = Cfg.GbufEntries * LinesPerGranule / Banks;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  logic     [NumPorts-1:0][   BankW-1:0] port_bank;
  logic     [   Banks-1:0][NumPorts-1:0] bank_req;
  logic     [   Banks-1:0][NumPorts-1:0] bank_gnt;
  logic     [   Banks-1:0][   PortW-1:0] bank_gnt_idx;
  jg_data_t [   Banks-1:0]               bank_rdata;
  logic     [NumPorts-1:0][   BankW-1:0] read_bank_d1;
  logic     [NumPorts-1:0][   BankW-1:0] read_bank_d2;
  logic     [NumPorts-1:0]               read_d1;
  logic     [NumPorts-1:0]               read_d2;

  // Lines of one entry are spread over the banks by their low index bits, offset by the low
  // entry bits. Decoders that run a fixed number of lines apart then write, and their parked
  // reads read, different banks rather than queueing on one.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_bank
    assign port_bank[p] = addr_i[p][BankW-1:0] + addr_i[p][LineIdxW+:BankW];
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int p = 0; p < NumPorts; p++) begin
        bank_req[b][p] = req_i[p] && (port_bank[p] == BankW'(b));
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic                     ram_req;
    logic                     ram_we;
    logic     [BankAddrW-1:0] ram_addr;
    jg_data_t                 ram_wdata;

    jg_rr_arb #(
        .N(NumPorts)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(bank_req[b]),
        .advance_i(|bank_req[b]),
        .gnt_o(bank_gnt[b]),
        .gnt_idx_o(bank_gnt_idx[b])
    );

    assign ram_req   = |bank_req[b];
    assign ram_we    = we_i[bank_gnt_idx[b]];
    assign ram_addr  = BankAddrW'(addr_i[bank_gnt_idx[b]] >> BankW);
    assign ram_wdata = wdata_i[bank_gnt_idx[b]];

    jg_ram_1rw #(
        .Depth(BankDepth),
        .Width(DataW)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(ram_req),
        .we_i(ram_we),
        .addr_i(ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  always_comb begin
    gnt_o = '0;
    for (int b = 0; b < Banks; b++) begin
      gnt_o = gnt_o | bank_gnt[b];
    end
  end

  // read data returns two cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_d1 <= '0;
      read_d2 <= '0;
    end else begin
      read_d1 <= gnt_o & ~we_i;
      read_d2 <= read_d1;
    end
  end

  always_ff @(posedge clk_i) begin
    read_bank_d1 <= port_bank;
    read_bank_d2 <= read_bank_d1;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_rdata
    assign rvalid_o[p] = read_d2[p];
    assign rdata_o[p]  = bank_rdata[read_bank_d2[p]];
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < Banks; b++) begin : g_assert
    a_one_grant_per_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[b]));
    a_granted_when_asked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) |bank_req[b] |-> |bank_gnt[b]);
  end
`endif

endmodule
