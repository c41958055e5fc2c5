module jg_ram_tile #(
    parameter  int unsigned Kind  = 0,
    localparam int unsigned AddrW = 11,
    localparam int unsigned DataW = 256
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [DataW-1:0] wdata_i,
    output logic [DataW-1:0] rdata_o
);

  // one ASAP7 fakeram macro, data left-justified at bit 0
  if (Kind == 0) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i[7:0]),
        .wd_in(wdata_i[255:0]),
        .rd_out(rdata_o[255:0])
    );
  end else if (Kind == 1) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i[5:0]),
        .wd_in(wdata_i[255:0]),
        .rd_out(rdata_o[255:0])
    );
  end else if (Kind == 2) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i[7:0]),
        .wd_in(wdata_i[31:0]),
        .rd_out(rdata_o[31:0])
    );
    assign rdata_o[255:32] = '0;
  end else if (Kind == 3) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i[10:0]),
        .wd_in(wdata_i[38:0]),
        .rd_out(rdata_o[38:0])
    );
    assign rdata_o[255:39] = '0;
  end else begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i[6:0]),
        .wd_in(wdata_i[63:0]),
        .rd_out(rdata_o[63:0])
    );
    assign rdata_o[255:64] = '0;
  end

endmodule
