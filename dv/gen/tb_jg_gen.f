../../rtl/common/jg_pkg.sv
../../rtl/common/jg_clk_gate.sv
-F ../../rtl/gen/jg_gen.f
tb_jg_gen.sv
