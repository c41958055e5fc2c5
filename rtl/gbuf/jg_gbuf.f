jg_gbuf_flags.sv
jg_gbuf_expand.sv
jg_gbuf_lru.sv
jg_gbuf_rdq.sv
jg_gbuf_banks.sv
jg_gbuf_commit.sv
jg_gbuf_wb.sv
jg_gbuf_fill.sv
jg_gbuf_issue.sv
jg_gbuf_enc.sv
jg_gbuf_write.sv
jg_gbuf_mnt.sv
jg_gbuf_read.sv
jg_gbuf_state.sv
jg_gbuf_status.sv
jg_gbuf_pick.sv
jg_gbuf.sv
