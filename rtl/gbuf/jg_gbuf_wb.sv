module jg_gbuf_wb
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type wb_job_t = jg_wb_job_t,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned Lines = LinesPerGranule
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       select_i,
    input  jg_gbuf_idx_t                               select_entry_i,
    input  logic                                       write_valid_i,
    input  jg_gbuf_idx_t                               write_entry_i,
    input  jg_granule_t  [Entries-1:0]                 granule_i,
    input  logic         [Entries-1:0][Lines-1:0]      uniform_i,
    input  logic         [Entries-1:0][Lines-1:0][7:0] value_i,
    input  logic         [Entries-1:0][     39:0]      tail_i,
    input  logic         [Entries-1:0]                 poison_i,
    output logic                                       idle_o,
    output logic         [Entries-1:0]                 busy_o,
    output logic                                       wb_valid_o,
    input  logic                                       wb_ready_i,
    output wb_job_t                                    wb_o,
    output logic                                       fire_o
);

  logic                            select_q;
  jg_gbuf_idx_t                    select_entry_q;
  logic         [Entries-1:0]      select_vec_q;
  logic         [Entries-1:0]      snap_vec_q;
  logic         [Entries-1:0]      job_vec_q;
  logic                            snap_q;
  jg_gbuf_idx_t                    snap_entry_q;
  jg_granule_t                     snap_granule_q;
  logic         [  Lines-1:0]      snap_uniform_q;
  logic         [  Lines-1:0][7:0] snap_value_q;
  logic         [       39:0]      snap_tail_q;
  logic                            snap_poison_q;
  logic                            job_valid_q;
  wb_job_t                         job_q;
  logic                            trivial;
  logic                            zero;
  wb_job_t                         job;

  assign idle_o     = !select_q && !snap_q && !job_valid_q;
  assign wb_valid_o = job_valid_q;
  assign wb_o       = job_q;
  assign fire_o     = job_valid_q && wb_ready_i;

  // each step also keeps its entry one-hot and zero when idle, because the victim choice
  // reads it early
  assign busy_o     = select_vec_q | snap_vec_q | job_vec_q;

  // classification from the line flags
  always_comb begin
    trivial = &snap_uniform_q;
    for (int l = 1; l < Lines; l++) begin
      if (snap_value_q[l] != snap_value_q[0]) begin
        trivial = 1'b0;
      end
    end
    zero          = trivial && (snap_value_q[0] == 8'h00) && (snap_tail_q == '0);
    job.entry     = snap_entry_q;
    job.granule   = snap_granule_q;
    job.triv.fill = snap_value_q[0];
    job.triv.tail = snap_tail_q;
    job.poison    = snap_poison_q;
    job.claim     = 1'b1;
    // a poisoned granule is unreadable, so its lines are not sent for compression
    if (snap_poison_q || zero) begin
      job.kind = WbZero;
      job.triv = '0;
    end else if (trivial) begin
      job.kind = WbTrivial;
    end else begin
      job.kind = WbCompress;
      job.triv = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q       <= 1'b0;
      select_entry_q <= '0;
      snap_q         <= 1'b0;
      snap_entry_q   <= '0;
      job_valid_q    <= 1'b0;
      job_q          <= '0;
    end else begin
      select_q <= select_i;
      if (select_i) begin
        select_entry_q <= select_entry_i;
      end
      // a host write that entered the commit stage with the selection is not yet in the flags,
      // so the selection is dropped and made again later
      snap_q <= select_q && !(write_valid_i && write_entry_i == select_entry_q);
      if (select_q) begin
        snap_entry_q <= select_entry_q;
      end
      if (snap_q) begin
        job_valid_q <= 1'b1;
        job_q       <= job;
      end else if (fire_o) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_vec_q <= '0;
      snap_vec_q   <= '0;
      job_vec_q    <= '0;
    end else begin
      select_vec_q <= select_i ? (Entries'(1) << select_entry_i) : '0;
      snap_vec_q   <= (write_valid_i && write_entry_i == select_entry_q) ? '0 : select_vec_q;
      job_vec_q    <= snap_vec_q | (fire_o ? '0 : job_vec_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_q) begin
      snap_granule_q <= granule_i[select_entry_q];
      snap_uniform_q <= uniform_i[select_entry_q];
      snap_value_q   <= value_i[select_entry_q];
      snap_tail_q    <= tail_i[select_entry_q];
      snap_poison_q  <= poison_i[select_entry_q];
    end
  end

`ifndef SYNTHESIS
  // the assertions sample the reset through disable iff, which is not a logic path
  /* verilator lint_off SYNCASYNCNET */
  a_select_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_i |-> idle_o);
  a_busy_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_o == ((select_q ? (Entries'(1) << select_entry_q) : '0) |
               (snap_q ? (Entries'(1) << snap_entry_q) : '0) |
               (job_valid_q ? (Entries'(1) << job_q.entry) : '0)));
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(
      wb_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
