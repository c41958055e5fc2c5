[tasks]
order
progress
cover

[options]
timeout 420
order: mode prove
progress: mode prove
progress: depth 28
cover: mode cover
cover: depth 16

[engines]
order: abc scorr; dc2; scorr; pdr
progress: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_ORDER -G LineW=1 -G BufferBound=4 jg_pkg.sv jg_fifo.sv jg_rr_arb.sv jg_ram_1r1w.sv jg_host_trk_pick.sv jg_host_trk_issue.sv jg_host_trk_rd.sv jg_host_trk_wr.sv jg_host_trk.sv host_trk_props.sv host_trk_harness.sv --top jg_host_trk_harness
progress: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_PROGRESS -G LineW=1 -G BufferBound=4 -G RdBound=26 -G WrBound=26 jg_pkg.sv jg_fifo.sv jg_rr_arb.sv jg_ram_1r1w.sv jg_host_trk_pick.sv jg_host_trk_issue.sv jg_host_trk_rd.sv jg_host_trk_wr.sv jg_host_trk.sv host_trk_props.sv host_trk_harness.sv --top jg_host_trk_harness
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER -G LineW=1 -G BufferBound=4 jg_pkg.sv jg_fifo.sv jg_rr_arb.sv jg_ram_1r1w.sv jg_host_trk_pick.sv jg_host_trk_issue.sv jg_host_trk_rd.sv jg_host_trk_wr.sv jg_host_trk.sv host_trk_props.sv host_trk_harness.sv --top jg_host_trk_harness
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
../rtl/host_trk/jg_host_trk_pick.sv
../rtl/host_trk/jg_host_trk_issue.sv
../rtl/host_trk/jg_host_trk_rd.sv
../rtl/host_trk/jg_host_trk_wr.sv
../rtl/host_trk/jg_host_trk.sv
host_trk_props.sv
host_trk_harness.sv
