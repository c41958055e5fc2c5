../rtl/common/jg_pkg.sv
../rtl/common/jg_fifo.sv
../rtl/common/jg_rr_arb.sv
../rtl/common/jg_ram_tile.sv
../rtl/common/jg_ram_rf_tile.sv
../rtl/common/jg_ram_1r1w.sv
../dv/models/fakeram7_128x64.sv
../dv/models/fakeram7_2048x39.sv
../dv/models/fakeram7_256x256.sv
../dv/models/fakeram7_256x32.sv
../dv/models/fakeram7_64x256.sv
../dv/models/fakeregfile_128x64.sv
../dv/models/fakeregfile_32x46.sv
../dv/models/fakeregfile_64x64.sv
../dv/models/jg_sim_sram.sv
../rtl/host_trk/jg_host_trk_pick.sv
../rtl/host_trk/jg_host_trk_issue.sv
../rtl/host_trk/jg_host_trk_rd.sv
../rtl/host_trk/jg_host_trk_wr.sv
../rtl/host_trk/jg_host_trk.sv
../formal/host_trk_props.sv
../formal/host_trk_harness.sv
../formal/tb_host_trk.sv
