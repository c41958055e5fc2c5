module jg_tag_lookup
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type gen_evt_t = jg_gen_evt_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // operations from the sequencers
    input  logic        [ NumReq-1:0] req_valid_i,
    output logic        [ NumReq-1:0] req_ready_o,
    input  tag_op_t                   req_op_i          [NumReq],
    output logic                      rsp_valid_o,
    output tag_rsp_t                  rsp_o,
    output logic                      pay_read_o,
    // evictions started here and references seen
    input  logic                      ev_slot_free_i,
    output logic                      ev_start_valid_o,
    output ev_start_t                 ev_start_o,
    output logic                      ref_valid_o,
    output jg_tag_idx_t               ref_idx_o,
    // dropped entries go to the release path and come back free
    input  logic                      rel_ready_i,
    output logic                      drop_valid_o,
    output jg_tag_idx_t               drop_idx_o,
    input  logic                      entry_free_valid_i,
    input  jg_tag_idx_t               entry_free_idx_i,
    // state changes by the owner of a busy tag
    input  logic                      upd_valid_i,
    input  tag_upd_t                  upd_i,
    // drop of the whole store
    input  logic                      clear_start_i,
    output logic                      clear_done_o,
    // state seen by the sequencers
    output logic        [NumTags-1:0] busy_o,
    output logic        [NumTags-1:0] dirty_o,
    output logic        [NumTags-1:0] linked_o,
    output logic                      free_avail_o,
    output logic                      idle_o,
    // replacement
    output logic        [        1:0] gen_evt_valid_o,
    output gen_evt_t                  gen_evt_o         [     2],
    output logic                      lookup_o
);

  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Ways = Cfg.TagWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned IdxW = SetW + WayW;
  localparam int unsigned ChainMax = Cfg.ChainMax;
  localparam int unsigned PosW = $clog2(ChainMax + 1);
  localparam int unsigned LenCountW = $clog2(ChainMax + 1);

  typedef struct packed {
    jg_granule_t granule;
    logic        next_valid;
    jg_tag_idx_t next;
  } ent_t;

  localparam int unsigned EntW = $bits(ent_t);

  typedef struct packed {
    logic [ReqW-1:0]                  req;
    tag_op_t                          op;
    logic                             resolved;
    jg_tag_idx_t                      set;
    phase_e                           phase;
    jg_tag_idx_t                      cur;
    logic                             stale;
    jg_tag_idx_t                      head;
    logic                             found;
    logic [PosW-1:0]                  found_pos;
    jg_tag_idx_t                      found_idx;
    ent_t                             found_ent;
    logic [ChainMax-1:0]              chain_valid;
    logic [ChainMax-1:0][TagIdxW-1:0] chain_idx;
    ent_t [ChainMax-1:0]              chain_ent;
  } walk_t;

  // a replay keeps only what it needs to start over
  typedef struct packed {
    logic [ReqW-1:0] req;
    tag_op_t         op;
    logic            resolved;
  } replay_t;

  typedef struct packed {
    logic            way_we;
    logic [WayW-1:0] way;
    logic [SetW-1:0] row;
    ent_t            ent;
    logic            head_we;
    logic [SetW-1:0] head_set;
    jg_tag_idx_t     head;
  } wr_t;

  // tag state in flops
  logic [NumTags-1:0] used_q;
  logic [NumTags-1:0] linked_q;
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] dirty_q;
  logic [NumTags-1:0] read_q;
  logic [Sets-1:0] head_valid_q;
  logic [LenCountW-1:0] chain_len_q[Sets];
  logic ap_modify_q;
  logic ap_alloc_q;
  logic ap_unlink_q;
  logic ap_busy_set_q;
  logic [SetW-1:0] ap_set_q;
  jg_tag_idx_t ap_alloc_idx_q;
  jg_tag_idx_t ap_unlink_idx_q;
  logic [IdxW-1:0] ap_busy_idx_q;

  // pipeline
  logic issue;
  walk_t issue_op;
  logic s1_valid_q;
  walk_t s1_q;
  logic s2_valid_q;
  logic [Ways-1:0] s2_linked_q;
  logic s2_head_valid_q;
  logic [SetW-1:0] s1_row;
  walk_t s2_q;
  logic s3_valid_q;
  walk_t s3_q;
  logic s1_stale;
  logic s2_stale;
  logic s3_stale;
  logic [SetW-1:0] s2_row_q;
  logic [Ways-1:0] s2_linked;
  walk_t s2_op;
  walk_t s3_op;
  logic hop;
  walk_t hop_op;
  logic to_decide;
  walk_t decide_op;
  logic replay_valid;
  replay_t replay_push;
  replay_t replay_head;
  logic replay;
  logic wq_valid_q;
  wr_t wq_q;
  logic wq_fire;
  logic new_issue;
  op_kind_e new_kind;

  // RAM ports
  logic [SetW-1:0] way_row[Ways];
  logic [Ways-1:0] way_req;
  logic [Ways-1:0] way_we;
  ent_t way_rdata[Ways];
  logic head_req;
  logic head_we;
  logic [SetW-1:0] head_addr;
  jg_tag_idx_t head_rdata;

  // decision outputs
  logic d_modify;
  logic [SetW-1:0] d_set;
  logic d_write;
  wr_t d_wr;
  logic d_alloc;
  jg_tag_idx_t d_alloc_idx;
  logic d_alloc_chain;
  logic d_unlink;
  jg_tag_idx_t d_unlink_idx;
  logic d_unlink_head;
  logic d_busy_set;
  logic d_read;
  logic [IdxW-1:0] d_busy_idx;
  logic d_replay;
  logic replay_room;
  logic [2:0] unused_replay_count;
  logic d_evt_valid;
  gen_evt_t d_evt;

  // free list
  logic free_head_valid;
  jg_tag_idx_t free_cand;
  logic free_take;
  logic unused_free_full;
  logic unlink_next_valid;

  // clear sequence
  logic clearing_q;
  logic clear_last;

  function automatic logic [SetW-1:0] row_of(jg_tag_idx_t idx);
    return SetW'(idx >> WayW);
  endfunction

  function automatic logic [WayW-1:0] way_of(jg_tag_idx_t idx);
    return WayW'(idx & jg_tag_idx_t'(Ways - 1));
  endfunction

  function automatic jg_tag_idx_t idx_of(logic [SetW-1:0] row, logic [WayW-1:0] way);
    jg_tag_idx_t idx;
    idx = '0;
    idx[IdxW-1:0] = {row, way};
    return idx;
  endfunction

  assign busy_o   = busy_q;
  assign dirty_o  = dirty_q;
  assign linked_o = linked_q;

  // issue: chain hops first, then a pending write, a replay, and new operations
  jg_tag_issue #(
      .Cfg(Cfg),
      .walk_t(walk_t),
      .wr_t(wr_t),
      .replay_t(replay_t)
  ) u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready_o),
      .req_op_i(req_op_i),
      .hop_i(hop),
      .hop_op_i(hop_op),
      .wq_valid_i(wq_valid_q),
      .wq_i(wq_q),
      .replay_valid_i(replay_valid),
      .replay_head_i(replay_head),
      .clearing_i(clearing_q),
      .issue_o(issue),
      .new_issue_o(new_issue),
      .new_kind_o(new_kind),
      .replay_o(replay),
      .wq_fire_o(wq_fire),
      .issue_op_o(issue_op),
      .way_row_o(way_row),
      .way_req_o(way_req),
      .way_we_o(way_we),
      .head_req_o(head_req),
      .head_we_o(head_we),
      .head_addr_o(head_addr)
  );

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [EntW-1:0] rdata;
    jg_ram_1rw #(
        .Depth(Sets),
        .Width(EntW)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(way_req[w]),
        .we_i(way_we[w]),
        .addr_i(way_row[w]),
        .wdata_i(wq_q.ent),
        .rdata_o(rdata)
    );
    assign way_rdata[w] = ent_t'(rdata);
  end

  jg_ram_1rw #(
      .Depth(Sets),
      .Width(TagIdxW)
  ) u_head_ram (
      .clk_i(clk_i),
      .req_i(head_req),
      .we_i(head_we),
      .addr_i(head_addr),
      .wdata_i(wq_q.head),
      .rdata_o(head_rdata)
  );

  // compare and chain step on the RAM data
  jg_tag_compare #(
      .Cfg(Cfg),
      .walk_t(walk_t),
      .ent_t(ent_t)
  ) u_compare (
      .valid_i(s2_valid_q),
      .op_i(s2_op),
      .way_rdata_i(way_rdata),
      .head_rdata_i(head_rdata),
      .linked_i(s2_linked),
      .head_valid_i(s2_head_valid_q),
      .hop_o(hop),
      .hop_op_o(hop_op),
      .to_decide_o(to_decide),
      .decide_op_o(decide_op)
  );

  // free list
  jg_tag_free #(
      .NumTags(NumTags)
  ) u_free (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_start_i(clear_start_i),
      .clear_end_i(clearing_q && clear_last),
      .clearing_i(clearing_q),
      .used_i(used_q),
      .pend_used_i(ap_alloc_q),
      .pend_idx_i(ap_alloc_idx_q),
      .head_valid_o(free_head_valid),
      .head_o(free_cand),
      .take_i(free_take),
      .entry_free_valid_i(entry_free_valid_i),
      .entry_free_idx_i(entry_free_idx_i),
      .full_o(unused_free_full)
  );
  assign free_avail_o = free_head_valid;

  // decision
  jg_tag_decide #(
      .Cfg(Cfg),
      .walk_t(walk_t),
      .wr_t(wr_t),
      .gen_evt_t(gen_evt_t)
  ) u_decide (
      .valid_i(s3_valid_q),
      .op_i(s3_op),
      .used_i(used_q),
      .linked_i(linked_q),
      .busy_i(busy_q),
      .pend_alloc_i(ap_alloc_q),
      .pend_alloc_idx_i(ap_alloc_idx_q),
      .pend_busy_i(ap_busy_set_q),
      .pend_busy_idx_i(ap_busy_idx_q),
      .dirty_i(dirty_q),
      .read_i(read_q),
      .head_valid_i(head_valid_q[s3_q.set[SetW-1:0]]),
      .len_i(chain_len_q[s3_q.set[SetW-1:0]]),
      .wq_stall_i(wq_valid_q && !wq_fire),
      .rel_ready_i(rel_ready_i),
      .ev_slot_free_i(ev_slot_free_i),
      .free_valid_i(free_head_valid),
      .free_idx_i(free_cand),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o(rsp_o),
      .pay_read_o(pay_read_o),
      .ev_start_valid_o(ev_start_valid_o),
      .ev_start_o(ev_start_o),
      .ref_valid_o(ref_valid_o),
      .ref_idx_o(ref_idx_o),
      .modify_o(d_modify),
      .set_o(d_set),
      .write_o(d_write),
      .wr_o(d_wr),
      .alloc_o(d_alloc),
      .alloc_idx_o(d_alloc_idx),
      .alloc_chain_o(d_alloc_chain),
      .unlink_o(d_unlink),
      .unlink_idx_o(d_unlink_idx),
      .unlink_head_o(d_unlink_head),
      .unlink_next_valid_o(unlink_next_valid),
      .busy_set_o(d_busy_set),
      .read_o(d_read),
      .busy_idx_o(d_busy_idx),
      .replay_o(d_replay),
      .free_take_o(free_take),
      .evt_valid_o(d_evt_valid),
      .evt_o(d_evt)
  );


  assign drop_valid_o = d_unlink;
  assign drop_idx_o   = d_unlink_idx;

  // replays restart from the home set, so several can wait while the pipeline drains
  assign replay_push  = '{req: s3_q.req, op: s3_q.op, resolved: s3_q.resolved};

  jg_fifo #(
      .T(replay_t),
      .Depth(4)
  ) u_replay (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(d_replay),
      .push_ready_o(replay_room),
      .push_data_i(replay_push),
      .pop_valid_o(replay_valid),
      .pop_ready_i(replay),
      .pop_data_o(replay_head),
      .count_o(unused_replay_count)
  );

  // pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      wq_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue && !wq_fire;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= to_decide;
      if (d_write) begin
        wq_valid_q <= 1'b1;
      end else if (wq_fire) begin
        wq_valid_q <= 1'b0;
      end
    end
  end

  // row flags are read a stage ahead of the compare
  assign s1_row = (s1_q.phase == PhHome) ? s1_q.set[SetW-1:0] : row_of(s1_q.cur);

  // a change to a set makes its passes in flight stale, and so does a new entry in the row read
  function automatic logic hit_by_change(phase_e phase, logic [SetW-1:0] op_set, jg_tag_idx_t cur,
                                         logic modify, logic [SetW-1:0] set, logic alloc,
                                         jg_tag_idx_t alloc_idx);
    logic [SetW-1:0] row;
    logic same_set;
    logic same_row;
    row = (phase == PhHome) ? op_set : row_of(cur);
    same_set = modify && (phase != PhDirect) && (op_set == set);
    same_row = alloc && (phase != PhNone) && (row == row_of(alloc_idx));
    return same_set || same_row;
  endfunction

  // Each stage checks its pass, and the compare its row flags, against the decision of the cycle
  // before, from the pending registers. A decision then feeds no pipeline register in the cycle it
  // is made, which keeps the decision logic off the stage registers.
  assign s1_stale = s1_q.stale || hit_by_change(
      s1_q.phase, s1_q.set[SetW-1:0], s1_q.cur, ap_modify_q, ap_set_q, ap_alloc_q, ap_alloc_idx_q
  );
  assign s2_stale = s2_q.stale || hit_by_change(
      s2_q.phase, s2_q.set[SetW-1:0], s2_q.cur, ap_modify_q, ap_set_q, ap_alloc_q, ap_alloc_idx_q
  );
  assign s3_stale = s3_q.stale || hit_by_change(
      s3_q.phase, s3_q.set[SetW-1:0], s3_q.cur, ap_modify_q, ap_set_q, ap_alloc_q, ap_alloc_idx_q
  );

  always_comb begin
    s2_op = s2_q;
    s2_op.stale = s2_stale;
    s3_op = s3_q;
    s3_op.stale = s3_stale;
    s2_linked = s2_linked_q;
    for (int w = 0; w < Ways; w++) begin
      if (ap_alloc_q && (ap_alloc_idx_q[IdxW-1:0] == {s2_row_q, WayW'(w)})) begin
        s2_linked[w] = 1'b1;
      end
      if (ap_unlink_q && (ap_unlink_idx_q[IdxW-1:0] == {s2_row_q, WayW'(w)})) begin
        s2_linked[w] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= issue_op;
    s2_q <= s1_q;
    s2_q.stale <= s1_stale;
    s2_row_q <= s1_row;
    s2_head_valid_q <= head_valid_q[s1_q.set[SetW-1:0]];
    for (int w = 0; w < Ways; w++) begin
      s2_linked_q[w] <= linked_q[{s1_row, WayW'(w)}];
      if (ap_alloc_q && (ap_alloc_idx_q[IdxW-1:0] == {s1_row, WayW'(w)})) begin
        s2_linked_q[w] <= 1'b1;
      end
      if (ap_unlink_q && (ap_unlink_idx_q[IdxW-1:0] == {s1_row, WayW'(w)})) begin
        s2_linked_q[w] <= 1'b0;
      end
    end
    s3_q <= decide_op;
    if (d_write) begin
      wq_q <= d_wr;
    end
  end

  // tag state
  jg_tag_state #(
      .Cfg(Cfg),
      .gen_evt_t(gen_evt_t)
  ) u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .modify_i(d_modify),
      .set_i(d_set),
      .alloc_i(d_alloc),
      .alloc_idx_i(d_alloc_idx),
      .alloc_chain_i(d_alloc_chain),
      .unlink_i(d_unlink),
      .unlink_idx_i(d_unlink_idx),
      .unlink_head_i(d_unlink_head),
      .unlink_next_valid_i(unlink_next_valid),
      .busy_set_i(d_busy_set),
      .read_i(d_read),
      .busy_idx_i(d_busy_idx),
      .ap_modify_o(ap_modify_q),
      .ap_set_o(ap_set_q),
      .ap_alloc_o(ap_alloc_q),
      .ap_alloc_idx_o(ap_alloc_idx_q),
      .ap_unlink_o(ap_unlink_q),
      .ap_unlink_idx_o(ap_unlink_idx_q),
      .ap_busy_set_o(ap_busy_set_q),
      .ap_busy_idx_o(ap_busy_idx_q),
      .upd_valid_i(upd_valid_i),
      .upd_i(upd_i),
      .entry_free_valid_i(entry_free_valid_i),
      .entry_free_idx_i(entry_free_idx_i),
      .clear_start_i(clear_start_i),
      .evt_valid_i(d_evt_valid),
      .evt_i(d_evt),
      .used_o(used_q),
      .linked_o(linked_q),
      .busy_o(busy_q),
      .dirty_o(dirty_q),
      .read_o(read_q),
      .head_valid_o(head_valid_q),
      .chain_len_o(chain_len_q),
      .clearing_o(clearing_q),
      .clear_last_o(clear_last),
      .gen_evt_valid_o(gen_evt_valid_o),
      .gen_evt_o(gen_evt_o)
  );

  assign clear_done_o = clearing_q && clear_last;
  assign idle_o = !s1_valid_q && !s2_valid_q && !s3_valid_q && !replay_valid && !wq_valid_q &&
      !ap_alloc_q && !ap_unlink_q && !ap_busy_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_o <= 1'b0;
    end else begin
      lookup_o <= new_issue && (new_kind inside {OpFill, OpInsert});
    end
  end



`ifndef SYNTHESIS
  // granule of every entry, kept for the single-tag check only
  jg_granule_t shadow_granule[NumTags];

  always_ff @(posedge clk_i) begin
    if (rst_ni && d_alloc) begin
      for (int i = 0; i < NumTags; i++) begin
        if (linked_q[i] && (shadow_granule[i] == s3_q.op.granule)) begin
          $error("granule %h would get a second tag at %0d, first at %0d", s3_q.op.granule,
                 d_alloc_idx, i);
        end
      end
      shadow_granule[d_alloc_idx[IdxW-1:0]] <= s3_q.op.granule;
    end
  end

  // test plan cover points
  cp_hit_fourth_chain_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && (rsp_o.result.code == RspHit) && (s3_q.found_pos == PosW'(ChainMax)));

  cp_chain_limit_eviction :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && (s3_q.op.kind inside {OpAlloc, OpInsert}) &&
    (chain_len_q[s3_q.set[SetW-1:0]] == LenCountW'(ChainMax)) && (d_unlink || ev_start_valid_o));

  cp_busy_tag_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && (rsp_o.result.code == RspWait) &&
    (s3_q.op.kind inside {OpFill, OpAlloc, OpInsert}));

  a_busy_never_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_unlink |-> !busy_q[d_unlink_idx[IdxW-1:0]] && linked_q[d_unlink_idx[IdxW-1:0]]);

  a_replay_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_replay |-> replay_room);

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_alloc |-> !used_q[d_alloc_idx[IdxW-1:0]]);

  a_busy_only_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_busy_set |-> linked_q[d_busy_idx] || d_alloc);

  a_busy_set_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_busy_set && !d_alloc |-> !busy_q[d_busy_idx]);

  a_chain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q |-> chain_len_q[d_set] <= LenCountW'(ChainMax));



`endif

endmodule
