jg_tag_pkg.sv
jg_tag_arb.sv
jg_tag_port.sv
jg_tag_take.sv
jg_tag_idx_fifo.sv
jg_tag_free.sv
jg_tag_issue.sv
jg_tag_compare.sv
jg_tag_decide.sv
jg_tag_state.sv
jg_tag_lookup.sv
jg_tag_pay.sv
jg_tag_ports.sv
jg_tag_evict_wait.sv
jg_tag_fill.sv
jg_tag_fills.sv
jg_tag_ins.sv
jg_tag_evict.sv
jg_tag_evict_ctl.sv
jg_tag_evicts.sv
jg_tag_maint.sv
jg_tag_release.sv
jg_tag.sv
