rtl/host_trk/jg_host_trk_rd.sv
rtl/host_trk/jg_host_trk_wr.sv
rtl/host_trk/jg_host_trk.sv
