+incdir+../common
+incdir+.
jg_tb_pkg.sv
jg_tb_dram.sv
jg_tb_macro_mon.sv
jg_tb.sv
