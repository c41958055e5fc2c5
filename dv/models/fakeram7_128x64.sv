module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  // one-port macro: a write leaves the read data unchanged
  jg_sim_sram #(
      .Depth(128),
      .Width(64)
  ) u_array (
      .rclk_i(clk),
      .wclk_i(clk),
      .re_i(ce_in && !we_in),
      .raddr_i(addr_in),
      .rdata_o(rd_out),
      .we_i(ce_in && we_in),
      .waddr_i(addr_in),
      .wdata_i(wd_in)
  );

endmodule
