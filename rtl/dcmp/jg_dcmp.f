jg_dcmp_pkg.sv
jg_dcmp_parse_tab.sv
jg_dcmp_parse_scan.sv
jg_dcmp_parse_check.sv
jg_dcmp_parse.sv
jg_dcmp_seq_fifo.sv
jg_dcmp_copy.sv
jg_dcmp_engine.sv
jg_dcmp.sv
