jg_mem_pkg.sv
jg_mem_track.sv
jg_mem_hazard.sv
jg_mem_client.sv
jg_mem_gather.sv
jg_mem_scatter.sv
jg_mem_rd.sv
jg_mem_wr.sv
jg_mem_chan.sv
jg_mem.sv
