# the change adds a pass of the burst select for an arbiter index that the arbiter of three
# classes never gives, so both sides keep the same registers and a register-matched induction
# proves them equal
read_slang gold/rtl/common/jg_pkg.sv gold/rtl/mem/jg_mem_pkg.sv gold/rtl/common/jg_rr_arb.sv gold/rtl/common/jg_fifo.sv gold/rtl/common/jg_skid.sv gold/rtl/mem/jg_mem_wr.sv --top jg_mem_wr
prep -flatten -top jg_mem_wr
memory_map
opt_clean
rename jg_mem_wr gold
design -stash gold
read_slang gate/rtl/common/jg_pkg.sv gate/rtl/mem/jg_mem_pkg.sv gate/rtl/common/jg_rr_arb.sv gate/rtl/common/jg_fifo.sv gate/rtl/common/jg_skid.sv gate/rtl/mem/jg_mem_wr.sv --top jg_mem_wr
prep -flatten -top jg_mem_wr
memory_map
opt_clean
rename jg_mem_wr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 1
equiv_status -assert
