jg_mem_track.sv
jg_mem_gather.sv
jg_mem_scatter.sv
jg_mem.sv
