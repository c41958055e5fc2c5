module jg_gbuf_state
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned Lines = LinesPerGranule
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // fills
    input  logic         [Entries-1:0]                 fill_start_i,
    input  logic         [Entries-1:0]                 fill_set_i,
    input  logic         [Entries-1:0]                 fill_err_i,
    // line stores
    input  logic                                       fs_store_i,
    input  jg_gbuf_idx_t                               fs_entry_i,
    input  jg_line_idx_t                               fs_line_i,
    input  logic                                       fs_uniform_i,
    input  logic         [        7:0]                 fs_value_i,
    input  logic         [       39:0]                 fs_tail_i,
    input  logic                                       cm_store_i,
    input  jg_gbuf_idx_t                               cm_entry_i,
    input  jg_line_idx_t                               cm_line_i,
    input  logic                                       cm_uniform_i,
    input  logic         [        7:0]                 cm_value_i,
    input  logic         [       39:0]                 cm_tail_i,
    // write-back and claims
    input  logic                                       want_i,
    input  jg_gbuf_idx_t                               want_entry_i,
    input  logic                                       consume_i,
    input  jg_gbuf_idx_t                               consume_entry_i,
    input  logic                                       wb_fire_i,
    input  jg_gbuf_idx_t                               wb_entry_i,
    input  logic                                       ins_done_i,
    input  jg_gbuf_idx_t                               ins_entry_i,
    input  logic                                       flush_start_i,
    // drops and allocation
    input  logic         [Entries-1:0]                 drop_i,
    input  logic         [Entries-1:0]                 alloc_i,
    input  jg_granule_t                                alloc_granule_i,
    input  logic                                       alloc_fill_i,
    // state
    output logic         [Entries-1:0]                 valid_o,
    output jg_granule_t  [Entries-1:0]                 granule_o,
    output logic         [Entries-1:0]                 dirty_o,
    output logic         [ GbufIdxW:0]                 dirty_count_o,
    output logic         [Entries-1:0]                 poison_o,
    output logic         [Entries-1:0]                 fill_want_o,
    output logic         [Entries-1:0]                 wb_want_o,
    output logic         [Entries-1:0]                 forced_o,
    output logic         [Entries-1:0]                 flight_o,
    output logic         [Entries-1:0]                 fire_wait_o,
    output logic         [Entries-1:0]                 ins_wait_o,
    output logic         [Entries-1:0][Lines-1:0]      line_valid_o,
    output logic         [Entries-1:0][Lines-1:0]      written_o,
    output logic         [Entries-1:0][Lines-1:0]      uniform_o,
    output logic         [Entries-1:0][Lines-1:0][7:0] value_o,
    output logic         [Entries-1:0][     39:0]      tail_o
);

  typedef logic [Entries-1:0] entry_vec_t;

  entry_vec_t                fired_mask;
  logic         [GbufIdxW:0] dirty_count;
  entry_vec_t                ins_mask;
  logic         [       1:0] fail_count_q [Entries];

  // line flags one cycle behind their line
  logic                      fs_flag_q;
  jg_gbuf_idx_t              fs_flag_entry_q;
  jg_line_idx_t              fs_flag_line_q;
  logic                      fs_flag_uniform_q;
  logic         [       7:0] fs_flag_value_q;
  logic         [      39:0] fs_flag_tail_q;
  logic                      cm_flag_q;
  jg_gbuf_idx_t              cm_flag_entry_q;
  jg_line_idx_t              cm_flag_line_q;
  logic                      cm_flag_uniform_q;
  logic         [       7:0] cm_flag_value_q;
  logic         [      39:0] cm_flag_tail_q;

  always_comb begin
    dirty_count = '0;
    for (int e = 0; e < Entries; e++) begin
      dirty_count = dirty_count + (GbufIdxW + 1)'(dirty_o[e]);
    end
  end

  assign dirty_count_o = dirty_count;
  assign fired_mask = wb_fire_i ? entry_vec_t'(1) << wb_entry_i : '0;
  assign ins_mask = ins_done_i ? entry_vec_t'(1) << ins_entry_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o      <= '0;
      granule_o    <= '0;
      dirty_o      <= '0;
      poison_o     <= '0;
      fill_want_o  <= '0;
      wb_want_o    <= '0;
      forced_o     <= '0;
      flight_o     <= '0;
      fire_wait_o  <= '0;
      ins_wait_o   <= '0;
      line_valid_o <= '0;
      written_o    <= '0;
    end else begin
      // fills
      for (int e = 0; e < Entries; e++) begin
        if (fill_start_i[e] || drop_i[e] || !valid_o[e] || (&written_o[e])) begin
          fill_want_o[e] <= 1'b0;
        end
      end
      for (int e = 0; e < Entries; e++) begin
        if (fill_set_i[e]) begin
          fill_want_o[e] <= 1'b1;
        end
        if (valid_o[e] && (&written_o[e])) begin
          poison_o[e] <= 1'b0;
        end
      end
      // A failed fill leaves the host-written lines, and only the fourth failure in a row
      // poisons them, so that a dirty entry whose fills keep failing is still written back.
      for (int e = 0; e < Entries; e++) begin
        if (fill_err_i[e]) begin
          poison_o[e]     <= (written_o[e] != '0) && (fail_count_q[e] == 2'd3);
          line_valid_o[e] <= written_o[e];
        end
      end

      // lines
      if (fs_store_i) begin
        line_valid_o[fs_entry_i][fs_line_i] <= 1'b1;
      end
      if (cm_store_i) begin
        line_valid_o[cm_entry_i][cm_line_i] <= 1'b1;
        written_o[cm_entry_i][cm_line_i]    <= 1'b1;
      end

      // write-back
      if (want_i) begin
        wb_want_o[want_entry_i] <= 1'b1;
      end
      if (consume_i) begin
        dirty_o[consume_entry_i] <= 1'b1;
      end
      if (wb_fire_i) begin
        dirty_o[wb_entry_i]   <= 1'b0;
        flight_o[wb_entry_i]  <= 1'b1;
        wb_want_o[wb_entry_i] <= 1'b0;
        if (fire_wait_o[wb_entry_i]) begin
          fire_wait_o[wb_entry_i] <= 1'b0;
          ins_wait_o[wb_entry_i]  <= 1'b1;
        end
      end
      if (ins_done_i) begin
        flight_o[ins_entry_i]   <= 1'b0;
        ins_wait_o[ins_entry_i] <= 1'b0;
        forced_o[ins_entry_i]   <= 1'b0;
      end
      if (want_i) begin
        forced_o[want_entry_i] <= 1'b1;
      end
      // a job sent or an insert done in the cycle of the command is already counted
      if (flush_start_i) begin
        fire_wait_o <= dirty_o & ~fired_mask;
        ins_wait_o  <= ((flight_o & ~ins_mask) | fired_mask) & ~(dirty_o & ~fired_mask);
        wb_want_o   <= wb_want_o | (dirty_o & ~fired_mask);
      end

      // drops and allocation
      for (int e = 0; e < Entries; e++) begin
        if (drop_i[e]) begin
          valid_o[e]      <= 1'b0;
          dirty_o[e]      <= 1'b0;
          poison_o[e]     <= 1'b0;
          wb_want_o[e]    <= 1'b0;
          forced_o[e]     <= 1'b0;
          line_valid_o[e] <= '0;
          written_o[e]    <= '0;
        end
      end
      for (int e = 0; e < Entries; e++) begin
        if (alloc_i[e]) begin
          valid_o[e]      <= 1'b1;
          granule_o[e]    <= alloc_granule_i;
          dirty_o[e]      <= 1'b0;
          poison_o[e]     <= 1'b0;
          wb_want_o[e]    <= 1'b0;
          forced_o[e]     <= 1'b0;
          line_valid_o[e] <= '0;
          written_o[e]    <= '0;
          fill_want_o[e]  <= alloc_fill_i;
        end
      end
    end
  end

  // Failed fills of an entry in a row. A successful fill leaves every line valid, so no further
  // fill follows it until the entry is allocated again, which clears the count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Entries; e++) begin
        fail_count_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (alloc_i[e]) begin
          fail_count_q[e] <= '0;
        end else if (fill_err_i[e]) begin
          fail_count_q[e] <= fail_count_q[e] + 2'd1;
        end
      end
    end
  end

  // Line flags are data, kept for valid lines only. They are written a cycle after their line,
  // which keeps the bank grant off their enables. Only the write-back snapshot reads them, and
  // it does so two cycles after the selection at the earliest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_flag_q <= 1'b0;
      cm_flag_q <= 1'b0;
    end else begin
      fs_flag_q <= fs_store_i;
      cm_flag_q <= cm_store_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fs_store_i) begin
      fs_flag_entry_q   <= fs_entry_i;
      fs_flag_line_q    <= fs_line_i;
      fs_flag_uniform_q <= fs_uniform_i;
      fs_flag_value_q   <= fs_value_i;
      fs_flag_tail_q    <= fs_tail_i;
    end
    if (cm_store_i) begin
      cm_flag_entry_q   <= cm_entry_i;
      cm_flag_line_q    <= cm_line_i;
      cm_flag_uniform_q <= cm_uniform_i;
      cm_flag_value_q   <= cm_value_i;
      cm_flag_tail_q    <= cm_tail_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fs_flag_q) begin
      uniform_o[fs_flag_entry_q][fs_flag_line_q] <= fs_flag_uniform_q;
      value_o[fs_flag_entry_q][fs_flag_line_q]   <= fs_flag_value_q;
      if (fs_flag_line_q == jg_line_idx_t'(Lines - 1)) begin
        tail_o[fs_flag_entry_q] <= fs_flag_tail_q;
      end
    end
    if (cm_flag_q) begin
      uniform_o[cm_flag_entry_q][cm_flag_line_q] <= cm_flag_uniform_q;
      value_o[cm_flag_entry_q][cm_flag_line_q]   <= cm_flag_value_q;
      if (cm_flag_line_q == jg_line_idx_t'(Lines - 1)) begin
        tail_o[cm_flag_entry_q] <= cm_flag_tail_q;
      end
    end
  end

`ifndef SYNTHESIS
  a_dirty_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dirty_count <= (GbufIdxW + 1)'(Cfg.DirtyMax));
  a_dirty_is_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dirty_o & ~valid_o) == '0);

  for (genvar i = 0; i < Entries; i++) begin : g_cam_unique
    for (genvar j = i + 1; j < Entries; j++) begin : g_pair
      a_one_entry_per_granule :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(valid_o[i] && valid_o[j] && granule_o[i] == granule_o[j]));
    end
  end

  // cover points
  cp_dirty_max_reached :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dirty_count == (GbufIdxW + 1)'(Cfg.DirtyMax));
`endif

endmodule
