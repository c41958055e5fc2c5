rtl/ctl/jg_ctl.sv
