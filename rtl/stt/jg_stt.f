jg_stt_pkg.sv
jg_stt_mshr.sv
jg_stt_pick.sv
jg_stt_tags.sv
jg_stt_ways.sv
jg_stt_spare.sv
jg_stt_slots.sv
jg_stt_decide.sv
jg_stt_port.sv
jg_stt_lookup.sv
jg_stt_out.sv
jg_stt_maint.sv
jg_stt.sv
