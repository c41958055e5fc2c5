../../rtl/common/jg_pkg.sv
../../rtl/ctl/jg_ctl_mnt.sv
../../rtl/ctl/jg_ctl.sv
../../dv/ctl/jg_ctl_tb.sv
