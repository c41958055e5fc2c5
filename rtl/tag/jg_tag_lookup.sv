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

  typedef enum logic [1:0] {
    PhNone   = 2'd0,
    PhDirect = 2'd1,
    PhHome   = 2'd2,
    PhChain  = 2'd3
  } phase_e;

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
  logic [NumTags-1:0] listed_q;
  logic [NumTags-1:0] read_q;
  logic [Sets-1:0] head_valid_q;
  logic [LenCountW-1:0] chain_len_q[Sets];

  // pipeline
  logic issue;
  walk_t issue_op;
  logic s1_valid_q;
  walk_t s1_q;
  logic s2_valid_q;
  walk_t s2_q;
  logic s3_valid_q;
  walk_t s3_q;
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
  logic [NumReq-1:0] gnt;
  logic [ReqW-1:0] gnt_idx;

  // RAM ports
  logic [SetW-1:0] ram_row;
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
  logic unused_cur;
  logic d_evt_valid;
  logic [1:0] evt_valid;
  gen_evt_t evt[2];
  gen_evt_t d_evt;

  // free list
  logic [IdxW:0] bump_q;
  logic fifo_pop_valid;
  jg_tag_idx_t fifo_pop_idx;
  logic fifo_pop;
  logic fifo_push;
  logic fifo_full;
  logic free_cand_valid;
  jg_tag_idx_t free_cand;
  logic free_cand_from_fifo;
  logic free_head_valid;
  logic free_take;
  logic free_discard;
  logic entry_listed;

  // clear sequence
  logic clearing_q;
  logic [IdxW-1:0] clear_ptr_q;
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
  jg_rr_arb #(
      .N(NumReq)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_valid_i),
      .advance_i(new_issue),
      .gnt_o(gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign wq_fire = wq_valid_q && !hop;
  assign replay = replay_valid && !hop && !wq_valid_q;
  assign new_issue = !hop && !wq_valid_q && !replay_valid && !clearing_q && (req_valid_i != '0);
  assign req_ready_o = new_issue ? gnt : '0;
  assign issue = hop || replay || new_issue;

  always_comb begin
    issue_op = '0;
    if (hop) begin
      issue_op = hop_op;
    end else if (replay) begin
      issue_op.req = replay_head.req;
      issue_op.op = replay_head.op;
      issue_op.resolved = replay_head.resolved;
    end else begin
      issue_op.req = gnt_idx;
      issue_op.op  = req_op_i[gnt_idx];
    end
    if (!hop) begin
      // a fresh pass starts from the home set, or from the target entry when the granule is unknown
      issue_op.stale = 1'b0;
      issue_op.found = 1'b0;
      issue_op.chain_valid = '0;
      issue_op.set = set_of(issue_op.op.granule, SetW);
      issue_op.cur = issue_op.op.target;
      if ((issue_op.op.kind == OpDrop || issue_op.op.kind == OpEvict) && !issue_op.resolved) begin
        issue_op.phase = PhDirect;
      end else begin
        issue_op.phase = PhHome;
      end
    end
  end

  // RAM access for the issued pass
  always_comb begin
    ram_row   = '0;
    way_req   = '0;
    way_we    = '0;
    head_req  = 1'b0;
    head_we   = 1'b0;
    head_addr = '0;
    if (wq_fire) begin
      ram_row   = wq_q.row;
      way_req   = Ways'(wq_q.way_we) << wq_q.way;
      way_we    = way_req;
      head_req  = wq_q.head_we;
      head_we   = wq_q.head_we;
      head_addr = wq_q.head_set;
    end else if (issue) begin
      case (issue_op.phase)
        PhHome: begin
          ram_row   = issue_op.set[SetW-1:0];
          way_req   = '1;
          head_req  = 1'b1;
          head_addr = issue_op.set[SetW-1:0];
        end
        PhDirect, PhChain: begin
          ram_row = row_of(issue_op.cur);
          way_req = '1;
        end
        default: ;
      endcase
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [EntW-1:0] rdata;
    jg_ram_1rw #(
        .Depth(Sets),
        .Width(EntW)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(way_req[w]),
        .we_i(way_we[w]),
        .addr_i(ram_row),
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
  always_comb begin
    ent_t entry;
    logic [Ways-1:0] way_hit;
    hop       = 1'b0;
    hop_op    = s2_q;
    to_decide = 1'b0;
    decide_op = s2_q;
    entry     = way_rdata[way_of(s2_q.cur)];
    way_hit   = '0;
    for (int w = 0; w < Ways; w++) begin
      way_hit[w] = linked_q[{s2_q.set[SetW-1:0], WayW'(w)}] &&
          (way_rdata[w].granule == s2_q.op.granule);
    end
    if (s2_valid_q) begin
      case (s2_q.phase)
        // the home pass of a target found by index goes round through the replay queue, so
        // it cannot read the head before a pending write lands
        PhDirect: begin
          to_decide = 1'b1;
          if (linked_q[s2_q.op.target[IdxW-1:0]]) begin
            decide_op.op.granule = entry.granule;
            decide_op.set        = set_of(entry.granule, SetW);
            decide_op.resolved   = 1'b1;
          end
        end
        PhHome: begin
          decide_op.head = head_rdata;
          if (way_hit != '0) begin
            to_decide           = 1'b1;
            decide_op.found     = 1'b1;
            decide_op.found_pos = '0;
            for (int w = Ways - 1; w >= 0; w--) begin
              if (way_hit[w]) begin
                decide_op.found_idx = idx_of(s2_q.set[SetW-1:0], WayW'(w));
                decide_op.found_ent = way_rdata[w];
              end
            end
          end else if (head_valid_q[s2_q.set[SetW-1:0]] && !s2_q.stale) begin
            hop          = 1'b1;
            hop_op.head  = head_rdata;
            hop_op.cur   = head_rdata;
            hop_op.phase = PhChain;
          end else begin
            to_decide = 1'b1;
          end
        end
        PhChain: begin
          if (linked_q[s2_q.cur[IdxW-1:0]] && (entry.granule == s2_q.op.granule)) begin
            to_decide           = 1'b1;
            decide_op.found     = 1'b1;
            decide_op.found_idx = s2_q.cur;
            decide_op.found_ent = entry;
            for (int k = 0; k < ChainMax; k++) begin
              if (s2_q.chain_valid == ChainMax'((1 << k) - 1)) begin
                decide_op.found_pos = PosW'(k + 1);
              end
            end
          end else begin
            hop_op.chain_valid = (s2_q.chain_valid << 1) | ChainMax'(1);
            decide_op.chain_valid = hop_op.chain_valid;
            for (int k = 0; k < ChainMax; k++) begin
              if (s2_q.chain_valid == ChainMax'((1 << k) - 1)) begin
                hop_op.chain_idx[k]    = s2_q.cur;
                hop_op.chain_ent[k]    = entry;
                decide_op.chain_idx[k] = s2_q.cur;
                decide_op.chain_ent[k] = entry;
              end
            end
            if (entry.next_valid && !hop_op.chain_valid[ChainMax-1] && !s2_q.stale) begin
              hop        = 1'b1;
              hop_op.cur = entry.next;
            end else begin
              to_decide = 1'b1;
            end
          end
        end
        default: to_decide = 1'b1;
      endcase
    end
  end

  // free list: recycled entries first, then entries never handed out
  assign free_cand_from_fifo = fifo_pop_valid;
  assign free_cand_valid = fifo_pop_valid || (bump_q < (IdxW + 1)'(NumTags));
  assign free_cand = fifo_pop_valid ? fifo_pop_idx : TagIdxW'(bump_q);
  assign free_head_valid = free_cand_valid && !used_q[free_cand[IdxW-1:0]];
  assign free_discard = free_cand_valid && used_q[free_cand[IdxW-1:0]] && !clearing_q;
  assign fifo_pop = free_cand_from_fifo && (free_take || free_discard);
  assign free_avail_o = free_head_valid;
  assign entry_listed = listed_q[entry_free_idx_i[IdxW-1:0]] ||
      ((IdxW + 1)'(entry_free_idx_i[IdxW-1:0]) >= bump_q);
  assign fifo_push = entry_free_valid_i && !entry_listed;

  jg_tag_idx_fifo #(
      .Depth(NumTags)
  ) u_free (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_start_i),
      .push_valid_i(fifo_push),
      .push_idx_i(entry_free_idx_i),
      .pop_valid_o(fifo_pop_valid),
      .pop_ready_i(fifo_pop),
      .pop_idx_o(fifo_pop_idx),
      .full_o(fifo_full)
  );

  // decision
  always_comb begin
    jg_tag_idx_t fidx;
    logic found;
    logic [SetW-1:0] set;
    logic home_free;
    logic [WayW-1:0] home_way;
    logic cand_clean;
    logic cand_dirty;
    logic clean_read;
    logic dirty_read;
    logic [PosW-1:0] clean_pos;
    logic [PosW-1:0] dirty_pos;
    logic [PosW-1:0] unlink_pos;
    logic unlink;
    logic [LenCountW-1:0] len;

    fidx = s3_q.found_idx;
    set = s3_q.set[SetW-1:0];
    found = s3_q.found && linked_q[fidx[IdxW-1:0]];
    len = chain_len_q[set];

    rsp_valid_o = 1'b0;
    rsp_o = '0;
    rsp_o.req = s3_q.req;
    rsp_o.result.idx = fidx;
    rsp_o.result.dirty = dirty_q[fidx[IdxW-1:0]];
    ev_start_valid_o = 1'b0;
    ev_start_o = '0;
    ref_valid_o = 1'b0;
    ref_idx_o = fidx;
    d_modify = 1'b0;
    d_set = set;
    d_write = 1'b0;
    d_wr = '0;
    d_alloc = 1'b0;
    d_alloc_idx = '0;
    d_alloc_chain = 1'b0;
    d_unlink = 1'b0;
    d_unlink_idx = fidx;
    d_unlink_head = 1'b0;
    d_busy_set = 1'b0;
    d_read = 1'b0;
    d_busy_idx = fidx[IdxW-1:0];
    d_replay = 1'b0;
    d_evt_valid = 1'b0;
    d_evt = '0;
    free_take = 1'b0;
    unlink = 1'b0;
    unlink_pos = s3_q.found_pos;

    home_free = 1'b0;
    home_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!used_q[{set, WayW'(w)}]) begin
        home_free = 1'b1;
        home_way  = WayW'(w);
      end
    end

    // chain-limit candidate: a member that is not busy, clean first, then one already read since
    // it was allocated, then the newest. An over-full set is usually read in turn, and a member
    // read recently is the one least likely to be wanted next.
    cand_clean = 1'b0;
    cand_dirty = 1'b0;
    clean_pos  = '0;
    dirty_pos  = '0;
    clean_read = 1'b0;
    dirty_read = 1'b0;
    for (int k = ChainMax - 1; k >= 0; k--) begin
      if (s3_q.chain_valid[k] && !busy_q[s3_q.chain_idx[k][IdxW-1:0]] &&
          linked_q[s3_q.chain_idx[k][IdxW-1:0]]) begin
        if (dirty_q[s3_q.chain_idx[k][IdxW-1:0]]) begin
          if (!dirty_read || read_q[s3_q.chain_idx[k][IdxW-1:0]]) begin
            cand_dirty = 1'b1;
            dirty_pos  = PosW'(k + 1);
            dirty_read = read_q[s3_q.chain_idx[k][IdxW-1:0]];
          end
        end else if (!clean_read || read_q[s3_q.chain_idx[k][IdxW-1:0]]) begin
          cand_clean = 1'b1;
          clean_pos  = PosW'(k + 1);
          clean_read = read_q[s3_q.chain_idx[k][IdxW-1:0]];
        end
      end
    end

    if (s3_valid_q) begin
      if (s3_q.stale || (wq_valid_q && !wq_fire) || (s3_q.phase == PhDirect && s3_q.resolved)) begin
        d_replay = 1'b1;
      end else begin
        rsp_valid_o = 1'b1;
        case (s3_q.op.kind)
          OpFill, OpAlloc, OpInsert: begin
            if (found) begin
              ref_valid_o = 1'b1;
              if (busy_q[fidx[IdxW-1:0]]) begin
                rsp_o.result.code = RspWait;
              end else begin
                rsp_o.result.code = RspHit;
                d_busy_set = 1'b1;
                d_read = (s3_q.op.kind != OpInsert);
                d_evt_valid = 1'b1;
                d_evt.idx = fidx;
                d_evt.hit = 1'b1;
                d_evt.busy_set = 1'b1;
              end
            end else if (s3_q.op.kind == OpFill) begin
              rsp_o.result.code = RspMiss;
            end else if (home_free) begin
              rsp_o.result.code  = RspAlloc;
              rsp_o.result.idx   = idx_of(set, home_way);
              rsp_o.result.dirty = 1'b0;
              d_alloc            = 1'b1;
              d_alloc_idx        = idx_of(set, home_way);
              d_modify           = 1'b1;
              d_write            = 1'b1;
              d_wr.way_we        = 1'b1;
              d_wr.way           = home_way;
              d_wr.row           = set;
              d_wr.ent           = '{granule: s3_q.op.granule, next_valid: 1'b0, next: '0};
            end else if ((len < LenCountW'(ChainMax)) && free_head_valid) begin
              rsp_o.result.code = RspAlloc;
              rsp_o.result.idx = free_cand;
              rsp_o.result.dirty = 1'b0;
              free_take = 1'b1;
              d_alloc = 1'b1;
              d_alloc_idx = free_cand;
              d_alloc_chain = 1'b1;
              d_modify = 1'b1;
              d_write = 1'b1;
              d_wr.way_we = 1'b1;
              d_wr.way = way_of(free_cand);
              d_wr.row = row_of(free_cand);
              d_wr.ent = '{
                  granule: s3_q.op.granule,
                  next_valid: head_valid_q[set],
                  next: s3_q.head
              };
              d_wr.head_we = 1'b1;
              d_wr.head_set = set;
              d_wr.head = free_cand;
            end else if (len >= LenCountW'(ChainMax)) begin
              rsp_o.result.code = RspWaitRes;
              if (cand_clean && rel_ready_i) begin
                unlink           = 1'b1;
                unlink_pos       = clean_pos;
                rsp_o.result.idx = s3_q.chain_idx[clean_pos-1];
              end else if (!cand_clean && cand_dirty && ev_slot_free_i) begin
                d_busy_set         = 1'b1;
                d_busy_idx         = s3_q.chain_idx[dirty_pos-1][IdxW-1:0];
                ev_start_valid_o   = 1'b1;
                ev_start_o.idx     = s3_q.chain_idx[dirty_pos-1];
                ev_start_o.granule = s3_q.chain_ent[dirty_pos-1].granule;
                ev_start_o.victim  = 1'b0;
                d_evt_valid        = 1'b1;
                d_evt.idx          = s3_q.chain_idx[dirty_pos-1];
                d_evt.busy_set     = 1'b1;
              end
            end else begin
              rsp_o.result.code = RspWaitRes;
            end
            if (d_alloc) begin
              d_busy_set     = 1'b1;
              d_busy_idx     = d_alloc_idx[IdxW-1:0];
              d_evt_valid    = 1'b1;
              d_evt.idx      = d_alloc_idx;
              d_evt.alloc    = 1'b1;
              d_evt.busy_set = 1'b1;
            end
          end
          OpZero: begin
            if (found && busy_q[fidx[IdxW-1:0]]) begin
              rsp_o.result.code = RspWait;
            end else if (found && rel_ready_i) begin
              rsp_o.result.code = RspDropped;
              unlink = 1'b1;
            end else if (found) begin
              d_replay    = 1'b1;
              rsp_valid_o = 1'b0;
            end else begin
              rsp_o.result.code = RspMiss;
            end
          end
          default: begin
            // victims and evictions by index, after a walk that found the target
            rsp_o.result.idx  = s3_q.op.target;
            rsp_o.result.code = RspSkip;
            if (found && (fidx == s3_q.op.target)) begin
              if (busy_q[fidx[IdxW-1:0]]) begin
                rsp_o.result.code = (s3_q.op.kind == OpEvict) ? RspWait : RspSkip;
              end else if (dirty_q[fidx[IdxW-1:0]]) begin
                if ((s3_q.op.victim || s3_q.op.kind == OpEvict) && ev_slot_free_i) begin
                  rsp_o.result.code  = RspStarted;
                  d_busy_set         = 1'b1;
                  ev_start_valid_o   = 1'b1;
                  ev_start_o.idx     = fidx;
                  ev_start_o.granule = s3_q.op.granule;
                  ev_start_o.victim  = s3_q.op.victim;
                  d_evt_valid        = 1'b1;
                  d_evt.idx          = fidx;
                  d_evt.busy_set     = 1'b1;
                end else if (s3_q.op.kind == OpEvict) begin
                  rsp_o.result.code = RspWaitRes;
                end
              end else if (s3_q.op.kind == OpDrop && rel_ready_i) begin
                rsp_o.result.code = RspDropped;
                unlink            = 1'b1;
              end
            end
          end
        endcase

        // unlink one member: home members need no RAM write
        if (unlink) begin
          d_unlink = 1'b1;
          d_modify = 1'b1;
          d_unlink_idx = (s3_q.op.kind != OpAlloc && s3_q.op.kind != OpInsert) ? fidx :
              s3_q.chain_idx[unlink_pos-1];
          d_evt_valid = 1'b1;
          d_evt.idx = d_unlink_idx;
          d_evt.drop = 1'b1;
          if (unlink_pos == 1) begin
            d_unlink_head = 1'b1;
            d_write = 1'b1;
            d_wr.head_we = 1'b1;
            d_wr.head_set = set;
            d_wr.head     = (s3_q.op.kind != OpAlloc && s3_q.op.kind != OpInsert) ? s3_q.found_ent.next :
                s3_q.chain_ent[0].next;
          end else if (unlink_pos > 1) begin
            d_write     = 1'b1;
            d_wr.way_we = 1'b1;
            d_wr.way    = way_of(s3_q.chain_idx[unlink_pos-2]);
            d_wr.row    = row_of(s3_q.chain_idx[unlink_pos-2]);
            d_wr.ent    = s3_q.chain_ent[unlink_pos-2];
            if (s3_q.op.kind != OpAlloc && s3_q.op.kind != OpInsert) begin
              d_wr.ent.next_valid = s3_q.found_ent.next_valid;
              d_wr.ent.next       = s3_q.found_ent.next;
            end else begin
              d_wr.ent.next_valid = s3_q.chain_ent[unlink_pos-1].next_valid;
              d_wr.ent.next       = s3_q.chain_ent[unlink_pos-1].next;
            end
          end
        end
      end
    end
  end

  // the head keeps its valid flag and length in flops, so a removed head needs the next flag too
  logic unlink_next_valid;
  always_comb begin
    unlink_next_valid = s3_q.found_ent.next_valid;
    if (s3_q.op.kind == OpAlloc || s3_q.op.kind == OpInsert) begin
      unlink_next_valid = s3_q.chain_ent[0].next_valid;
    end
  end

  // the decision needs no chain position of its own
  assign unused_cur   = ^s3_q.cur;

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

  // a change to a set makes every pass of that set in flight stale, and so does a new entry in the row it read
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

  always_ff @(posedge clk_i) begin
    s1_q <= issue_op;
    if (hit_by_change(
            issue_op.phase,
            issue_op.set[SetW-1:0],
            issue_op.cur,
            d_modify,
            d_set,
            d_alloc,
            d_alloc_idx
        )) begin
      s1_q.stale <= 1'b1;
    end
    s2_q <= s1_q;
    if (hit_by_change(
            s1_q.phase, s1_q.set[SetW-1:0], s1_q.cur, d_modify, d_set, d_alloc, d_alloc_idx
        )) begin
      s2_q.stale <= 1'b1;
    end
    s3_q <= decide_op;
    if (hit_by_change(
            decide_op.phase,
            decide_op.set[SetW-1:0],
            decide_op.cur,
            d_modify,
            d_set,
            d_alloc,
            d_alloc_idx
        )) begin
      s3_q.stale <= 1'b1;
    end
    if (d_write) begin
      wq_q <= d_wr;
    end
  end

  // tag state
  assign clear_last = (clear_ptr_q == IdxW'(NumTags - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      linked_q     <= '0;
      busy_q       <= '0;
      dirty_q      <= '0;
      listed_q     <= '0;
      read_q       <= '0;
      head_valid_q <= '0;
      bump_q       <= '0;
      clearing_q   <= 1'b0;
      clear_ptr_q  <= '0;
      for (int s = 0; s < Sets; s++) begin
        chain_len_q[s] <= '0;
      end
    end else if (clearing_q) begin
      clear_ptr_q <= clear_ptr_q + IdxW'(2);
      if (clear_last) begin
        clearing_q   <= 1'b0;
        used_q       <= '0;
        linked_q     <= '0;
        busy_q       <= '0;
        dirty_q      <= '0;
        listed_q     <= '0;
        read_q       <= '0;
        head_valid_q <= '0;
        bump_q       <= '0;
        for (int s = 0; s < Sets; s++) begin
          chain_len_q[s] <= '0;
        end
      end
    end else begin
      if (clear_start_i) begin
        clearing_q  <= 1'b1;
        clear_ptr_q <= '0;
      end

      // decisions
      if (d_alloc) begin
        used_q[d_alloc_idx[IdxW-1:0]]   <= 1'b1;
        linked_q[d_alloc_idx[IdxW-1:0]] <= 1'b1;
        dirty_q[d_alloc_idx[IdxW-1:0]]  <= 1'b0;
        read_q[d_alloc_idx[IdxW-1:0]]   <= 1'b0;
        if (d_alloc_chain) begin
          head_valid_q[d_set] <= 1'b1;
          chain_len_q[d_set]  <= chain_len_q[d_set] + 1'b1;
        end
      end
      if (d_unlink) begin
        linked_q[d_unlink_idx[IdxW-1:0]] <= 1'b0;
        dirty_q[d_unlink_idx[IdxW-1:0]]  <= 1'b0;
        if (row_of(d_unlink_idx) != d_set) begin
          chain_len_q[d_set] <= chain_len_q[d_set] - 1'b1;
        end
        if (d_unlink_head) begin
          head_valid_q[d_set] <= unlink_next_valid;
        end
      end
      if (d_busy_set) begin
        busy_q[d_busy_idx] <= 1'b1;
      end
      if (d_read) begin
        read_q[d_busy_idx] <= 1'b1;
      end

      // owner updates
      if (upd_valid_i) begin
        if (upd_i.busy_clr) begin
          busy_q[upd_i.idx[IdxW-1:0]] <= 1'b0;
        end
        if (upd_i.dirty_set) begin
          dirty_q[upd_i.idx[IdxW-1:0]] <= 1'b1;
        end else if (upd_i.dirty_clr) begin
          dirty_q[upd_i.idx[IdxW-1:0]] <= 1'b0;
        end
      end

      // free list
      if (free_take || free_discard) begin
        if (free_cand_from_fifo) begin
          listed_q[free_cand[IdxW-1:0]] <= 1'b0;
        end else begin
          bump_q <= bump_q + 1'b1;
        end
      end
      if (entry_free_valid_i) begin
        used_q[entry_free_idx_i[IdxW-1:0]] <= 1'b0;
        if (fifo_push) begin
          listed_q[entry_free_idx_i[IdxW-1:0]] <= 1'b1;
        end
      end
    end
  end

  assign clear_done_o = clearing_q && clear_last;
  assign idle_o = !s1_valid_q && !s2_valid_q && !s3_valid_q && !replay_valid && !wq_valid_q;

  // replacement events: decisions on one channel, owner updates on the other, sent from flops
  always_comb begin
    evt_valid = '0;
    evt[0] = d_evt;
    evt[1] = '0;
    evt[1].idx = upd_i.idx;
    evt[1].busy_clr = upd_i.busy_clr;
    evt[1].dirty_set = upd_i.dirty_set;
    evt[1].dirty_clr = upd_i.dirty_clr;
    if (clearing_q) begin
      evt_valid = {used_q[clear_ptr_q|IdxW'(1)], used_q[clear_ptr_q]};
      evt[0] = '0;
      evt[0].idx[IdxW-1:0] = clear_ptr_q;
      evt[0].drop = 1'b1;
      evt[1] = '0;
      evt[1].idx[IdxW-1:0] = clear_ptr_q | IdxW'(1);
      evt[1].drop = 1'b1;
    end else begin
      evt_valid = {upd_valid_i, d_evt_valid};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_evt_valid_o <= '0;
      lookup_o        <= 1'b0;
    end else begin
      gen_evt_valid_o <= evt_valid;
      lookup_o        <= new_issue && (req_op_i[gnt_idx].kind inside {OpFill, OpInsert});
    end
  end

  always_ff @(posedge clk_i) begin
    gen_evt_o[0] <= evt[0];
    gen_evt_o[1] <= evt[1];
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

  a_linked_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (linked_q & ~used_q) == '0);

  a_busy_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_q & ~linked_q) == '0);

  a_chain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q |-> chain_len_q[d_set] <= LenCountW'(ChainMax));

  a_upd_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_i && upd_i.busy_clr |-> busy_q[upd_i.idx[IdxW-1:0]]);

  a_free_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> !fifo_full);

`endif

endmodule
