jg_ctl_mnt.sv
jg_ctl.sv
