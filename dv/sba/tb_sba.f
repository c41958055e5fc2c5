../../rtl/common/jg_pkg.sv
../../rtl/common/jg_rr_arb.sv
../../rtl/common/jg_skid.sv
../../rtl/common/jg_ram_tile.sv
../../rtl/common/jg_ram_1rw.sv
../../dv/models/jg_sim_sram.sv
../../dv/models/fakeram7_256x256.sv
../../dv/models/fakeram7_64x256.sv
../../dv/models/fakeram7_256x32.sv
../../dv/models/fakeram7_2048x39.sv
../../dv/models/fakeram7_128x64.sv
-F ../../rtl/sba/jg_sba.f
tb_sba.sv
