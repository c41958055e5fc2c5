../../rtl/common/jg_pkg.sv
../../rtl/common/jg_fifo.sv
../../rtl/common/jg_skid.sv
../../rtl/common/jg_ram_tile.sv
../../rtl/common/jg_ram_rf_tile.sv
../../rtl/common/jg_ram_1rw.sv
../../rtl/common/jg_ram_1r1w.sv
../../dv/models/jg_sim_sram.sv
../../dv/models/fakeram7_256x256.sv
../../dv/models/fakeram7_64x256.sv
../../dv/models/fakeram7_256x32.sv
../../dv/models/fakeram7_2048x39.sv
../../dv/models/fakeram7_128x64.sv
../../dv/models/fakeregfile_128x64.sv
../../dv/models/fakeregfile_64x64.sv
../../dv/models/fakeregfile_32x46.sv
-F ../../rtl/stt/jg_stt.f
tb_stt.sv
