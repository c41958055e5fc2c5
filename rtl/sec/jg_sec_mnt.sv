module jg_sec_mnt
  import jg_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  jg_sector_t              data_first_i,
    input  jg_sector_t              data_last_i,
    // step from the control unit
    input  logic                    mnt_valid_i,
    output logic                    mnt_ready_o,
    input  jg_unit_op_e             mnt_op_i,
    output logic                    mnt_done_o,
    // list engine and spill state
    input  logic                    list_idle_i,
    input  logic                    list_spill_i,
    input  logic                    list_refill_i,
    input  logic                    list_patch_i,
    input  logic                    list_writes_pending_i,
    input  logic                    spill_left_i,
    input  logic                    x_patch_i,
    // decoded state
    output logic                    idle_o,
    output logic                    spill_o,
    output logic                    spill_wait_o,
    output logic                    done_o,
    output logic                    spill_start_o,
    output logic                    dropping_o,
    output logic                    dropping_next_o,
    output logic                    drop_set_o,
    output jg_sector_t              region_first_o,
    output logic        [SectorW:0] region_size_o,
    output logic                    busy_o
);

  typedef logic [SectorW:0] count_t;
  typedef logic signed [SectorW+1:0] scount_t;

  typedef enum logic [2:0] {
    MntIdle,
    MntSpill,
    MntSpillWait,
    MntDropWait,
    MntDropSize,
    MntDropCount,
    MntDropSet,
    MntDone
  } mnt_state_e;

  mnt_state_e  mnt_state_q;
  logic        mnt_accept;
  logic        mnt_ready_q;
  logic        mnt_pending_q;
  jg_unit_op_e mnt_op_q;
  logic        mnt_start;
  logic        mnt_done_q;
  jg_sector_t  region_first_q;
  jg_sector_t  region_last_q;
  scount_t     region_diff_q;
  count_t      region_size_q;
  logic        dropping_q;
  logic        dropping_next;
  logic        drop_set_q;

  // one step is held until the list engine is free
  assign mnt_accept = mnt_valid_i && mnt_ready_q;
  assign mnt_start  = mnt_pending_q && (mnt_state_q == MntIdle) && list_idle_i && !list_spill_i &&
                      !list_refill_i && !list_patch_i;
  assign mnt_ready_o = mnt_ready_q;
  assign dropping_next = (mnt_start && (mnt_op_q == UnitDrop)) || (dropping_q && !drop_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_ready_q   <= 1'b1;
      mnt_pending_q <= 1'b0;
      mnt_op_q      <= UnitSpill;
    end else if (mnt_accept) begin
      mnt_ready_q   <= 1'b0;
      mnt_pending_q <= 1'b1;
      mnt_op_q      <= mnt_op_i;
    end else begin
      if (mnt_start) begin
        mnt_pending_q <= 1'b0;
      end
      if (mnt_state_q == MntDone) begin
        mnt_ready_q <= 1'b1;
      end
    end
  end

  // decoded format states, registered because they load or clear most of the unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q <= 1'b0;
      drop_set_q <= 1'b0;
    end else begin
      dropping_q <= dropping_next;
      drop_set_q <= (mnt_state_q == MntDropCount);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_state_q    <= MntIdle;
      mnt_done_q     <= 1'b0;
      region_first_q <= '0;
      region_last_q  <= '0;
      region_diff_q  <= '0;
      region_size_q  <= '0;
    end else begin
      mnt_done_q <= 1'b0;
      case (mnt_state_q)
        MntIdle: begin
          if (mnt_start) begin
            mnt_state_q <= (mnt_op_q == UnitDrop) ? MntDropWait : MntSpill;
          end
        end
        MntSpill: begin
          if (list_idle_i && !list_spill_i && !spill_left_i) begin
            mnt_state_q <= MntSpillWait;
          end
        end
        MntSpillWait: begin
          if (list_idle_i && !list_writes_pending_i && !x_patch_i) begin
            mnt_state_q <= MntDone;
            mnt_done_q  <= 1'b1;
          end
        end
        MntDropWait: begin
          region_first_q <= data_first_i;
          region_last_q  <= data_last_i;
          if (list_idle_i && !list_writes_pending_i) begin
            mnt_state_q <= MntDropSize;
          end
        end
        MntDropSize: begin
          region_diff_q <= scount_t'({2'b00, region_last_q}) - scount_t'({2'b00, region_first_q});
          mnt_state_q   <= MntDropCount;
        end
        MntDropCount: begin
          region_size_q <= (region_diff_q < 0) ? '0 : count_t'(region_diff_q + 1'b1);
          mnt_state_q   <= MntDropSet;
        end
        MntDropSet: begin
          mnt_state_q <= MntDone;
          mnt_done_q  <= 1'b1;
        end
        MntDone: begin
          mnt_state_q <= MntIdle;
        end
        default: mnt_state_q <= MntIdle;
      endcase
    end
  end

  assign mnt_done_o      = mnt_done_q;
  assign idle_o          = mnt_state_q == MntIdle;
  assign spill_o         = mnt_state_q == MntSpill;
  assign spill_wait_o    = mnt_state_q == MntSpillWait;
  assign done_o          = mnt_state_q == MntDone;
  assign spill_start_o   = mnt_start && (mnt_op_q == UnitSpill);
  assign dropping_o      = dropping_q;
  assign dropping_next_o = dropping_next;
  assign drop_set_o      = drop_set_q;
  assign region_first_o  = region_first_q;
  assign region_size_o   = region_size_q;
  assign busy_o          = (mnt_state_q != MntIdle) || mnt_pending_q;

`ifndef SYNTHESIS
  a_mnt_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mnt_valid_i |-> (mnt_op_i == UnitSpill) || (mnt_op_i == UnitDrop));
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mnt_done_q == (mnt_state_q == MntDone));
`endif

endmodule
