jg_gen_state.sv
jg_gen_sweep.sv
jg_gen_scan.sv
jg_gen_pool.sv
jg_gen.sv
