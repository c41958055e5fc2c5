+incdir+../common
../../rtl/common/jg_pkg.sv
../../rtl/common/jg_fifo.sv
../../rtl/common/jg_skid.sv
../../rtl/common/jg_rr_arb.sv
../../rtl/common/jg_clk_gate.sv
../../rtl/dcmp/jg_dcmp_pkg.sv
../../rtl/dcmp/jg_dcmp_parse_tab.sv
../../rtl/dcmp/jg_dcmp_parse_scan.sv
../../rtl/dcmp/jg_dcmp_parse_check.sv
../../rtl/dcmp/jg_dcmp_parse.sv
../../rtl/dcmp/jg_dcmp_seq_fifo.sv
../../rtl/dcmp/jg_dcmp_copy.sv
../../rtl/dcmp/jg_dcmp_engine.sv
../../rtl/dcmp/jg_dcmp.sv
tb_dcmp.sv
