jg_host_trk_rd.sv
jg_host_trk_wr.sv
jg_host_trk.sv
