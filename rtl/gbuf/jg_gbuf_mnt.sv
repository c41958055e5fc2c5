module jg_gbuf_mnt
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type mnt_t = jg_mnt_req_t,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned RelW = GbufIdxW + 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      mnt_valid_i,
    output logic                      mnt_ready_o,
    input  mnt_t                      mnt_i,
    output logic                      mnt_done_o,
    // entry state
    input  logic        [Entries-1:0] valid_i,
    input  jg_granule_t [Entries-1:0] granule_i,
    input  logic        [Entries-1:0] dirty_i,
    input  logic        [Entries-1:0] fill_drop_i,
    input  logic        [Entries-1:0] idle_i,
    input  logic                      flush_done_i,
    // steps
    output logic                      flush_start_o,
    output logic                      drop_wait_o,
    output logic                      zero_wait_o,
    output logic        [Entries-1:0] zero_hit_o,
    output logic        [Entries-1:0] fence_o,
    output logic                      drop_fire_o,
    output logic        [Entries-1:0] drop_mask_o,
    // claim releases
    input  logic                      release_i,
    output logic                      claim_rel_o,
    output logic        [     RelW:0] rel_pending_o,
    output logic                      busy_o
);

  typedef enum logic [1:0] {
    MntIdle,
    MntFlushWait,
    MntDropWait,
    MntZeroWait
  } mnt_state_e;

  function automatic logic [RelW-1:0] count_ones(logic [Entries-1:0] vec);
    logic [RelW-1:0] count;
    count = '0;
    for (int i = 0; i < Entries; i++) begin
      count = count + RelW'(vec[i]);
    end
    return count;
  endfunction

  mnt_state_e                mnt_state_q;
  logic                      mnt_idle_q;
  jg_granule_t               mnt_granule_q;
  logic                      mnt_accept;
  logic                      mnt_done_d;
  logic        [Entries-1:0] mnt_drop_mask;
  logic                      all_idle;
  logic                      drop_idle_q;
  logic                      zero_none_q;
  logic                      zero_idle_q;
  logic        [Entries-1:0] zero_hit;
  logic        [Entries-1:0] zero_hit_q;
  logic                      zero_fresh_q;
  logic                      fence_q;
  logic                      rezero_q;
  logic        [   RelW-1:0] rel_add;
  logic        [   RelW-1:0] rel_in_q;
  logic        [   RelW-1:0] rel_q;
  logic        [   RelW-1:0] rel_next;

  assign mnt_ready_o   = mnt_idle_q;
  assign mnt_accept    = mnt_valid_i && mnt_ready_o;
  assign flush_start_o = mnt_accept && (mnt_i.op == UnitFlush);
  assign drop_wait_o   = (mnt_state_q == MntDropWait);
  assign zero_wait_o   = (mnt_state_q == MntZeroWait);
  assign all_idle      = (idle_i == '1);
  assign busy_o        = (mnt_state_q != MntIdle) || (rel_pending_o != '0);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      zero_hit[e] = valid_i[e] && (granule_i[e] == mnt_granule_q);
    end
  end

  // Idle is sampled in a blocked cycle and used in the next, in which nothing new has started.
  // The entry of the zeroed granule is looked up a cycle earlier still, which is safe because
  // no entry is allocated while the step waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_idle_q  <= 1'b0;
      zero_none_q  <= 1'b0;
      zero_idle_q  <= 1'b0;
      zero_fresh_q <= 1'b0;
      zero_hit_q   <= '0;
    end else begin
      drop_idle_q  <= drop_wait_o && !mnt_done_d && all_idle;
      zero_fresh_q <= zero_wait_o && !mnt_done_d;
      zero_none_q  <= zero_wait_o && !mnt_done_d && zero_fresh_q && (zero_hit_q == '0);
      zero_idle_q  <= zero_wait_o && !mnt_done_d && zero_fresh_q && ((zero_hit_q & ~idle_i) == '0);
      zero_hit_q   <= zero_hit;
    end
  end

  assign zero_hit_o = zero_hit_q;

  // The tag unit may still hold an older copy of a zeroed granule until its own step has dropped
  // it, so no fill of the granule is requested from the drop until the next step is accepted.
  // The command follows the tag step with a second UnitZero of the granule, which lets the fill
  // go and sets no fence of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q  <= 1'b0;
      rezero_q <= 1'b0;
    end else if (mnt_accept) begin
      fence_q  <= 1'b0;
      rezero_q <= fence_q && (mnt_i.granule == mnt_granule_q);
    end else if (zero_wait_o && mnt_done_d) begin
      fence_q  <= !rezero_q;
    end
  end

  assign fence_o = fence_q ? zero_hit : '0;

  always_comb begin
    drop_fire_o = 1'b0;
    mnt_drop_mask = '0;
    mnt_done_d = 1'b0;
    case (mnt_state_q)
      MntFlushWait: begin
        mnt_done_d = flush_done_i;
      end
      MntDropWait: begin
        if (drop_idle_q) begin
          drop_fire_o = 1'b1;
          mnt_drop_mask = valid_i;
          mnt_done_d = 1'b1;
        end
      end
      MntZeroWait: begin
        if (zero_none_q) begin
          mnt_done_d = 1'b1;
        end else if (zero_idle_q) begin
          drop_fire_o = 1'b1;
          mnt_drop_mask = zero_hit_q;
          mnt_done_d = 1'b1;
        end
      end
      default: begin
        mnt_done_d = mnt_accept && (mnt_i.op == UnitSpill);
      end
    endcase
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

  // a failed fill drops an entry with no host-written lines, which is never dirty
  assign drop_mask_o = mnt_drop_mask | fill_drop_i;

  // claim releases of dropped dirty entries and of the held write leave one per cycle
  assign rel_add = count_ones(dirty_i & mnt_drop_mask) + RelW'(release_i);
  assign rel_next = rel_q + rel_in_q - RelW'(claim_rel_o);
  assign rel_pending_o = (RelW + 1)'(rel_q) + (RelW + 1)'(rel_in_q);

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

`ifndef SYNTHESIS
  a_rel_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_q != '1);
`endif

endmodule
