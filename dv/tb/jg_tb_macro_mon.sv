module jg_tb_macro_mon (
  input logic clk,
  input logic enable
);
  import jg_tb_pkg::*;

  initial macro_models++;

  // sampled on the testbench clock, because an engine's macros sit on its gated clock
  always @(posedge clk) begin
    if (enable === 1'b1) begin
      macro_enable_cycles++;
      if (power_quiet) begin
        if (power_faults == 0) power_fault_msg = $sformatf("%m: chip enable high while idle");
        power_faults++;
      end
    end
  end

endmodule

bind fakeram7_128x64 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ce_in));
bind fakeram7_2048x39 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ce_in));
bind fakeram7_256x256 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ce_in));
bind fakeram7_256x32 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ce_in));
bind fakeram7_64x256 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ce_in));
bind fakeregfile_128x64 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ren_in || wen_in));
bind fakeregfile_32x46 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ren_in || wen_in));
bind fakeregfile_64x64 jg_tb_macro_mon u_power_mon (.clk(jg_tb.clk), .enable(ren_in || wen_in));
