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
  localparam int unsigned HitPendW = 6;

  // data RAM ports
  localparam int unsigned PortFill = 0;
  localparam int unsigned PortRead = 1;
  localparam int unsigned PortHost = 2;
  localparam int unsigned PortEnc = 3;
  localparam int unsigned NumPorts = 4;

  typedef logic [Entries-1:0] entry_vec_t;

  function automatic jg_gbuf_idx_t first_index(entry_vec_t vec);
    jg_gbuf_idx_t idx;
    idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = jg_gbuf_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [CountW-1:0] count_ones(entry_vec_t vec);
    logic [CountW-1:0] count;
    count = '0;
    for (int i = 0; i < Entries; i++) begin
      count = count + CountW'(vec[i]);
    end
    return count;
  endfunction

  function automatic entry_vec_t onehot(jg_gbuf_idx_t idx);
    entry_vec_t vec;
    vec      = '0;
    vec[idx] = 1'b1;
    return vec;
  endfunction

  // entry state
  entry_vec_t                                      valid_q;
  jg_granule_t  [ Entries-1:0]                     granule_q;
  entry_vec_t                                      dirty_q;
  entry_vec_t                                      poison_q;
  entry_vec_t                                      fill_want_q;
  entry_vec_t                                      fill_run_q;
  entry_vec_t                                      wb_want_q;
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
  entry_vec_t                                      lines_ready;
  entry_vec_t                                      pinned;
  entry_vec_t                                      entry_idle;
  logic         [  CountW-1:0]                     dirty_count;
  logic         [  CountW-1:0]                     queued_count;

  // fill path
  logic                                            fs_valid_q;
  jg_gbuf_idx_t                                    fs_entry_q;
  jg_line_idx_t                                    fs_line_q;
  logic                                            fs_store;
  logic                                            fs_expand_end;
  logic                                            fs_uniform;
  logic         [         7:0]                     fs_value;
  logic         [        39:0]                     fs_tail;
  logic                                            exp_busy;
  jg_gbuf_idx_t                                    exp_entry;
  entry_vec_t                                      fill_start;
  logic                                            frq_valid_q;
  jg_gbuf_idx_t                                    frq_entry_q;
  logic                                            frq_fire;
  logic                                            fr_fire;
  jg_gbuf_idx_t                                    fr_entry;
  logic                                            fill_err_fire;
  logic                                            fill_done_fire;
  logic                                            err_arm_q;
  logic                                            fill_busy_any;

  // read lookup
  logic                                            rd_skid_valid_q;
  rd_req_t                                         rd_skid_q;
  logic                                            rd_advance;
  logic                                            rd_q_valid;
  rd_req_t                                         rd_q;
  entry_vec_t                                      rd_hit_vec;
  entry_vec_t                                      rd_line_vec;
  entry_vec_t                                      rd_hit_mask;
  logic                                            rd_hit;
  jg_gbuf_idx_t                                    rd_idx;
  logic                                            rd_line_now;
  logic                                            rd_poison;
  logic                                            rd_park_ready;
  logic                                            rd_park_err;
  jg_gbuf_idx_t                                    rd_park_entry;
  logic                                            rd_alloc;
  logic                                            rd_done;
  logic                                            rd_wants_fill;
  logic                                            rd_starved;

  // parked reads and their issue
  logic                                            rdq_out_valid;
  logic                                            rdq_out_ready;
  logic         [ RdSlotW-1:0]                     rdq_out_slot;
  jg_gbuf_idx_t                                    rdq_out_entry;
  jg_line_idx_t                                    rdq_out_line;
  logic                                            rdq_out_err;
  entry_vec_t                                      rdq_pending;
  logic                                            rdq_empty;
  logic                                            ri_valid_q;
  jg_gbuf_idx_t                                    ri_entry_q;
  logic                                            issue_busy;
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
  logic                                            cm_load;
  logic         [ RdSlotW-1:0]                     cm_load_slot;
  jg_gbuf_idx_t                                    cm_load_entry;
  jg_line_idx_t                                    cm_load_line;
  logic         [   StrbW-1:0]                     cm_load_strb;
  jg_data_t                                        cm_load_data;
  logic                                            cm_load_err;
  logic                                            wq_to_cm;
  logic                                            wq_done;
  logic                                            wr_hit;
  jg_gbuf_idx_t                                    wr_idx;
  logic                                            held_consume;
  jg_gbuf_idx_t                                    held_e;
  logic                                            held_wants_fill;
  logic         [         1:0]                     new_dirty;
  logic                                            write_busy;

  // allocation
  entry_vec_t                                      victim_base;
  entry_vec_t                                      victim_free;
  entry_vec_t                                      victim_clean;
  entry_vec_t                                      victim_oldest;
  logic                                            victim_found;
  jg_gbuf_idx_t                                    victim_idx;
  logic                                            alloc_fire;
  jg_gbuf_idx_t                                    alloc_idx;
  jg_granule_t                                     alloc_granule;
  logic                                            alloc_fill;

  // commit stage
  logic                                            cm_free;
  logic                                            cm_valid;
  jg_gbuf_idx_t                                    cm_entry;
  logic                                            cm_store;
  jg_line_idx_t                                    cm_line;
  logic                                            cm_uniform;
  logic         [         7:0]                     cm_value;
  logic         [        39:0]                     cm_tail;

  // write-back
  entry_vec_t                                      wb_cand;
  entry_vec_t                                      wb_oldest;
  entry_vec_t                                      wb_fill_need;
  logic                                            wb_idle;
  logic                                            wb_select;
  entry_vec_t                                      fired_mask;
  entry_vec_t                                      ins_mask;
  logic                                            wb_fire;
  entry_vec_t                                      trig_cand;
  entry_vec_t                                      trig_oldest;
  logic         [  CountW+1:0]                     future_dirty;
  logic                                            trig_lookahead;
  logic                                            trig_demand;
  logic                                            trig_victim;
  logic                                            trigger;
  logic                                            trig_pend_q;
  jg_gbuf_idx_t                                    trig_idx_q;

  // maintenance
  logic                                            mnt_flush;
  logic                                            mnt_drop_wait;
  logic                                            mnt_zero_wait;
  entry_vec_t                                      zero_hit_vec;
  logic                                            mnt_drop_fire;
  entry_vec_t                                      mnt_drop_mask;
  entry_vec_t                                      drop_mask;
  logic         [      RelW:0]                     rel_pending;
  logic                                            mnt_busy;

  // status
  logic                                            busy_d;
  logic                                            err_rd_q;
  logic                                            err_fill_q;
  jg_granule_t                                     err_rd_granule_q;
  jg_granule_t                                     err_fill_granule_q;
  logic         [HitPendW-1:0]                     hit_pend_q;
  logic         [         1:0]                     hit_add;

  // Lookups, allocations and commits stop while a failed fill is armed and while a drop
  // waits, so both are decided from flops and the entries they test cannot change meanwhile.
  assign struct_block = err_arm_q || mnt_drop_wait || mnt_zero_wait;
  assign dirty_count  = count_ones(dirty_q);
  assign queued_count = count_ones(wb_want_q & dirty_q & ~flight_q);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      fill_busy[e]   = fill_want_q[e] || fill_run_q[e] ||
                       (frq_valid_q && frq_entry_q == jg_gbuf_idx_t'(e));
      lines_ready[e] = (&line_valid_q[e]) || poison_q[e];
      rd_hit_vec[e] = valid_q[e] && (granule_q[e] == rd_q.granule);
      rd_line_vec[e] = line_valid_q[e][rd_q.line];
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
      .cm_store_i(cm_store),
      .cm_entry_i(cm_entry),
      .cm_line_i(cm_line),
      .ram_req_o(port_req[PortFill]),
      .ram_addr_o(port_addr[PortFill]),
      .ram_wdata_o(port_wdata[PortFill]),
      .ram_gnt_i(port_gnt[PortFill]),
      .fs_valid_o(fs_valid_q),
      .fs_entry_o(fs_entry_q),
      .fs_line_o(fs_line_q),
      .fs_store_o(fs_store),
      .fs_expand_end_o(fs_expand_end),
      .fs_uniform_o(fs_uniform),
      .fs_value_o(fs_value),
      .fs_tail_o(fs_tail),
      .exp_busy_o(exp_busy),
      .exp_entry_o(exp_entry),
      .fill_start_o(fill_start),
      .frq_valid_o(frq_valid_q),
      .frq_entry_o(frq_entry_q),
      .frq_fire_o(frq_fire),
      .fr_fire_o(fr_fire),
      .fr_entry_o(fr_entry),
      .fill_err_o(fill_err_fire),
      .fill_done_o(fill_done_fire),
      .err_arm_o(err_arm_q),
      .busy_o(fill_busy_any)
  );

  // read lookup, fed straight from the port or from the skid register when the lookup stalls
  assign rd_req_ready_o = !rd_skid_valid_q;
  assign rd_advance     = !rd_q_valid || rd_done;
  assign rd_hit         = |rd_hit_vec;
  assign rd_idx         = first_index(rd_hit_vec);
  assign rd_hit_mask    = rd_q_valid ? rd_hit_vec : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q_valid      <= 1'b0;
      rd_skid_valid_q <= 1'b0;
    end else if (rd_advance) begin
      rd_q_valid      <= rd_skid_valid_q || rd_req_valid_i;
      rd_skid_valid_q <= 1'b0;
    end else if (rd_req_valid_i && rd_req_ready_o) begin
      rd_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_advance) begin
      rd_q <= rd_skid_valid_q ? rd_skid_q : rd_req_i;
    end else if (rd_req_valid_i && rd_req_ready_o) begin
      rd_skid_q <= rd_req_i;
    end
  end

  // a line stored by the fill stage this cycle counts as valid already
  assign rd_line_now = ((rd_hit_vec & rd_line_vec) != '0) ||
                       (fs_store && rd_hit_vec[fs_entry_q] && fs_line_q == rd_q.line);
  assign rd_poison = ((rd_hit_vec & poison_q) != '0);

  // held writes take the allocation port first, and a read of the granule they allocate waits
  assign rd_starved = rd_q_valid && !rd_hit && !victim_found;
  assign rd_alloc   = rd_q_valid && !rd_hit && !struct_block && victim_found && !held_alloc &&
                      !(held_unbound && held_granule == rd_q.granule);
  assign rd_done = rd_q_valid && !struct_block && (rd_hit || rd_alloc);
  assign rd_park_entry = rd_hit ? rd_idx : victim_idx;
  assign rd_park_ready = rd_hit && (rd_line_now || rd_poison);
  assign rd_park_err = rd_hit && !rd_line_now && rd_poison;
  assign rd_wants_fill = rd_q_valid && !struct_block && rd_hit && !rd_line_now && !rd_poison &&
                         ((rd_hit_vec & fill_busy) == '0);

  jg_gbuf_rdq #(
      .Cfg(Cfg)
  ) u_rdq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .park_valid_i(rd_done),
      .park_slot_i(rd_q.slot),
      .park_entry_i(rd_park_entry),
      .park_line_i(rd_q.line),
      .park_ready_i(rd_park_ready),
      .park_err_i(rd_park_err),
      .wake_valid_i(fs_store),
      .wake_entry_i(fs_entry_q),
      .wake_line_i(fs_line_q),
      .fail_valid_i(fill_err_fire),
      .fail_entry_i(fr_entry),
      .out_valid_o(rdq_out_valid),
      .out_ready_i(rdq_out_ready),
      .out_slot_o(rdq_out_slot),
      .out_entry_o(rdq_out_entry),
      .out_line_o(rdq_out_line),
      .out_err_o(rdq_out_err),
      .pending_o(rdq_pending),
      .empty_o(rdq_empty)
  );

  jg_gbuf_issue #(
      .rd_rsp_t(rd_rsp_t)
  ) u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rdq_valid_i(rdq_out_valid),
      .rdq_ready_o(rdq_out_ready),
      .rdq_slot_i(rdq_out_slot),
      .rdq_entry_i(rdq_out_entry),
      .rdq_line_i(rdq_out_line),
      .rdq_err_i(rdq_out_err),
      .ram_req_o(port_req[PortRead]),
      .ram_addr_o(port_addr[PortRead]),
      .ram_gnt_i(port_gnt[PortRead]),
      .ram_rdata_i(port_rdata[PortRead]),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_ready_i(rd_rsp_ready_i),
      .rd_rsp_o(rd_rsp_o),
      .issue_valid_o(ri_valid_q),
      .issue_entry_o(ri_entry_q),
      .busy_o(issue_busy)
  );

  // writes: lookup, the held write and its claim
  jg_gbuf_write #(
      .Cfg(Cfg),
      .wr_req_t(wr_req_t)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .wr_req_i(wr_req_i),
      .claim_valid_o(claim_valid_o),
      .claim_ready_i(claim_ready_i),
      .wr_held_o(wr_held_o),
      .claim_fire_o(claim_fire),
      .claim_return_o(claim_return),
      .claim_own_o(claim_own_q),
      .valid_i(valid_q),
      .granule_i(granule_q),
      .line_valid_i(line_valid_q),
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
      .alloc_req_o(held_alloc_req),
      .alloc_o(held_alloc),
      .alloc_fill_o(held_alloc_fill),
      .held_granule_o(held_granule),
      .held_unbound_o(held_unbound),
      .held_mask_o(held_mask),
      .cm_free_i(cm_free),
      .cm_load_o(cm_load),
      .cm_slot_o(cm_load_slot),
      .cm_entry_o(cm_load_entry),
      .cm_line_o(cm_load_line),
      .cm_strb_o(cm_load_strb),
      .cm_data_o(cm_load_data),
      .cm_err_o(cm_load_err),
      .direct_o(wq_to_cm),
      .done_o(wq_done),
      .hit_o(wr_hit),
      .wr_idx_o(wr_idx),
      .consume_o(held_consume),
      .held_entry_o(held_e),
      .wants_fill_o(held_wants_fill),
      .new_dirty_o(new_dirty),
      .busy_o(write_busy)
  );

  // victims: free entries first, then the least recently used clean one
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      pinned[e] = fill_busy[e] || rdq_pending[e] || flight_q[e] || presenting[e] ||
                  (ri_valid_q && ri_entry_q == jg_gbuf_idx_t'(e)) ||
                  (cm_valid && cm_entry == jg_gbuf_idx_t'(e)) ||
                  (fs_valid_q && fs_entry_q == jg_gbuf_idx_t'(e)) ||
                  (exp_busy && exp_entry == jg_gbuf_idx_t'(e)) ||
                  (mnt_zero_wait && zero_hit_vec[e]);
    end
  end

  assign victim_base  = ~dirty_q & ~pinned & ~rd_hit_mask & ~held_mask;
  assign victim_free  = victim_base & ~valid_q;
  assign victim_clean = victim_base & valid_q;
  assign victim_found = (victim_base != '0);

  jg_gbuf_lru #(
      .Entries(Entries),
      .Queries(3)
  ) u_lru (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .touch_a_i(rd_done),
      .touch_a_idx_i(rd_park_entry),
      .touch_b_i(wq_to_cm || held_alloc),
      .touch_b_idx_i(held_alloc ? victim_idx : wr_idx),
      .set_i({trig_cand, wb_cand, victim_clean}),
      .oldest_o({trig_oldest, wb_oldest, victim_oldest})
  );

  assign victim_idx = (victim_free != '0) ? first_index(victim_free) : first_index(victim_oldest);

  assign alloc_fire = held_alloc || rd_alloc;
  assign alloc_idx = victim_idx;
  assign alloc_granule = held_alloc ? held_granule : rd_q.granule;
  assign alloc_fill = held_alloc ? held_alloc_fill : 1'b1;

  // commit stage: host line writes and read-modify-write
  jg_gbuf_commit #(
      .wr_rsp_t(wr_rsp_t)
  ) u_commit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(cm_load),
      .load_slot_i(cm_load_slot),
      .load_entry_i(cm_load_entry),
      .load_line_i(cm_load_line),
      .load_strb_i(cm_load_strb),
      .load_data_i(cm_load_data),
      .load_err_i(cm_load_err),
      .free_o(cm_free),
      .valid_o(cm_valid),
      .entry_o(cm_entry),
      .ram_req_o(port_req[PortHost]),
      .ram_we_o(port_we[PortHost]),
      .ram_addr_o(port_addr[PortHost]),
      .ram_wdata_o(port_wdata[PortHost]),
      .ram_gnt_i(port_gnt[PortHost]),
      .ram_rvalid_i(port_rvalid[PortHost]),
      .ram_rdata_i(port_rdata[PortHost]),
      .store_o(cm_store),
      .store_line_o(cm_line),
      .store_uniform_o(cm_uniform),
      .store_value_o(cm_value),
      .store_tail_o(cm_tail),
      .wr_rsp_valid_o(wr_rsp_valid_o),
      .wr_rsp_o(wr_rsp_o)
  );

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

  // write-back selection
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      wb_cand[e] = wb_want_q[e] && dirty_q[e] && !flight_q[e] && lines_ready[e] &&
                   !(cm_valid && cm_entry == jg_gbuf_idx_t'(e));
      wb_fill_need[e] = wb_want_q[e] && dirty_q[e] && !lines_ready[e] && !fill_busy[e];
    end
  end

  assign wb_select  = wb_idle && (wb_cand != '0) && !mnt_drop_wait;
  assign fired_mask = wb_fire ? onehot(wb_o.entry) : '0;
  assign ins_mask   = ins_done_valid_i ? onehot(ins_done_i.entry) : '0;

  jg_gbuf_wb #(
      .Cfg(Cfg),
      .wb_job_t(wb_job_t)
  ) u_wb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .select_i(wb_select),
      .select_entry_i(first_index(wb_oldest)),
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

  // write-back triggers: look-ahead over the held and next write, demand, starved allocation
  assign trig_cand = dirty_q & ~wb_want_q & ~flight_q;
  assign future_dirty = (CountW + 2)'(dirty_count) + (CountW + 2)'(new_dirty);
  assign trig_lookahead = future_dirty > (CountW + 2)'(Cfg.DirtyMax) + (CountW + 2)'(queued_count);
  assign trig_demand = claim_valid_o && !claim_ready_i && (queued_count == '0);
  assign trig_victim = (rd_starved || (held_alloc_req && !victim_found)) &&
                       (queued_count == '0) && (flight_q == '0);
  assign trigger = (trig_cand != '0) && (trig_lookahead || trig_demand || trig_victim) &&
                   !mnt_drop_wait && !trig_pend_q;

  // the trigger takes effect a cycle later, and no new one is decided in that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_pend_q <= 1'b0;
      trig_idx_q  <= '0;
    end else begin
      trig_pend_q <= trigger;
      trig_idx_q  <= first_index(trig_oldest);
    end
  end

  // maintenance and claim releases
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_idle[e] = !fill_busy[e] && !rdq_pending[e] && !flight_q[e] && !presenting[e] &&
                      !(ri_valid_q && ri_entry_q == jg_gbuf_idx_t'(e)) &&
                      !(cm_valid && cm_entry == jg_gbuf_idx_t'(e)) &&
                      !(fs_valid_q && fs_entry_q == jg_gbuf_idx_t'(e)) &&
                      !(exp_busy && exp_entry == jg_gbuf_idx_t'(e));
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
      .idle_i(entry_idle),
      .flush_done_i((fire_wait_q == '0) && (ins_wait_q == '0)),
      .flush_start_o(mnt_flush),
      .drop_wait_o(mnt_drop_wait),
      .zero_wait_o(mnt_zero_wait),
      .zero_hit_o(zero_hit_vec),
      .drop_fire_o(mnt_drop_fire),
      .drop_mask_o(mnt_drop_mask),
      .release_i(claim_return),
      .claim_rel_o(claim_rel_o),
      .rel_pending_o(rel_pending),
      .busy_o(mnt_busy)
  );

  // a failed fill drops an entry with no host-written lines, which is never dirty
  always_comb begin
    drop_mask = mnt_drop_mask;
    if (fill_err_fire && (written_q[fr_entry] == '0)) begin
      drop_mask[fr_entry] = 1'b1;
    end
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      granule_q    <= '0;
      dirty_q      <= '0;
      poison_q     <= '0;
      fill_want_q  <= '0;
      fill_run_q   <= '0;
      wb_want_q    <= '0;
      flight_q     <= '0;
      fire_wait_q  <= '0;
      ins_wait_q   <= '0;
      line_valid_q <= '0;
      written_q    <= '0;
    end else begin
      // fills
      for (int e = 0; e < Entries; e++) begin
        if (fill_start[e] || drop_mask[e] || !valid_q[e] || (&written_q[e])) begin
          fill_want_q[e] <= 1'b0;
        end
      end
      if (frq_fire) begin
        fill_run_q[frq_entry_q] <= 1'b1;
      end
      for (int e = 0; e < Entries; e++) begin
        if (rd_wants_fill && rd_hit_vec[e]) begin
          fill_want_q[e] <= 1'b1;
        end
      end
      if (held_wants_fill) begin
        fill_want_q[held_e] <= 1'b1;
      end
      for (int e = 0; e < Entries; e++) begin
        if (wb_fill_need[e]) begin
          fill_want_q[e] <= 1'b1;
        end
        if (valid_q[e] && (&written_q[e])) begin
          poison_q[e] <= 1'b0;
        end
      end
      if (fill_done_fire) begin
        fill_run_q[fr_entry] <= 1'b0;
      end
      if (fs_expand_end) begin
        fill_run_q[fs_entry_q] <= 1'b0;
      end
      if (fill_err_fire) begin
        fill_run_q[fr_entry]   <= 1'b0;
        poison_q[fr_entry]     <= (written_q[fr_entry] != '0);
        line_valid_q[fr_entry] <= written_q[fr_entry];
      end

      // lines
      if (fs_store) begin
        line_valid_q[fs_entry_q][fs_line_q] <= 1'b1;
      end
      if (cm_store) begin
        line_valid_q[cm_entry][cm_line] <= 1'b1;
        written_q[cm_entry][cm_line]    <= 1'b1;
      end

      // write-back
      if (trig_pend_q) begin
        wb_want_q[trig_idx_q] <= 1'b1;
      end
      if (held_consume) begin
        dirty_q[held_e] <= 1'b1;
      end
      if (wb_fire) begin
        dirty_q[wb_o.entry]   <= 1'b0;
        flight_q[wb_o.entry]  <= 1'b1;
        wb_want_q[wb_o.entry] <= 1'b0;
        if (fire_wait_q[wb_o.entry]) begin
          fire_wait_q[wb_o.entry] <= 1'b0;
          ins_wait_q[wb_o.entry]  <= 1'b1;
        end
      end
      if (ins_done_valid_i) begin
        flight_q[ins_done_i.entry]   <= 1'b0;
        ins_wait_q[ins_done_i.entry] <= 1'b0;
      end
      // a job sent or an insert done in the cycle of the command is already counted
      if (mnt_flush) begin
        fire_wait_q <= dirty_q & ~fired_mask;
        ins_wait_q  <= ((flight_q & ~ins_mask) | fired_mask) & ~(dirty_q & ~fired_mask);
        wb_want_q   <= wb_want_q | (dirty_q & ~fired_mask);
      end

      // drops and allocation
      for (int e = 0; e < Entries; e++) begin
        if (drop_mask[e]) begin
          valid_q[e]      <= 1'b0;
          dirty_q[e]      <= 1'b0;
          poison_q[e]     <= 1'b0;
          wb_want_q[e]    <= 1'b0;
          line_valid_q[e] <= '0;
          written_q[e]    <= '0;
        end
      end
      if (alloc_fire) begin
        valid_q[alloc_idx]      <= 1'b1;
        granule_q[alloc_idx]    <= alloc_granule;
        dirty_q[alloc_idx]      <= 1'b0;
        poison_q[alloc_idx]     <= 1'b0;
        wb_want_q[alloc_idx]    <= 1'b0;
        line_valid_q[alloc_idx] <= '0;
        written_q[alloc_idx]    <= '0;
        fill_want_q[alloc_idx]  <= alloc_fill;
      end
    end
  end

  // line flags are data, kept for valid lines only
  always_ff @(posedge clk_i) begin
    if (fs_store) begin
      uniform_q[fs_entry_q][fs_line_q] <= fs_uniform;
      value_q[fs_entry_q][fs_line_q]   <= fs_value;
      if (fs_line_q == jg_line_idx_t'(Lines - 1)) begin
        tail_q[fs_entry_q] <= fs_tail;
      end
    end
    if (cm_store) begin
      uniform_q[cm_entry][cm_line] <= cm_uniform;
      value_q[cm_entry][cm_line]   <= cm_value;
      if (cm_line == jg_line_idx_t'(Lines - 1)) begin
        tail_q[cm_entry] <= cm_tail;
      end
    end
  end

  // status
  assign busy_d = (fill_busy != '0) || (flight_q != '0) || ((wb_want_q & dirty_q) != '0) ||
                  !wb_idle || rd_q_valid || rd_skid_valid_q || !rdq_empty || issue_busy ||
                  cm_valid || wr_rsp_valid_o || fill_busy_any || enc_busy || write_busy ||
                  mnt_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_count_o <= '0;
      busy_o        <= 1'b0;
    end else begin
      dirty_count_o <= dirty_count;
      busy_o        <= busy_d;
    end
  end

  assign hit_add = 2'(rd_done && rd_hit) + 2'(wq_done && wr_hit);

  // two hits in one cycle are counted out one per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_pend_q <= '0;
    end else if (hit_pend_q >= HitPendW'((1 << HitPendW) - 2)) begin
      hit_pend_q <= hit_pend_q - 1'b1;
    end else begin
      hit_pend_q <= hit_pend_q + HitPendW'(hit_add) - HitPendW'(hit_pend_q != '0);
    end
  end

  // error candidates are captured as they are, and the event leaves a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rd_q   <= 1'b0;
      err_fill_q <= 1'b0;
    end else begin
      err_rd_q   <= rd_done && rd_park_err;
      err_fill_q <= fill_err_fire && rdq_pending[fr_entry];
    end
  end

  always_ff @(posedge clk_i) begin
    err_rd_granule_q   <= rd_q.granule;
    err_fill_granule_q <= granule_q[fr_entry];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
      stat_o      <= '0;
    end else begin
      err_valid_o <= err_rd_q || err_fill_q;
      if (err_rd_q || err_fill_q) begin
        err_o.code <= ErrPoisonRead;
        err_o.addr <= (DramAddrW + 1)'({err_rd_q ? err_rd_granule_q : err_fill_granule_q, 10'b0});
      end
      stat_o           <= '0;
      stat_o.gbuf_hit  <= (hit_pend_q != '0);
      stat_o.writeback <= wb_fire;
    end
  end

  // read only by the assertions
  logic unused_checks;
  assign unused_checks = ^{ins_done_i.granule, mnt_drop_fire, rel_pending, claim_fire, fr_fire};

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

  a_dirty_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dirty_count <= CountW'(Cfg.DirtyMax));

  for (genvar i = 0; i < Entries; i++) begin : g_cam_unique
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      a_one_entry_per_granule :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(valid_q[i] && valid_q[j] && granule_q[i] == granule_q[j]));
    end
  end

  a_no_drop_in_write_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_mask & (flight_q | presenting)) == '0);
  a_no_drop_with_readers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_drop_fire |-> (drop_mask & rdq_pending) == '0);
  a_dirty_is_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dirty_q & ~valid_q) == '0);
  a_dirty_has_host_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_err_fire && (written_q[fr_entry] == '0) |-> !dirty_q[fr_entry]);
  a_decoded_fill_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_done_fire |-> (&line_valid_q[fr_entry]));
  a_fill_rsp_for_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fr_fire |-> fill_run_q[fr_entry]);
  a_line_for_running_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid_i && line_ready_o |-> fill_run_q[line_i.entry]);
  a_ins_done_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ins_done_valid_i |-> flight_q[ins_done_i.entry] &&
    granule_q[ins_done_i.entry] == ins_done_i.granule);
  a_single_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_alloc && rd_alloc));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
