../../rtl/common/jg_pkg.sv
-F ../../rtl/sec/jg_sec.f
tb_sec.sv
