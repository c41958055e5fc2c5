jg_sec_queue.sv
jg_sec_list.sv
jg_sec.sv
