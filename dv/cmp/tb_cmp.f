+incdir+../common
../../rtl/common/jg_pkg.sv
../../rtl/cmp/jg_cmp_pkg.sv
../../rtl/common/jg_fifo.sv
../../rtl/common/jg_skid.sv
../../rtl/common/jg_rr_arb.sv
../../rtl/common/jg_clk_gate.sv
../../rtl/common/jg_ram_1r1w.sv
../../rtl/common/jg_ram_rf_tile.sv
../../rtl/cmp/jg_cmp_hash.sv
../../rtl/cmp/jg_cmp_walk.sv
../../rtl/cmp/jg_cmp_sel.sv
../../rtl/cmp/jg_cmp_pack_piece.sv
../../rtl/cmp/jg_cmp_pack_store.sv
../../rtl/cmp/jg_cmp_pack.sv
../../rtl/cmp/jg_cmp_eng.sv
../../rtl/cmp/jg_cmp.sv
../../dv/models/jg_sim_sram.sv
../../dv/models/fakeregfile_128x64.sv
../../dv/models/fakeregfile_64x64.sv
../../dv/models/fakeregfile_32x46.sv
tb_cmp.sv
