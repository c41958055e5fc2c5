module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem_rdata;
  logic [45:0] merged;

  // masked write as a read-modify-write of the model array
  assign merged = (mem_rdata & ~wmask_in) | (wdata_in & wmask_in);

  jg_sim_sram #(
      .Depth(32),
      .Width(46)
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
