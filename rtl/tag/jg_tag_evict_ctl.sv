module jg_tag_evict_ctl
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // lookup pipeline
    output logic                         op_valid_o,
    input  logic                         op_ready_i,
    output tag_op_t                      op_o,
    input  logic                         rsp_valid_i,
    input  tag_result_t                  rsp_i,
    input  logic        [   NumTags-1:0] dirty_i,
    input  logic        [   NumTags-1:0] linked_i,
    input  logic                         upd_valid_i,
    input  tag_upd_t                     upd_i,
    input  logic                         clear_i,
    // drops requested by finished evictions
    input  logic        [EvictSlots-1:0] drop_valid_i,
    output logic        [EvictSlots-1:0] drop_ready_o,
    input  ev_start_t                    drop_i        [EvictSlots],
    input  logic        [EvictSlots-1:0] slot_free_i,
    input  logic        [EvictSlots-1:0] slot_done_i,
    input  logic        [EvictSlots-1:0] slot_failed_i,
    input  jg_granule_t                  slot_granule_i[EvictSlots],
    // victims
    input  logic                         need_i,
    input  logic                         need_dirty_i,
    input  logic                         rel_busy_i,
    input  logic                         vic_valid_i,
    output logic                         vic_ready_o,
    input  jg_tag_idx_t                  vic_idx_i,
    output logic                         vic_need_o,
    output logic                         vic_evict_o,
    output logic                         vic_done_o,
    // demand from the sector manager
    input  logic                         demand_i,
    // flush
    input  logic                         flush_start_i,
    output logic                         flush_done_o,
    output logic                         flush_err_o,
    output logic                         err_valid_o,
    input  logic                         err_ready_i,
    output jg_err_t                      err_o,
    output logic                         busy_o
);

  localparam int unsigned IdxW = $clog2(NumTags);
  localparam int unsigned Window = (NumTags < 16) ? NumTags : 16;
  localparam int unsigned WindowW = $clog2(Window);
  localparam int unsigned FlushPasses = 2;
  localparam int unsigned PassW = $clog2(FlushPasses);

  typedef enum logic [1:0] {
    SrcDrop,
    SrcVictim,
    SrcFlush,
    SrcDemand
  } src_e;

  typedef enum logic [2:0] {
    FlIdle,
    FlScan,
    FlDrain,
    FlReport,
    FlDone
  } flush_e;

  // one operation in flight
  logic op_busy_q;
  logic op_sent_q;
  tag_op_t op_q;
  src_e src_q;

  // finished evictions that want their tag dropped
  logic drop_pending;
  logic vic_take;
  logic vic_ready_q;
  logic vic_need_q;
  logic vic_dirty_q;
  logic vic_evict;
  logic vic_evict_q;
  logic vic_done_q;
  logic op_free_next;
  logic order_done_q;
  logic [EvictSlots-1:0] drop_pick;

  // demand order of dirty tags
  logic [NumTags-1:0] dirty_listed_q;
  logic order_push;
  logic dirty_set_q;
  jg_tag_idx_t dirty_idx_q;
  logic order_pop_valid;
  jg_tag_idx_t order_pop_idx;
  logic order_pop;
  logic order_take;
  logic order_done;
  logic order_full;
  logic order_stale;
  logic head_stale_q;
  jg_tag_idx_t head_idx_q;
  logic head_checked;

  // flush
  flush_e flush_q;
  logic [IdxW:0] flush_ptr_q;
  logic flush_issue;
  logic flush_rsp;
  logic [PassW-1:0] flush_pass_q;
  logic flush_fail_q;
  jg_granule_t fail_granule_q;
  logic [Window-1:0] window_dirty;
  logic [WindowW-1:0] window_first;
  logic window_any;
  logic flush_want;
  logic slots_idle;

  assign slots_idle = (slot_free_i == '1);

  logic unused_bits;
  assign unused_bits = ^{rsp_i.idx, rsp_i.dirty, upd_i.busy_clr, upd_i.dirty_clr};
  assign busy_o = op_busy_q || (flush_q != FlIdle) || !slots_idle;

  // drops from finished evictions, first slot first
  always_comb begin
    drop_pick = '0;
    for (int s = EvictSlots - 1; s >= 0; s--) begin
      if (drop_valid_i[s]) begin
        drop_pick    = '0;
        drop_pick[s] = 1'b1;
      end
    end
  end
  assign drop_pending = (drop_valid_i != '0);

  // demand order: each dirty tag is listed at most once, and stale entries are skipped on pop
  // a tag that turned dirty is listed a cycle later, from a register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_set_q <= 1'b0;
    end else begin
      dirty_set_q <= upd_valid_i && upd_i.dirty_set && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    dirty_idx_q <= upd_i.idx;
  end

  assign order_push = dirty_set_q &&
      (!dirty_listed_q[dirty_idx_q[IdxW-1:0]] || (order_pop && (order_pop_idx == dirty_idx_q)));
  // the head is checked in the cycle before it is used; a head that turned dirty since then is
  // kept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_stale_q <= 1'b0;
    end else begin
      head_stale_q <= !(dirty_i[order_pop_idx[IdxW-1:0]] && linked_i[order_pop_idx[IdxW-1:0]]);
    end
  end

  always_ff @(posedge clk_i) begin
    head_idx_q <= order_pop_idx;
  end

  assign head_checked = (head_idx_q == order_pop_idx) &&
      !(dirty_set_q && (dirty_idx_q == order_pop_idx));
  assign order_stale = order_pop_valid && head_checked && head_stale_q;

  jg_tag_idx_fifo #(
      .Depth(NumTags)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .push_valid_i(order_push),
      .push_idx_i(dirty_idx_q),
      .pop_valid_o(order_pop_valid),
      .pop_ready_i(order_pop),
      .pop_idx_o(order_pop_idx),
      .full_o(order_full)
  );

  // flush scan window
  always_comb begin
    window_dirty = '0;
    for (int lane = 0; lane < Window; lane++) begin
      logic [IdxW-1:0] i;
      i = IdxW'(flush_ptr_q) + IdxW'(lane);
      window_dirty[lane] = dirty_i[i] && linked_i[i] && (int'(flush_ptr_q) + lane < NumTags);
    end
    window_first = '0;
    for (int lane = Window - 1; lane >= 0; lane--) begin
      if (window_dirty[lane]) begin
        window_first = WindowW'(lane);
      end
    end
  end
  assign window_any = (window_dirty != '0);
  assign flush_want = (flush_q == FlScan) && window_any;

  // source choice for the next operation
  // The victim port's ready is a flop, raised only when the operation slot is sure to be free in
  // the next cycle, and a victim offered then is taken ahead of every other source. Victims wait
  // while a flush scans.
  assign vic_take = vic_ready_q && vic_valid_i;
  assign op_free_next = op_busy_q ? rsp_valid_i : !vic_take && !drop_pending && !flush_want &&
      !order_take;
  assign vic_ready_o = vic_ready_q;
  assign vic_need_o = vic_need_q;
  assign vic_evict_o = vic_evict_q;
  assign vic_done_o = vic_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vic_ready_q  <= 1'b0;
      vic_need_q   <= 1'b0;
      vic_dirty_q  <= 1'b0;
      order_done_q <= 1'b0;
      vic_evict_q  <= 1'b0;
      vic_done_q   <= 1'b0;
    end else begin
      vic_ready_q  <= op_free_next && need_i && (flush_q != FlScan) && !flush_start_i &&
          !drop_pending && (slot_free_i != '0);
      vic_need_q <= need_i && !vic_valid_i;
      vic_dirty_q <= need_dirty_i;
      order_done_q <= order_done;
      vic_evict_q <= vic_take && vic_evict;
      vic_done_q <= op_busy_q && rsp_valid_i && (src_q == SrcVictim);
    end
  end

  // the head stays listed until its eviction has started, so a busy head is tried again, and it
  // leaves the order a cycle after the answer
  assign order_take = !op_busy_q && !vic_take && !drop_pending && !flush_want &&
      !(need_i && vic_valid_i) && !order_done_q && order_pop_valid && head_checked && !order_stale && demand_i &&
      (slot_free_i != '0);
  assign order_done = op_busy_q && (src_q == SrcDemand) && rsp_valid_i &&
      (rsp_i.code == RspStarted || rsp_i.code == RspSkip);
  assign order_pop = (order_pop_valid && order_stale && !(op_busy_q && src_q == SrcDemand) &&
      !order_done_q) || order_done_q;

  assign op_valid_o = op_busy_q && !op_sent_q;
  assign op_o = op_q;

  // A dirty victim is evicted only while an allocation still waits in this cycle and no freed
  // entry or sub-block is on its way back. Otherwise the eviction may outlast the allocation it
  // was taken for, and it would run on after the last host response.
  assign vic_evict = vic_dirty_q && need_dirty_i && !rel_busy_i && !drop_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_busy_q <= 1'b0;
      op_sent_q <= 1'b0;
      src_q     <= SrcDrop;
      op_q      <= '0;
    end else if (!op_busy_q) begin
      op_sent_q <= 1'b0;
      if (vic_take) begin
        op_busy_q <= 1'b1;
        src_q     <= SrcVictim;
        // a plain drop skips a dirty tag, which only a waiting allocation may evict
        op_q      <= '{kind: OpDrop, granule: '0, target: vic_idx_i, victim: vic_evict};
      end else if (drop_pending) begin
        op_busy_q <= 1'b1;
        src_q     <= SrcDrop;
        for (int s = 0; s < EvictSlots; s++) begin
          if (drop_pick[s]) begin
            op_q <= '{
                kind: OpDrop,
                granule: drop_i[s].granule,
                target: drop_i[s].idx,
                victim: 1'b0
            };
          end
        end
      end else if (flush_want) begin
        op_busy_q <= 1'b1;
        src_q <= SrcFlush;
        op_q <= '{
            kind: OpEvict,
            granule: '0,
            target: TagIdxW'(flush_ptr_q + (IdxW + 1)'(window_first)),
            victim: 1'b0
        };
      end else if (order_take) begin
        op_busy_q <= 1'b1;
        src_q     <= SrcDemand;
        op_q      <= '{kind: OpEvict, granule: '0, target: order_pop_idx, victim: 1'b0};
      end
    end else begin
      if (op_valid_o && op_ready_i) begin
        op_sent_q <= 1'b1;
      end
      if (rsp_valid_i) begin
        op_busy_q <= 1'b0;
      end
    end
  end

  assign drop_ready_o = (!op_busy_q && !vic_take) ? drop_pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_listed_q <= '0;
    end else if (clear_i) begin
      dirty_listed_q <= '0;
    end else begin
      if (order_pop) begin
        dirty_listed_q[order_pop_idx[IdxW-1:0]] <= 1'b0;
      end
      if (order_push) begin
        dirty_listed_q[dirty_idx_q[IdxW-1:0]] <= 1'b1;
      end
    end
  end

  // flush passes: the second pass retries whatever the first left dirty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q        <= FlIdle;
      flush_ptr_q    <= '0;
      flush_pass_q   <= '0;
      flush_fail_q   <= 1'b0;
      fail_granule_q <= '0;
    end else begin
      case (flush_q)
        FlIdle: begin
          if (flush_start_i) begin
            flush_q      <= FlScan;
            flush_ptr_q  <= '0;
            flush_pass_q <= '0;
            flush_fail_q <= 1'b0;
          end
        end
        FlScan: begin
          // a busy or slot-starved tag is retried, a started or clean one is passed
          if (flush_issue) begin
            flush_ptr_q <= flush_ptr_q + (IdxW + 1)'(window_first);
          end else if (flush_rsp) begin
            if (rsp_i.code != RspWait && rsp_i.code != RspWaitRes) begin
              flush_ptr_q <= flush_ptr_q + 1'b1;
            end
          end else if (!window_any && !(op_busy_q && src_q == SrcFlush)) begin
            if (int'(flush_ptr_q) + Window >= NumTags) begin
              flush_q <= FlDrain;
            end else begin
              flush_ptr_q <= flush_ptr_q + (IdxW + 1)'(Window);
            end
          end
        end
        FlDrain: begin
          if (slots_idle && !op_busy_q && !drop_pending) begin
            if (flush_pass_q != PassW'(FlushPasses - 1)) begin
              flush_q      <= FlScan;
              flush_ptr_q  <= '0;
              flush_pass_q <= flush_pass_q + 1'b1;
              flush_fail_q <= 1'b0;
            end else begin
              flush_q <= flush_fail_q ? FlReport : FlDone;
            end
          end
        end
        FlReport: begin
          if (err_ready_i) begin
            flush_q <= FlDone;
          end
        end
        default: flush_q <= FlIdle;
      endcase
      if (flush_q != FlIdle) begin
        for (int s = 0; s < EvictSlots; s++) begin
          if (slot_done_i[s] && slot_failed_i[s]) begin
            flush_fail_q   <= 1'b1;
            fail_granule_q <= slot_granule_i[s];
          end
        end
      end
    end
  end

  assign flush_issue = !op_busy_q && !vic_take && !drop_pending && flush_want;
  assign flush_rsp = op_busy_q && rsp_valid_i && (src_q == SrcFlush);
  assign flush_done_o = (flush_q == FlDone);
  assign flush_err_o = flush_fail_q;
  assign err_valid_o = (flush_q == FlReport);
  assign err_o = host_err(ErrFlushRetry, fail_granule_q);

`ifndef SYNTHESIS
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push |-> !order_full);

  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ));

  a_vic_taken_when_needed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_ready_o |-> $past(need_i));

  a_vic_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vic_ready_o |-> !op_busy_q);
`endif

endmodule
