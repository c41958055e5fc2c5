../../rtl/common/jg_pkg.sv
../../rtl/common/jg_fifo.sv
../../rtl/common/jg_skid.sv
../../rtl/common/jg_rr_arb.sv
../../rtl/common/jg_clk_gate.sv
../../rtl/common/jg_ram_1rw.sv
../../rtl/common/jg_ram_1r1w.sv
../../rtl/common/jg_ram_tile.sv
../../rtl/common/jg_ram_rf_tile.sv
-F ../../rtl/tag/jg_tag.f
-F ../../rtl/gen/jg_gen.f
../models/fakeram7_128x64.sv
../models/fakeram7_2048x39.sv
../models/fakeram7_256x256.sv
../models/fakeram7_256x32.sv
../models/fakeram7_64x256.sv
../models/fakeregfile_128x64.sv
../models/fakeregfile_32x46.sv
../models/fakeregfile_64x64.sv
../models/jg_sim_sram.sv
tb_jg_tag.sv
