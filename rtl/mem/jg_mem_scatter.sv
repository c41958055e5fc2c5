module jg_mem_scatter
  import jg_pkg::*;
#(
    parameter int unsigned NumJobs = 2,
    parameter int unsigned BufDepth = 8,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    parameter type sba_addr_t = jg_sba_addr_t,
    localparam int unsigned JobW = (NumJobs > 1) ? $clog2(NumJobs) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // jobs
    input  logic                  scatter_valid_i,
    output logic                  scatter_ready_o,
    input  xfer_req_t             scatter_i,
    output logic                  done_valid_o,
    output xfer_rsp_t             done_o,
    // sub-block reads
    output logic                  sba_sr_valid_o,
    input  logic                  sba_sr_ready_i,
    output sba_addr_t             sba_sr_addr_o,
    input  logic                  sba_sr_rsp_valid_i,
    input  jg_data_t              sba_sr_rsp_data_i,
    // bursts to the write channel, issued once their beats are buffered
    output logic                  burst_valid_o,
    input  logic                  burst_issue_i,
    output jg_sector_t            burst_sector_o,
    output logic       [     1:0] burst_beats_m1_o,
    output logic       [JobW-1:0] burst_job_o,
    // write beats
    output logic                  wbeat_valid_o,
    input  logic                  wbeat_pop_i,
    output jg_data_t              wbeat_data_o,
    // write responses
    input  logic                  bresp_valid_i,
    input  logic                  bresp_err_i,
    input  logic       [JobW-1:0] bresp_job_i,
    output logic                  busy_o
);

  localparam int unsigned CountW = $clog2(NumJobs + 1);
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);

  xfer_req_t                  job_q          [NumJobs];
  logic      [           2:0] bursts_q       [NumJobs];
  logic      [   NumJobs-1:0] err_q;
  logic      [      JobW-1:0] alloc_q;
  logic      [      JobW-1:0] read_job_q;
  logic      [      JobW-1:0] split_q;
  logic      [      JobW-1:0] done_ptr_q;
  logic      [    CountW-1:0] count_q;
  logic      [    CountW-1:0] unread_q;
  logic      [    CountW-1:0] unsplit_q;
  logic      [BeatCountW-1:0] read_beat_q;
  logic      [           1:0] sector_idx_q;
  logic                       accept;
  logic                       retire;

  logic                       buf_push_ready;
  logic      [ BufCountW-1:0] buf_count;
  logic      [ BufCountW-1:0] inflight_q;
  logic      [ BufCountW-1:0] reserved_q;

  assign scatter_ready_o = (count_q != CountW'(NumJobs));
  assign accept          = scatter_valid_i && scatter_ready_o;

  // sub-block reads, only as many as the beat buffer can take, sent from a register
  logic      sr_fire;
  logic      sr_want;
  logic      read_last;
  logic      sr_valid_q;
  sba_addr_t sr_addr_q;

  assign read_last = (read_beat_q == job_q[read_job_q].beats - 1'b1);
  assign sr_want   = (unread_q != '0) &&
                     ({1'b0, buf_count} + {1'b0, inflight_q} < (BufCountW + 1)'(BufDepth));
  assign sr_fire = sr_want && (!sr_valid_q || sba_sr_ready_i);
  assign sba_sr_valid_o = sr_valid_q;
  assign sba_sr_addr_o = sr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sr_valid_q <= 1'b0;
    end else if (!sr_valid_q || sba_sr_ready_i) begin
      sr_valid_q <= sr_want;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sr_fire) begin
      sr_addr_q.ptr  <= job_q[read_job_q].ptr[read_beat_q[3:1]];
      sr_addr_q.half <= read_beat_q[0];
    end
  end

  jg_fifo #(
      .T(jg_data_t),
      .Depth(BufDepth)
  ) u_buf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(sba_sr_rsp_valid_i),
      .push_ready_o(buf_push_ready),
      .push_data_i(sba_sr_rsp_data_i),
      .pop_valid_o(wbeat_valid_o),
      .pop_ready_i(wbeat_pop_i),
      .pop_data_o(wbeat_data_o),
      .count_o(buf_count)
  );

  // burst splitter
  jg_sector_t                  burst_sector_q;
  logic       [      JobW-1:0] split_next;
  logic       [           1:0] sector_idx_next;

  logic       [BeatCountW-1:0] split_first;
  logic       [BeatCountW-1:0] split_left;
  logic                        split_last;
  logic       [ BufCountW-1:0] split_beats;

  assign split_first = {1'b0, sector_idx_q, 2'b00};
  assign split_left = job_q[split_q].beats - split_first;
  assign split_last = (split_left <= BeatCountW'(4));
  assign burst_beats_m1_o = split_last ? 2'(split_left - 1'b1) : 2'd3;
  assign split_beats = BufCountW'(burst_beats_m1_o) + 1'b1;
  assign burst_valid_o = (unsplit_q != '0) && (buf_count >= reserved_q + split_beats);
  assign burst_sector_o = burst_sector_q;

  // the sector of the next burst, taken from the incoming job when it lands in that slot
  assign split_next = (burst_issue_i && split_last) ? split_q + 1'b1 : split_q;
  assign sector_idx_next = burst_issue_i ? (split_last ? 2'd0 : sector_idx_q + 1'b1) : sector_idx_q;

  always_ff @(posedge clk_i) begin
    if (accept && alloc_q == split_next) begin
      burst_sector_q <= scatter_i.sector[sector_idx_next];
    end else begin
      burst_sector_q <= job_q[split_next].sector[sector_idx_next];
    end
  end
  assign burst_job_o = split_q;

  assign retire      = bresp_valid_i && (bursts_q[bresp_job_i] == 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q        <= '0;
      alloc_q      <= '0;
      read_job_q   <= '0;
      split_q      <= '0;
      done_ptr_q   <= '0;
      count_q      <= '0;
      unread_q     <= '0;
      unsplit_q    <= '0;
      read_beat_q  <= '0;
      sector_idx_q <= '0;
      inflight_q   <= '0;
      reserved_q   <= '0;
      done_valid_o <= 1'b0;
      done_o       <= '0;
      for (int j = 0; j < NumJobs; j++) begin
        bursts_q[j] <= '0;
      end
    end else begin
      done_valid_o <= 1'b0;

      if (accept) begin
        alloc_q           <= alloc_q + 1'b1;
        bursts_q[alloc_q] <= 3'((scatter_i.beats + BeatCountW'(3)) >> 2);
        err_q[alloc_q]    <= 1'b0;
      end
      count_q   <= count_q + CountW'(accept) - CountW'(retire);
      unread_q  <= unread_q + CountW'(accept) - CountW'(sr_fire && read_last);
      unsplit_q <= unsplit_q + CountW'(accept) - CountW'(burst_issue_i && split_last);

      if (sr_fire) begin
        if (read_last) begin
          read_beat_q <= '0;
          read_job_q  <= read_job_q + 1'b1;
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
      end
      inflight_q <= inflight_q + BufCountW'(sr_fire) - BufCountW'(sba_sr_rsp_valid_i);

      if (burst_issue_i) begin
        if (split_last) begin
          sector_idx_q <= '0;
          split_q      <= split_q + 1'b1;
        end else begin
          sector_idx_q <= sector_idx_q + 1'b1;
        end
      end
      reserved_q <= reserved_q + (burst_issue_i ? split_beats : '0) - BufCountW'(wbeat_pop_i);

      if (bresp_valid_i) begin
        bursts_q[bresp_job_i] <= bursts_q[bresp_job_i] - 1'b1;
        err_q[bresp_job_i]    <= err_q[bresp_job_i] || bresp_err_i;
      end
      if (retire) begin
        done_ptr_q   <= done_ptr_q + 1'b1;
        done_valid_o <= 1'b1;
        done_o.tag   <= job_q[bresp_job_i].tag;
        done_o.err   <= err_q[bresp_job_i] || bresp_err_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q[alloc_q] <= scatter_i;
    end
  end

  assign busy_o = (count_q != '0) || done_valid_o;

`ifndef SYNTHESIS
  a_beats_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scatter_valid_i |-> (scatter_i.beats != '0) && (scatter_i.beats <= BeatCountW'(16)));
  a_scatter_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scatter_valid_i && !scatter_ready_o |=> scatter_valid_i && $stable(
      scatter_i
  ));
  a_buf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sba_sr_rsp_valid_i |-> buf_push_ready);
  a_pop_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbeat_pop_i |-> wbeat_valid_o);
  a_retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> bresp_job_i == done_ptr_q);
  a_sector_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_valid_o |-> burst_sector_q == job_q[split_q].sector[sector_idx_q]);
  a_sr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sba_sr_valid_o && !sba_sr_ready_i |=> sba_sr_valid_o && $stable(
      sba_sr_addr_o
  ));
`endif

endmodule
