module jg_tag_decide
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type walk_t = logic,
    parameter type wr_t = logic,
    parameter type gen_evt_t = jg_gen_evt_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays,
    localparam int unsigned LenCountW = $clog2(Cfg.ChainMax + 1),
    localparam int unsigned SetW = $clog2(Cfg.TagSets),
    localparam int unsigned BusyIdxW = SetW + $clog2(Cfg.TagWays)
) (
    input  logic                        valid_i,
    input  walk_t                       op_i,
    input  logic        [  NumTags-1:0] used_i,
    input  logic        [  NumTags-1:0] linked_i,
    input  logic        [  NumTags-1:0] busy_i,
    input  logic                        pend_alloc_i,
    input  jg_tag_idx_t                 pend_alloc_idx_i,
    input  logic                        pend_busy_i,
    input  logic        [ BusyIdxW-1:0] pend_busy_idx_i,
    input  logic        [  NumTags-1:0] dirty_i,
    input  logic        [  NumTags-1:0] read_i,
    input  logic                        head_valid_i,
    input  logic        [LenCountW-1:0] len_i,
    input  logic                        wq_stall_i,
    input  logic                        rel_ready_i,
    input  logic                        ev_slot_free_i,
    input  logic                        free_valid_i,
    input  jg_tag_idx_t                 free_idx_i,
    // answer to the requester
    output logic                        rsp_valid_o,
    output tag_rsp_t                    rsp_o,
    output logic                        pay_read_o,
    output logic                        ev_start_valid_o,
    output ev_start_t                   ev_start_o,
    output logic                        ref_valid_o,
    output jg_tag_idx_t                 ref_idx_o,
    // changes to the store
    output logic                        modify_o,
    output logic        [     SetW-1:0] set_o,
    output logic                        write_o,
    output wr_t                         wr_o,
    output logic                        alloc_o,
    output jg_tag_idx_t                 alloc_idx_o,
    output logic                        alloc_chain_o,
    output logic                        unlink_o,
    output jg_tag_idx_t                 unlink_idx_o,
    output logic                        unlink_head_o,
    output logic                        unlink_next_valid_o,
    output logic                        busy_set_o,
    output logic                        read_o,
    output logic        [ BusyIdxW-1:0] busy_idx_o,
    output logic                        replay_o,
    output logic                        free_take_o,
    output logic                        evt_valid_o,
    output gen_evt_t                    evt_o
);

  localparam int unsigned Ways = Cfg.TagWays;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned IdxW = SetW + WayW;
  localparam int unsigned ChainMax = Cfg.ChainMax;
  localparam int unsigned PosW = $clog2(ChainMax + 1);
  localparam int unsigned ChainW = $clog2(ChainMax);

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
  logic d_pay_read;
  logic d_free_take;
  logic d_evt_valid;
  gen_evt_t d_evt;
  logic unlink_next_valid;

  // An allocation of the cycle before is not in the used flags yet, and a pass that walked a chain
  // did not read the home row it may allocate in. A hit of the cycle before is not in the busy
  // flags yet either, and no stale mark covers it.
  function automatic logic used_of(jg_tag_idx_t idx);
    return used_i[idx[IdxW-1:0]] || (pend_alloc_i && (pend_alloc_idx_i == idx));
  endfunction

  function automatic logic busy_of(jg_tag_idx_t idx);
    return busy_i[idx[IdxW-1:0]] || (pend_busy_i && (pend_busy_idx_i == idx[IdxW-1:0]));
  endfunction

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

    fidx = op_i.found_idx;
    set = op_i.set[SetW-1:0];
    found = op_i.found && linked_i[fidx[IdxW-1:0]];
    len = len_i;

    rsp_valid_o = 1'b0;
    rsp_o = '0;
    rsp_o.req = op_i.req;
    rsp_o.result.idx = fidx;
    rsp_o.result.dirty = dirty_i[fidx[IdxW-1:0]];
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
    d_pay_read = 1'b0;
    d_evt_valid = 1'b0;
    d_evt = '0;
    d_free_take = 1'b0;
    unlink = 1'b0;
    unlink_pos = op_i.found_pos;

    home_free = 1'b0;
    home_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!used_of(idx_of(set, WayW'(w)))) begin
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
      if (op_i.chain_valid[k] && !busy_of(
              op_i.chain_idx[k]
          ) && linked_i[op_i.chain_idx[k][IdxW-1:0]]) begin
        if (dirty_i[op_i.chain_idx[k][IdxW-1:0]]) begin
          if (!dirty_read || read_i[op_i.chain_idx[k][IdxW-1:0]]) begin
            cand_dirty = 1'b1;
            dirty_pos  = PosW'(k + 1);
            dirty_read = read_i[op_i.chain_idx[k][IdxW-1:0]];
          end
        end else if (!clean_read || read_i[op_i.chain_idx[k][IdxW-1:0]]) begin
          cand_clean = 1'b1;
          clean_pos  = PosW'(k + 1);
          clean_read = read_i[op_i.chain_idx[k][IdxW-1:0]];
        end
      end
    end

    if (valid_i) begin
      if (op_i.stale || wq_stall_i || (op_i.phase == PhDirect && op_i.resolved)) begin
        d_replay = 1'b1;
      end else begin
        rsp_valid_o = 1'b1;
        case (op_i.op.kind)
          OpFill, OpAlloc, OpInsert: begin
            if (found) begin
              ref_valid_o = 1'b1;
              if (busy_of(fidx)) begin
                rsp_o.result.code = RspWait;
              end else begin
                rsp_o.result.code = RspHit;
                d_pay_read = 1'b1;
                d_busy_set = 1'b1;
                d_read = (op_i.op.kind != OpInsert);
                d_evt_valid = 1'b1;
                d_evt.idx = fidx;
                d_evt.hit = 1'b1;
                d_evt.busy_set = 1'b1;
              end
            end else if (op_i.op.kind == OpFill) begin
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
              d_wr.ent           = '{granule: op_i.op.granule, next_valid: 1'b0, next: '0};
            end else if ((len < LenCountW'(ChainMax)) && free_valid_i) begin
              rsp_o.result.code = RspAlloc;
              rsp_o.result.idx = free_idx_i;
              rsp_o.result.dirty = 1'b0;
              d_free_take = 1'b1;
              d_alloc = 1'b1;
              d_alloc_idx = free_idx_i;
              d_alloc_chain = 1'b1;
              d_modify = 1'b1;
              d_write = 1'b1;
              d_wr.way_we = 1'b1;
              d_wr.way = way_of(free_idx_i);
              d_wr.row = row_of(free_idx_i);
              d_wr.ent = '{granule: op_i.op.granule, next_valid: head_valid_i, next: op_i.head};
              d_wr.head_we = 1'b1;
              d_wr.head_set = set;
              d_wr.head = free_idx_i;
            end else if (len >= LenCountW'(ChainMax)) begin
              rsp_o.result.code = RspWaitRes;
              if (cand_clean && rel_ready_i) begin
                unlink           = 1'b1;
                unlink_pos       = clean_pos;
                rsp_o.result.idx = op_i.chain_idx[ChainW'(clean_pos-1)];
              end else if (!cand_clean && cand_dirty && ev_slot_free_i) begin
                d_busy_set           = 1'b1;
                d_busy_idx           = op_i.chain_idx[ChainW'(dirty_pos-1)][IdxW-1:0];
                ev_start_valid_o     = 1'b1;
                ev_start_o.idx       = op_i.chain_idx[ChainW'(dirty_pos-1)];
                ev_start_o.granule   = op_i.chain_ent[ChainW'(dirty_pos-1)].granule;
                ev_start_o.victim    = 1'b0;
                ev_start_o.for_alloc = 1'b1;
                d_evt_valid          = 1'b1;
                d_evt.idx            = op_i.chain_idx[ChainW'(dirty_pos-1)];
                d_evt.busy_set       = 1'b1;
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
            if (found && busy_of(fidx)) begin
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
            rsp_o.result.idx  = op_i.op.target;
            rsp_o.result.code = RspSkip;
            if (found && (fidx == op_i.op.target)) begin
              if (busy_of(fidx)) begin
                rsp_o.result.code = (op_i.op.kind == OpEvict) ? RspWait : RspSkip;
              end else if (dirty_i[fidx[IdxW-1:0]]) begin
                if ((op_i.op.victim || op_i.op.kind == OpEvict) && ev_slot_free_i) begin
                  rsp_o.result.code    = RspStarted;
                  d_busy_set           = 1'b1;
                  ev_start_valid_o     = 1'b1;
                  ev_start_o.idx       = fidx;
                  ev_start_o.granule   = op_i.op.granule;
                  ev_start_o.victim    = op_i.op.victim;
                  ev_start_o.for_alloc = op_i.op.victim;
                  d_evt_valid          = 1'b1;
                  d_evt.idx            = fidx;
                  d_evt.busy_set       = 1'b1;
                end else if (op_i.op.kind == OpEvict) begin
                  rsp_o.result.code = RspWaitRes;
                end
              end else if (op_i.op.kind == OpDrop && rel_ready_i) begin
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
          d_unlink_idx = (op_i.op.kind != OpAlloc && op_i.op.kind != OpInsert) ? fidx :
              op_i.chain_idx[ChainW'(unlink_pos - 1)];
          d_evt_valid = 1'b1;
          d_evt.idx = d_unlink_idx;
          d_evt.drop = 1'b1;
          if (unlink_pos == 1) begin
            d_unlink_head = 1'b1;
            d_write = 1'b1;
            d_wr.head_we = 1'b1;
            d_wr.head_set = set;
            d_wr.head     = (op_i.op.kind != OpAlloc && op_i.op.kind != OpInsert) ? op_i.found_ent.next :
                op_i.chain_ent[0].next;
          end else if (unlink_pos > 1) begin
            d_write     = 1'b1;
            d_wr.way_we = 1'b1;
            d_wr.way    = way_of(op_i.chain_idx[ChainW'(unlink_pos-2)]);
            d_wr.row    = row_of(op_i.chain_idx[ChainW'(unlink_pos-2)]);
            d_wr.ent    = op_i.chain_ent[ChainW'(unlink_pos-2)];
            if (op_i.op.kind != OpAlloc && op_i.op.kind != OpInsert) begin
              d_wr.ent.next_valid = op_i.found_ent.next_valid;
              d_wr.ent.next       = op_i.found_ent.next;
            end else begin
              d_wr.ent.next_valid = op_i.chain_ent[ChainW'(unlink_pos-1)].next_valid;
              d_wr.ent.next       = op_i.chain_ent[ChainW'(unlink_pos-1)].next;
            end
          end
        end
      end
    end
  end

  // the head keeps its valid flag and length in flops, so a removed head needs the next flag too
  always_comb begin
    unlink_next_valid = op_i.found_ent.next_valid;
    if (op_i.op.kind == OpAlloc || op_i.op.kind == OpInsert) begin
      unlink_next_valid = op_i.chain_ent[0].next_valid;
    end
  end

  // the decision needs no chain position of its own
  logic unused_cur;
  assign unused_cur = ^op_i.cur;

  assign pay_read_o = d_pay_read;
  assign modify_o = d_modify;
  assign set_o = d_set;
  assign write_o = d_write;
  assign wr_o = d_wr;
  assign alloc_o = d_alloc;
  assign alloc_idx_o = d_alloc_idx;
  assign alloc_chain_o = d_alloc_chain;
  assign unlink_o = d_unlink;
  assign unlink_idx_o = d_unlink_idx;
  assign unlink_head_o = d_unlink_head;
  assign unlink_next_valid_o = unlink_next_valid;
  assign busy_set_o = d_busy_set;
  assign read_o = d_read;
  assign busy_idx_o = d_busy_idx;
  assign replay_o = d_replay;
  assign free_take_o = d_free_take;
  assign evt_valid_o = d_evt_valid;
  assign evt_o = d_evt;

endmodule
