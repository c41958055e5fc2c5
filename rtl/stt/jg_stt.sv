module jg_stt
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type req_t = jg_stt_req_t,
    parameter type rsp_t = jg_stt_rsp_t,
    parameter type mreq_t = jg_mreq_t,
    parameter type mwdata_t = jg_mwdata_t,
    parameter type mrdata_t = jg_mrdata_t,
    parameter type mnt_t = jg_mnt_req_t
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  jg_regs_t     regs_i,
    // lookups and updates from the tag unit
    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  req_t         req_i,
    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output rsp_t         rsp_o,
    // DRAM client
    output logic         mreq_valid_o,
    input  logic         mreq_ready_i,
    output mreq_t        mreq_o,
    output logic         mw_valid_o,
    input  logic         mw_ready_i,
    output mwdata_t      mw_o,
    input  logic         mr_valid_i,
    output logic         mr_ready_o,
    input  mrdata_t      mr_i,
    input  logic         mb_valid_i,
    input  logic         mb_err_i,
    // maintenance
    input  logic         mnt_valid_i,
    output logic         mnt_ready_o,
    input  mnt_t         mnt_i,
    output logic         mnt_done_o,
    // status
    output logic         busy_o,
    output jg_stat_evt_t stat_o,
    output logic         err_valid_o,
    output jg_err_t      err_o
);

  localparam int unsigned Sets = Cfg.SttSets;
  localparam int unsigned Ways = Cfg.SttWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned LineW = GranuleW - 2;
  localparam int unsigned TagW = LineW - SetW;
  localparam int unsigned EntryW = 128;
  localparam int unsigned EntriesPerLine = 4;
  localparam int unsigned NumMshr = Cfg.SttMissMax + 2;
  localparam int unsigned MshrW = $clog2(NumMshr);
  localparam int unsigned OrderDepth = 1 << MshrW;
  localparam int unsigned ParkDepth = 16;
  localparam int unsigned ParkW = $clog2(ParkDepth);
  localparam int unsigned RspDepth = 8;
  localparam int unsigned ReqQDepth = 8;
  localparam int unsigned MwDepth = 4;
  localparam int unsigned FillDepth = 2;
  localparam int unsigned RspCountW = $clog2(RspDepth + 1);
  localparam int unsigned ReqQCountW = $clog2(ReqQDepth + 1);
  localparam int unsigned MwCountW = $clog2(MwDepth + 1);
  localparam int unsigned FillCountW = $clog2(FillDepth + 1);
  localparam int unsigned WrOutW = 6;
  // ops in stages 0 to 2 that may still take a resource each
  localparam int unsigned InFlight = 3;

  typedef logic [LineW-1:0] line_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [MshrW-1:0] mshr_t;

  typedef struct packed {
    logic                      valid;
    tag_t                      tag;
    logic [EntriesPerLine-1:0] dirty;
  } way_t;

  typedef way_t [Ways-1:0] row_t;

  typedef enum logic [2:0] {
    OpRead,
    OpWrite,
    OpInstall,
    OpFlush,
    OpDrop,
    OpZero
  } op_kind_e;

  typedef struct packed {
    op_kind_e             kind;
    logic                 replay;
    logic                 failed;
    mshr_t                mshr;
    logic [SttReqIdW-1:0] id;
    jg_granule_t          granule;
    jg_stt_entry_t        entry;
  } op_t;

  typedef struct packed {
    logic                 write;
    logic [SttReqIdW-1:0] id;
    logic [1:0]           idx;
    jg_stt_entry_t        entry;
  } park_t;

  typedef enum logic [1:0] {
    OutNone,
    OutRsp,
    OutLine,
    OutZero
  } out_kind_e;

  typedef struct packed {
    out_kind_e            kind;
    logic [SttReqIdW-1:0] id;
    jg_granule_t          granule;
    logic                 err;
  } out_t;

  typedef enum logic [2:0] {
    MntIdle,
    MntFlushWait,
    MntFlushScan,
    MntDropWait,
    MntDropScan,
    MntZeroIssue,
    MntDrain,
    MntDone
  } mnt_state_e;

  function automatic logic [DramAddrW-1:0] line_addr(logic [4:0] base, line_t line);
    return {base, line, 6'h00};
  endfunction

  // pipeline registers
  logic       s0_valid;
  op_t        s0_op;
  logic       s1_valid_q;
  op_t        s1_op_q;
  logic       s2_valid_q;
  op_t        s2_op_q;
  logic       s3_valid_q;
  out_t       s3_out_q;
  logic [1:0] s3_idx_q;
  logic       s4_valid_q;
  out_t       s4_out_q;
  logic [1:0] s4_idx_q;

  // tag array, read in stage 0 and written in stage 2
  row_t       tag_rdata;
  logic       tag_we;
  set_t       tag_waddr;
  row_t       tag_wdata;
  logic       fwd1_valid_q;
  set_t       fwd1_set_q;
  row_t       fwd1_row_q;
  logic       fwd2_valid_q;
  set_t       fwd2_set_q;
  row_t       fwd2_row_q;

  jg_ram_1r1w #(
      .Depth(Sets),
      .Width($bits(row_t))
  ) u_tags (
      .clk_i(clk_i),
      .re_i(s0_valid && (s0_op.kind != OpDrop)),
      .raddr_i(s0_op.granule[SetW+1:2]),
      .rdata_o(tag_rdata),
      .we_i(tag_we),
      .waddr_i(tag_waddr),
      .wdata_i(tag_wdata)
  );

  // entry arrays, one per entry of a line so an update needs no read
  logic          [EntriesPerLine-1:0] data_req;
  logic                               data_we;
  logic          [     SetW+WayW-1:0] data_addr;
  jg_stt_entry_t                      data_wdata[EntriesPerLine];
  jg_stt_entry_t                      data_rdata[EntriesPerLine];

  for (genvar e = 0; e < EntriesPerLine; e++) begin : g_entry
    jg_ram_1rw #(
        .Depth(Sets * Ways),
        .Width(EntryW)
    ) u_data (
        .clk_i(clk_i),
        .req_i(data_req[e]),
        .we_i(data_we),
        .addr_i(data_addr),
        .wdata_i(data_wdata[e]),
        .rdata_o(data_rdata[e])
    );
  end

  // queues
  logic                               mq_push;
  mreq_t                              mq_data;
  logic                               mq_push_ready;
  logic    [          ReqQCountW-1:0] mq_count;
  logic                               order_push_ready;
  logic                               order_valid;
  mshr_t                              order_head;
  logic    [$clog2(OrderDepth+1)-1:0] unused_order_count;
  logic                               fill_valid;
  mrdata_t                            fill_head;
  logic                               fill_pop;
  logic    [          FillCountW-1:0] fill_count;
  logic                               mw_push;
  mwdata_t                            mw_data;
  logic                               mw_push_ready;
  logic    [            MwCountW-1:0] mw_count;
  logic                               rsp_push;
  rsp_t                               rsp_data;
  logic                               rsp_push_ready;
  logic    [           RspCountW-1:0] rsp_count;

  // miss tracking
  line_t                              s2_line;
  set_t                               s2_set;
  tag_t                               s2_tag;
  logic                               mshr_match;
  mshr_t                              mshr_match_idx;
  logic                               mshr_alloc;
  mshr_t                              mshr_alloc_idx;
  logic    [                 MshrW:0] mshr_free;
  logic                               park;
  mshr_t                              park_idx;
  park_t                              park_data;
  logic    [                 ParkW:0] park_free;
  logic                               replay_valid;
  mshr_t                              replay_idx;
  park_t                              replay_data;
  logic                               replay_failed;
  logic                               replay_pop;
  logic                               replay_done;
  logic                               fill_done;
  logic                               fill_failed;
  logic    [                WayW-1:0] fill_way;
  line_t                              install_line;
  line_t                              replay_line;
  logic    [                Ways-1:0] pin_ways;
  logic    [             NumMshr-1:0] mshr_active;

  assign s2_line = s2_op_q.granule[GranuleW-1:2];
  assign s2_set  = s2_line[SetW-1:0];
  assign s2_tag  = s2_line[LineW-1:SetW];

  jg_stt_mshr #(
      .NumMshr(NumMshr),
      .ParkDepth(ParkDepth),
      .LineW(LineW),
      .SetW(SetW),
      .Ways(Ways),
      .park_t(park_t)
  ) u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_line_i(s2_line),
      .match_o(mshr_match),
      .match_idx_o(mshr_match_idx),
      .alloc_i(mshr_alloc),
      .alloc_line_i(s2_line),
      .alloc_idx_o(mshr_alloc_idx),
      .free_count_o(mshr_free),
      .park_i(park),
      .park_idx_i(park_idx),
      .park_data_i(park_data),
      .park_free_o(park_free),
      .replay_valid_o(replay_valid),
      .replay_idx_o(replay_idx),
      .replay_data_o(replay_data),
      .replay_failed_o(replay_failed),
      .replay_line_o(replay_line),
      .replay_pop_i(replay_pop),
      .replay_done_i(replay_done),
      .replay_done_idx_i(s2_op_q.mshr),
      .fill_i(fill_done),
      .fill_idx_i(s2_op_q.mshr),
      .fill_failed_i(fill_failed),
      .fill_way_i(fill_way),
      .install_idx_i(order_head),
      .install_line_o(install_line),
      .pin_set_i(s2_set),
      .pin_ways_o(pin_ways),
      .active_o(mshr_active)
  );

  // DRAM request queue keeps line reads and writes in program order
  jg_fifo #(
      .T(mreq_t),
      .Depth(ReqQDepth)
  ) u_mq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mq_push),
      .push_ready_o(mq_push_ready),
      .push_data_i(mq_data),
      .pop_valid_o(mreq_valid_o),
      .pop_ready_i(mreq_ready_i),
      .pop_data_o(mreq_o),
      .count_o(mq_count)
  );

  // fills return in request order, so the MSHR of each is queued beside the reads
  jg_fifo #(
      .T(mshr_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mshr_alloc),
      .push_ready_o(order_push_ready),
      .push_data_i(mshr_alloc_idx),
      .pop_valid_o(order_valid),
      .pop_ready_i(fill_pop),
      .pop_data_o(order_head),
      .count_o(unused_order_count)
  );

  jg_fifo #(
      .T(mrdata_t),
      .Depth(FillDepth)
  ) u_fill (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mr_valid_i),
      .push_ready_o(mr_ready_o),
      .push_data_i(mr_i),
      .pop_valid_o(fill_valid),
      .pop_ready_i(fill_pop),
      .pop_data_o(fill_head),
      .count_o(fill_count)
  );

  jg_fifo #(
      .T(mwdata_t),
      .Depth(MwDepth)
  ) u_mw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(mw_push),
      .push_ready_o(mw_push_ready),
      .push_data_i(mw_data),
      .pop_valid_o(mw_valid_o),
      .pop_ready_i(mw_ready_i),
      .pop_data_o(mw_o),
      .count_o(mw_count)
  );

  jg_fifo #(
      .T(rsp_t),
      .Depth(RspDepth)
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rsp_push),
      .push_ready_o(rsp_push_ready),
      .push_data_i(rsp_data),
      .pop_valid_o(rsp_valid_o),
      .pop_ready_i(rsp_ready_i),
      .pop_data_o(rsp_o),
      .count_o(rsp_count)
  );

  // credits
  logic [RspCountW:0] rsp_reserved_q;
  logic [ MwCountW:0] wdata_pending_q;
  logic [ WrOutW-1:0] writes_queued_q;
  logic [ WrOutW-1:0] writes_out_q;
  logic               mq_room;
  logic               mw_room;
  logic               rsp_room;
  logic               rsp_release;

  assign mq_room  = (mq_count + ReqQCountW'(InFlight)) <= ReqQCountW'(ReqQDepth);
  assign mw_room  = (wdata_pending_q + (MwCountW + 1)'(InFlight)) <= (MwCountW + 1)'(MwDepth);
  assign rsp_room = (rsp_reserved_q < (RspCountW + 1)'(RspDepth));

  // maintenance
  mnt_state_e                mnt_state_q;
  set_t                      scan_set_q;
  logic                      scan_busy_q;
  logic                      scan_last;
  logic                      scan_advance;
  logic        [NumMshr-1:0] flush_wait_q;
  logic        [        1:0] flush_settle_q;
  logic        [NumMshr-1:0] alloc_mask;
  jg_granule_t               zero_granule_q;
  logic                      hold_requests;
  logic                      writes_idle;

  assign scan_last     = (scan_set_q == set_t'(Sets - 1));
  assign hold_requests = (mnt_state_q == MntDropWait) || (mnt_state_q == MntDropScan);
  assign writes_idle   = (writes_queued_q == '0) && (writes_out_q == '0) && (wdata_pending_q == '0);

  // stage 0: pick one op, and leave the slot after an install empty for its data write
  logic bubble_q;
  logic install_busy_q;
  logic pick_install;
  logic pick_replay;
  logic pick_scan;
  logic pick_zero;
  logic pick_req;
  logic req_is_read;

  assign req_is_read = (req_i.op == SttRead);

  always_comb begin
    pick_install = 1'b0;
    pick_replay  = 1'b0;
    pick_scan    = 1'b0;
    pick_zero    = 1'b0;
    pick_req     = 1'b0;
    if (!bubble_q) begin
      if (fill_valid && order_valid && !install_busy_q && mq_room && mw_room) begin
        pick_install = 1'b1;
      end else if (replay_valid && (replay_data.write || rsp_room)) begin
        pick_replay = 1'b1;
      end else if ((mnt_state_q == MntFlushScan) && !scan_busy_q && mq_room && mw_room) begin
        pick_scan = 1'b1;
      end else if (mnt_state_q == MntDropScan) begin
        pick_scan = 1'b1;
      end else if ((mnt_state_q == MntZeroIssue) && mq_room && mw_room) begin
        pick_zero = 1'b1;
      end else if (!hold_requests && mq_room &&
                   (mshr_free >= (MshrW + 1)'(InFlight)) &&
                   (park_free >= (ParkW + 1)'(InFlight)) &&
                   (rsp_room || !req_is_read)) begin
        pick_req = 1'b1;
      end
    end
  end

  assign req_ready_o = pick_req;
  assign replay_pop = pick_replay;
  assign s0_valid    = pick_install || pick_replay || pick_scan || pick_zero || (pick_req && req_valid_i);

  always_comb begin
    s0_op         = '0;
    s0_op.kind    = req_is_read ? OpRead : OpWrite;
    s0_op.id      = req_i.id;
    s0_op.granule = req_i.granule;
    s0_op.entry   = req_i.entry;
    if (pick_install) begin
      s0_op.kind    = OpInstall;
      s0_op.mshr    = order_head;
      s0_op.granule = {install_line, 2'b00};
    end else if (pick_replay) begin
      s0_op.kind    = replay_data.write ? OpWrite : OpRead;
      s0_op.replay  = 1'b1;
      s0_op.failed  = replay_failed;
      s0_op.mshr    = replay_idx;
      s0_op.id      = replay_data.id;
      s0_op.granule = {replay_line, replay_data.idx};
      s0_op.entry   = replay_data.entry;
    end else if (pick_scan) begin
      s0_op.kind    = (mnt_state_q == MntDropScan) ? OpDrop : OpFlush;
      s0_op.granule = jg_granule_t'({scan_set_q, 2'b00});
    end else if (pick_zero) begin
      s0_op.kind    = OpZero;
      s0_op.granule = zero_granule_q;
    end
  end

  // stages 1 and 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_op_q <= s0_op;
    s2_op_q <= s1_op_q;
  end

  // stage 2: tag compare with the two writes the RAM read could not see
  row_t            s2_row;
  logic [Ways-1:0] hit_vec;
  logic            hit;
  logic [WayW-1:0] hit_way;
  logic [     1:0] s2_idx;
  logic [Ways-1:0] dirty_vec;
  logic [WayW-1:0] dirty_way;
  logic            dirty_more;
  logic [Ways-1:0] install_cand;
  logic [WayW-1:0] install_way;
  logic            install_found;
  logic [WayW-1:0] victim_ptr_q;

  assign s2_idx = s2_op_q.granule[1:0];

  always_comb begin
    s2_row = tag_rdata;
    if (fwd2_valid_q && (fwd2_set_q == s2_set)) begin
      s2_row = fwd2_row_q;
    end
    if (fwd1_valid_q && (fwd1_set_q == s2_set)) begin
      s2_row = fwd1_row_q;
    end
  end

  always_comb begin
    hit_vec   = '0;
    hit_way   = '0;
    dirty_vec = '0;
    dirty_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      hit_vec[w]   = s2_row[w].valid && (s2_row[w].tag == s2_tag);
      dirty_vec[w] = s2_row[w].valid && (s2_row[w].dirty != '0);
      if (hit_vec[w]) begin
        hit_way = WayW'(w);
      end
      if (dirty_vec[w]) begin
        dirty_way = WayW'(w);
      end
    end
    hit        = |hit_vec;
    dirty_more = (dirty_vec & ~(Ways'(1) << dirty_way)) != '0;
  end

  // victim: a free way first, else round robin, never a way with requests still to replay
  always_comb begin
    logic [Ways-1:0] free_cand;
    install_cand  = ~pin_ways;
    install_found = (install_cand != '0);
    install_way   = '0;
    free_cand     = '0;
    for (int w = 0; w < Ways; w++) begin
      free_cand[w] = install_cand[w] && !s2_row[w].valid;
    end
    if (free_cand != '0) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (free_cand[w]) begin
          install_way = WayW'(w);
        end
      end
    end else begin
      for (int k = Ways - 1; k >= 0; k--) begin
        if (install_cand[victim_ptr_q+WayW'(k)]) begin
          install_way = victim_ptr_q + WayW'(k);
        end
      end
    end
  end

  // stage 2 actions
  logic                 install_write;
  logic [SetW+WayW-1:0] install_addr_q;
  logic                 install_wr_q;
  logic                 s3_next_valid;
  out_t                 s3_next;
  logic                 scan_done_s2;
  logic                 miss;
  logic                 install_err;

  always_comb begin
    tag_we = 1'b0;
    tag_waddr = s2_set;
    tag_wdata = s2_row;
    data_req = '0;
    data_we = 1'b0;
    data_addr = {s2_set, hit_way};
    mq_push = 1'b0;
    mq_data = '0;
    mshr_alloc = 1'b0;
    park = 1'b0;
    park_idx = mshr_match_idx;
    park_data = '{
        write: (s2_op_q.kind == OpWrite),
        id: s2_op_q.id,
        idx: s2_idx,
        entry: s2_op_q.entry
    };
    replay_done = 1'b0;
    fill_done = 1'b0;
    fill_failed = 1'b0;
    fill_way = install_way;
    install_write = 1'b0;
    install_err = 1'b0;
    rsp_release = 1'b0;
    miss = 1'b0;
    scan_done_s2 = 1'b0;
    s3_next_valid = 1'b0;
    s3_next = '{kind: OutNone, id: s2_op_q.id, granule: s2_op_q.granule, err: 1'b0};
    for (int e = 0; e < EntriesPerLine; e++) begin
      data_wdata[e] = s2_op_q.entry;
    end

    if (s2_valid_q) begin
      case (s2_op_q.kind)
        OpRead, OpWrite: begin
          if (s2_op_q.replay) begin
            replay_done = 1'b1;
          end
          if (s2_op_q.replay && s2_op_q.failed) begin
            // the line read failed: reads answer with an error, writes are lost
            if (s2_op_q.kind == OpRead) begin
              s3_next_valid = 1'b1;
              s3_next.kind  = OutRsp;
              s3_next.err   = 1'b1;
            end
          end else if (!s2_op_q.replay && mshr_match) begin
            park        = 1'b1;
            rsp_release = (s2_op_q.kind == OpRead);
          end else if (hit) begin
            data_req[s2_idx] = 1'b1;
            if (s2_op_q.kind == OpRead) begin
              s3_next_valid = 1'b1;
              s3_next.kind  = OutRsp;
            end else begin
              data_we = 1'b1;
              if (!s2_row[hit_way].dirty[s2_idx]) begin
                tag_we                           = 1'b1;
                tag_wdata[hit_way].dirty[s2_idx] = 1'b1;
              end
            end
          end else begin
            miss         = 1'b1;
            mshr_alloc   = 1'b1;
            park         = 1'b1;
            park_idx     = mshr_alloc_idx;
            rsp_release  = (s2_op_q.kind == OpRead);
            mq_push      = 1'b1;
            mq_data.we   = 1'b0;
            mq_data.addr = line_addr(regs_i.stt_base, s2_line);
          end
        end

        OpInstall: begin
          if (fill_head.err) begin
            fill_done   = 1'b1;
            fill_failed = 1'b1;
            install_err = 1'b1;
          end else if (install_found) begin
            fill_done              = 1'b1;
            install_write          = 1'b1;
            tag_we                 = 1'b1;
            tag_wdata[install_way] = '{valid: 1'b1, tag: s2_tag, dirty: '0};
            if (s2_row[install_way].valid && (s2_row[install_way].dirty != '0)) begin
              data_req      = '1;
              data_addr     = {s2_set, install_way};
              mq_push       = 1'b1;
              mq_data.we    = 1'b1;
              mq_data.addr  = line_addr(regs_i.stt_base, {s2_row[install_way].tag, s2_set});
              s3_next_valid = 1'b1;
              s3_next.kind  = OutLine;
            end
          end
        end

        OpFlush: begin
          scan_done_s2 = !dirty_more;
          if (dirty_vec != '0) begin
            data_req = '1;
            data_addr = {s2_set, dirty_way};
            tag_we = 1'b1;
            tag_wdata[dirty_way].dirty = '0;
            mq_push = 1'b1;
            mq_data.we = 1'b1;
            mq_data.addr = line_addr(regs_i.stt_base, {s2_row[dirty_way].tag, s2_set});
            s3_next_valid = 1'b1;
            s3_next.kind = OutLine;
          end
        end

        OpDrop: begin
          tag_we    = 1'b1;
          tag_wdata = '0;
        end

        OpZero: begin
          if (hit) begin
            tag_we             = 1'b1;
            tag_wdata[hit_way] = '0;
          end
          mq_push       = 1'b1;
          mq_data.we    = 1'b1;
          mq_data.addr  = line_addr(regs_i.stt_base, s2_line);
          s3_next_valid = 1'b1;
          s3_next.kind  = OutZero;
        end

        default: ;
      endcase
    end

    // stage 3: the installed line is written one cycle after the victim read
    if (install_wr_q) begin
      data_req  = '1;
      data_we   = 1'b1;
      data_addr = install_addr_q;
      for (int e = 0; e < EntriesPerLine; e++) begin
        data_wdata[e] = jg_stt_entry_t'(fill_head.data[EntryW*e+:EntryW]);
      end
    end
  end

  assign fill_pop = install_wr_q || (s2_valid_q && (s2_op_q.kind == OpInstall) && fill_head.err);

  // stages 3 and 4: read data returns and leaves as a response or a line write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q     <= 1'b0;
      s4_valid_q     <= 1'b0;
      install_wr_q   <= 1'b0;
      install_busy_q <= 1'b0;
      bubble_q       <= 1'b0;
      victim_ptr_q   <= '0;
      fwd1_valid_q   <= 1'b0;
      fwd2_valid_q   <= 1'b0;
    end else begin
      s3_valid_q   <= s3_next_valid;
      s4_valid_q   <= s3_valid_q;
      install_wr_q <= install_write;
      bubble_q     <= pick_install;
      if (pick_install) begin
        install_busy_q <= 1'b1;
      end else if (install_wr_q || (s2_valid_q && (s2_op_q.kind == OpInstall) && !install_write)) begin
        install_busy_q <= 1'b0;
      end
      if (install_write) begin
        victim_ptr_q <= victim_ptr_q + 1'b1;
      end
      fwd1_valid_q <= tag_we;
      fwd2_valid_q <= fwd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_out_q       <= s3_next;
    s3_idx_q       <= s2_idx;
    s4_out_q       <= s3_out_q;
    s4_idx_q       <= s3_idx_q;
    install_addr_q <= {s2_set, install_way};
    fwd1_set_q     <= tag_waddr;
    fwd1_row_q     <= tag_wdata;
    fwd2_set_q     <= fwd1_set_q;
    fwd2_row_q     <= fwd1_row_q;
  end

  always_comb begin
    rsp_push         = s4_valid_q && (s4_out_q.kind == OutRsp);
    rsp_data.id      = s4_out_q.id;
    rsp_data.granule = s4_out_q.granule;
    rsp_data.err     = s4_out_q.err;
    rsp_data.entry   = s4_out_q.err ? '0 : data_rdata[s4_idx_q];
    mw_push          = s4_valid_q && ((s4_out_q.kind == OutLine) || (s4_out_q.kind == OutZero));
    mw_data.last     = 1'b1;
    mw_data.data     = '0;
    if (s4_out_q.kind == OutLine) begin
      for (int e = 0; e < EntriesPerLine; e++) begin
        mw_data.data[EntryW*e+:EntryW] = data_rdata[e];
      end
    end
  end

  // credits and write accounting
  logic rd_issue;
  logic mq_write_sent;

  assign rd_issue = (pick_req && req_valid_i && req_is_read) || (pick_replay && !replay_data.write);
  assign mq_write_sent = mreq_valid_o && mreq_ready_i && mreq_o.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_reserved_q  <= '0;
      wdata_pending_q <= '0;
      writes_queued_q <= '0;
      writes_out_q    <= '0;
    end else begin
      rsp_reserved_q <= rsp_reserved_q + (RspCountW + 1)'(rd_issue) - (RspCountW + 1)'(rsp_release) -
                        (RspCountW + 1)'(rsp_valid_o && rsp_ready_i);
      wdata_pending_q <= wdata_pending_q + (MwCountW + 1)'(mq_push && mq_data.we) -
                         (MwCountW + 1)'(mw_valid_o && mw_ready_i);
      writes_queued_q <= writes_queued_q + WrOutW'(mq_push && mq_data.we) - WrOutW'(mq_write_sent);
      writes_out_q <= writes_out_q + WrOutW'(mq_write_sent) - WrOutW'(mb_valid_i);
    end
  end

  // maintenance sequencing
  assign mnt_ready_o  = (mnt_state_q == MntIdle);
  assign alloc_mask   = mshr_alloc ? NumMshr'(1) << mshr_alloc_idx : '0;
  assign scan_advance = s2_valid_q && (s2_op_q.kind == OpFlush) && scan_done_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnt_state_q    <= MntIdle;
      scan_set_q     <= '0;
      scan_busy_q    <= 1'b0;
      flush_wait_q   <= '0;
      flush_settle_q <= '0;
      zero_granule_q <= '0;
    end else begin
      if (pick_scan && (mnt_state_q == MntFlushScan)) begin
        scan_busy_q <= 1'b1;
      end else if (s2_valid_q && (s2_op_q.kind == OpFlush)) begin
        scan_busy_q <= 1'b0;
      end

      case (mnt_state_q)
        MntIdle: begin
          if (mnt_valid_i) begin
            case (mnt_i.op)
              UnitFlush: begin
                flush_wait_q <= mshr_active | alloc_mask;
                flush_settle_q <= 2'd3;
                mnt_state_q <= MntFlushWait;
              end
              UnitDrop: mnt_state_q <= MntDropWait;
              UnitZero: begin
                zero_granule_q <= mnt_i.granule;
                mnt_state_q    <= MntZeroIssue;
              end
              default:  mnt_state_q <= MntDone;
            endcase
          end
        end
        // requests already in stages 0 to 2 may still miss, so their MSHRs join the wait set
        // until those stages have drained
        MntFlushWait: begin
          if (flush_settle_q != '0) begin
            flush_settle_q <= flush_settle_q - 1'b1;
            flush_wait_q   <= (flush_wait_q & mshr_active) | alloc_mask;
          end else begin
            flush_wait_q <= flush_wait_q & mshr_active;
            if ((flush_wait_q & mshr_active) == '0) begin
              scan_set_q  <= '0;
              mnt_state_q <= MntFlushScan;
            end
          end
        end
        MntFlushScan: begin
          if (scan_advance) begin
            if (s2_op_q.granule[SetW+1:2] == set_t'(Sets - 1)) begin
              mnt_state_q <= MntDrain;
            end else begin
              scan_set_q <= scan_set_q + 1'b1;
            end
          end
        end
        MntDropWait: begin
          if ((mshr_active == '0) && !s1_valid_q && !s2_valid_q && !fill_valid) begin
            scan_set_q  <= '0;
            mnt_state_q <= MntDropScan;
          end
        end
        MntDropScan: begin
          if (pick_scan) begin
            scan_set_q <= scan_set_q + 1'b1;
            if (scan_last) begin
              mnt_state_q <= MntDrain;
            end
          end
        end
        MntZeroIssue: begin
          if (pick_zero) begin
            mnt_state_q <= MntDrain;
          end
        end
        MntDrain: begin
          if (!s0_valid && !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q && writes_idle) begin
            mnt_state_q <= MntDone;
          end
        end
        MntDone: mnt_state_q <= MntIdle;
        default: mnt_state_q <= MntIdle;
      endcase
    end
  end

  assign mnt_done_o = (mnt_state_q == MntDone);

  // status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o       <= '0;
      stat_o      <= '0;
    end else begin
      err_valid_o     <= install_err;
      err_o.code      <= ErrSttRead;
      err_o.addr      <= (DramAddrW + 1)'(line_addr(regs_i.stt_base, s2_line));
      stat_o          <= '0;
      stat_o.stt_miss <= miss;
    end
  end

  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || install_wr_q ||
                  (mshr_active != '0) || mreq_valid_o || mw_valid_o || rsp_valid_o || fill_valid ||
                  (writes_out_q != '0) || (mnt_state_q != MntIdle);

  logic unused_bits;
  assign unused_bits = ^{mb_err_i, fill_count, mw_count, rsp_count, rsp_push_ready, mw_push_ready,
                         mq_push_ready, order_push_ready, fill_head.last, regs_i.enable,
                         regs_i.cg_force, regs_i.data_first, regs_i.data_last, regs_i.wm_low,
                         regs_i.wm_crit, regs_i.gen_period, regs_i.sba_low};

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> rsp_push_ready);
  a_mw_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mw_push |-> mw_push_ready);
  a_mq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mq_push |-> mq_push_ready);
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc |-> order_push_ready);
  a_replay_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s2_op_q.replay && !s2_op_q.failed |-> hit);
  a_one_way_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> $onehot0(hit_vec));
  a_miss_has_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc |-> mshr_free != '0);
  a_install_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_wr_q |-> !s2_valid_q);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mb_valid_i |-> writes_out_q != '0);
  a_fill_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mr_valid_i |-> mr_i.last);
  a_zero_no_miss_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && (s2_op_q.kind == OpZero) |-> !mshr_match);
  a_rsp_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_reserved_q <= (RspCountW + 1)'(RspDepth));
`endif

endmodule
