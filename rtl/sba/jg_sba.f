jg_sba_pool.sv
jg_sba.sv
