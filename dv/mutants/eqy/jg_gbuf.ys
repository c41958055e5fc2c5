# the change only adds a loop pass that writes past the end of an array, so both sides
# keep the same registers, and a register-matched induction proves them equal
read_slang gold/rtl/common/jg_pkg.sv gold/rtl/gbuf/jg_gbuf_lru.sv gold/rtl/gbuf/jg_gbuf_pick.sv --top jg_gbuf_pick --blackboxed-module jg_gbuf_lru
prep -top jg_gbuf_pick
memory_map
opt_clean
rename jg_gbuf_pick gold
design -stash gold
read_slang gate/rtl/common/jg_pkg.sv gate/rtl/gbuf/jg_gbuf_lru.sv gate/rtl/gbuf/jg_gbuf_pick.sv --top jg_gbuf_pick --blackboxed-module jg_gbuf_lru
prep -top jg_gbuf_pick
memory_map
opt_clean
rename jg_gbuf_pick gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
