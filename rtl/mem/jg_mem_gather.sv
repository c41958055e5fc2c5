module jg_mem_gather
  import jg_pkg::*;
#(
    parameter int unsigned NumJobs = 4,
    parameter int unsigned BufDepth = 8,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    parameter type sba_wr_t = jg_sba_wr_t,
    localparam int unsigned JobW = $clog2(NumJobs)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // jobs
    input  logic                  gather_valid_i,
    output logic                  gather_ready_o,
    input  xfer_req_t             gather_i,
    output logic                  done_valid_o,
    output xfer_rsp_t             done_o,
    // bursts to the read channel
    output logic                  burst_valid_o,
    input  logic                  burst_issue_i,
    output jg_sector_t            burst_sector_o,
    output logic       [     1:0] burst_beats_m1_o,
    output logic       [JobW-1:0] burst_job_o,
    output logic       [     3:0] burst_first_o,
    // read beats
    input  logic                  beat_valid_i,
    input  jg_data_t              beat_data_i,
    input  logic                  beat_err_i,
    input  logic       [JobW-1:0] beat_job_i,
    input  logic       [     3:0] beat_idx_i,
    output logic                  buf_ready_o,
    // sub-block writes
    output logic                  sba_gw_valid_o,
    input  logic                  sba_gw_ready_i,
    output sba_wr_t               sba_gw_o,
    output logic                  busy_o
);

  localparam int unsigned CountW = $clog2(NumJobs + 1);
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);

  // beat data and its tag are queued side by side, to keep each queue within flop limits
  typedef struct packed {
    logic [JobW-1:0] job;
    logic [3:0]      beat;
    logic            err;
  } beat_t;

  // job table, completed in order because gathers share one read ID
  xfer_req_t                   job_q             [NumJobs];
  logic       [BeatCountW-1:0] remaining_q       [NumJobs];
  logic       [   NumJobs-1:0] err_q;
  logic       [      JobW-1:0] alloc_q;
  logic       [      JobW-1:0] split_q;
  logic       [      JobW-1:0] done_ptr_q;
  logic       [    CountW-1:0] count_q;
  logic       [    CountW-1:0] unsplit_q;
  logic       [           1:0] sector_idx_q;
  logic                        accept;
  logic                        retire;

  // beat buffer
  logic                        buf_push_ready;
  logic                        buf_valid;
  logic                        buf_pop;
  beat_t                       buf_push;
  beat_t                       buf_head;
  logic       [ BufCountW-1:0] buf_count;
  logic                        data_push_ready;
  logic                        data_valid;
  jg_data_t                    data_head;
  logic       [ BufCountW-1:0] unused_data_count;
  logic                        ready_q;

  logic                        done_valid_q;
  xfer_rsp_t                   done_q;

  // sub-block write register
  logic                        out_valid_q;
  logic                        out_write_q;
  logic       [      JobW-1:0] out_job_q;
  logic                        out_err_q;
  sba_wr_t                     out_q;
  logic                        out_done;

  // burst sector, kept in a register beside the split pointers
  jg_sector_t                  burst_sector_q;
  logic       [      JobW-1:0] split_next;
  logic       [           1:0] sector_idx_next;

  assign gather_ready_o = (count_q != CountW'(NumJobs));
  assign accept         = gather_valid_i && gather_ready_o;

  // burst splitter, one burst per sector
  logic [BeatCountW-1:0] split_beats;
  logic [BeatCountW-1:0] split_first;
  logic [BeatCountW-1:0] split_left;
  logic                  split_last;

  assign split_beats      = job_q[split_q].beats;
  assign split_first      = {1'b0, sector_idx_q, 2'b00};
  assign split_left       = split_beats - split_first;
  assign split_last       = (split_left <= BeatCountW'(4));
  assign burst_valid_o    = (unsplit_q != '0);
  assign burst_sector_o   = burst_sector_q;
  assign burst_beats_m1_o = split_last ? 2'(split_left - 1'b1) : 2'd3;
  assign burst_job_o      = split_q;
  assign burst_first_o    = 4'(split_first);

  assign buf_push.job     = beat_job_i;
  assign buf_push.beat    = beat_idx_i;
  assign buf_push.err     = beat_err_i;

  jg_fifo #(
      .T(beat_t),
      .Depth(BufDepth)
  ) u_buf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(beat_valid_i),
      .push_ready_o(buf_push_ready),
      .push_data_i(buf_push),
      .pop_valid_o(buf_valid),
      .pop_ready_i(buf_pop),
      .pop_data_o(buf_head),
      .count_o(buf_count)
  );

  jg_fifo #(
      .T(jg_data_t),
      .Depth(BufDepth)
  ) u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(beat_valid_i),
      .push_ready_o(data_push_ready),
      .push_data_i(beat_data_i),
      .pop_valid_o(data_valid),
      .pop_ready_i(buf_pop),
      .pop_data_o(data_head),
      .count_o(unused_data_count)
  );

  // R is taken only while a slot is free next cycle. The ready is registered, so no path runs
  // from R to RREADY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (buf_count + BufCountW'(beat_valid_i && buf_push_ready) - BufCountW'(buf_pop)) <
                 BufCountW'(BufDepth);
    end
  end

  assign buf_ready_o    = ready_q;

  // sub-block write from a register, errored beats pass it without a write
  assign sba_gw_valid_o = out_write_q;
  assign sba_gw_o       = out_q;
  assign out_done       = out_valid_q && (!out_write_q || sba_gw_ready_i);
  assign buf_pop        = buf_valid && (!out_valid_q || out_done);
  assign retire         = out_done && (remaining_q[out_job_q] == BeatCountW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_write_q <= 1'b0;
    end else if (!out_valid_q || out_done) begin
      out_valid_q <= buf_valid;
      out_write_q <= buf_valid && !buf_head.err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_pop) begin
      out_job_q       <= buf_head.job;
      out_err_q       <= buf_head.err;
      out_q.addr.ptr  <= job_q[buf_head.job].ptr[buf_head.beat[3:1]];
      out_q.addr.half <= buf_head.beat[0];
      out_q.data      <= data_head;
    end
  end

  // the sector of the next burst, taken from the incoming job when it lands in that slot
  assign split_next = (burst_issue_i && split_last) ? split_q + 1'b1 : split_q;
  assign sector_idx_next = burst_issue_i ? (split_last ? 2'd0 : sector_idx_q + 1'b1) : sector_idx_q;

  always_ff @(posedge clk_i) begin
    if (accept && alloc_q == split_next) begin
      burst_sector_q <= gather_i.sector[sector_idx_next];
    end else begin
      burst_sector_q <= job_q[split_next].sector[sector_idx_next];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= '0;
      alloc_q      <= '0;
      split_q      <= '0;
      done_ptr_q   <= '0;
      count_q      <= '0;
      unsplit_q    <= '0;
      sector_idx_q <= '0;
      done_valid_q <= 1'b0;
      done_q       <= '0;
      for (int j = 0; j < NumJobs; j++) begin
        remaining_q[j] <= '0;
      end
    end else begin
      done_valid_q <= 1'b0;

      if (accept) begin
        alloc_q              <= alloc_q + 1'b1;
        remaining_q[alloc_q] <= gather_i.beats;
        err_q[alloc_q]       <= 1'b0;
      end
      count_q   <= count_q + CountW'(accept) - CountW'(retire);
      unsplit_q <= unsplit_q + CountW'(accept) - CountW'(burst_issue_i && split_last);

      if (burst_issue_i) begin
        if (split_last) begin
          sector_idx_q <= '0;
          split_q      <= split_q + 1'b1;
        end else begin
          sector_idx_q <= sector_idx_q + 1'b1;
        end
      end


      if (out_done) begin
        remaining_q[out_job_q] <= remaining_q[out_job_q] - 1'b1;
        err_q[out_job_q]       <= err_q[out_job_q] || out_err_q;
      end
      if (retire) begin
        done_ptr_q   <= done_ptr_q + 1'b1;
        done_valid_q <= 1'b1;
        done_q.tag   <= job_q[out_job_q].tag;
        done_q.err   <= err_q[out_job_q] || out_err_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q[alloc_q] <= gather_i;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;
  assign busy_o       = (count_q != '0) || done_valid_q || out_valid_q;

`ifndef SYNTHESIS
  a_beats_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_i |-> (gather_i.beats != '0) && (gather_i.beats <= BeatCountW'(16)));
  a_gather_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_i && !gather_ready_o |=> gather_valid_i && $stable(
      gather_i
  ));
  a_buf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> buf_push_ready);
  a_data_beside_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_valid == data_valid);
  a_data_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> data_push_ready);
  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> out_job_q == done_ptr_q);
  a_sector_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> burst_sector_q == job_q[split_q].sector[sector_idx_q]);
  a_gw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sba_gw_valid_o && !sba_gw_ready_i |=> sba_gw_valid_o && $stable(
      sba_gw_o
  ));

  // cover points
  cp_gather_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && (err_q[out_job_q] || out_err_q));
  cp_gather_beat_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_done && out_err_q);
`endif

endmodule
