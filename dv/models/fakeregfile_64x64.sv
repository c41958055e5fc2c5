module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_rdata;
  logic [63:0] merged;

  // masked write as a read-modify-write of the model array
  assign merged = (mem_rdata & ~wmask_in) | (wdata_in & wmask_in);

  jg_sim_sram #(
      .Depth(64),
      .Width(64)
  ) u_array (
      .rclk_i(rclk),
      .wclk_i(wclk),
      .re_i(ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out),
      .we_i(wen_in),
      .waddr_i(waddr_in),
      .wdata_i(merged)
  );

  assign mem_rdata = u_array.mem[waddr_in];

endmodule
