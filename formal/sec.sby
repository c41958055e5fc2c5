[tasks]
bmc
cover

[options]
timeout 900
bmc: mode bmc
bmc: depth 19
cover: mode cover
cover: depth 26

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
~cover: read_slang -D SYNTHESIS -D FORMAL jg_pkg.sv jg_sec_queue.sv jg_sec_list.sv jg_sec.sv sec_props.sv sec_harness.sv --top jg_sec_harness
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER jg_pkg.sv jg_sec_queue.sv jg_sec_list.sv jg_sec.sv sec_props.sv sec_harness.sv --top jg_sec_harness
prep -top jg_sec_harness
flatten
techmap t:$shiftx t:$bmux t:$pmux
opt_clean
setundef -anyseq

[files]
../rtl/common/jg_pkg.sv
../rtl/sec/jg_sec_queue.sv
../rtl/sec/jg_sec_list.sv
../rtl/sec/jg_sec.sv
sec_props.sv
sec_harness.sv
