jg_host_trk_pick.sv
jg_host_trk_issue.sv
jg_host_trk_rd.sv
jg_host_trk_wr.sv
jg_host_trk.sv
