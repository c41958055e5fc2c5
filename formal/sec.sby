[tasks]
prove
bmc
cover

[options]
timeout 900
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 44
cover: mode cover
cover: depth 26

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_SAFETY jg_pkg.sv jg_sec_queue.sv jg_sec_list.sv jg_sec_mnt.sv jg_sec_count.sv jg_sec.sv sec_props.sv sec_harness.sv --top jg_sec_harness
bmc: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_LIVENESS jg_pkg.sv jg_sec_queue.sv jg_sec_list.sv jg_sec_mnt.sv jg_sec_count.sv jg_sec.sv sec_props.sv sec_harness.sv --top jg_sec_harness
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER jg_pkg.sv jg_sec_queue.sv jg_sec_list.sv jg_sec_mnt.sv jg_sec_count.sv jg_sec.sv sec_props.sv sec_harness.sv --top jg_sec_harness
prep -top jg_sec_harness
flatten
techmap t:$shiftx t:$bmux t:$pmux
opt_clean
setundef -anyseq

[files]
../rtl/common/jg_pkg.sv
../rtl/sec/jg_sec_queue.sv
../rtl/sec/jg_sec_list.sv
../rtl/sec/jg_sec_mnt.sv
../rtl/sec/jg_sec_count.sv
../rtl/sec/jg_sec.sv
sec_props.sv
sec_harness.sv
