module jg_sim_sram #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             rclk_i,
    input  logic             wclk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  logic [Width-1:0] mem[Depth];

  always @(posedge rclk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

  always @(posedge wclk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

endmodule
