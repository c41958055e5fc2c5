../../rtl/common/jg_pkg.sv
../../rtl/common/jg_fifo.sv
../../rtl/common/jg_skid.sv
../../rtl/common/jg_rr_arb.sv
-F ../../rtl/mem/jg_mem.f
tb_mem.sv
