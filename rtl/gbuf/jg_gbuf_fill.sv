module jg_gbuf_fill
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type fill_req_t = jg_fill_req_t,
    parameter type fill_rsp_t = jg_fill_rsp_t,
    parameter type line_t = jg_line_wr_t,
    localparam int unsigned Entries = Cfg.GbufEntries,
    localparam int unsigned Lines = LinesPerGranule,
    localparam int unsigned LineAddrW = GbufIdxW + LineIdxW
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // decoded lines
    input  logic                                    line_valid_i,
    output logic                                    line_ready_o,
    input  line_t                                   line_i,
    // blocks accepted by the decoders, and the entries whose fill lines may be read
    input  logic         [Cfg.NumDcmp-1:0]          accept_valid_i,
    input  jg_gbuf_idx_t [Cfg.NumDcmp-1:0]          accept_entry_i,
    output logic         [  Entries-1:0]            show_o,
    output logic                                    fs_show_o,
    // fill requests and responses
    output logic                                    fill_req_valid_o,
    input  logic                                    fill_req_ready_i,
    output fill_req_t                               fill_req_o,
    input  logic                                    fill_rsp_valid_i,
    output logic                                    fill_rsp_ready_o,
    input  fill_rsp_t                               fill_rsp_i,
    // entry state
    input  logic         [  Entries-1:0]            valid_i,
    input  jg_granule_t  [  Entries-1:0]            granule_i,
    input  logic         [  Entries-1:0]            fill_want_i,
    input  logic         [  Entries-1:0][Lines-1:0] written_i,
    input  logic         [  Entries-1:0]            drop_i,
    input  logic         [  Entries-1:0]            fence_i,
    input  logic                                    cm_store_i,
    input  jg_gbuf_idx_t                            cm_entry_i,
    input  jg_line_idx_t                            cm_line_i,
    // data RAM port
    output logic                                    ram_req_o,
    output logic         [LineAddrW-1:0]            ram_addr_o,
    output jg_data_t                                ram_wdata_o,
    input  logic                                    ram_gnt_i,
    // fill stage
    output jg_gbuf_idx_t                            fs_entry_o,
    output jg_line_idx_t                            fs_line_o,
    output logic                                    fs_store_o,
    output logic                                    fs_uniform_o,
    output logic         [          7:0]            fs_value_o,
    output logic         [         39:0]            fs_tail_o,
    output logic         [  Entries-1:0]            fs_vec_o,
    output logic                                    fs_oldest_o,
    output logic         [  Entries-1:0]            exp_use_o,
    // fill events
    output logic         [  Entries-1:0]            fill_start_o,
    output jg_gbuf_idx_t                            fr_entry_o,
    output logic                                    fill_err_o,
    output logic                                    fill_done_o,
    output logic         [  Entries-1:0]            fill_busy_o,
    output logic                                    err_arm_o,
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

  // line skid register
  logic         ln_skid_valid_q;
  logic         ln_ready_q;
  line_t        ln_skid_q;
  logic         ln_valid;
  line_t        ln;
  logic         ln_take;

  // fill stage
  logic         fs_valid_q;
  jg_gbuf_idx_t fs_entry_q;
  entry_vec_t   fs_vec_q;
  jg_line_idx_t fs_line_q;
  jg_data_t     fs_data_q;
  logic         fs_skip_q;
  logic         fs_expand_q;
  logic         fs_last_q;
  logic         fs_done;
  logic         fs_load;
  jg_gbuf_idx_t fs_load_entry;
  jg_line_idx_t fs_load_line;

  // expander
  logic         exp_start;
  logic         exp_busy;
  jg_gbuf_idx_t exp_entry;
  logic         exp_line_valid;
  logic         exp_line_ready;
  jg_line_idx_t exp_line;
  logic         exp_last;
  jg_data_t     exp_data;
  jg_triv_t     exp_triv;

  // responses
  logic         fr_valid;
  fill_rsp_t    fr;
  logic         fr_ready;
  logic         fr_take;
  logic         fr_fire;
  jg_gbuf_idx_t fr_entry;
  entry_vec_t   fill_run_q;
  logic         err_arm_q;

  // requests
  logic         frq_valid_q;
  logic         frq_fire;
  jg_gbuf_idx_t frq_entry_q;
  entry_vec_t   frq_vec_q;
  jg_granule_t  frq_granule_q;
  entry_vec_t   fill_cand;
  logic         fill_any;
  jg_gbuf_idx_t fill_pick;

  assign fs_entry_o   = fs_entry_q;
  assign fs_vec_o     = fs_vec_q;
  assign fs_line_o    = fs_line_q;
  assign ram_req_o    = fs_valid_q && !fs_skip_q;
  assign ram_addr_o   = {fs_entry_q, fs_line_q};
  assign ram_wdata_o  = fs_data_q;
  assign err_arm_o    = err_arm_q;
  assign busy_o       = fs_valid_q || ln_skid_valid_q || fr_valid || exp_busy;

  // decoded lines, through a skid register so that the ready comes from a flop
  assign line_ready_o = ln_ready_q;
  assign ln_valid     = ln_skid_valid_q || line_valid_i;
  assign ln           = ln_skid_valid_q ? ln_skid_q : line_i;
  assign ln_take      = !exp_busy && (!fs_valid_q || fs_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ln_skid_valid_q <= 1'b0;
      ln_ready_q <= 1'b1;
    end else if (ln_take) begin
      ln_skid_valid_q <= 1'b0;
      ln_ready_q <= 1'b1;
    end else if (line_valid_i && line_ready_o) begin
      ln_skid_valid_q <= 1'b1;
      ln_ready_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ln_take && line_valid_i && line_ready_o) begin
      ln_skid_q <= line_i;
    end
  end

  // fill write stage, fed by the decoder or the expander
  assign fs_store_o     = fs_valid_q && !fs_skip_q && ram_gnt_i;
  assign fs_done        = fs_valid_q && (fs_skip_q || ram_gnt_i);
  assign exp_line_ready = !fs_valid_q || fs_done;
  assign fs_load        = exp_busy ? (exp_line_valid && exp_line_ready) : (ln_valid && ln_take);
  assign fs_load_entry  = exp_busy ? exp_entry : ln.entry;
  assign fs_load_line   = exp_busy ? exp_line : ln.line;

  // the entry is also kept one-hot and zero when idle, apart from the valid flop, which has a
  // large load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_valid_q <= 1'b0;
      fs_vec_q   <= '0;
    end else if (fs_load) begin
      fs_valid_q <= 1'b1;
      fs_vec_q   <= entry_vec_t'(1) << fs_load_entry;
    end else if (fs_done) begin
      fs_valid_q <= 1'b0;
      fs_vec_q   <= '0;
    end
  end

  // the skip bit is looked up as the line is loaded and follows host stores while it waits
  always_ff @(posedge clk_i) begin
    if (fs_load) begin
      fs_entry_q <= fs_load_entry;
      fs_line_q <= fs_load_line;
      fs_skip_q   <= written_i[fs_load_entry][fs_load_line] ||
                     (cm_store_i && cm_entry_i == fs_load_entry && cm_line_i == fs_load_line);
      fs_data_q <= exp_busy ? exp_data : ln.data;
      fs_expand_q <= exp_busy;
      fs_last_q <= exp_busy && exp_last;
    end else if (cm_store_i && cm_entry_i == fs_entry_q && cm_line_i == fs_line_q) begin
      fs_skip_q <= 1'b1;
    end
  end

  jg_gbuf_flags u_fs_flags (
      .data_i(fs_data_q),
      .line_i(fs_line_q),
      .uniform_o(fs_uniform_o),
      .value_o(fs_value_o),
      .tail_o(fs_tail_o)
  );

  // fill responses, registered at the port
  jg_skid #(
      .T(fill_rsp_t)
  ) u_fill_rsp_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fill_rsp_valid_i),
      .in_ready_o(fill_rsp_ready_o),
      .in_data_i(fill_rsp_i),
      .out_valid_o(fr_valid),
      .out_ready_i(fr_take),
      .out_data_o(fr)
  );

  assign fr_entry_o = fr.entry;
  assign fr_entry = fr.entry;
  assign fr_ready = !exp_busy && !(fs_valid_q && fs_entry_q == fr.entry) &&
                    !(ln_skid_valid_q && ln_skid_q.entry == fr.entry) &&
                    !(line_valid_i && line_i.entry == fr.entry);
  assign fr_take = (fr.kind == FillError) ? err_arm_q : fr_ready;
  assign fr_fire = fr_valid && fr_take;
  assign fill_err_o = fr_valid && (fr.kind == FillError) && err_arm_q;
  assign fill_done_o = fr_fire && (fr.kind == FillDecoded);
  assign exp_start = fr_fire && (fr.kind == FillZero || fr.kind == FillTrivial);
  assign exp_triv = (fr.kind == FillTrivial) ? fr.triv : '0;

  // A failed fill arms the block once no line of its entry waits, and is taken in the next
  // cycle from flops alone. No line of the entry can arrive after its response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_arm_q <= 1'b0;
    end else begin
      err_arm_q <= fr_valid && (fr.kind == FillError) && fr_ready && !fill_err_o;
    end
  end

  jg_gbuf_expand #(
      .Cfg(Cfg)
  ) u_expand (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(exp_start),
      .entry_i(fr.entry),
      .triv_i(exp_triv),
      .busy_o(exp_busy),
      .entry_o(exp_entry),
      .use_o(exp_use_o),
      .line_valid_o(exp_line_valid),
      .line_ready_i(exp_line_ready),
      .line_o(exp_line),
      .last_o(exp_last),
      .data_o(exp_data)
  );

  // fill requests
  assign fill_req_valid_o   = frq_valid_q;
  assign fill_req_o.entry   = frq_entry_q;
  assign fill_req_o.granule = frq_granule_q;
  assign frq_fire           = frq_valid_q && fill_req_ready_i;

  // the port handshake only enables the register, the pick is made without it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frq_valid_q   <= 1'b0;
      frq_entry_q   <= '0;
      frq_vec_q     <= '0;
      frq_granule_q <= '0;
    end else if (!frq_valid_q || frq_fire) begin
      frq_valid_q   <= fill_any && !drop_i[fill_pick];
      frq_entry_q   <= fill_pick;
      frq_vec_q     <= (fill_any && !drop_i[fill_pick]) ? (entry_vec_t'(1) << fill_pick) : '0;
      frq_granule_q <= granule_i[fill_pick];
    end
  end

  // a wanted fill is dropped once every line has been written by the host, and a pick
  // dropped in the same cycle sends no request
  always_comb begin
    fill_cand = '0;
    for (int e = 0; e < Entries; e++) begin
      fill_cand[e] = fill_want_i[e] && valid_i[e] && !(&written_i[e]) && !fence_i[e];
    end
  end  // fills in progress, from the request to the response or the last expanded line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_run_q <= '0;
    end else begin
      if (frq_fire) begin
        fill_run_q[frq_entry_q] <= 1'b1;
      end
      if (fill_done_o) begin
        fill_run_q[fr_entry] <= 1'b0;
      end
      if (fs_done && fs_expand_q && fs_last_q) begin
        fill_run_q[fs_entry_q] <= 1'b0;
      end
      if (fill_err_o) begin
        fill_run_q[fr_entry] <= 1'b0;
      end
    end
  end


  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      fill_busy_o[e] = fill_want_i[e] || fill_run_q[e] || frq_vec_q[e];
    end
  end

  // Lines of a decoded fill are stored as they arrive but may be read only once the decoder has
  // accepted the whole block, or at FillDecoded. A malformed block can write lines before its
  // error is found. Expanded lines may be read at once. The flag is cleared as the fill starts,
  // so an accept of an earlier fill of the entry is never taken for this one.
  entry_vec_t accept_vec;
  entry_vec_t shown_q;

  always_comb begin
    accept_vec = '0;
    for (int k = 0; k < Cfg.NumDcmp; k++) begin
      if (accept_valid_i[k]) begin
        accept_vec[accept_entry_i[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (fill_start_o[e]) begin
          shown_q[e] <= 1'b0;
        end else if (accept_vec[e] ||
                     ((fill_done_o || exp_start) && fr_entry == jg_gbuf_idx_t'(e))) begin
          shown_q[e] <= 1'b1;
        end
      end
    end
  end

  assign show_o = shown_q | accept_vec;

  // The same flag for the entry of the fill stage, from compares with the accept ports rather than
  // through the decoded vector, because it gates the forwarding of a stored line to every slot.
  always_comb begin
    fs_show_o = shown_q[fs_entry_q];
    for (int k = 0; k < Cfg.NumDcmp; k++) begin
      fs_show_o |= accept_valid_i[k] && (accept_entry_i[k] == fs_entry_q);
    end
  end

  // Fill requests in order. The oldest fill that still has lines to store is marked, because a
  // stream of reads on one ID waits for its lines. A request that finds the list full is left out
  // and only loses its mark.
  localparam int unsigned OrderW = $clog2(Entries);
  localparam int unsigned OrderCountW = $clog2(Entries + 1);

  jg_gbuf_idx_t                   order_q      [Entries];
  logic         [     OrderW-1:0] order_wr_q;
  logic         [     OrderW-1:0] order_rd_q;
  logic         [OrderCountW-1:0] order_count_q;
  jg_gbuf_idx_t                   order_head;
  logic                           order_last;
  logic                           order_push;
  logic                           order_pop;
  entry_vec_t                     oldest_q;

  function automatic logic [OrderW-1:0] order_next(logic [OrderW-1:0] ptr);
    return (ptr == OrderW'(Entries - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign order_head = order_q[order_rd_q];
  assign order_last = fs_done && (fs_entry_q == order_head) &&
                      (fs_line_q == jg_line_idx_t'(Lines - 1));
  assign order_push = frq_fire && (order_count_q != OrderCountW'(Entries));
  assign order_pop  = (order_count_q != '0) && (!fill_run_q[order_head] || order_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
      oldest_q      <= '0;
    end else begin
      if (order_push) begin
        order_wr_q <= order_next(order_wr_q);
      end
      if (order_pop) begin
        order_rd_q <= order_next(order_rd_q);
      end
      order_count_q <= order_count_q + OrderCountW'(order_push) - OrderCountW'(order_pop);
      oldest_q <= ((order_count_q != '0) && !order_pop) ? (entry_vec_t'(1) << order_head) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      order_q[order_wr_q] <= frq_entry_q;
    end
  end

  assign fs_oldest_o = (fs_vec_q & oldest_q) != '0;

  assign fill_any = (fill_cand != '0);
  assign fill_pick = first_index(fill_cand);
  assign fill_start_o = ((!frq_valid_q || frq_fire) && fill_any) ? entry_vec_t'(1) << fill_pick : '0;

`ifndef SYNTHESIS
  a_fs_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fs_vec_q == (fs_valid_q ? (entry_vec_t'(1) << fs_entry_q) : '0));
  a_frq_vec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frq_vec_q == (frq_valid_q ? (entry_vec_t'(1) << frq_entry_q) : '0));
  a_fill_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_req_valid_o && !fill_req_ready_i |=> fill_req_valid_o && $stable(
      fill_req_o
  ));
  a_fill_rsp_for_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fr_fire |-> fill_run_q[fr_entry]);
  a_line_for_running_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid_i && line_ready_o |-> fill_run_q[line_i.entry]);
  a_no_line_after_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_arm_q |-> !(fs_valid_q && fs_entry_q == fr.entry) && !(line_valid_i && line_i.entry == fr.entry) &&
    !(ln_skid_valid_q && ln_skid_q.entry == fr.entry) && !exp_busy);
  a_accept_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (accept_vec & ~(fill_run_q | frq_vec_q)) == '0);
  a_order_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_count_q <= OrderCountW'(Entries));
  a_fs_show :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fs_show_o == show_o[fs_entry_q]);
  a_err_after_arm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_err_o |-> $past(
      fr_valid && fr.kind == FillError
  ));

  // cover points
  cp_fill_after_partial_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (!frq_valid_q || frq_fire) && fill_any && !drop_i[fill_pick] &&
    (written_i[fill_pick] != '0));
`endif

endmodule
