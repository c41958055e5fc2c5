jg_ctl.sv
