`include "sec_harness.sv"
`include "sec_drive.sv"

`ifdef VERILATOR
// the coverage build takes a bind by module name only, so the properties also watch the unit
// inside the small harness below, where they hold as well because they are proved on it
bind jg_sec jg_sec_props #(
    .Cfg  (Cfg),
    .mnt_t(mnt_t)
) u_sec_props (.*);
`else
bind jg_sec : tb.dut jg_sec_props #(
    .Cfg  (Cfg),
    .mnt_t(mnt_t)
) u_sec_props (.*);
`endif

// the small harness runs beside the unit testbench, so the ownership check runs with the list
// engine in the simulator as well
bind tb jg_sec_drive u_sec_drive (
    .clk_i (clk),
    .rst_ni(rst_n)
);
