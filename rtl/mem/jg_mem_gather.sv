module jg_mem_gather
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned NumJobs = 4,
    parameter int unsigned BufDepth = 8,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    parameter type sba_wr_t = jg_sba_wr_t,
    localparam int unsigned NumChan = Cfg.DramChannels,
    localparam int unsigned JobW = $clog2(NumJobs)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // jobs
    input  logic                               gather_valid_i,
    output logic                               gather_ready_o,
    input  xfer_req_t                          gather_i,
    output logic                               done_valid_o,
    output xfer_rsp_t                          done_o,
    // bursts to the read channels, one queue per channel
    output logic       [NumChan-1:0]           burst_valid_o,
    input  logic       [NumChan-1:0]           burst_issue_i,
    output jg_sector_t                         burst_sector_o  [NumChan],
    output logic       [NumChan-1:0][     1:0] burst_beats_m1_o,
    output logic       [NumChan-1:0][JobW-1:0] burst_job_o,
    output logic       [NumChan-1:0][     3:0] burst_first_o,
    // read beats of each channel
    input  logic       [NumChan-1:0]           beat_valid_i,
    input  jg_data_t                           beat_data_i     [NumChan],
    input  logic       [NumChan-1:0]           beat_err_i,
    input  logic       [NumChan-1:0][JobW-1:0] beat_job_i,
    input  logic       [NumChan-1:0][     3:0] beat_idx_i,
    output logic       [NumChan-1:0]           buf_ready_o,
    // sub-block writes
    output logic                               sba_gw_valid_o,
    input  logic                               sba_gw_ready_i,
    output sba_wr_t                            sba_gw_o,
    output logic                               busy_o
);

  localparam int unsigned CountW = $clog2(NumJobs + 1);
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);

  // beat data and its tag are queued side by side, to keep each queue within flop limits
  typedef struct packed {
    logic [JobW-1:0] job;
    logic [3:0]      beat;
    logic            err;
  } beat_t;

  typedef struct packed {
    jg_sector_t      sector;
    logic [1:0]      beats_m1;
    logic [JobW-1:0] job;
    logic [3:0]      first;
  } burst_t;

  // job table; jobs complete in acceptance order, whichever channel finishes first
  xfer_req_t                   job_q           [NumJobs];
  logic       [BeatCountW-1:0] remaining_q     [NumJobs];
  logic       [   NumJobs-1:0] err_q;
  logic       [      JobW-1:0] alloc_q;
  logic       [      JobW-1:0] split_q;
  logic       [      JobW-1:0] done_ptr_q;
  logic       [    CountW-1:0] count_q;
  logic       [    CountW-1:0] unsplit_q;
  logic       [           1:0] sector_idx_q;
  logic                        accept;
  logic                        retire;
  logic                        head_dec;
  logic       [BeatCountW-1:0] head_left;
  logic                        head_err;

  // beat buffers, one per channel
  logic       [   NumChan-1:0] buf_push_ready;
  logic       [   NumChan-1:0] buf_valid;
  logic       [   NumChan-1:0] buf_pop;
  beat_t                       buf_head        [NumChan];
  logic       [   NumChan-1:0] data_push_ready;
  logic       [   NumChan-1:0] data_valid;
  jg_data_t                    data_head       [NumChan];
  logic                        sel;
  beat_t                       pick_head;
  jg_data_t                    pick_data;
  logic                        any_valid;

  logic                        done_valid_q;
  xfer_rsp_t                   done_q;

  // sub-block write register
  logic                        out_valid_q;
  logic                        out_write_q;
  logic       [      JobW-1:0] out_job_q;
  logic                        out_err_q;
  sba_wr_t                     out_q;
  logic                        out_done;
  logic                        out_free;

  // burst sector, kept in a register beside the split pointers
  jg_sector_t                  burst_sector_q;
  logic       [      JobW-1:0] split_next;
  logic       [           1:0] sector_idx_next;
  logic                        split_fire;
  logic                        split_chan;

  assign gather_ready_o = (count_q != CountW'(NumJobs));
  assign accept         = gather_valid_i && gather_ready_o;

  // burst splitter, one burst per sector
  logic   [BeatCountW-1:0] split_beats;
  logic   [BeatCountW-1:0] split_first;
  logic   [BeatCountW-1:0] split_left;
  logic                    split_last;
  logic                    split_valid;
  burst_t                  split_burst;

  assign split_beats = job_q[split_q].beats;
  assign split_first = {1'b0, sector_idx_q, 2'b00};
  assign split_left = split_beats - split_first;
  assign split_last = (split_left <= BeatCountW'(4));
  assign split_valid = (unsplit_q != '0);
  assign split_chan = sector_chan(Cfg.DramChannels, burst_sector_q);
  assign split_burst = '{
          sector: burst_sector_q,
          beats_m1: split_last ? 2'(split_left - 1'b1) : 2'd3,
          job: split_q,
          first: 4'(split_first)
      };

  if (NumChan == 1) begin : g_one
    // one channel: the splitter offers its burst directly
    assign burst_valid_o[0]    = split_valid;
    assign burst_sector_o[0]   = split_burst.sector;
    assign burst_beats_m1_o[0] = split_burst.beats_m1;
    assign burst_job_o[0]      = split_burst.job;
    assign burst_first_o[0]    = split_burst.first;
    assign split_fire          = burst_issue_i[0];

    logic unused_bits;
    assign unused_bits = split_chan;
  end else begin : g_multi
    // each burst is steered into the queue of its sector's channel
    logic   [NumChan-1:0] bq_ready;
    burst_t               bq_head  [NumChan];

    assign split_fire = split_valid && bq_ready[split_chan];

    for (genvar c = 0; c < NumChan; c++) begin : g_bq
      logic [1:0] unused_bq_count;

      jg_fifo #(
          .T(burst_t),
          .Depth(2)
      ) u_bq (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .push_valid_i(split_fire && (split_chan == 1'(c))),
          .push_ready_o(bq_ready[c]),
          .push_data_i(split_burst),
          .pop_valid_o(burst_valid_o[c]),
          .pop_ready_i(burst_issue_i[c]),
          .pop_data_o(bq_head[c]),
          .count_o(unused_bq_count)
      );

      assign burst_sector_o[c]   = bq_head[c].sector;
      assign burst_beats_m1_o[c] = bq_head[c].beats_m1;
      assign burst_job_o[c]      = bq_head[c].job;
      assign burst_first_o[c]    = bq_head[c].first;

      logic unused_bits;
      assign unused_bits = ^unused_bq_count;
    end

`ifndef SYNTHESIS
    // a job whose bursts go to both channels
    logic prev_chan_q;

    always_ff @(posedge clk_i) begin
      if (split_fire) begin
        prev_chan_q <= split_chan;
      end
    end

    cp_gather_split_channels :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      split_fire && (sector_idx_q != '0) && (split_chan != prev_chan_q));
`endif
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_buf
    logic [BufCountW-1:0] buf_count;
    logic [BufCountW-1:0] unused_data_count;
    logic                 ready_q;

    jg_fifo #(
        .T(beat_t),
        .Depth(BufDepth)
    ) u_buf (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(beat_valid_i[c]),
        .push_ready_o(buf_push_ready[c]),
        .push_data_i('{job: beat_job_i[c], beat: beat_idx_i[c], err: beat_err_i[c]}),
        .pop_valid_o(buf_valid[c]),
        .pop_ready_i(buf_pop[c]),
        .pop_data_o(buf_head[c]),
        .count_o(buf_count)
    );

    jg_fifo #(
        .T(jg_data_t),
        .Depth(BufDepth)
    ) u_data (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(beat_valid_i[c]),
        .push_ready_o(data_push_ready[c]),
        .push_data_i(beat_data_i[c]),
        .pop_valid_o(data_valid[c]),
        .pop_ready_i(buf_pop[c]),
        .pop_data_o(data_head[c]),
        .count_o(unused_data_count)
    );

    // R is taken only while a slot is free next cycle. The ready is registered, so no path
    // runs from R to RREADY
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= (buf_count + BufCountW'(beat_valid_i[c] && buf_push_ready[c]) -
                    BufCountW'(buf_pop[c])) < BufCountW'(BufDepth);
      end
    end

    assign buf_ready_o[c] = ready_q;
    assign buf_pop[c]     = out_free && any_valid && (sel == 1'(c));

    logic unused_bits;
    assign unused_bits = ^unused_data_count;
  end

  // the beat buffers take turns at the single sub-block write port
  assign any_valid = |buf_valid;
  if (NumChan == 1) begin : g_sel_one
    assign sel       = 1'b0;
    assign pick_head = buf_head[0];
    assign pick_data = data_head[0];
  end else begin : g_sel_multi
    logic sel_last_q;

    assign sel = (buf_valid[0] && buf_valid[NumChan-1]) ? !sel_last_q : buf_valid[NumChan-1];
    assign pick_head = buf_head[sel];
    assign pick_data = data_head[sel];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_last_q <= 1'b0;
      end else if (any_valid && out_free) begin
        sel_last_q <= sel;
      end
    end
  end

  // sub-block write from a register, errored beats pass it without a write
  assign sba_gw_valid_o = out_write_q;
  assign sba_gw_o       = out_q;
  assign out_done       = out_valid_q && (!out_write_q || sba_gw_ready_i);
  assign out_free       = !out_valid_q || out_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_write_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= any_valid;
      out_write_q <= any_valid && !pick_head.err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_valid && out_free) begin
      out_job_q       <= pick_head.job;
      out_err_q       <= pick_head.err;
      out_q.addr.ptr  <= job_q[pick_head.job].ptr[pick_head.beat[3:1]];
      out_q.addr.half <= pick_head.beat[0];
      out_q.data      <= pick_data;
    end
  end

  // the oldest job retires once its last beat has passed the register, in this cycle or before
  assign head_dec  = out_done && (out_job_q == done_ptr_q);
  assign head_left = remaining_q[done_ptr_q] - BeatCountW'(head_dec);
  assign head_err  = err_q[done_ptr_q] || (head_dec && out_err_q);
  assign retire    = (count_q != '0) && (head_left == '0);

  // the sector of the next burst, taken from the incoming job when it lands in that slot
  assign split_next = (split_fire && split_last) ? split_q + 1'b1 : split_q;
  assign sector_idx_next = split_fire ? (split_last ? 2'd0 : sector_idx_q + 1'b1) : sector_idx_q;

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

      if (out_done) begin
        remaining_q[out_job_q] <= remaining_q[out_job_q] - 1'b1;
        err_q[out_job_q]       <= err_q[out_job_q] || out_err_q;
      end
      if (accept) begin
        alloc_q              <= alloc_q + 1'b1;
        remaining_q[alloc_q] <= gather_i.beats;
        err_q[alloc_q]       <= 1'b0;
      end
      count_q   <= count_q + CountW'(accept) - CountW'(retire);
      unsplit_q <= unsplit_q + CountW'(accept) - CountW'(split_fire && split_last);

      if (split_fire) begin
        if (split_last) begin
          sector_idx_q <= '0;
          split_q      <= split_q + 1'b1;
        end else begin
          sector_idx_q <= sector_idx_q + 1'b1;
        end
      end

      if (retire) begin
        done_ptr_q   <= done_ptr_q + 1'b1;
        done_valid_q <= 1'b1;
        done_q.tag   <= job_q[done_ptr_q].tag;
        done_q.err   <= head_err;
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
  // acceptance order of every slot, to check that jobs complete in that order
  logic [31:0] seq_q[NumJobs];
  logic [31:0] accept_seq_q;
  logic [31:0] retire_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_seq_q <= '0;
      retire_seq_q <= '0;
    end else begin
      if (accept) begin
        seq_q[alloc_q] <= accept_seq_q;
        accept_seq_q   <= accept_seq_q + 1;
      end
      if (retire) begin
        retire_seq_q <= retire_seq_q + 1;
      end
    end
  end

  a_beats_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_i |-> (gather_i.beats != '0) && (gather_i.beats <= BeatCountW'(16)));
  a_gather_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gather_valid_i && !gather_ready_o |=> gather_valid_i && $stable(
      gather_i
  ));
  for (genvar c = 0; c < NumChan; c++) begin : g_assert
    a_buf_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i[c] |-> buf_push_ready[c]);
    a_data_beside_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) buf_valid[c] == data_valid[c]);
    a_data_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i[c] |-> data_push_ready[c]);
    a_burst_chan :
    assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_o[c] |-> sector_chan(
        Cfg.DramChannels, burst_sector_o[c]
    ) == 1'(c));
  end
  a_done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire |-> seq_q[done_ptr_q] == retire_seq_q);
  a_retire_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire |-> !(out_valid_q && !out_done && (out_job_q == done_ptr_q)));
  a_sector_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    split_valid |-> burst_sector_q == job_q[split_q].sector[sector_idx_q]);
  a_gw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sba_gw_valid_o && !sba_gw_ready_i |=> sba_gw_valid_o && $stable(
      sba_gw_o
  ));

  // cover points
  cp_gather_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire && head_err);
  cp_gather_beat_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_done && out_err_q);
  // a younger job's last beat passes while an older job still waits for beats
  cp_gather_done_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_done && (remaining_q[out_job_q] == BeatCountW'(1)) && (out_job_q != done_ptr_q));
`endif

endmodule
