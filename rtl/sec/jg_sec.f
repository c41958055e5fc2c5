jg_sec_queue.sv
jg_sec_list.sv
jg_sec_mnt.sv
jg_sec_count.sv
jg_sec.sv
