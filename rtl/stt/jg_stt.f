jg_stt_mshr.sv
jg_stt.sv
