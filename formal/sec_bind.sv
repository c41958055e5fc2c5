`include "sec_harness.sv"
`include "sec_drive.sv"

bind jg_sec : tb.dut jg_sec_props #(
    .Cfg  (Cfg),
    .mnt_t(mnt_t)
) u_sec_props (.*);

// the small harness runs beside the unit testbench, so the ownership check runs with the list
// engine in the simulator as well
bind tb jg_sec_drive u_sec_drive (
    .clk_i (clk),
    .rst_ni(rst_n)
);
