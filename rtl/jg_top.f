common/jg_pkg.sv
cmp/jg_cmp_pkg.sv
dcmp/jg_dcmp_pkg.sv
tag/jg_tag_pkg.sv
common/jg_fifo.sv
common/jg_skid.sv
common/jg_rr_arb.sv
common/jg_clk_gate.sv
common/jg_ram_tile.sv
common/jg_ram_rf_tile.sv
common/jg_ram_1rw.sv
common/jg_ram_1r1w.sv
host_trk/jg_host_trk_pick.sv
host_trk/jg_host_trk_issue.sv
host_trk/jg_host_trk_rd.sv
host_trk/jg_host_trk_wr.sv
host_trk/jg_host_trk.sv
gbuf/jg_gbuf_flags.sv
gbuf/jg_gbuf_expand.sv
gbuf/jg_gbuf_lru.sv
gbuf/jg_gbuf_rdq.sv
gbuf/jg_gbuf_banks.sv
gbuf/jg_gbuf_commit.sv
gbuf/jg_gbuf_wb.sv
gbuf/jg_gbuf_fill.sv
gbuf/jg_gbuf_issue.sv
gbuf/jg_gbuf_enc.sv
gbuf/jg_gbuf_write.sv
gbuf/jg_gbuf_mnt.sv
gbuf/jg_gbuf_read.sv
gbuf/jg_gbuf_state.sv
gbuf/jg_gbuf_status.sv
gbuf/jg_gbuf_pick.sv
gbuf/jg_gbuf.sv
tag/jg_tag_arb.sv
tag/jg_tag_port.sv
tag/jg_tag_take.sv
tag/jg_tag_idx_fifo.sv
tag/jg_tag_free.sv
tag/jg_tag_issue.sv
tag/jg_tag_compare.sv
tag/jg_tag_decide.sv
tag/jg_tag_state.sv
tag/jg_tag_lookup.sv
tag/jg_tag_pay.sv
tag/jg_tag_ports.sv
tag/jg_tag_evict_wait.sv
tag/jg_tag_fill.sv
tag/jg_tag_fills.sv
tag/jg_tag_ins.sv
tag/jg_tag_evict.sv
tag/jg_tag_evict_ctl.sv
tag/jg_tag_evicts.sv
tag/jg_tag_maint.sv
tag/jg_tag_release.sv
tag/jg_tag.sv
gen/jg_gen_state.sv
gen/jg_gen_sweep.sv
gen/jg_gen_scan.sv
gen/jg_gen_pool.sv
gen/jg_gen.sv
stt/jg_stt_pkg.sv
stt/jg_stt_mshr.sv
stt/jg_stt_pick.sv
stt/jg_stt_tags.sv
stt/jg_stt_ways.sv
stt/jg_stt_spare.sv
stt/jg_stt_slots.sv
stt/jg_stt_decide.sv
stt/jg_stt_port.sv
stt/jg_stt_lookup.sv
stt/jg_stt_out.sv
stt/jg_stt_maint.sv
stt/jg_stt.sv
sba/jg_sba_pool.sv
sba/jg_sba.sv
sec/jg_sec_queue.sv
sec/jg_sec_list.sv
sec/jg_sec_mnt.sv
sec/jg_sec_count.sv
sec/jg_sec.sv
mem/jg_mem_pkg.sv
mem/jg_mem_track.sv
mem/jg_mem_hazard.sv
mem/jg_mem_client.sv
mem/jg_mem_gather.sv
mem/jg_mem_scatter.sv
mem/jg_mem_rd.sv
mem/jg_mem_wr.sv
mem/jg_mem_chan.sv
mem/jg_mem.sv
dcmp/jg_dcmp_parse_tab.sv
dcmp/jg_dcmp_parse_scan.sv
dcmp/jg_dcmp_parse_check.sv
dcmp/jg_dcmp_parse.sv
dcmp/jg_dcmp_seq_fifo.sv
dcmp/jg_dcmp_copy.sv
dcmp/jg_dcmp_engine.sv
dcmp/jg_dcmp.sv
cmp/jg_cmp_hash.sv
cmp/jg_cmp_walk.sv
cmp/jg_cmp_sel.sv
cmp/jg_cmp_pack_piece.sv
cmp/jg_cmp_pack_store.sv
cmp/jg_cmp_pack.sv
cmp/jg_cmp_eng.sv
cmp/jg_cmp.sv
ctl/jg_ctl_mnt.sv
ctl/jg_ctl.sv
top/jg_top.sv
