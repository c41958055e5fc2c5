module jg_ram_rf_tile #(
    parameter  int unsigned Kind  = 0,
    localparam int unsigned AddrW = 7,
    localparam int unsigned DataW = 64
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [DataW-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [DataW-1:0] wdata_i
);

  // one ASAP7 fakeregfile macro, mask fully set because writes are whole words
  if (Kind == 0) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(re_i),
        .raddr_in(raddr_i[6:0]),
        .rdata_out(rdata_o[63:0]),
        .wen_in(we_i),
        .waddr_in(waddr_i[6:0]),
        .wdata_in(wdata_i[63:0]),
        .wmask_in({64{1'b1}})
    );
  end else if (Kind == 1) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(re_i),
        .raddr_in(raddr_i[5:0]),
        .rdata_out(rdata_o[63:0]),
        .wen_in(we_i),
        .waddr_in(waddr_i[5:0]),
        .wdata_in(wdata_i[63:0]),
        .wmask_in({64{1'b1}})
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk(clk_i),
        .wclk(clk_i),
        .ren_in(re_i),
        .raddr_in(raddr_i[4:0]),
        .rdata_out(rdata_o[45:0]),
        .wen_in(we_i),
        .waddr_in(waddr_i[4:0]),
        .wdata_in(wdata_i[45:0]),
        .wmask_in({46{1'b1}})
    );
    assign rdata_o[63:46] = '0;
  end

endmodule
