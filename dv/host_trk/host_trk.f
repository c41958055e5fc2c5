../../rtl/common/jg_pkg.sv
../../rtl/common/jg_fifo.sv
../../rtl/common/jg_rr_arb.sv
../../rtl/common/jg_ram_1r1w.sv
../../rtl/common/jg_ram_rf_tile.sv
../../dv/models/jg_sim_sram.sv
../../dv/models/fakeregfile_64x64.sv
../../dv/models/fakeregfile_128x64.sv
../../dv/models/fakeregfile_32x46.sv
../../rtl/host_trk/jg_host_trk_pick.sv
../../rtl/host_trk/jg_host_trk_issue.sv
../../rtl/host_trk/jg_host_trk_rd.sv
../../rtl/host_trk/jg_host_trk_wr.sv
../../rtl/host_trk/jg_host_trk.sv
../../dv/host_trk/jg_host_trk_tb.sv
