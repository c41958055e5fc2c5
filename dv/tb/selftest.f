+define+JG_TB_SELFTEST
+incdir+../common
+incdir+.
../../rtl/common/jg_pkg.sv
jg_tb_standin.sv
jg_tb_pkg.sv
jg_tb_dram.sv
jg_tb.sv
