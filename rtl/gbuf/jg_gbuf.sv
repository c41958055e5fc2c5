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
  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned RelW = GbufIdxW + 2;
  localparam int unsigned HitPendW = 6;

  // data RAM ports
  localparam int unsigned PortFill = 0;
  localparam int unsigned PortRead = 1;
  localparam int unsigned PortHost = 2;
  localparam int unsigned PortEnc = 3;
  localparam int unsigned NumPorts = 4;

  typedef logic [Entries-1:0] entry_vec_t;

  typedef enum logic [1:0] {
    MntIdle,
    MntFlushWait,
    MntDropWait,
    MntZeroWait
  } mnt_state_e;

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
  entry_vec_t                                       valid_q;
  jg_granule_t  [  Entries-1:0]                     granule_q;
  entry_vec_t                                       dirty_q;
  entry_vec_t                                       poison_q;
  entry_vec_t                                       fill_want_q;
  entry_vec_t                                       fill_run_q;
  entry_vec_t                                       wb_want_q;
  entry_vec_t                                       flight_q;
  entry_vec_t                                       fire_wait_q;
  entry_vec_t                                       ins_wait_q;
  logic         [  Entries-1:0][    Lines-1:0]      line_valid_q;
  logic         [  Entries-1:0][    Lines-1:0]      written_q;
  logic         [  Entries-1:0][    Lines-1:0]      uniform_q;
  logic         [  Entries-1:0][    Lines-1:0][7:0] value_q;
  logic         [  Entries-1:0][         39:0]      tail_q;

  // data RAM
  logic         [ NumPorts-1:0]                     port_req;
  logic         [ NumPorts-1:0]                     port_we;
  logic         [ NumPorts-1:0][LineAddrW-1:0]      port_addr;
  jg_data_t     [ NumPorts-1:0]                     port_wdata;
  logic         [ NumPorts-1:0]                     port_gnt;
  logic         [ NumPorts-1:0]                     port_rvalid;
  jg_data_t     [ NumPorts-1:0]                     port_rdata;

  // shared status
  logic                                             struct_block;
  entry_vec_t                                       fill_busy;
  entry_vec_t                                       presenting;
  entry_vec_t                                       lines_ready;
  entry_vec_t                                       pinned;
  entry_vec_t                                       held_mask;
  entry_vec_t                                       rd_hit_mask;
  entry_vec_t                                       rdq_pending;
  logic                                             rdq_empty;
  logic         [   CountW-1:0]                     dirty_count;
  logic         [   CountW-1:0]                     queued_count;

  // fill write stage
  logic                                             fs_valid_q;
  jg_gbuf_idx_t                                     fs_entry_q;
  jg_line_idx_t                                     fs_line_q;
  jg_data_t                                         fs_data_q;
  logic                                             fs_expand_q;
  logic                                             fs_last_q;
  logic                                             fs_skip;
  jg_gbuf_idx_t                                     fs_load_entry;
  jg_line_idx_t                                     fs_load_line;
  logic                                             ln_skid_valid_q;
  line_t                                            ln_skid_q;
  logic                                             ln_valid;
  line_t                                            ln;
  logic                                             ln_take;
  logic                                             fs_done;
  logic                                             fs_store;
  logic                                             fs_load;
  logic                                             fs_uniform;
  logic         [          7:0]                     fs_value;
  logic         [         39:0]                     fs_tail;

  // expander
  logic                                             exp_start;
  logic                                             exp_busy;
  jg_gbuf_idx_t                                     exp_entry;
  logic                                             exp_line_valid;
  logic                                             exp_line_ready;
  jg_line_idx_t                                     exp_line;
  logic                                             exp_last;
  jg_data_t                                         exp_data;
  jg_triv_t                                         exp_triv;

  // fill requests and responses
  logic                                             frq_valid_q;
  jg_gbuf_idx_t                                     frq_entry_q;
  jg_granule_t                                      frq_granule_q;
  logic                                             frq_fire;
  entry_vec_t                                       fill_cand;
  entry_vec_t                                       fill_start;
  logic                                             fill_any;
  jg_gbuf_idx_t                                     fill_pick;
  logic                                             fr_valid;
  logic                                             fr_ready;
  logic                                             fr_take;
  fill_rsp_t                                        fr;
  logic                                             fr_fire;
  logic                                             fill_err_fire;
  logic                                             fill_done_fire;
  jg_gbuf_idx_t                                     fr_entry;

  // read lookup
  logic                                             rd_skid_valid_q;
  rd_req_t                                          rd_skid_q;
  logic                                             rd_advance;
  logic                                             rd_q_valid;
  rd_req_t                                          rd_q;
  entry_vec_t                                       rd_hit_vec;
  logic                                             rd_hit;
  jg_gbuf_idx_t                                     rd_idx;
  logic                                             rd_line_now;
  entry_vec_t                                       rd_line_vec;
  logic                                             rd_poison;
  entry_vec_t                                       wr_line_vec;
  entry_vec_t                                       held_line_vec;
  entry_vec_t                                       held_sel;
  logic                                             held_poison;
  logic                                             held_dirty;
  logic                                             rd_park;
  logic                                             rd_park_ready;
  logic                                             rd_park_err;
  jg_gbuf_idx_t                                     rd_park_entry;
  logic                                             rd_alloc;
  logic                                             rd_done;
  logic                                             rd_wants_fill;
  logic                                             rd_starved;

  // read issue and response
  logic                                             rdq_out_valid;
  logic                                             rdq_out_ready;
  logic         [  RdSlotW-1:0]                     rdq_out_slot;
  jg_gbuf_idx_t                                     rdq_out_entry;
  jg_line_idx_t                                     rdq_out_line;
  logic                                             rdq_out_err;
  logic                                             ri_valid_q;
  logic         [  RdSlotW-1:0]                     ri_slot_q;
  jg_gbuf_idx_t                                     ri_entry_q;
  jg_line_idx_t                                     ri_line_q;
  logic                                             ri_err_q;
  logic                                             ri_room;
  logic                                             ri_done;
  logic                                             rp1_valid_q;
  logic         [  RdSlotW-1:0]                     rp1_slot_q;
  logic                                             rp1_err_q;
  logic                                             rp2_valid_q;
  logic         [  RdSlotW-1:0]                     rp2_slot_q;
  logic                                             rp2_err_q;
  rd_rsp_t                                          rsp_push;
  logic                                             rsp_push_ready;
  logic         [RspCountW-1:0]                     rsp_count;

  // write lookup
  logic                                             wr_in_valid;
  logic                                             wr_in_ready;
  wr_req_t                                          wr_in;
  logic                                             wq_valid_q;
  wr_req_t                                          wq;
  entry_vec_t                                       wr_hit_vec;
  logic                                             wr_hit;
  jg_gbuf_idx_t                                     wr_idx;
  logic                                             wq_full;
  logic                                             wq_same_held;
  logic                                             wq_owned;
  logic                                             wq_direct;
  logic                                             wq_to_cm;
  logic                                             wq_to_held;
  logic                                             wq_done;
  logic                                             wq_new_dirty;
  logic                                             wq_err;

  // held write
  logic                                             held_valid_q;
  wr_req_t                                          held_q;
  logic                                             held_bound_q;
  jg_gbuf_idx_t                                     held_entry_q;
  logic                                             held_err_q;
  logic                                             held_full;
  entry_vec_t                                       held_hit_vec;
  logic                                             held_hit;
  logic                                             held_has;
  jg_gbuf_idx_t                                     held_e;
  logic                                             held_line_ok;
  logic                                             held_active;
  logic                                             held_alloc_req;
  logic                                             held_alloc;
  logic                                             held_to_cm;
  logic                                             held_consume;
  logic                                             held_wants_fill;
  logic                                             held_wants_claim;
  logic                                             held_new_dirty;
  logic                                             held_unbind;
  logic                                             held_err;
  logic                                             claim_req_q;
  logic                                             claim_own_q;
  logic                                             claim_fire;
  logic                                             claim_keep;
  logic                                             claim_back;
  logic                                             claim_release;

  // allocation
  entry_vec_t                                       victim_base;
  entry_vec_t                                       victim_free;
  entry_vec_t                                       victim_clean;
  entry_vec_t                                       victim_oldest;
  logic                                             victim_found;
  jg_gbuf_idx_t                                     victim_idx;
  logic                                             alloc_fire;
  jg_gbuf_idx_t                                     alloc_idx;
  jg_granule_t                                      alloc_granule;
  logic                                             alloc_fill;

  // commit stage
  logic                                             cm_valid;
  jg_gbuf_idx_t                                     cm_entry;
  logic                                             cm_free;
  logic                                             cm_load;
  logic                                             cm_store;
  jg_line_idx_t                                     cm_line;
  logic                                             cm_uniform;
  logic         [          7:0]                     cm_value;
  logic         [         39:0]                     cm_tail;

  // encoder reads
  logic                                             ei_skid_valid_q;
  enc_rd_t                                          ei_skid_q;
  logic                                             ei_advance;
  logic                                             ei_valid_q;
  enc_rd_t                                          ei_q;
  logic                                             ep1_valid_q;
  logic         [CmpEngIdW-1:0]                     ep1_eng_q;
  logic                                             ep2_valid_q;
  logic         [CmpEngIdW-1:0]                     ep2_eng_q;

  // write-back
  entry_vec_t                                       wb_cand;
  entry_vec_t                                       wb_oldest;
  entry_vec_t                                       wb_fill_need;
  logic                                             wb_idle;
  logic                                             wb_select;
  entry_vec_t                                       fired_mask;
  entry_vec_t                                       ins_mask;
  logic                                             wb_fire;
  entry_vec_t                                       trig_cand;
  entry_vec_t                                       trig_oldest;
  logic         [   CountW+1:0]                     future_dirty;
  logic                                             trig_lookahead;
  logic                                             trig_demand;
  logic                                             trig_victim;
  logic                                             trigger;
  logic                                             trig_pend_q;
  jg_gbuf_idx_t                                     trig_idx_q;

  // maintenance
  mnt_state_e                                       mnt_state_q;
  jg_granule_t                                      mnt_granule_q;
  logic                                             mnt_accept;
  entry_vec_t                                       zero_hit_vec;
  entry_vec_t                                       entry_idle;
  logic                                             all_idle;
  logic                                             mnt_block;
  logic                                             drop_idle_q;
  logic                                             zero_none_q;
  logic                                             zero_idle_q;
  logic                                             err_arm_q;
  logic         [     RelW-1:0]                     rel_in_q;
  logic                                             mnt_drop_fire;
  entry_vec_t                                       drop_mask;
  entry_vec_t                                       mnt_drop_mask;
  logic                                             mnt_done_d;
  logic         [     RelW-1:0]                     rel_q;
  logic         [     RelW-1:0]                     rel_add;
  logic         [     RelW-1:0]                     rel_next;
  logic                                             mnt_idle_q;

  // status
  logic                                             busy_d;
  logic                                             err_valid_d;
  logic                                             err_rd_q;
  logic                                             err_fill_q;
  jg_granule_t                                      err_rd_granule_q;
  jg_granule_t                                      err_fill_granule_q;
  jg_granule_t                                      err_granule_d;
  logic         [ HitPendW-1:0]                     hit_pend_q;
  logic         [          1:0]                     hit_add;

  // Lookups, allocations and commits stop while a failed fill is armed and while a drop
  // waits, so both are decided from flops and the entries they test cannot change meanwhile.
  assign mnt_block = (mnt_state_q == MntDropWait) || (mnt_state_q == MntZeroWait);
  assign struct_block = err_arm_q || mnt_block;
  assign dirty_count = count_ones(dirty_q);
  assign queued_count = count_ones(wb_want_q & dirty_q & ~flight_q);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      fill_busy[e]   = fill_want_q[e] || fill_run_q[e] ||
                       (frq_valid_q && frq_entry_q == jg_gbuf_idx_t'(e));
      lines_ready[e] = (&line_valid_q[e]) || poison_q[e];
      rd_hit_vec[e] = valid_q[e] && (granule_q[e] == rd_q.granule);
      rd_line_vec[e] = line_valid_q[e][rd_q.line];
      wr_line_vec[e] = line_valid_q[e][wq.line];
      held_line_vec[e] = line_valid_q[e][held_q.line];
      wr_hit_vec[e] = valid_q[e] && (granule_q[e] == wq.granule);
      held_hit_vec[e] = valid_q[e] && (granule_q[e] == held_q.granule);
      zero_hit_vec[e] = valid_q[e] && (granule_q[e] == mnt_granule_q);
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

  assign port_req[PortFill]   = fs_valid_q && !fs_skip;
  assign port_we[PortFill]    = 1'b1;
  assign port_addr[PortFill]  = {fs_entry_q, fs_line_q};
  assign port_wdata[PortFill] = fs_data_q;

  assign port_req[PortRead]   = ri_valid_q && !ri_err_q && ri_room;
  assign port_we[PortRead]    = 1'b0;
  assign port_addr[PortRead]  = {ri_entry_q, ri_line_q};
  assign port_wdata[PortRead] = '0;

  assign port_req[PortEnc]    = ei_valid_q;
  assign port_we[PortEnc]     = 1'b0;
  assign port_addr[PortEnc]   = {ei_q.entry, ei_q.line};
  assign port_wdata[PortEnc]  = '0;

  // decoded lines, through a skid register so that the ready comes from a flop
  assign line_ready_o         = !ln_skid_valid_q;
  assign ln_valid             = ln_skid_valid_q || line_valid_i;
  assign ln                   = ln_skid_valid_q ? ln_skid_q : line_i;
  assign ln_take              = !exp_busy && (!fs_valid_q || fs_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ln_skid_valid_q <= 1'b0;
    end else if (ln_take) begin
      ln_skid_valid_q <= 1'b0;
    end else if (line_valid_i && line_ready_o) begin
      ln_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ln_take && line_valid_i && line_ready_o) begin
      ln_skid_q <= line_i;
    end
  end

  // fill write stage, fed by the decoder or the expander
  assign fs_store = fs_valid_q && !fs_skip && port_gnt[PortFill];
  assign fs_done = fs_valid_q && (fs_skip || port_gnt[PortFill]);
  assign exp_line_ready = !fs_valid_q || fs_done;
  assign fs_load = exp_busy ? (exp_line_valid && exp_line_ready) : (ln_valid && ln_take);
  assign fs_load_entry = exp_busy ? exp_entry : ln.entry;
  assign fs_load_line = exp_busy ? exp_line : ln.line;

  // the skip bit is looked up as the line is loaded and follows host stores while it waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_valid_q <= 1'b0;
    end else if (fs_load) begin
      fs_valid_q <= 1'b1;
    end else if (fs_done) begin
      fs_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fs_load) begin
      fs_entry_q <= fs_load_entry;
      fs_line_q <= fs_load_line;
      fs_skip     <= written_q[fs_load_entry][fs_load_line] ||
                     (cm_store && cm_entry == fs_load_entry && cm_line == fs_load_line);
      fs_data_q <= exp_busy ? exp_data : ln.data;
      fs_expand_q <= exp_busy;
      fs_last_q <= exp_busy && exp_last;
    end else if (cm_store && cm_entry == fs_entry_q && cm_line == fs_line_q) begin
      fs_skip <= 1'b1;
    end
  end

  jg_gbuf_flags u_fs_flags (
      .data_i(fs_data_q),
      .line_i(fs_line_q),
      .uniform_o(fs_uniform),
      .value_o(fs_value),
      .tail_o(fs_tail)
  );

  // fill responses, registered at the port
  jg_skid #(
      .T(fill_rsp_t)
  ) u_fill_rsp_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fill_rsp_valid_i),
      .in_ready_o(fill_rsp_ready_o),
      .in_data_i(fill_rsp_i),
      .out_valid_o(fr_valid),
      .out_ready_i(fr_take),
      .out_data_o(fr)
  );

  assign fr_entry = fr.entry;
  assign fr_ready = !exp_busy && !(fs_valid_q && fs_entry_q == fr_entry) &&
                    !(ln_skid_valid_q && ln_skid_q.entry == fr_entry) &&
                    !(line_valid_i && line_i.entry == fr_entry);
  assign fr_take = fr_ready && ((fr.kind != FillError) || err_arm_q);
  assign fr_fire = fr_valid && fr_take;

  // a failed fill is taken only in the cycle after it arms the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_arm_q <= 1'b0;
    end else begin
      err_arm_q <= fr_valid && (fr.kind == FillError) && !fill_err_fire;
    end
  end
  assign fill_err_fire = fr_fire && (fr.kind == FillError) && err_arm_q;
  assign fill_done_fire = fr_fire && (fr.kind == FillDecoded);
  assign exp_start = fr_fire && (fr.kind == FillZero || fr.kind == FillTrivial);
  assign exp_triv = (fr.kind == FillTrivial) ? fr.triv : '0;

  jg_gbuf_expand u_expand (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(exp_start),
      .entry_i(fr_entry),
      .triv_i(exp_triv),
      .busy_o(exp_busy),
      .entry_o(exp_entry),
      .line_valid_o(exp_line_valid),
      .line_ready_i(exp_line_ready),
      .line_o(exp_line),
      .last_o(exp_last),
      .data_o(exp_data)
  );

  // fill requests
  assign fill_req_valid_o   = frq_valid_q;
  assign fill_req_o.entry   = frq_entry_q;
  assign fill_req_o.granule = frq_granule_q;
  assign frq_fire           = frq_valid_q && fill_req_ready_i;

  // the port handshake only enables the register, the pick is made without it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frq_valid_q   <= 1'b0;
      frq_entry_q   <= '0;
      frq_granule_q <= '0;
    end else if (!frq_valid_q || frq_fire) begin
      frq_valid_q   <= fill_any && !drop_mask[fill_pick];
      frq_entry_q   <= fill_pick;
      frq_granule_q <= granule_q[fill_pick];
    end
  end

  // a wanted fill is dropped once every line has been written by the host, and a pick
  // dropped in the same cycle sends no request
  always_comb begin
    fill_cand = '0;
    for (int e = 0; e < Entries; e++) begin
      fill_cand[e] = fill_want_q[e] && valid_q[e] && !(&written_q[e]);
    end
  end

  assign fill_any       = (fill_cand != '0);
  assign fill_pick      = first_index(fill_cand);
  assign fill_start     = ((!frq_valid_q || frq_fire) && fill_any) ? onehot(fill_pick) : '0;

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
                      !(held_valid_q && !held_has && held_q.granule == rd_q.granule);
  assign rd_done = rd_q_valid && !struct_block && (rd_hit || rd_alloc);
  assign rd_park = rd_done;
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
      .park_valid_i(rd_park),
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

  // read issue, with room kept in the response queue for every read in the RAM pipeline
  assign ri_room       = (RspCountW + 2)'(rsp_count) + (RspCountW + 2)'(rp1_valid_q) +
                         (RspCountW + 2)'(rp2_valid_q) < (RspCountW + 2)'(RspDepth);
  assign ri_done = ri_valid_q && ri_room && (ri_err_q || port_gnt[PortRead]);
  assign rdq_out_ready = !ri_valid_q || ri_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ri_valid_q  <= 1'b0;
      rp1_valid_q <= 1'b0;
      rp2_valid_q <= 1'b0;
    end else begin
      if (rdq_out_ready) begin
        ri_valid_q <= rdq_out_valid;
      end
      rp1_valid_q <= ri_done;
      rp2_valid_q <= rp1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rdq_out_ready && rdq_out_valid) begin
      ri_slot_q  <= rdq_out_slot;
      ri_entry_q <= rdq_out_entry;
      ri_line_q  <= rdq_out_line;
      ri_err_q   <= rdq_out_err;
    end
    rp1_slot_q <= ri_slot_q;
    rp1_err_q  <= ri_err_q;
    rp2_slot_q <= rp1_slot_q;
    rp2_err_q  <= rp1_err_q;
  end

  assign rsp_push.slot = rp2_slot_q;
  assign rsp_push.err  = rp2_err_q;
  assign rsp_push.data = rp2_err_q ? '0 : port_rdata[PortRead];

  jg_fifo #(
      .T(rd_rsp_t),
      .Depth(RspDepth)
  ) u_rsp_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rp2_valid_q),
      .push_ready_o(rsp_push_ready),
      .push_data_i(rsp_push),
      .pop_valid_o(rd_rsp_valid_o),
      .pop_ready_i(rd_rsp_ready_i),
      .pop_data_o(rd_rsp_o),
      .count_o(rsp_count)
  );

  // write lookup, behind a skid buffer that keeps the lookup off the ready port
  jg_skid #(
      .T(wr_req_t)
  ) u_wr_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(wr_req_valid_i),
      .in_ready_o(wr_req_ready_o),
      .in_data_i(wr_req_i),
      .out_valid_o(wr_in_valid),
      .out_ready_i(wr_in_ready),
      .out_data_o(wr_in)
  );

  assign wr_in_ready = !wq_valid_q || wq_done;
  assign wr_hit = |wr_hit_vec;
  assign wr_idx = first_index(wr_hit_vec);
  assign wq_full = &wq.strb;
  assign wq_same_held = held_valid_q && (held_q.granule == wq.granule);
  assign wq_owned = ((wr_hit_vec & dirty_q & ~presenting) != '0);
  assign wq_direct = wq_owned && (wq_full || ((wr_hit_vec & (wr_line_vec | poison_q)) != '0));
  assign wq_to_cm       = wq_valid_q && !struct_block && !wq_same_held && wq_direct &&
                          cm_free && !held_to_cm;
  assign wq_to_held = wq_valid_q && !struct_block && !wq_same_held && !wq_direct && !held_valid_q;
  assign wq_done = wq_to_cm || wq_to_held;
  assign wq_new_dirty = wq_valid_q && !wq_same_held && ((wr_hit_vec & dirty_q) == '0);

  assign wq_err = !wq_full && ((wr_hit_vec & wr_line_vec) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= 1'b0;
    end else if (wr_in_ready) begin
      wq_valid_q <= wr_in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_in_ready && wr_in_valid) begin
      wq <= wr_in;
    end
  end

  // held write: allocation, fill, room under DIRTY_MAX and the claim
  assign held_full = &held_q.strb;
  assign held_hit = |held_hit_vec;
  assign held_has = held_bound_q || held_hit;
  assign held_e = held_bound_q ? held_entry_q : first_index(held_hit_vec);
  assign held_sel = held_bound_q ? onehot(held_entry_q) : held_hit_vec;
  assign held_line_ok = held_full || ((held_sel & held_line_vec) != '0);
  assign held_poison = ((held_sel & poison_q) != '0);
  assign held_dirty = ((held_sel & dirty_q) != '0);
  assign held_active = held_valid_q && !struct_block;
  assign held_mask = held_valid_q ? (held_hit_vec | (held_bound_q ? onehot(
      held_entry_q
  ) : '0)) : '0;

  assign held_alloc_req = held_active && !held_err_q && !held_has;
  assign held_alloc = held_alloc_req && victim_found;

  always_comb begin
    held_to_cm       = 1'b0;
    held_consume     = 1'b0;
    held_wants_fill  = 1'b0;
    held_wants_claim = 1'b0;
    held_err         = held_err_q || (held_has && !held_line_ok && held_poison);
    if (held_active && cm_free && held_err) begin
      held_to_cm = 1'b1;
    end
    if (held_active && !held_err_q && held_has && held_line_ok) begin
      if (held_dirty) begin
        held_to_cm = cm_free && ((held_sel & presenting) == '0);
      end else if (claim_own_q) begin
        held_consume = cm_free && (dirty_count < CountW'(Cfg.DirtyMax));
        held_to_cm   = held_consume;
      end else begin
        held_wants_claim = (dirty_count < CountW'(Cfg.DirtyMax));
      end
    end
    if (held_active && !held_err_q && held_has && !held_line_ok && !held_poison &&
        ((held_sel & fill_busy) == '0)) begin
      held_wants_fill = 1'b1;
    end
  end

  assign held_new_dirty = held_valid_q && !(held_has && held_dirty);
  assign held_unbind    = held_bound_q && drop_mask[held_entry_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_bound_q <= 1'b0;
      held_entry_q <= '0;
      held_err_q   <= 1'b0;
    end else begin
      if (held_to_cm) begin
        held_valid_q <= 1'b0;
        held_bound_q <= 1'b0;
        held_err_q   <= 1'b0;
      end else if (held_valid_q) begin
        if (held_alloc) begin
          held_bound_q <= 1'b1;
          held_entry_q <= victim_idx;
        end else if (held_active && held_hit && !held_bound_q) begin
          held_bound_q <= 1'b1;
          held_entry_q <= held_e;
        end
        if (fill_err_fire && held_has && held_e == fr_entry && !held_full) begin
          held_err_q <= 1'b1;
        end else if (held_unbind) begin
          held_bound_q <= 1'b0;
        end
      end
      if (wq_to_held) begin
        held_valid_q <= 1'b1;
        held_bound_q <= 1'b0;
        held_err_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_to_held) begin
      held_q <= wq;
    end
  end

  // claims: the request stays up until taken, and a claim left over is released
  assign claim_valid_o = claim_req_q;
  assign claim_fire    = claim_req_q && claim_ready_i;
  assign claim_keep    = claim_fire && !wr_held_o;
  assign claim_back    = claim_fire && wr_held_o;
  assign claim_release = claim_own_q && !held_valid_q;

  // wr_held_o follows a refusal by one cycle, so a claim granted while it is high is given
  // back at once and the request stays up. The drain of INVALIDATE and FORMAT ends on it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_req_q <= 1'b0;
      claim_own_q <= 1'b0;
      wr_held_o   <= 1'b0;
    end else begin
      if (claim_keep) begin
        claim_req_q <= 1'b0;
      end else if (held_wants_claim && !claim_own_q) begin
        claim_req_q <= 1'b1;
      end
      if (claim_keep) begin
        claim_own_q <= 1'b1;
      end else if (held_consume || claim_release) begin
        claim_own_q <= 1'b0;
      end
      wr_held_o <= claim_req_q && held_valid_q && !claim_ready_i;
    end
  end

  // victims: free entries first, then the least recently used clean one
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      pinned[e] = fill_busy[e] || rdq_pending[e] || flight_q[e] || presenting[e] ||
                  (ri_valid_q && ri_entry_q == jg_gbuf_idx_t'(e)) ||
                  (cm_valid && cm_entry == jg_gbuf_idx_t'(e)) ||
                  (fs_valid_q && fs_entry_q == jg_gbuf_idx_t'(e)) ||
                  (exp_busy && exp_entry == jg_gbuf_idx_t'(e)) ||
                  (mnt_state_q == MntZeroWait && zero_hit_vec[e]);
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
  assign alloc_granule = held_alloc ? held_q.granule : rd_q.granule;
  assign alloc_fill = held_alloc ? !held_full : 1'b1;

  // commit stage: host line writes and read-modify-write
  assign cm_load = held_to_cm || wq_to_cm;

  jg_gbuf_commit #(
      .wr_rsp_t(wr_rsp_t)
  ) u_commit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(cm_load),
      .load_slot_i(held_to_cm ? held_q.slot : wq.slot),
      .load_entry_i(held_to_cm ? held_e : wr_idx),
      .load_line_i(held_to_cm ? held_q.line : wq.line),
      .load_strb_i(held_to_cm ? held_q.strb : wq.strb),
      .load_data_i(held_to_cm ? held_q.data : wq.data),
      .load_err_i(held_to_cm ? held_err : wq_err),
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

  // encoder reads, answered in order three cycles after the grant from a response register
  assign enc_rd_ready_o = !ei_skid_valid_q;
  assign ei_advance     = !ei_valid_q || port_gnt[PortEnc];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ei_valid_q      <= 1'b0;
      ei_skid_valid_q <= 1'b0;
      ep1_valid_q     <= 1'b0;
      ep2_valid_q     <= 1'b0;
      enc_rsp_valid_o <= 1'b0;
    end else begin
      if (ei_advance) begin
        ei_valid_q      <= ei_skid_valid_q || enc_rd_valid_i;
        ei_skid_valid_q <= 1'b0;
      end else if (enc_rd_valid_i && enc_rd_ready_o) begin
        ei_skid_valid_q <= 1'b1;
      end
      ep1_valid_q     <= ei_valid_q && port_gnt[PortEnc];
      ep2_valid_q     <= ep1_valid_q;
      enc_rsp_valid_o <= ep2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ei_advance) begin
      ei_q <= ei_skid_valid_q ? ei_skid_q : enc_rd_i;
    end else if (enc_rd_valid_i && enc_rd_ready_o) begin
      ei_skid_q <= enc_rd_i;
    end
    ep1_eng_q <= ei_q.eng;
    ep2_eng_q <= ep1_eng_q;
    if (ep2_valid_q) begin
      enc_rsp_o.eng  <= ep2_eng_q;
      enc_rsp_o.data <= port_rdata[PortEnc];
    end
  end

  // write-back selection
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      wb_cand[e] = wb_want_q[e] && dirty_q[e] && !flight_q[e] && lines_ready[e] &&
                   !(cm_valid && cm_entry == jg_gbuf_idx_t'(e));
      wb_fill_need[e] = wb_want_q[e] && dirty_q[e] && !lines_ready[e] && !fill_busy[e];
    end
  end

  assign wb_select  = wb_idle && (wb_cand != '0) && (mnt_state_q != MntDropWait);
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
  assign future_dirty   = (CountW + 2)'(dirty_count) + (CountW + 2)'(held_new_dirty) +
                          (CountW + 2)'(wq_new_dirty);
  assign trig_lookahead = future_dirty > (CountW + 2)'(Cfg.DirtyMax) + (CountW + 2)'(queued_count);
  assign trig_demand = claim_req_q && !claim_ready_i && (queued_count == '0);
  assign trig_victim    = (rd_starved || (held_alloc_req && !victim_found)) &&
                          (queued_count == '0) && (flight_q == '0);
  assign trigger        = (trig_cand != '0) && (trig_lookahead || trig_demand || trig_victim) &&
                          (mnt_state_q != MntDropWait) && !trig_pend_q;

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

  // maintenance
  assign mnt_ready_o = mnt_idle_q;
  assign mnt_accept  = mnt_valid_i && mnt_ready_o;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_idle[e] = !fill_busy[e] && !rdq_pending[e] && !flight_q[e] && !presenting[e] &&
                      !(ri_valid_q && ri_entry_q == jg_gbuf_idx_t'(e)) &&
                      !(cm_valid && cm_entry == jg_gbuf_idx_t'(e)) &&
                      !(fs_valid_q && fs_entry_q == jg_gbuf_idx_t'(e)) &&
                      !(exp_busy && exp_entry == jg_gbuf_idx_t'(e));
    end
  end

  assign all_idle = (entry_idle == '1);

  // idle is sampled in a blocked cycle and used in the next, in which nothing new has started
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_idle_q <= 1'b0;
      zero_none_q <= 1'b0;
      zero_idle_q <= 1'b0;
    end else begin
      drop_idle_q <= (mnt_state_q == MntDropWait) && !mnt_done_d && all_idle;
      zero_none_q <= (mnt_state_q == MntZeroWait) && !mnt_done_d && (zero_hit_vec == '0);
      zero_idle_q <= (mnt_state_q == MntZeroWait) && !mnt_done_d &&
                     ((zero_hit_vec & ~entry_idle) == '0);
    end
  end

  always_comb begin
    mnt_drop_fire = 1'b0;
    mnt_drop_mask = '0;
    mnt_done_d    = 1'b0;
    case (mnt_state_q)
      MntFlushWait: begin
        mnt_done_d = (fire_wait_q == '0) && (ins_wait_q == '0);
      end
      MntDropWait: begin
        if (drop_idle_q) begin
          mnt_drop_fire = 1'b1;
          mnt_drop_mask = valid_q;
          mnt_done_d    = 1'b1;
        end
      end
      MntZeroWait: begin
        if (zero_none_q) begin
          mnt_done_d = 1'b1;
        end else if (zero_idle_q) begin
          mnt_drop_fire = 1'b1;
          mnt_drop_mask = zero_hit_vec;
          mnt_done_d    = 1'b1;
        end
      end
      default: begin
        mnt_done_d = mnt_accept && (mnt_i.op == UnitSpill);
      end
    endcase
  end

  // a failed fill drops an entry with no host-written lines, which is never dirty
  always_comb begin
    drop_mask = mnt_drop_mask;
    if (fill_err_fire && (written_q[fr_entry] == '0)) begin
      drop_mask[fr_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_state_q   <= MntIdle;
      mnt_idle_q    <= 1'b1;
      mnt_granule_q <= '0;
      mnt_done_o    <= 1'b0;
    end else begin
      mnt_done_o <= mnt_done_d;
      if (mnt_accept) begin
        mnt_granule_q <= mnt_i.granule;
        case (mnt_i.op)
          UnitFlush: mnt_state_q <= MntFlushWait;
          UnitDrop:  mnt_state_q <= MntDropWait;
          UnitZero:  mnt_state_q <= MntZeroWait;
          default:   mnt_state_q <= MntIdle;
        endcase
        mnt_idle_q <= !(mnt_i.op inside {UnitFlush, UnitDrop, UnitZero});
      end else if (mnt_done_d) begin
        mnt_state_q <= MntIdle;
        mnt_idle_q  <= 1'b1;
      end
    end
  end

  // claim releases leave one per cycle
  assign rel_add = RelW'(count_ones(
      dirty_q & mnt_drop_mask
  )) + RelW'(claim_release) + RelW'(claim_back);
  assign rel_next = rel_q + rel_in_q - RelW'(claim_rel_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_in_q    <= '0;
      rel_q       <= '0;
      claim_rel_o <= 1'b0;
    end else begin
      rel_in_q    <= rel_add;
      rel_q       <= rel_next;
      claim_rel_o <= (rel_next != '0);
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
      if (fs_done && fs_expand_q && fs_last_q) begin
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
      if (mnt_accept && mnt_i.op == UnitFlush) begin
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
                  !wb_idle || rd_q_valid || rd_skid_valid_q || !rdq_empty ||
                  ri_valid_q || rp1_valid_q || rp2_valid_q || rd_rsp_valid_o || wq_valid_q ||
                  held_valid_q || cm_valid || wr_rsp_valid_o || fs_valid_q || exp_busy ||
                  ei_valid_q || ep1_valid_q || ep2_valid_q || claim_req_q || claim_own_q ||
                  (rel_q != '0) || (mnt_state_q != MntIdle) || ln_skid_valid_q || fr_valid ||
                  (rel_in_q != '0) ||
                  ei_skid_valid_q || enc_rsp_valid_o;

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

  assign err_valid_d   = err_rd_q || err_fill_q;
  assign err_granule_d = err_rd_q ? err_rd_granule_q : err_fill_granule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
      stat_o      <= '0;
    end else begin
      err_valid_o <= err_valid_d;
      if (err_valid_d) begin
        err_o.code <= ErrPoisonRead;
        err_o.addr <= (DramAddrW + 1)'({err_granule_d, 10'b0});
      end
      stat_o           <= '0;
      stat_o.gbuf_hit  <= (hit_pend_q != '0);
      stat_o.writeback <= wb_fire;
    end
  end

  // read only by the assertions
  logic unused_checks;
  assign unused_checks = ^{rsp_push_ready, ins_done_i.granule};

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
    claims_q == (RelW + 2)'(dirty_count) + (RelW + 2)'(claim_own_q) + (RelW + 2)'(rel_q) +
    (RelW + 2)'(rel_in_q));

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
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp2_valid_q |-> rsp_push_ready);
  a_single_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(held_alloc && rd_alloc));
  a_rel_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_q != '1);

  // handshakes
  a_fill_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_req_valid_o && !fill_req_ready_i |=> fill_req_valid_o && $stable(
      fill_req_o
  ));
  a_claim_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_valid_o && !claim_ready_i |=> claim_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
