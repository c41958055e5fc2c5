jg_cmp_pkg.sv
jg_cmp_hash.sv
jg_cmp_walk.sv
jg_cmp_sel.sv
jg_cmp_pack_piece.sv
jg_cmp_pack_store.sv
jg_cmp_pack.sv
jg_cmp_eng.sv
jg_cmp.sv
