module jg_gbuf_read
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type rd_req_t = jg_rd_req_t,
    parameter type rd_rsp_t = jg_rd_rsp_t,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned Lines = LinesPerGranule,
    localparam int unsigned LineAddrW = GbufIdxW + LineIdxW
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    rd_req_valid_i,
    output logic                                    rd_req_ready_o,
    input  rd_req_t                                 rd_req_i,
    output logic                                    rd_rsp_valid_o,
    input  logic                                    rd_rsp_ready_i,
    output rd_rsp_t                                 rd_rsp_o,
    input  logic         [Cfg.RdOutstanding-1:0]    rd_head_i,
    // entry state
    input  logic         [  Entries-1:0]            valid_i,
    input  jg_granule_t  [  Entries-1:0]            granule_i,
    input  logic         [  Entries-1:0][Lines-1:0] line_valid_i,
    input  logic         [  Entries-1:0]            poison_i,
    input  logic         [  Entries-1:0]            fill_busy_i,
    input  logic                                    block_i,
    input  logic                                    fs_store_i,
    input  jg_gbuf_idx_t                            fs_entry_i,
    input  jg_line_idx_t                            fs_line_i,
    input  jg_data_t                                fs_data_i,
    input  logic         [  Entries-1:0]            show_i,
    input  logic                                    fs_show_i,
    input  logic                                    fs_oldest_i,
    input  logic         [  Entries-1:0][Lines-1:0] written_i,
    input  logic                                    fill_err_i,
    input  jg_gbuf_idx_t                            fr_entry_i,
    // allocation
    input  logic                                    victim_found_i,
    input  jg_gbuf_idx_t                            victim_idx_i,
    input  logic                                    held_alloc_req_i,
    input  logic                                    held_alloc_i,
    input  logic                                    held_unbound_i,
    input  jg_granule_t                             held_granule_i,
    input  logic         [  Entries-1:0]            drop_i,
    input  logic         [  Entries-1:0]            alloc_vec_i,
    input  logic                                    hold_i,
    output logic                                    alloc_o,
    output logic                                    starved_o,
    output jg_granule_t                             granule_o,
    output logic         [  Entries-1:0]            hit_mask_o,
    output logic         [  Entries-1:0]            want_fill_o,
    // lookups
    output logic                                    done_o,
    output logic                                    hit_o,
    output jg_gbuf_idx_t                            park_entry_o,
    output logic                                    err_o,
    output logic         [  Entries-1:0]            pending_o,
    output logic         [  Entries-1:0]            issue_vec_o,
    // data RAM port
    output logic                                    ram_req_o,
    output logic         [LineAddrW-1:0]            ram_addr_o,
    input  logic                                    ram_gnt_i,
    input  jg_data_t                                ram_rdata_i,
    output logic                                    busy_o
);

  typedef logic [Entries-1:0] entry_vec_t;

  function automatic jg_gbuf_idx_t first_index(entry_vec_t vec);
    jg_gbuf_idx_t idx;
    idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = jg_gbuf_idx_t'(i);
      end
    end
    return idx;
  endfunction

  logic                       rd_skid_valid_q;
  logic                       rd_ready_q;
  rd_req_t                    rd_skid_q;
  logic                       rd_advance;
  logic                       rd_q_valid;
  rd_req_t                    rd_q;
  entry_vec_t                 req_hit_vec;
  entry_vec_t                 skid_hit_q;
  entry_vec_t                 rd_hit_vec;
  entry_vec_t                 rd_line_vec;
  entry_vec_t                 rd_stored_vec;
  logic                       rd_line_now;
  logic                       rd_line_stored;
  logic                       rd_park_held;
  logic                       rd_poison;
  logic                       rd_park_ready;
  logic                       rd_park_err;
  logic                       rd_wants_fill;

  logic                       rdq_out_valid;
  logic                       rdq_out_ready;
  logic         [RdSlotW-1:0] rdq_out_slot;
  jg_gbuf_idx_t               rdq_out_entry;
  jg_line_idx_t               rdq_out_line;
  logic                       rdq_out_err;
  logic                       rdq_empty;
  logic                       issue_busy;

  // The entries that hold a granule after this cycle's drops and allocation. The granule is
  // compared with both allocating granules, and the late allocation choice picks the result.
  function automatic entry_vec_t next_hits(entry_vec_t hits, jg_granule_t granule);
    logic match;
    match = held_alloc_i ? (held_granule_i == granule) : (rd_q.granule == granule);
    return (hits & ~drop_i & ~alloc_vec_i) | (match ? alloc_vec_i : '0);
  endfunction

  // A request is compared with the CAM as it arrives, and the match is kept up to date in the
  // skid and lookup registers, so the lookup starts from a registered hit vector.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      req_hit_vec[e] = valid_i[e] && (granule_i[e] == rd_req_i.granule);
      rd_stored_vec[e] = line_valid_i[e][rd_q.line];
      rd_line_vec[e] = rd_stored_vec[e] && (show_i[e] || written_i[e][rd_q.line]);
    end
  end

  // lookup register, fed straight from the port or from the skid register when it stalls
  assign rd_req_ready_o = rd_ready_q;
  assign rd_advance     = !rd_q_valid || done_o;
  assign hit_o          = |rd_hit_vec;
  assign hit_mask_o     = rd_q_valid ? rd_hit_vec : '0;
  assign granule_o      = rd_q.granule;
  assign busy_o         = rd_q_valid || rd_skid_valid_q || !rdq_empty || issue_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q_valid      <= 1'b0;
      rd_skid_valid_q <= 1'b0;
      rd_ready_q      <= 1'b1;
    end else if (rd_advance) begin
      rd_q_valid      <= rd_skid_valid_q || rd_req_valid_i;
      rd_skid_valid_q <= 1'b0;
      rd_ready_q      <= 1'b1;
    end else if (rd_req_valid_i && rd_req_ready_o) begin
      rd_skid_valid_q <= 1'b1;
      rd_ready_q <= 1'b0;
    end
  end

  // the skid register takes every accepted request, so its enable does not wait for the lookup
  always_ff @(posedge clk_i) begin
    if (rd_advance) begin
      rd_q <= rd_skid_valid_q ? rd_skid_q : rd_req_i;
    end
    if (rd_req_valid_i && rd_req_ready_o) begin
      rd_skid_q <= rd_req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hit_vec <= '0;
      skid_hit_q <= '0;
    end else begin
      if (rd_advance) begin
        rd_hit_vec <= rd_skid_valid_q ? next_hits(skid_hit_q, rd_skid_q.granule) :
            next_hits(req_hit_vec, rd_req_i.granule);
      end else begin
        rd_hit_vec <= next_hits(rd_hit_vec, rd_q.granule);
      end
      if (rd_req_valid_i && rd_req_ready_o) begin
        skid_hit_q <= next_hits(req_hit_vec, rd_req_i.granule);
      end else begin
        skid_hit_q <= next_hits(skid_hit_q, rd_skid_q.granule);
      end
    end
  end

  // A line stored by the fill stage this cycle counts as valid already. A line stored by a fill
  // whose block is not yet accepted parks its read held.
  assign rd_line_now = ((rd_hit_vec & rd_line_vec) != '0) ||
                       (fs_store_i && fs_show_i && rd_hit_vec[fs_entry_i] &&
                        fs_line_i == rd_q.line);
  assign rd_line_stored = ((rd_hit_vec & rd_stored_vec) != '0) ||
                          (fs_store_i && rd_hit_vec[fs_entry_i] && fs_line_i == rd_q.line);
  assign rd_poison = ((rd_hit_vec & poison_i) != '0);

  // held writes take the allocation port first, and a read of the granule they allocate waits
  assign starved_o = rd_q_valid && !hit_o && !victim_found_i;
  assign alloc_o = rd_q_valid && !hit_o && !block_i && !hold_i && victim_found_i &&
                   !held_alloc_req_i && !(held_unbound_i && held_granule_i == rd_q.granule);
  assign done_o = rd_q_valid && !block_i && !hold_i && (hit_o || alloc_o);
  assign park_entry_o = hit_o ? first_index(rd_hit_vec) : victim_idx_i;
  assign rd_park_ready = hit_o && (rd_line_now || rd_poison);
  assign rd_park_err = hit_o && !rd_line_now && rd_poison;
  assign rd_park_held = hit_o && rd_line_stored && !rd_line_now && !rd_poison;
  assign err_o = done_o && rd_park_err;
  assign rd_wants_fill = rd_q_valid && !block_i && hit_o && !rd_line_now && !rd_poison &&
                         ((rd_hit_vec & fill_busy_i) == '0);
  assign want_fill_o = rd_wants_fill ? rd_hit_vec : '0;

`ifndef SYNTHESIS
  for (genvar e = 0; e < Entries; e++) begin : g_hit
    a_rd_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_hit_vec[e] == (valid_i[e] && granule_i[e] == rd_q.granule));
    a_skid_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_hit_q[e] == (valid_i[e] && granule_i[e] == rd_skid_q.granule));
  end
`endif

  // parked reads, one per tracker slot
  logic               fwd_valid;
  logic               fwd_ready;
  logic [RdSlotW-1:0] fwd_slot;

  jg_gbuf_rdq #(
      .Cfg(Cfg)
  ) u_rdq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .park_valid_i(done_o),
      .park_slot_i(rd_q.slot),
      .park_entry_i(park_entry_o),
      .park_line_i(rd_q.line),
      .park_ready_i(rd_park_ready),
      .park_err_i(rd_park_err),
      .park_held_i(rd_park_held),
      .head_i(rd_head_i),
      .show_i(show_i),
      .wake_show_i(fs_show_i),
      .wake_valid_i(fs_store_i),
      .wake_entry_i(fs_entry_i),
      .wake_line_i(fs_line_i),
      .fail_valid_i(fill_err_i),
      .fail_entry_i(fr_entry_i),
      .fwd_valid_o(fwd_valid),
      .fwd_ready_i(fwd_ready),
      .fwd_slot_o(fwd_slot),
      .out_valid_o(rdq_out_valid),
      .out_ready_i(rdq_out_ready),
      .out_slot_o(rdq_out_slot),
      .out_entry_o(rdq_out_entry),
      .out_line_o(rdq_out_line),
      .out_err_o(rdq_out_err),
      .issued_vec_i(issue_vec_o),
      .pending_o(pending_o),
      .empty_o(rdq_empty)
  );

  jg_gbuf_issue #(
      .Cfg(Cfg),
      .rd_rsp_t(rd_rsp_t)
  ) u_issue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rdq_valid_i(rdq_out_valid),
      .rdq_ready_o(rdq_out_ready),
      .rdq_slot_i(rdq_out_slot),
      .rdq_entry_i(rdq_out_entry),
      .rdq_line_i(rdq_out_line),
      .rdq_err_i(rdq_out_err),
      .fwd_valid_i(fwd_valid),
      .fwd_oldest_i(fs_oldest_i),
      .fwd_ready_o(fwd_ready),
      .fwd_slot_i(fwd_slot),
      .fwd_data_i(fs_data_i),
      .ram_req_o(ram_req_o),
      .ram_addr_o(ram_addr_o),
      .ram_gnt_i(ram_gnt_i),
      .ram_rdata_i(ram_rdata_i),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_ready_i(rd_rsp_ready_i),
      .rd_rsp_o(rd_rsp_o),
      .issue_vec_o(issue_vec_o),
      .busy_o(issue_busy)
  );

endmodule
