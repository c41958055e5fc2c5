# the change only adds a loop pass that writes past the end of an array, so both sides
# keep the same registers, and a register-matched induction proves them equal
read_slang gold/rtl/common/jg_pkg.sv gold/rtl/common/jg_fifo.sv gold/rtl/common/jg_rr_arb.sv gold/rtl/common/jg_skid.sv gold/rtl/common/jg_ram_tile.sv gold/rtl/common/jg_ram_1rw.sv gold/dv/models/jg_sim_sram.sv gold/dv/models/fakeram7_256x256.sv gold/dv/models/fakeram7_64x256.sv gold/dv/models/fakeram7_256x32.sv gold/dv/models/fakeram7_2048x39.sv gold/dv/models/fakeram7_128x64.sv gold/rtl/gbuf/jg_gbuf_flags.sv gold/rtl/gbuf/jg_gbuf_expand.sv gold/rtl/gbuf/jg_gbuf_lru.sv gold/rtl/gbuf/jg_gbuf_rdq.sv gold/rtl/gbuf/jg_gbuf_banks.sv gold/rtl/gbuf/jg_gbuf_commit.sv gold/rtl/gbuf/jg_gbuf_wb.sv gold/rtl/gbuf/jg_gbuf.sv --top jg_gbuf --blackboxed-module jg_gbuf_banks --blackboxed-module jg_gbuf_expand --blackboxed-module jg_gbuf_flags --blackboxed-module jg_gbuf_lru --blackboxed-module jg_gbuf_rdq --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_128x64
prep -top jg_gbuf
memory_map
opt_clean
rename jg_gbuf gold
design -stash gold
read_slang gate/rtl/common/jg_pkg.sv gate/rtl/common/jg_fifo.sv gate/rtl/common/jg_rr_arb.sv gate/rtl/common/jg_skid.sv gate/rtl/common/jg_ram_tile.sv gate/rtl/common/jg_ram_1rw.sv gate/dv/models/jg_sim_sram.sv gate/dv/models/fakeram7_256x256.sv gate/dv/models/fakeram7_64x256.sv gate/dv/models/fakeram7_256x32.sv gate/dv/models/fakeram7_2048x39.sv gate/dv/models/fakeram7_128x64.sv gate/rtl/gbuf/jg_gbuf_flags.sv gate/rtl/gbuf/jg_gbuf_expand.sv gate/rtl/gbuf/jg_gbuf_lru.sv gate/rtl/gbuf/jg_gbuf_rdq.sv gate/rtl/gbuf/jg_gbuf_banks.sv gate/rtl/gbuf/jg_gbuf_commit.sv gate/rtl/gbuf/jg_gbuf_wb.sv gate/rtl/gbuf/jg_gbuf.sv --top jg_gbuf --blackboxed-module jg_gbuf_banks --blackboxed-module jg_gbuf_expand --blackboxed-module jg_gbuf_flags --blackboxed-module jg_gbuf_lru --blackboxed-module jg_gbuf_rdq --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_128x64
prep -top jg_gbuf
memory_map
opt_clean
rename jg_gbuf gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
