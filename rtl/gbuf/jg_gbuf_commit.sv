module jg_gbuf_commit
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type wr_rsp_t = jg_wr_rsp_t,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned LineAddrW = GbufIdxW + LineIdxW,
    localparam int unsigned Slots = 2 ** WrSlotW
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // one write at a time, answered with an error or stored
    input  logic                         load_i,
    input  logic         [  WrSlotW-1:0] load_slot_i,
    input  jg_gbuf_idx_t                 load_entry_i,
    input  jg_line_idx_t                 load_line_i,
    input  jg_strb_t                     load_strb_i,
    input  jg_data_t                     load_data_i,
    input  logic                         load_err_i,
    output logic                         free_o,
    output logic                         valid_o,
    output jg_gbuf_idx_t                 entry_o,
    output logic         [  Entries-1:0] entry_vec_o,
    // data RAM port
    output logic                         ram_req_o,
    output logic                         ram_we_o,
    output logic         [LineAddrW-1:0] ram_addr_o,
    output jg_data_t                     ram_wdata_o,
    input  logic                         ram_gnt_i,
    input  logic                         ram_rvalid_i,
    input  jg_data_t                     ram_rdata_i,
    // line stored
    output logic                         store_o,
    output jg_line_idx_t                 store_line_o,
    output logic                         store_uniform_o,
    output logic         [          7:0] store_value_o,
    output logic         [         39:0] store_tail_o,
    // write response
    input  logic                         rsp_hold_i,
    output logic                         rsp_waiting_o,
    output logic                         wr_rsp_valid_o,
    output wr_rsp_t                      wr_rsp_o
);

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseRead,
    PhaseWait,
    PhaseStore
  } phase_e;

  logic                       valid_q;
  phase_e                     phase_q;
  logic         [WrSlotW-1:0] slot_q;
  jg_gbuf_idx_t               entry_q;
  logic         [Entries-1:0] entry_vec_q;
  jg_line_idx_t               line_q;
  jg_strb_t                   strb_q;
  jg_data_t                   data_q;
  logic                       err_q;
  jg_data_t                   merged;
  logic                       done;
  logic                       merge_now;
  logic                       wait_push;
  logic                       wait_room;
  logic                       wait_valid;
  logic                       send_wait;
  logic                       send_now;
  wr_rsp_t                    wait_rsp;
  wr_rsp_t                    done_rsp;

  // a partial strobe reads the old line first, because the macros have no byte mask
  assign ram_req_o    = valid_q && (phase_q == PhaseRead || phase_q == PhaseStore);
  assign ram_we_o     = (phase_q == PhaseStore);
  assign ram_addr_o   = {entry_q, line_q};
  assign ram_wdata_o  = data_q;
  assign store_o      = valid_q && phase_q == PhaseStore && ram_gnt_i;
  assign done         = valid_q && (err_q || store_o);
  assign merge_now    = valid_q && phase_q == PhaseWait && ram_rvalid_i;
  assign free_o       = !valid_q || done;
  assign valid_o      = valid_q;
  assign entry_o      = entry_q;
  assign entry_vec_o  = entry_vec_q;
  assign store_line_o = line_q;

  always_comb begin
    for (int i = 0; i < StrbW; i++) begin
      merged[8*i+:8] = strb_q[i] ? data_q[8*i+:8] : ram_rdata_i[8*i+:8];
    end
  end

  // The entry is also kept one-hot apart from the valid flop. It is zero when idle and for an
  // error, whose entry index may name an unrelated entry, so it pins and keeps no entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_vec_q <= '0;
    end else if (load_i) begin
      entry_vec_q <= load_err_i ? '0 : Entries'(1) << load_entry_i;
    end else if (done) begin
      entry_vec_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      phase_q <= PhaseIdle;
    end else if (load_i) begin
      valid_q <= 1'b1;
      if (load_err_i) begin
        phase_q <= PhaseIdle;
      end else if (&load_strb_i) begin
        phase_q <= PhaseStore;
      end else begin
        phase_q <= PhaseRead;
      end
    end else if (done) begin
      valid_q <= 1'b0;
      phase_q <= PhaseIdle;
    end else if (valid_q && phase_q == PhaseRead && ram_gnt_i) begin
      phase_q <= PhaseWait;
    end else if (merge_now) begin
      phase_q <= PhaseStore;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      slot_q  <= load_slot_i;
      entry_q <= load_entry_i;
      line_q  <= load_line_i;
      strb_q  <= load_strb_i;
      data_q  <= load_data_i;
      err_q   <= load_err_i;
    end else if (merge_now) begin
      data_q <= merged;
    end
  end

  jg_gbuf_flags u_flags (
      .data_i(data_q),
      .line_i(line_q),
      .uniform_o(store_uniform_o),
      .value_o(store_value_o),
      .tail_o(store_tail_o)
  );

  // A write is answered the cycle after its line is stored. While a write-back started for
  // host writes runs, answers wait here in order, so the last one leaves after that work.
  assign done_rsp.slot = slot_q;
  assign done_rsp.err  = err_q;
  assign send_wait     = !rsp_hold_i && wait_valid;
  assign send_now      = !rsp_hold_i && !wait_valid && done;
  assign wait_push     = done && !send_now;
  assign rsp_waiting_o = wait_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  jg_fifo #(
      .T(wr_rsp_t),
      .Depth(Slots)
  ) u_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wait_push),
      .push_ready_o(wait_room),
      .push_data_i (done_rsp),
      .pop_valid_o (wait_valid),
      .pop_ready_i (send_wait),
      .pop_data_o  (wait_rsp),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rsp_valid_o <= 1'b0;
      wr_rsp_o       <= '0;
    end else begin
      wr_rsp_valid_o <= send_wait || send_now;
      if (send_wait) begin
        wr_rsp_o <= wait_rsp;
      end else if (send_now) begin
        wr_rsp_o <= done_rsp;
      end
    end
  end

`ifndef SYNTHESIS
  // the assertions sample the reset through disable iff, which is not a logic path
  /* verilator lint_off SYNCASYNCNET */
  a_load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> free_o);
  a_entry_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_vec_q == ((valid_q && !err_q) ? (Entries'(1) << entry_q) : '0));
  a_wait_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_push |-> wait_room);
  a_read_data_in_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q && ram_rvalid_i |-> phase_q == PhaseWait);
  /* verilator lint_on SYNCASYNCNET */

  // cover points
  cp_partial_strobe_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) merge_now);
  cp_partial_merges_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    merge_now ##[1:8] (load_i && !load_err_i && !(&load_strb_i)) ##[1:8] merge_now);
`endif

endmodule
