[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
~cover: read_slang -D SYNTHESIS -D FORMAL -D JG_FORMAL_SUB_BLOCKS=4 jg_pkg.sv jg_ram_1rw.sv jg_ram_tile.sv jg_sba_pool.sv sba_props.sv sba_harness.sv --top jg_sba_pool_harness
cover: read_slang -D SYNTHESIS -D FORMAL -D COVER -D JG_FORMAL_SUB_BLOCKS=4 jg_pkg.sv jg_ram_1rw.sv jg_ram_tile.sv jg_sba_pool.sv sba_props.sv sba_harness.sv --top jg_sba_pool_harness
prep -top jg_sba_pool_harness

[files]
../rtl/common/jg_pkg.sv
../rtl/common/jg_ram_1rw.sv
../rtl/common/jg_ram_tile.sv
../rtl/sba/jg_sba_pool.sv
sba_props.sv
sba_harness.sv
