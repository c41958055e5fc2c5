[tasks]
bmc
progress
cover

[options]
timeout 420
progress: timeout 1800
bmc: mode bmc
bmc: depth 10
progress: mode bmc
progress: depth 37
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
progress: abc scorr; dc2; scorr; bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS -D FORMAL jg_pkg.sv jg_fifo.sv jg_rr_arb.sv jg_ram_1r1w.sv jg_host_trk_rd.sv jg_host_trk_wr.sv jg_host_trk.sv host_trk_props.sv host_trk_harness.sv --top jg_host_trk_harness
progress: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_PROGRESS jg_pkg.sv jg_fifo.sv jg_rr_arb.sv jg_ram_1r1w.sv jg_host_trk_rd.sv jg_host_trk_wr.sv jg_host_trk.sv host_trk_props.sv host_trk_harness.sv --top jg_host_trk_harness
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER jg_pkg.sv jg_fifo.sv jg_rr_arb.sv jg_ram_1r1w.sv jg_host_trk_rd.sv jg_host_trk_wr.sv jg_host_trk.sv host_trk_props.sv host_trk_harness.sv --top jg_host_trk_harness
prep -top jg_host_trk_harness
flatten
memory_map
setundef -init -zero
opt -full
opt_dff -sat
techmap t:$shiftx t:$bmux t:$pmux
opt_clean
setundef -anyseq

[files]
../rtl/common/jg_pkg.sv
../rtl/common/jg_fifo.sv
../rtl/common/jg_rr_arb.sv
../rtl/common/jg_ram_1r1w.sv
../rtl/host_trk/jg_host_trk_rd.sv
../rtl/host_trk/jg_host_trk_wr.sv
../rtl/host_trk/jg_host_trk.sv
host_trk_props.sv
host_trk_harness.sv
