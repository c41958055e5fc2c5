module jg_tag_state
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type gen_evt_t = jg_gen_evt_t,
    localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays,
    localparam int unsigned SetW = $clog2(Cfg.TagSets),
    localparam int unsigned IdxW = SetW + $clog2(Cfg.TagWays),
    localparam int unsigned LenCountW = $clog2(Cfg.ChainMax + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // decision, applied a cycle later
    input  logic                          modify_i,
    input  logic        [       SetW-1:0] set_i,
    input  logic                          alloc_i,
    input  jg_tag_idx_t                   alloc_idx_i,
    input  logic                          alloc_chain_i,
    input  logic                          unlink_i,
    input  jg_tag_idx_t                   unlink_idx_i,
    input  logic                          unlink_head_i,
    input  logic                          unlink_next_valid_i,
    input  logic                          busy_set_i,
    input  logic                          read_i,
    input  logic        [       IdxW-1:0] busy_idx_i,
    // the decision still pending
    output logic                          ap_modify_o,
    output logic        [       SetW-1:0] ap_set_o,
    output logic                          ap_alloc_o,
    output jg_tag_idx_t                   ap_alloc_idx_o,
    output logic                          ap_unlink_o,
    output jg_tag_idx_t                   ap_unlink_idx_o,
    output logic                          ap_busy_set_o,
    output logic        [       IdxW-1:0] ap_busy_idx_o,
    // owner updates, freed entries and drop of the whole store
    input  logic                          upd_valid_i,
    input  tag_upd_t                      upd_i,
    input  logic                          entry_free_valid_i,
    input  jg_tag_idx_t                   entry_free_idx_i,
    input  logic                          clear_start_i,
    // replacement event of the decision
    input  logic                          evt_valid_i,
    input  gen_evt_t                      evt_i,
    // tag flags
    output logic        [    NumTags-1:0] used_o,
    output logic        [    NumTags-1:0] linked_o,
    output logic        [    NumTags-1:0] busy_o,
    output logic        [    NumTags-1:0] dirty_o,
    output logic        [    NumTags-1:0] read_o,
    output logic        [Cfg.TagSets-1:0] head_valid_o,
    output logic        [  LenCountW-1:0] chain_len_o        [Cfg.TagSets],
    output logic                          clearing_o,
    output logic                          clear_last_o,
    // replacement
    output logic        [            1:0] gen_evt_valid_o,
    output gen_evt_t                      gen_evt_o          [          2]
);

  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned WayW = $clog2(Cfg.TagWays);

  logic ap_modify_q;
  logic ap_alloc_q;
  logic ap_unlink_q;
  logic ap_busy_set_q;
  logic ap_read_q;
  logic [SetW-1:0] ap_set_q;
  jg_tag_idx_t ap_alloc_idx_q;
  logic ap_alloc_chain_q;
  jg_tag_idx_t ap_unlink_idx_q;
  logic ap_unlink_head_q;
  logic ap_unlink_next_valid_q;
  logic [IdxW-1:0] ap_busy_idx_q;
  logic [NumTags-1:0] used_q;
  logic [NumTags-1:0] linked_q;
  logic [NumTags-1:0] busy_q;
  logic [NumTags-1:0] dirty_q;
  logic [NumTags-1:0] read_q;
  logic [Sets-1:0] head_valid_q;
  logic [LenCountW-1:0] chain_len_q[Sets];
  logic clearing_q;
  logic [IdxW-1:0] clear_ptr_q;
  logic clear_last;
  logic [1:0] evt_valid;
  gen_evt_t evt[2];

  function automatic logic [SetW-1:0] row_of(jg_tag_idx_t idx);
    return SetW'(idx >> WayW);
  endfunction

  // A decision reaches the tag flops a cycle later, from these registers. Meanwhile the passes in
  // flight, the free list and the decision stage see it as the pending change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ap_modify_q   <= 1'b0;
      ap_alloc_q    <= 1'b0;
      ap_unlink_q   <= 1'b0;
      ap_busy_set_q <= 1'b0;
      ap_read_q     <= 1'b0;
    end else begin
      ap_modify_q   <= modify_i;
      ap_alloc_q    <= alloc_i;
      ap_unlink_q   <= unlink_i;
      ap_busy_set_q <= busy_set_i;
      ap_read_q     <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ap_set_q               <= set_i;
    ap_alloc_idx_q         <= alloc_idx_i;
    ap_alloc_chain_q       <= alloc_chain_i;
    ap_unlink_idx_q        <= unlink_idx_i;
    ap_unlink_head_q       <= unlink_head_i;
    ap_unlink_next_valid_q <= unlink_next_valid_i;
    ap_busy_idx_q          <= busy_idx_i;
  end

  assign ap_modify_o     = ap_modify_q;
  assign ap_set_o        = ap_set_q;
  assign ap_alloc_o      = ap_alloc_q;
  assign ap_alloc_idx_o  = ap_alloc_idx_q;
  assign ap_unlink_o     = ap_unlink_q;
  assign ap_unlink_idx_o = ap_unlink_idx_q;
  assign ap_busy_set_o   = ap_busy_set_q;
  assign ap_busy_idx_o   = ap_busy_idx_q;

  // tag state
  assign clear_last      = (clear_ptr_q == IdxW'(NumTags - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      linked_q     <= '0;
      busy_q       <= '0;
      dirty_q      <= '0;
      read_q       <= '0;
      head_valid_q <= '0;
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
        read_q       <= '0;
        head_valid_q <= '0;
        for (int s = 0; s < Sets; s++) begin
          chain_len_q[s] <= '0;
        end
      end
    end else begin
      if (clear_start_i) begin
        clearing_q  <= 1'b1;
        clear_ptr_q <= '0;
      end

      // decisions of the cycle before
      if (ap_alloc_q) begin
        used_q[ap_alloc_idx_q[IdxW-1:0]]   <= 1'b1;
        linked_q[ap_alloc_idx_q[IdxW-1:0]] <= 1'b1;
        dirty_q[ap_alloc_idx_q[IdxW-1:0]]  <= 1'b0;
        read_q[ap_alloc_idx_q[IdxW-1:0]]   <= 1'b0;
        if (ap_alloc_chain_q) begin
          head_valid_q[ap_set_q] <= 1'b1;
          chain_len_q[ap_set_q]  <= chain_len_q[ap_set_q] + 1'b1;
        end
      end
      if (ap_unlink_q) begin
        linked_q[ap_unlink_idx_q[IdxW-1:0]] <= 1'b0;
        dirty_q[ap_unlink_idx_q[IdxW-1:0]]  <= 1'b0;
        if (row_of(ap_unlink_idx_q) != ap_set_q) begin
          chain_len_q[ap_set_q] <= chain_len_q[ap_set_q] - 1'b1;
        end
        if (ap_unlink_head_q) begin
          head_valid_q[ap_set_q] <= ap_unlink_next_valid_q;
        end
      end
      if (ap_busy_set_q) begin
        busy_q[ap_busy_idx_q] <= 1'b1;
      end
      if (ap_read_q) begin
        read_q[ap_busy_idx_q] <= 1'b1;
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

      if (entry_free_valid_i) begin
        used_q[entry_free_idx_i[IdxW-1:0]] <= 1'b0;
      end
    end
  end

  assign used_o       = used_q;
  assign linked_o     = linked_q;
  assign busy_o       = busy_q;
  assign dirty_o      = dirty_q;
  assign read_o       = read_q;
  assign head_valid_o = head_valid_q;
  assign chain_len_o  = chain_len_q;
  assign clearing_o   = clearing_q;
  assign clear_last_o = clear_last;

  // replacement events: decisions on one channel, owner updates on the other, sent from flops
  always_comb begin
    evt_valid = '0;
    evt[0] = evt_i;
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
      evt_valid = {upd_valid_i, evt_valid_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_evt_valid_o <= '0;
    end else begin
      gen_evt_valid_o <= evt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    gen_evt_o[0] <= evt[0];
    gen_evt_o[1] <= evt[1];
  end

`ifndef SYNTHESIS
  a_linked_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (linked_q & ~used_q) == '0);

  a_busy_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_q & ~linked_q) == '0);

  a_upd_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_valid_i && upd_i.busy_clr |-> busy_q[upd_i.idx[IdxW-1:0]]);
`endif

endmodule
