module jg_gbuf
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type rd_req_t = jg_rd_req_t,
    parameter type rd_rsp_t = jg_rd_rsp_t,
    parameter type wr_req_t = jg_wr_req_t,
    parameter type wr_rsp_t = jg_wr_rsp_t,
    parameter type fill_req_t = jg_fill_req_t,
    parameter type fill_rsp_t = jg_fill_rsp_t,
    parameter type line_t = jg_line_wr_t,
    parameter type wb_job_t = jg_wb_job_t,
    parameter type enc_rd_t = jg_gbuf_rd_req_t,
    parameter type enc_rsp_t = jg_gbuf_rd_rsp_t,
    parameter type ins_done_t = jg_ins_done_t,
    parameter type mnt_t = jg_mnt_req_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // host tracker
    input  logic                      rd_req_valid_i,
    output logic                      rd_req_ready_o,
    input  rd_req_t                   rd_req_i,
    output logic                      rd_rsp_valid_o,
    input  logic                      rd_rsp_ready_i,
    output rd_rsp_t                   rd_rsp_o,
    input  logic [Cfg.RdOutstanding-1:0] rd_head_i,
    input  logic                      wr_req_valid_i,
    output logic                      wr_req_ready_o,
    input  wr_req_t                   wr_req_i,
    output logic                      wr_rsp_valid_o,
    output wr_rsp_t                   wr_rsp_o,
    // fills
    output logic                      fill_req_valid_o,
    input  logic                      fill_req_ready_i,
    output fill_req_t                 fill_req_o,
    input  logic                      fill_rsp_valid_i,
    output logic                      fill_rsp_ready_o,
    input  fill_rsp_t                 fill_rsp_i,
    input  logic                      line_valid_i,
    output logic                      line_ready_o,
    input  line_t                     line_i,
    input  logic         [Cfg.NumDcmp-1:0] accept_valid_i,
    input  jg_gbuf_idx_t [Cfg.NumDcmp-1:0] accept_entry_i,
    // write-back
    output logic                      wb_valid_o,
    input  logic                      wb_ready_i,
    output wb_job_t                   wb_o,
    input  logic                      enc_rd_valid_i,
    output logic                      enc_rd_ready_o,
    input  enc_rd_t                   enc_rd_i,
    output logic                      enc_rsp_valid_o,
    output enc_rsp_t                  enc_rsp_o,
    input  logic                      ins_done_valid_i,
    input  ins_done_t                 ins_done_i,
    // claims
    output logic                      claim_valid_o,
    input  logic                      claim_ready_i,
    input  logic                      claim_stop_i,
    output logic                      claim_rel_o,
    // maintenance
    input  logic                      mnt_valid_i,
    output logic                      mnt_ready_o,
    input  mnt_t                      mnt_i,
    output logic                      mnt_done_o,
    // status
    output logic                      wr_held_o,
    output logic         [GbufIdxW:0] dirty_count_o,
    output logic                      busy_o,
    output jg_stat_evt_t              stat_o,
    output logic                      err_valid_o,
    output jg_err_t                   err_o
);

  localparam int unsigned Entries = Cfg.GbufEntries;
  localparam int unsigned Lines = LinesPerGranule;
  localparam int unsigned CountW = GbufIdxW + 1;
  localparam int unsigned LineAddrW = GbufIdxW + LineIdxW;
  localparam int unsigned RelW = GbufIdxW + 2;

  // data RAM ports
  localparam int unsigned PortFill = 0;
  localparam int unsigned PortRead = 1;
  localparam int unsigned PortHost = 2;
  localparam int unsigned PortEnc = 3;
  localparam int unsigned NumPorts = 4;

  typedef logic [Entries-1:0] entry_vec_t;

  // entry state
  entry_vec_t                                      valid_q;
  jg_granule_t  [ Entries-1:0]                     granule_q;
  entry_vec_t                                      dirty_q;
  entry_vec_t                                      poison_q;
  entry_vec_t                                      fill_want_q;
  entry_vec_t                                      wb_want_q;
  entry_vec_t                                      forced_q;
  entry_vec_t                                      flight_q;
  entry_vec_t                                      fire_wait_q;
  entry_vec_t                                      ins_wait_q;
  logic         [ Entries-1:0][    Lines-1:0]      line_valid_q;
  logic         [ Entries-1:0][    Lines-1:0]      written_q;
  logic         [ Entries-1:0][    Lines-1:0]      uniform_q;
  logic         [ Entries-1:0][    Lines-1:0][7:0] value_q;
  logic         [ Entries-1:0][         39:0]      tail_q;

  // data RAM
  logic         [NumPorts-1:0]                     port_req;
  logic         [NumPorts-1:0]                     port_we;
  logic         [NumPorts-1:0][LineAddrW-1:0]      port_addr;
  jg_data_t     [NumPorts-1:0]                     port_wdata;
  logic         [NumPorts-1:0]                     port_gnt;
  logic         [NumPorts-1:0]                     port_rvalid;
  jg_data_t     [NumPorts-1:0]                     port_rdata;

  // shared status
  logic                                            struct_block;
  entry_vec_t                                      fill_busy;
  entry_vec_t                                      presenting;
  entry_vec_t                                      pinned;
  entry_vec_t                                      entry_idle;
  logic         [  CountW-1:0]                     dirty_count;

  // fill path
  jg_gbuf_idx_t                                    fs_entry_q;
  jg_line_idx_t                                    fs_line_q;
  logic                                            fs_store;
  logic                                            fs_uniform;
  logic         [         7:0]                     fs_value;
  logic         [        39:0]                     fs_tail;
  entry_vec_t                                      fs_vec;
  logic                                            fs_oldest;
  entry_vec_t                                      exp_use;
  entry_vec_t                                      fill_start;
  jg_gbuf_idx_t                                    fr_entry;
  logic                                            fill_err_fire;
  entry_vec_t                                      fill_err_vec;
  entry_vec_t                                      written_any;
  logic                                            fill_done_fire;
  logic                                            err_arm_q;
  logic                                            fill_busy_any;
  entry_vec_t                                      fill_show;
  logic                                            fs_show;

  // reads
  logic                                            rd_err;
  jg_granule_t                                     rd_granule;
  entry_vec_t                                      rd_fill_set;
  logic                                            read_busy;
  entry_vec_t                                      fill_set;
  entry_vec_t                                      rd_hit_mask;
  logic                                            rd_hit;
  jg_gbuf_idx_t                                    rd_park_entry;
  logic                                            rd_alloc;
  logic                                            rd_done;
  logic                                            rd_starved;
  logic                                            rd_hold;

  // parked reads and their issue
  entry_vec_t                                      rdq_pending;
  entry_vec_t                                      ri_vec;
  logic                                            enc_busy;

  // writes, held write and claims
  logic                                            claim_fire;
  logic                                            claim_return;
  logic                                            claim_own_q;
  logic                                            held_alloc_req;
  logic                                            held_alloc;
  logic                                            held_alloc_fill;
  jg_granule_t                                     held_granule;
  logic                                            held_unbound;
  entry_vec_t                                      held_mask;
  logic                                            wq_to_cm;
  logic                                            wq_done;
  logic                                            wr_hit;
  jg_gbuf_idx_t                                    wr_idx;
  logic                                            held_consume;
  jg_gbuf_idx_t                                    held_e;
  entry_vec_t                                      held_fill_set;
  logic         [         1:0]                     new_dirty;
  logic                                            write_busy;

  // allocation
  logic                                            victim_found;
  jg_gbuf_idx_t                                    victim_idx;
  entry_vec_t                                      victim_vec;
  logic                                            alloc_fire;
  entry_vec_t                                      alloc_vec;
  jg_granule_t                                     alloc_granule;
  logic                                            alloc_fill;

  // commit stage
  logic                                            cm_valid;
  jg_gbuf_idx_t                                    cm_entry;
  entry_vec_t                                      cm_vec;
  logic                                            cm_store;
  jg_line_idx_t                                    cm_line;
  logic                                            cm_uniform;
  logic         [         7:0]                     cm_value;
  logic         [        39:0]                     cm_tail;

  // write-back
  entry_vec_t                                      wb_fill_need;
  jg_gbuf_idx_t                                    wb_entry;
  logic                                            wb_want_set;
  jg_gbuf_idx_t                                    wb_want_entry;
  logic                                            wb_idle;
  logic                                            wb_select;
  logic                                            wb_fire;
  logic                                            rsp_hold;

  // maintenance
  logic                                            mnt_flush;
  logic                                            mnt_drop_wait;
  logic                                            mnt_zero_wait;
  entry_vec_t                                      zero_hit_vec;
  entry_vec_t                                      zero_hold;
  entry_vec_t                                      zero_fence;
  logic                                            mnt_drop_fire;
  entry_vec_t                                      drop_mask;
  logic         [      RelW:0]                     rel_pending;
  logic                                            mnt_busy;

  // status
  logic                                            busy_d;

  // Lookups, allocations and commits stop while a failed fill is armed and while a drop
  // waits, so both are decided from flops and the entries they test cannot change meanwhile.
  assign struct_block = err_arm_q || mnt_drop_wait || mnt_zero_wait;

  // A failed fill drops an entry with no host-written lines, which is never dirty. A write that
  // the commit stage will store counts as written, because its entry was made dirty as it was
  // loaded. An error write names no entry in cm_vec and keeps none.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      fill_err_vec[e] = fill_err_fire && (fr_entry == jg_gbuf_idx_t'(e));
      written_any[e]  = (written_q[e] != '0) || (cm_valid && cm_vec[e]);
    end
  end

  // data RAM banks
  jg_gbuf_banks #(
      .Cfg(Cfg),
      .NumPorts(NumPorts)
  ) u_banks (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(port_req),
      .we_i(port_we),
      .addr_i(port_addr),
      .wdata_i(port_wdata),
      .gnt_o(port_gnt),
      .rvalid_o(port_rvalid),
      .rdata_o(port_rdata)
  );

  assign port_we[PortFill]    = 1'b1;
  assign port_we[PortRead]    = 1'b0;
  assign port_wdata[PortRead] = '0;
  assign port_we[PortEnc]     = 1'b0;
  assign port_wdata[PortEnc]  = '0;

  // fills: decoded lines, the expander, fill requests and responses
  jg_gbuf_fill #(
      .Cfg(Cfg),
      .fill_req_t(fill_req_t),
      .fill_rsp_t(fill_rsp_t),
      .line_t(line_t)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_valid_i(line_valid_i),
      .line_ready_o(line_ready_o),
      .line_i(line_i),
      .accept_valid_i(accept_valid_i),
      .accept_entry_i(accept_entry_i),
      .show_o(fill_show),
      .fs_show_o(fs_show),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_req_o(fill_req_o),
      .fill_rsp_valid_i(fill_rsp_valid_i),
      .fill_rsp_ready_o(fill_rsp_ready_o),
      .fill_rsp_i(fill_rsp_i),
      .valid_i(valid_q),
      .granule_i(granule_q),
      .fill_want_i(fill_want_q),
      .written_i(written_q),
      .drop_i(drop_mask),
      .fence_i(zero_fence),
      .cm_store_i(cm_store),
      .cm_entry_i(cm_entry),
      .cm_line_i(cm_line),
      .ram_req_o(port_req[PortFill]),
      .ram_addr_o(port_addr[PortFill]),
      .ram_wdata_o(port_wdata[PortFill]),
      .ram_gnt_i(port_gnt[PortFill]),
      .fs_entry_o(fs_entry_q),
      .fs_line_o(fs_line_q),
      .fs_store_o(fs_store),
      .fs_uniform_o(fs_uniform),
      .fs_value_o(fs_value),
      .fs_tail_o(fs_tail),
      .fs_vec_o(fs_vec),
      .fs_oldest_o(fs_oldest),
      .exp_use_o(exp_use),
      .fill_start_o(fill_start),
      .fr_entry_o(fr_entry),
      .fill_err_o(fill_err_fire),
      .fill_done_o(fill_done_fire),
      .fill_busy_o(fill_busy),
      .err_arm_o(err_arm_q),
      .busy_o(fill_busy_any)
  );

  // reads: lookup, parking and issue
  jg_gbuf_read #(
      .Cfg(Cfg),
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i(rd_req_i),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_ready_i(rd_rsp_ready_i),
      .rd_rsp_o(rd_rsp_o),
      .rd_head_i(rd_head_i),
      .valid_i(valid_q),
      .granule_i(granule_q),
      .line_valid_i(line_valid_q),
      .poison_i(poison_q),
      .fill_busy_i(fill_busy),
      .block_i(struct_block),
      .fs_store_i(fs_store),
      .fs_entry_i(fs_entry_q),
      .fs_line_i(fs_line_q),
      .fs_data_i(port_wdata[PortFill]),
      .show_i(fill_show),
      .fs_show_i(fs_show),
      .fs_oldest_i(fs_oldest),
      .written_i(written_q),
      .fill_err_i(fill_err_fire),
      .fr_entry_i(fr_entry),
      .victim_found_i(victim_found),
      .victim_idx_i(victim_idx),
      .held_alloc_req_i(held_alloc_req),
      .held_alloc_i(held_alloc),
      .held_unbound_i(held_unbound),
      .held_granule_i(held_granule),
      .drop_i(drop_mask),
      .alloc_vec_i(alloc_vec),
      .hold_i(rd_hold),
      .alloc_o(rd_alloc),
      .starved_o(rd_starved),
      .granule_o(rd_granule),
      .hit_mask_o(rd_hit_mask),
      .want_fill_o(rd_fill_set),
      .done_o(rd_done),
      .hit_o(rd_hit),
      .park_entry_o(rd_park_entry),
      .err_o(rd_err),
      .pending_o(rdq_pending),
      .issue_vec_o(ri_vec),
      .ram_req_o(port_req[PortRead]),
      .ram_addr_o(port_addr[PortRead]),
      .ram_gnt_i(port_gnt[PortRead]),
      .ram_rdata_i(port_rdata[PortRead]),
      .busy_o(read_busy)
  );

  // writes: lookup, the held write and its claim
  jg_gbuf_write #(
      .Cfg(Cfg),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .wr_req_i(wr_req_i),
      .wr_rsp_valid_o(wr_rsp_valid_o),
      .wr_rsp_o(wr_rsp_o),
      .rsp_hold_i(rsp_hold),
      .claim_valid_o(claim_valid_o),
      .claim_ready_i(claim_ready_i),
      .claim_stop_i(claim_stop_i),
      .wr_held_o(wr_held_o),
      .claim_fire_o(claim_fire),
      .claim_return_o(claim_return),
      .claim_own_o(claim_own_q),
      .valid_i(valid_q),
      .granule_i(granule_q),
      .line_valid_i(line_valid_q),
      .show_i(fill_show),
      .written_i(written_q),
      .dirty_i(dirty_q),
      .poison_i(poison_q),
      .presenting_i(presenting),
      .fill_busy_i(fill_busy),
      .drop_i(drop_mask),
      .dirty_count_i(dirty_count),
      .block_i(struct_block),
      .fill_err_i(fill_err_fire),
      .fr_entry_i(fr_entry),
      .victim_found_i(victim_found),
      .victim_idx_i(victim_idx),
      .alloc_vec_i(alloc_vec),
      .rd_granule_i(rd_granule),
      .alloc_req_o(held_alloc_req),
      .alloc_o(held_alloc),
      .alloc_fill_o(held_alloc_fill),
      .held_granule_o(held_granule),
      .held_unbound_o(held_unbound),
      .held_mask_o(held_mask),
      .cm_valid_o(cm_valid),
      .cm_entry_o(cm_entry),
      .cm_vec_o(cm_vec),
      .cm_store_o(cm_store),
      .cm_line_o(cm_line),
      .cm_uniform_o(cm_uniform),
      .cm_value_o(cm_value),
      .cm_tail_o(cm_tail),
      .ram_req_o(port_req[PortHost]),
      .ram_we_o(port_we[PortHost]),
      .ram_addr_o(port_addr[PortHost]),
      .ram_wdata_o(port_wdata[PortHost]),
      .ram_gnt_i(port_gnt[PortHost]),
      .ram_rvalid_i(port_rvalid[PortHost]),
      .ram_rdata_i(port_rdata[PortHost]),
      .direct_o(wq_to_cm),
      .done_o(wq_done),
      .hit_o(wr_hit),
      .wr_idx_o(wr_idx),
      .consume_o(held_consume),
      .held_entry_o(held_e),
      .fill_set_o(held_fill_set),
      .new_dirty_o(new_dirty),
      .busy_o(write_busy)
  );

  // victims and write-back choices
  jg_gbuf_pick #(
      .Cfg(Cfg)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_q),
      .dirty_i(dirty_q),
      .poison_i(poison_q),
      .line_valid_i(line_valid_q),
      .wb_want_i(wb_want_q),
      .flight_i(flight_q),
      .forced_i(forced_q),
      .fill_busy_i(fill_busy),
      .pinned_i(pinned),
      .dirty_count_i(dirty_count),
      .rd_touch_i(rd_done),
      .rd_entry_i(rd_park_entry),
      .rd_hit_i(rd_hit_mask),
      .rd_starved_i(rd_starved),
      .wr_touch_i(wq_to_cm),
      .wr_entry_i(wr_idx),
      .held_i(held_mask),
      .held_alloc_req_i(held_alloc_req),
      .held_alloc_i(held_alloc),
      .new_dirty_i(new_dirty),
      .claim_wait_i(claim_valid_o && !claim_ready_i),
      .cm_valid_i(cm_valid),
      .cm_entry_i(cm_entry),
      .drop_wait_i(mnt_drop_wait),
      .zero_hold_i(zero_hold),
      .wb_idle_i(wb_idle),
      .victim_found_o(victim_found),
      .victim_idx_o(victim_idx),
      .victim_vec_o(victim_vec),
      .wb_select_o(wb_select),
      .wb_entry_o(wb_entry),
      .wb_fill_need_o(wb_fill_need),
      .want_o(wb_want_set),
      .want_entry_o(wb_want_entry),
      .rd_hold_o(rd_hold)
  );

  // Write answers wait while a write-back that a trigger started is wanted or in flight, so the
  // engines it keeps busy are idle by the last answer. FLUSH write-backs do not hold them.
  assign rsp_hold = wb_want_set || (forced_q != '0);

  assign alloc_fire = held_alloc || rd_alloc;
  assign alloc_granule = held_alloc ? held_granule : rd_granule;
  assign alloc_fill = held_alloc ? held_alloc_fill : 1'b1;
  assign alloc_vec = alloc_fire ? victim_vec : '0;

  jg_gbuf_enc #(
      .enc_rd_t (enc_rd_t),
      .enc_rsp_t(enc_rsp_t)
  ) u_enc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enc_rd_valid_i(enc_rd_valid_i),
      .enc_rd_ready_o(enc_rd_ready_o),
      .enc_rd_i(enc_rd_i),
      .enc_rsp_valid_o(enc_rsp_valid_o),
      .enc_rsp_o(enc_rsp_o),
      .ram_req_o(port_req[PortEnc]),
      .ram_addr_o(port_addr[PortEnc]),
      .ram_gnt_i(port_gnt[PortEnc]),
      .ram_rdata_i(port_rdata[PortEnc]),
      .busy_o(enc_busy)
  );

  jg_gbuf_wb #(
      .Cfg(Cfg),
      .wb_job_t(wb_job_t)
  ) u_wb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .select_i(wb_select),
      .select_entry_i(wb_entry),
      .write_valid_i(cm_valid),
      .write_entry_i(cm_entry),
      .granule_i(granule_q),
      .uniform_i(uniform_q),
      .value_i(value_q),
      .tail_i(tail_q),
      .poison_i(poison_q),
      .idle_o(wb_idle),
      .busy_o(presenting),
      .wb_valid_o(wb_valid_o),
      .wb_ready_i(wb_ready_i),
      .wb_o(wb_o),
      .fire_o(wb_fire)
  );

  // maintenance and claim releases
  // an entry in use is neither dropped nor chosen as a victim
  assign zero_hold = mnt_zero_wait ? zero_hit_vec : '0;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_idle[e] = !fill_busy[e] && !rdq_pending[e] && !flight_q[e] && !presenting[e] &&
                      !ri_vec[e] && !cm_vec[e] && !fs_vec[e] && !exp_use[e];
      pinned[e] = !entry_idle[e] || zero_hold[e];
    end
  end

  jg_gbuf_mnt #(
      .Cfg  (Cfg),
      .mnt_t(mnt_t)
  ) u_mnt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready_o),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done_o),
      .valid_i(valid_q),
      .granule_i(granule_q),
      .dirty_i(dirty_q),
      .fill_drop_i(fill_err_vec & ~written_any),
      .idle_i(entry_idle),
      .flush_done_i((fire_wait_q == '0) && (ins_wait_q == '0)),
      .flush_start_o(mnt_flush),
      .drop_wait_o(mnt_drop_wait),
      .zero_wait_o(mnt_zero_wait),
      .zero_hit_o(zero_hit_vec),
      .fence_o(zero_fence),
      .drop_fire_o(mnt_drop_fire),
      .drop_mask_o(drop_mask),
      .release_i(claim_return),
      .claim_rel_o(claim_rel_o),
      .rel_pending_o(rel_pending),
      .busy_o(mnt_busy)
  );

  // a fill is wanted by a read, the held write or a write-back of an incomplete entry
  assign fill_set = rd_fill_set | held_fill_set | wb_fill_need;

  jg_gbuf_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fill_start_i(fill_start),
      .fill_set_i(fill_set),
      .fill_err_i(fill_err_vec),
      .fs_store_i(fs_store),
      .fs_entry_i(fs_entry_q),
      .fs_line_i(fs_line_q),
      .fs_uniform_i(fs_uniform),
      .fs_value_i(fs_value),
      .fs_tail_i(fs_tail),
      .cm_store_i(cm_store),
      .cm_entry_i(cm_entry),
      .cm_line_i(cm_line),
      .cm_uniform_i(cm_uniform),
      .cm_value_i(cm_value),
      .cm_tail_i(cm_tail),
      .want_i(wb_want_set),
      .want_entry_i(wb_want_entry),
      .consume_i(held_consume),
      .consume_entry_i(held_e),
      .wb_fire_i(wb_fire),
      .wb_entry_i(wb_o.entry),
      .ins_done_i(ins_done_valid_i),
      .ins_entry_i(ins_done_i.entry),
      .flush_start_i(mnt_flush),
      .drop_i(drop_mask),
      .alloc_i(alloc_vec),
      .alloc_granule_i(alloc_granule),
      .alloc_fill_i(alloc_fill),
      .valid_o(valid_q),
      .granule_o(granule_q),
      .dirty_o(dirty_q),
      .dirty_count_o(dirty_count),
      .poison_o(poison_q),
      .fill_want_o(fill_want_q),
      .wb_want_o(wb_want_q),
      .forced_o(forced_q),
      .flight_o(flight_q),
      .fire_wait_o(fire_wait_q),
      .ins_wait_o(ins_wait_q),
      .line_valid_o(line_valid_q),
      .written_o(written_q),
      .uniform_o(uniform_q),
      .value_o(value_q),
      .tail_o(tail_q)
  );

  // status
  assign busy_d = (fill_busy != '0) || (flight_q != '0) || ((wb_want_q & dirty_q) != '0) ||
                  !wb_idle || read_busy || fill_busy_any || enc_busy || write_busy || mnt_busy;

  jg_gbuf_status u_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_hit_i(rd_done && rd_hit),
      .wr_hit_i(wq_done && wr_hit),
      .rd_err_i(rd_err),
      .rd_granule_i(rd_granule),
      .wb_fire_i(wb_fire),
      .busy_i(busy_d),
      .dirty_count_i(dirty_count),
      .dirty_count_o(dirty_count_o),
      .busy_o(busy_o),
      .stat_o(stat_o),
      .err_valid_o(err_valid_o),
      .err_o(err_o)
  );

  // read only by the assertions
  logic unused_checks;
  assign unused_checks = ^{ins_done_i.granule, mnt_drop_fire, rel_pending, claim_fire};

`ifndef SYNTHESIS
  // the assertions sample the reset through disable iff, which is not a logic path
  /* verilator lint_off SYNCASYNCNET */
  logic [RelW+1:0] claims_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claims_q <= '0;
    end else begin
      claims_q <= claims_q + (RelW + 2)'(claim_fire) - (RelW + 2)'(wb_fire) -
                  (RelW + 2)'(claim_rel_o);
    end
  end

  // every claim is held by a dirty entry, the held write or a pending release
  a_claims_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claims_q == (RelW + 2)'(dirty_count) + (RelW + 2)'(claim_own_q) + (RelW + 2)'(rel_pending));



  a_no_drop_in_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_mask & (flight_q | presenting)) == '0);
  a_no_drop_with_readers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_drop_fire |-> (drop_mask & rdq_pending) == '0);
  a_dirty_has_host_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_err_fire && !written_any[fr_entry] |-> !dirty_q[fr_entry]);
  a_decoded_fill_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_done_fire |-> (&line_valid_q[fr_entry]));
  a_ins_done_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ins_done_valid_i |-> flight_q[ins_done_i.entry] &&
    granule_q[ins_done_i.entry] == ins_done_i.granule);
  a_single_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_alloc && rd_alloc));
  /* verilator lint_on SYNCASYNCNET */

  // cover points
  cp_hit_during_own_write_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rd_done && rd_hit && ((rd_hit_mask & (flight_q | presenting)) != '0));
  cp_write_during_write_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cm_store && (flight_q[cm_entry] || presenting[cm_entry]));
  cp_fill_error_poisons :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_err_fire && (written_q[fr_entry] != '0));
  cp_fill_error_drops :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_err_fire && (written_q[fr_entry] == '0));
`endif

endmodule
