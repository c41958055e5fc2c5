module jg_mem_scatter
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter int unsigned NumJobs = 2,
    parameter int unsigned BufDepth = 8,
    parameter type xfer_req_t = jg_xfer_req_t,
    parameter type xfer_rsp_t = jg_xfer_rsp_t,
    parameter type sba_addr_t = jg_sba_addr_t,
    localparam int unsigned NumChan = Cfg.DramChannels,
    localparam int unsigned JobW = (NumJobs > 1) ? $clog2(NumJobs) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // jobs
    input  logic                               scatter_valid_i,
    output logic                               scatter_ready_o,
    input  xfer_req_t                          scatter_i,
    output logic                               done_valid_o,
    output xfer_rsp_t                          done_o,
    // sub-block reads
    output logic                               sba_sr_valid_o,
    input  logic                               sba_sr_ready_i,
    output sba_addr_t                          sba_sr_addr_o,
    input  logic                               sba_sr_rsp_valid_i,
    input  jg_data_t                           sba_sr_rsp_data_i,
    // bursts to the write channels, offered once their beats are in the channel's buffer
    output logic       [NumChan-1:0]           burst_valid_o,
    input  logic       [NumChan-1:0]           burst_issue_i,
    output jg_sector_t                         burst_sector_o    [NumChan],
    output logic       [NumChan-1:0][     1:0] burst_beats_m1_o,
    output logic       [NumChan-1:0][JobW-1:0] burst_job_o,
    // write beats, one buffer per channel
    output logic       [NumChan-1:0]           wbeat_valid_o,
    input  logic       [NumChan-1:0]           wbeat_pop_i,
    output jg_data_t                           wbeat_data_o      [NumChan],
    // write responses of each channel
    input  logic       [NumChan-1:0]           bresp_valid_i,
    input  logic       [NumChan-1:0]           bresp_err_i,
    input  logic       [NumChan-1:0][JobW-1:0] bresp_job_i,
    output logic                               busy_o
);

  localparam int unsigned CountW = $clog2(NumJobs + 1);
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);
  localparam int unsigned TagDepth = BufDepth * NumChan;

  typedef struct packed {
    jg_sector_t      sector;
    logic [1:0]      beats_m1;
    logic [JobW-1:0] job;
  } burst_t;

  xfer_req_t                                        job_q          [NumJobs];
  logic      [SectorsPerGranule-1:0]                job_chan_q     [NumJobs];
  logic      [                  2:0]                bursts_q       [NumJobs];
  logic      [          NumJobs-1:0]                err_q;
  logic      [             JobW-1:0]                alloc_q;
  logic      [             JobW-1:0]                read_job_q;
  logic      [             JobW-1:0]                split_q;
  logic      [             JobW-1:0]                done_ptr_q;
  logic      [           CountW-1:0]                count_q;
  logic      [           CountW-1:0]                unread_q;
  logic      [           CountW-1:0]                unsplit_q;
  logic      [       BeatCountW-1:0]                read_beat_q;
  logic      [                  1:0]                sector_idx_q;
  logic                                             accept;
  logic                                             retire;
  logic      [          NumJobs-1:0]                b_hit          [NumChan];
  logic      [                  2:0]                b_dec          [NumJobs];
  logic      [          NumJobs-1:0]                b_err;
  logic      [                  2:0]                head_left;
  logic                                             head_err;

  logic      [          NumChan-1:0]                buf_push_ready;
  logic      [          NumChan-1:0]                buf_push;
  logic      [          NumChan-1:0][BufCountW-1:0] buf_count;
  logic      [          NumChan-1:0][BufCountW-1:0] inflight_q;
  logic      [          NumChan-1:0][BufCountW-1:0] reserved_q;

  assign scatter_ready_o = (count_q != CountW'(NumJobs));
  assign accept          = scatter_valid_i && scatter_ready_o;

  // sub-block reads, only as many as the beat buffer of the beat's channel can take, sent
  // from a register. The channel of every sector is kept beside the job
  logic                      sr_fire;
  logic                      sr_want;
  logic                      read_last;
  logic                      read_chan;
  logic                      rsp_chan;
  logic      [BufCountW-1:0] read_count;
  logic      [BufCountW-1:0] read_inflight;
  logic      [BufCountW-1:0] split_count;
  logic      [BufCountW-1:0] split_reserved;
  logic                      sr_valid_q;
  sba_addr_t                 sr_addr_q;

  assign read_last = (read_beat_q == job_q[read_job_q].beats - 1'b1);
  assign read_chan = job_chan_q[read_job_q][read_beat_q[3:2]];
  assign sr_want   = (unread_q != '0) &&
                     ({1'b0, read_count} + {1'b0, read_inflight} < (BufCountW + 1)'(BufDepth));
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

  if (NumChan == 1) begin : g_tag_one
    assign rsp_chan      = 1'b0;
    assign read_count    = buf_count[0];
    assign read_inflight = inflight_q[0];
  end else begin : g_tag_multi
    assign read_count    = buf_count[read_chan];
    assign read_inflight = inflight_q[read_chan];

    // the sub-block array answers in order, so the channel of each read waits in a queue
    logic                          unused_tag_ready;
    logic                          unused_tag_valid;
    logic [$clog2(TagDepth+1)-1:0] unused_tag_count;

    jg_fifo #(
        .T(logic),
        .Depth(TagDepth)
    ) u_tag (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(sr_fire),
        .push_ready_o(unused_tag_ready),
        .push_data_i(read_chan),
        .pop_valid_o(unused_tag_valid),
        .pop_ready_i(sba_sr_rsp_valid_i),
        .pop_data_o(rsp_chan),
        .count_o(unused_tag_count)
    );

    logic unused_bits;
    assign unused_bits = ^{unused_tag_ready, unused_tag_valid, unused_tag_count};

`ifndef SYNTHESIS
    a_tag_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sr_fire |-> unused_tag_ready);
    a_tag_rsp :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sba_sr_rsp_valid_i |-> unused_tag_valid);
`endif
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_buf
    assign buf_push[c] = sba_sr_rsp_valid_i && (rsp_chan == 1'(c));

    jg_fifo #(
        .T(jg_data_t),
        .Depth(BufDepth)
    ) u_buf (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(buf_push[c]),
        .push_ready_o(buf_push_ready[c]),
        .push_data_i(sba_sr_rsp_data_i),
        .pop_valid_o(wbeat_valid_o[c]),
        .pop_ready_i(wbeat_pop_i[c]),
        .pop_data_o(wbeat_data_o[c]),
        .count_o(buf_count[c])
    );
  end

  // burst splitter
  jg_sector_t                  burst_sector_q;
  logic       [      JobW-1:0] split_next;
  logic       [           1:0] sector_idx_next;

  logic       [BeatCountW-1:0] split_first;
  logic       [BeatCountW-1:0] split_left;
  logic                        split_last;
  logic       [ BufCountW-1:0] split_beats;
  logic                        split_chan;
  logic                        split_valid;
  logic                        split_fire;
  burst_t                      split_burst;

  assign split_first = {1'b0, sector_idx_q, 2'b00};
  assign split_left = job_q[split_q].beats - split_first;
  assign split_last = (split_left <= BeatCountW'(4));
  assign split_chan = sector_chan(Cfg.DramChannels, burst_sector_q);
  assign split_burst = '{
          sector: burst_sector_q,
          beats_m1: split_last ? 2'(split_left - 1'b1) : 2'd3,
          job: split_q
      };
  assign split_beats = BufCountW'(split_burst.beats_m1) + 1'b1;
  assign split_valid = (unsplit_q != '0) && (split_count >= split_reserved + split_beats);

  if (NumChan == 1) begin : g_one
    // one channel: the splitter offers its burst directly
    assign burst_valid_o[0]    = split_valid;
    assign burst_sector_o[0]   = split_burst.sector;
    assign burst_beats_m1_o[0] = split_burst.beats_m1;
    assign burst_job_o[0]      = split_burst.job;
    assign split_fire          = burst_issue_i[0];
    assign split_count         = buf_count[0];
    assign split_reserved      = reserved_q[0];
  end else begin : g_multi
    // each burst is steered into the queue of its sector's channel once its beats are buffered
    logic   [NumChan-1:0] bq_ready;
    burst_t               bq_head  [NumChan];

    assign split_fire     = split_valid && bq_ready[split_chan];
    assign split_count    = buf_count[split_chan];
    assign split_reserved = reserved_q[split_chan];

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

      logic unused_bits;
      assign unused_bits = ^unused_bq_count;
    end
  end

  // the sector of the next burst, taken from the incoming job when it lands in that slot
  assign split_next = (split_fire && split_last) ? split_q + 1'b1 : split_q;
  assign sector_idx_next = split_fire ? (split_last ? 2'd0 : sector_idx_q + 1'b1) : sector_idx_q;

  always_ff @(posedge clk_i) begin
    if (accept && alloc_q == split_next) begin
      burst_sector_q <= scatter_i.sector[sector_idx_next];
    end else begin
      burst_sector_q <= job_q[split_next].sector[sector_idx_next];
    end
  end

  // write responses of both channels count down their jobs; the oldest job retires once all
  // its responses are in, in this cycle or before
  always_comb begin
    for (int c = 0; c < NumChan; c++) begin
      for (int j = 0; j < NumJobs; j++) begin
        b_hit[c][j] = bresp_valid_i[c] && (bresp_job_i[c] == JobW'(j));
      end
    end
    for (int j = 0; j < NumJobs; j++) begin
      b_dec[j] = '0;
      b_err[j] = 1'b0;
      for (int c = 0; c < NumChan; c++) begin
        b_dec[j] = b_dec[j] + 3'(b_hit[c][j]);
        b_err[j] = b_err[j] || (b_hit[c][j] && bresp_err_i[c]);
      end
    end
  end

  assign head_left = bursts_q[done_ptr_q] - b_dec[done_ptr_q];
  assign head_err = err_q[done_ptr_q] || b_err[done_ptr_q];

  assign retire = (count_q != '0) && (head_left == '0);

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

      for (int j = 0; j < NumJobs; j++) begin
        if (b_dec[j] != '0) begin
          bursts_q[j] <= bursts_q[j] - b_dec[j];
          err_q[j]    <= err_q[j] || b_err[j];
        end
      end
      if (accept) begin
        alloc_q           <= alloc_q + 1'b1;
        bursts_q[alloc_q] <= 3'((scatter_i.beats + BeatCountW'(3)) >> 2);
        err_q[alloc_q]    <= 1'b0;
      end
      count_q   <= count_q + CountW'(accept) - CountW'(retire);
      unread_q  <= unread_q + CountW'(accept) - CountW'(sr_fire && read_last);
      unsplit_q <= unsplit_q + CountW'(accept) - CountW'(split_fire && split_last);

      if (sr_fire) begin
        if (read_last) begin
          read_beat_q <= '0;
          read_job_q  <= read_job_q + 1'b1;
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
      end
      for (int c = 0; c < NumChan; c++) begin
        if ((sr_fire && (read_chan == 1'(c))) || buf_push[c]) begin
          inflight_q[c] <= inflight_q[c] + BufCountW'(sr_fire && (read_chan == 1'(c))) -
                           BufCountW'(buf_push[c]);
        end
        if ((split_fire && (split_chan == 1'(c))) || wbeat_pop_i[c]) begin
          reserved_q[c] <= reserved_q[c] +
                           ((split_fire && (split_chan == 1'(c))) ? split_beats : '0) -
                           BufCountW'(wbeat_pop_i[c]);
        end
      end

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
        done_valid_o <= 1'b1;
        done_o.tag   <= job_q[done_ptr_q].tag;
        done_o.err   <= head_err;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      job_q[alloc_q] <= scatter_i;
      for (int k = 0; k < SectorsPerGranule; k++) begin
        job_chan_q[alloc_q][k] <= sector_chan(Cfg.DramChannels, scatter_i.sector[k]);
      end
    end
  end

  assign busy_o = (count_q != '0) || done_valid_o;

`ifndef SYNTHESIS
  // acceptance order of every slot, to check that jobs complete in that order
  logic [31:0] seq_q        [NumJobs];
  logic [31:0] accept_seq_q;
  logic [31:0] retire_seq_q;
  logic        held;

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

  always_comb begin
    held = 1'b0;
    for (int c = 0; c < NumChan; c++) begin
      held |= bresp_valid_i[c] && (bresp_job_i[c] != done_ptr_q) &&
              (bursts_q[bresp_job_i[c]] == 3'd1);
    end
  end

  a_beats_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scatter_valid_i |-> (scatter_i.beats != '0) && (scatter_i.beats <= BeatCountW'(16)));
  a_scatter_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scatter_valid_i && !scatter_ready_o |=> scatter_valid_i && $stable(
      scatter_i
  ));
  for (genvar c = 0; c < NumChan; c++) begin : g_assert
    a_buf_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) buf_push[c] |-> buf_push_ready[c]);
    a_pop_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wbeat_pop_i[c] |-> wbeat_valid_o[c]);
    a_burst_chan :
    assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_o[c] |-> sector_chan(
        Cfg.DramChannels, burst_sector_o[c]
    ) == 1'(c));
    a_bresp_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bresp_valid_i[c] |-> bursts_q[bresp_job_i[c]] != '0);
  end
  a_done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire |-> seq_q[done_ptr_q] == retire_seq_q);
  a_sector_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (unsplit_q != '0) |-> burst_sector_q == job_q[split_q].sector[sector_idx_q]);
  a_sr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sba_sr_valid_o && !sba_sr_ready_i |=> sba_sr_valid_o && $stable(
      sba_sr_addr_o
  ));

  // a younger job's last response arrives while an older job still waits for one
  cp_scatter_done_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held);
`endif

endmodule
