../../rtl/common/jg_pkg.sv
../../rtl/common/jg_fifo.sv
../../rtl/common/jg_rr_arb.sv
../../rtl/common/jg_skid.sv
../../rtl/common/jg_ram_tile.sv
../../rtl/common/jg_ram_1rw.sv
../models/jg_sim_sram.sv
../models/fakeram7_256x256.sv
../models/fakeram7_64x256.sv
../models/fakeram7_256x32.sv
../models/fakeram7_2048x39.sv
../models/fakeram7_128x64.sv
../../rtl/gbuf/jg_gbuf_flags.sv
../../rtl/gbuf/jg_gbuf_expand.sv
../../rtl/gbuf/jg_gbuf_lru.sv
../../rtl/gbuf/jg_gbuf_rdq.sv
../../rtl/gbuf/jg_gbuf_banks.sv
../../rtl/gbuf/jg_gbuf_commit.sv
../../rtl/gbuf/jg_gbuf_wb.sv
../../rtl/gbuf/jg_gbuf_fill.sv
../../rtl/gbuf/jg_gbuf_issue.sv
../../rtl/gbuf/jg_gbuf_enc.sv
../../rtl/gbuf/jg_gbuf_write.sv
../../rtl/gbuf/jg_gbuf_mnt.sv
../../rtl/gbuf/jg_gbuf_read.sv
../../rtl/gbuf/jg_gbuf_state.sv
../../rtl/gbuf/jg_gbuf_status.sv
../../rtl/gbuf/jg_gbuf_pick.sv
../../rtl/gbuf/jg_gbuf.sv
tb_gbuf.sv
