jg_gen.sv
