module tb;
  import jg_pkg::*;

  localparam jg_cfg_t Cfg = JgCfgFull;
  localparam int unsigned Lines = LinesPerGranule;
  localparam int unsigned GranuleBits = 8 * GranuleBytes;
  localparam int unsigned HitLatencyMax = 8;
  // a stored line to the response of the read waiting on it: store, forward, response queue, and
  // one cycle for a bank taken by a read
  localparam int unsigned ForwardLatencyMax = 5;

  typedef logic [GranuleBits-1:0] granule_data_t;

  logic                         clk;
  logic                         rst_n;

  // dut ports
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  jg_rd_req_t                   rd_req;
  logic                         rd_rsp_valid;
  logic                         rd_rsp_ready;
  jg_rd_rsp_t                   rd_rsp;
  logic [Cfg.RdOutstanding-1:0] rd_head;
  logic                         wr_req_valid;
  logic                         wr_req_ready;
  jg_wr_req_t                   wr_req;
  logic                         wr_rsp_valid;
  jg_wr_rsp_t                   wr_rsp;
  logic                         fill_req_valid;
  logic                         fill_req_ready;
  jg_fill_req_t                 fill_req;
  logic                         fill_rsp_valid;
  logic                         fill_rsp_ready;
  jg_fill_rsp_t                 fill_rsp;
  logic                         line_valid;
  logic                         line_ready;
  jg_line_wr_t                  line;
  logic         [Cfg.NumDcmp-1:0] accept_valid;
  jg_gbuf_idx_t [Cfg.NumDcmp-1:0] accept_entry;
  logic                         wb_valid;
  logic                         wb_ready;
  jg_wb_job_t                   wb_job;
  logic                         enc_rd_valid;
  logic                         enc_rd_ready;
  jg_gbuf_rd_req_t              enc_rd;
  logic                         enc_rsp_valid;
  jg_gbuf_rd_rsp_t              enc_rsp;
  logic                         ins_done_valid;
  jg_ins_done_t                 ins_done;
  logic                         claim_valid;
  logic                         claim_ready;
  logic                         claim_rel;
  logic                         claim_stop;
  logic                         mnt_valid;
  logic                         mnt_ready;
  jg_mnt_req_t                  mnt;
  logic                         mnt_done;
  logic                         wr_held;
  logic            [GbufIdxW:0] dirty_count;
  logic                         busy;
  jg_stat_evt_t                 stat;
  logic                         err_valid;
  jg_err_t                      err;

  jg_gbuf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i(rd_req),
      .rd_rsp_valid_o(rd_rsp_valid),
      .rd_rsp_ready_i(rd_rsp_ready),
      .rd_rsp_o(rd_rsp),
      .rd_head_i(rd_head),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i(wr_req),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_o(wr_rsp),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_ready_i(fill_req_ready),
      .fill_req_o(fill_req),
      .fill_rsp_valid_i(fill_rsp_valid),
      .fill_rsp_ready_o(fill_rsp_ready),
      .fill_rsp_i(fill_rsp),
      .line_valid_i(line_valid),
      .line_ready_o(line_ready),
      .line_i(line),
      .accept_valid_i(accept_valid),
      .accept_entry_i(accept_entry),
      .wb_valid_o(wb_valid),
      .wb_ready_i(wb_ready),
      .wb_o(wb_job),
      .enc_rd_valid_i(enc_rd_valid),
      .enc_rd_ready_o(enc_rd_ready),
      .enc_rd_i(enc_rd),
      .enc_rsp_valid_o(enc_rsp_valid),
      .enc_rsp_o(enc_rsp),
      .ins_done_valid_i(ins_done_valid),
      .ins_done_i(ins_done),
      .claim_valid_o(claim_valid),
      .claim_ready_i(claim_ready),
      .claim_stop_i(claim_stop),
      .claim_rel_o(claim_rel),
      .mnt_valid_i(mnt_valid),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt),
      .mnt_done_o(mnt_done),
      .wr_held_o(wr_held),
      .dirty_count_o(dirty_count),
      .busy_o(busy),
      .stat_o(stat),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // test control
  string  test_name;
  int     errors;
  longint cycle;
  longint test_start;
  longint watchdog_limit;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    errors++;
    $error("FAIL %s %s", test_name, reason);
  endtask

  // event trace of one granule, for debugging
  jg_granule_t trace_g;
  bit          trace_on;
  int          trace_addr;
  initial trace_on = $value$plusargs("trace_g=%h", trace_g);
  initial if (!$value$plusargs("trace_addr=%d", trace_addr)) trace_addr = -1;

  task automatic trace(jg_granule_t g, string what);
    if (trace_on && g == trace_g) $display("%0d trace %0h: %s", cycle, g, what);
  endtask

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (dut.alloc_fire && dut.alloc_granule == trace_g)
        trace(trace_g, $sformatf("dut alloc entry %0d held %0b", dut.victim_idx, dut.held_alloc));
      if (dut.u_fill.fs_valid_q && dut.granule_q[dut.fs_entry_q] == trace_g && dut.u_fill.fs_done)
        trace(trace_g, $sformatf(
              "dut fill line %0d entry %0d skip %0b",
              dut.fs_line_q,
              dut.fs_entry_q,
              dut.u_fill.fs_skip_q
              ));
      if (dut.cm_store && dut.granule_q[dut.cm_entry] == trace_g)
        trace(trace_g, $sformatf("dut host store line %0d entry %0d", dut.cm_line, dut.cm_entry));
      for (int e = 0; e < 32; e++)
      if (dut.drop_mask[e] && dut.granule_q[e] == trace_g)
        trace(trace_g, $sformatf("dut drop %0d", e));
      for (int p = 0; p < 4; p++)
      if (dut.port_gnt[p] && dut.port_addr[p] == 9'(trace_addr))
        trace(trace_g, $sformatf(
              "dut port %0d %s addr %0d data %h",
              p,
              dut.port_we[p] ? "write" : "read",
              trace_addr,
              dut.port_wdata[p][15:0]
              ));
      if (dut.rd_done && dut.u_read.rd_q.granule == trace_g)
        trace(trace_g, $sformatf(
              "dut read park entry %0d ready %0b hit %0b",
              dut.rd_park_entry,
              dut.u_read.rd_park_ready,
              dut.rd_hit
              ));
    end
  end

  // knobs, in percent
  int rd_rsp_ready_pct;
  int fill_req_ready_pct;
  int wr_issue_pct;
  int wb_ready_pct;
  int claim_ready_pct;
  int fill_delay_max;
  int fail_prefix_max;
  int accept_hold;
  int ins_delay_max;
  bit claim_block;
  int claim_limit;
  int claim_refusals;
  bit wb_block;
  bit ins_block;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // reference memory and the backing store behind the buffer
  granule_data_t ref_mem     [jg_granule_t];
  granule_data_t store       [jg_granule_t];
  bit            store_poison[jg_granule_t];
  bit            store_fail  [jg_granule_t];

  function automatic granule_data_t read_store(jg_granule_t g);
    return store.exists(g) ? store[g] : '0;
  endfunction

  function automatic granule_data_t read_ref(jg_granule_t g);
    return ref_mem.exists(g) ? ref_mem[g] : '0;
  endfunction

  // 0 zero, 1 trivial, 2 other, from the stored format rules
  function automatic int classify(granule_data_t d);
    logic [7:0] b;
    if (d == '0) return 0;
    b = d[7:0];
    for (int i = 1; i < 1019; i++) begin
      if (d[8*i+:8] != b) return 2;
    end
    return 1;
  endfunction

  function automatic granule_data_t expand(jg_triv_t t);
    granule_data_t d;
    for (int i = 0; i < 1019; i++) d[8*i+:8] = t.fill;
    for (int i = 0; i < 5; i++) d[8*(1019+i)+:8] = t.tail[8*i+:8];
    return d;
  endfunction

  function automatic granule_data_t random_granule(int kind);
    granule_data_t d;
    jg_triv_t t;
    case (kind)
      0: d = '0;
      1: begin
        t.fill = 8'($urandom_range(1, 255));
        t.tail = {$urandom, 8'($urandom)};
        if ($urandom_range(1)) t.tail = {5{t.fill}};
        d = expand(t);
      end
      default: begin
        for (int i = 0; i < GranuleBits / 32; i++) d[32*i+:32] = $urandom;
      end
    endcase
    return d;
  endfunction

  function automatic jg_data_t random_line(int kind);
    jg_data_t d;
    case (kind)
      0: d = '0;
      1: d = {LineBytes{8'($urandom)}};
      default: for (int i = 0; i < DataW / 32; i++) d[32*i+:32] = $urandom;
    endcase
    return d;
  endfunction

  // host tracker model
  typedef struct {
    bit           is_wr;
    jg_granule_t  g;
    jg_line_idx_t l;
    jg_strb_t     strb;
    jg_data_t     data;
    jg_data_t     expect_data;
    bit           expect_err;
    bit           check_data;
    int           state;
    int           slot;
    int           dep_wr;
    int           dep_rd[$];
    longint       issue_cycle;
    longint       accept_cycle;
    longint       rsp_cycle;
  } op_t;

  op_t     ops             [int];
  int      op_next;
  int      op_done_count;
  int      pend_rd         [           $];
  int      pend_wr         [           $];
  int      last_wr         [int];
  int      reads_since_wr  [int]          [$];
  int      rd_slot_op      [int];
  int      wr_slot_op      [int];
  int      rd_free         [           $];
  int      wr_free         [           $];
  longint  hit_latency_min;
  longint  hit_latency_max;
  bit      measure_latency;
  int      err_events;
  jg_err_t last_err;
  int      hit_events;
  int      wr_ack_count    [jg_granule_t];

  function automatic int line_key(jg_granule_t g, jg_line_idx_t l);
    return int'({g[26:0], l});
  endfunction

  // push one host operation in program order; the reference is updated here
  function automatic int push_op(bit is_wr, jg_granule_t g, jg_line_idx_t l, jg_strb_t strb,
                                 jg_data_t data, bit expect_err = 0, bit check_data = 1);
    op_t op;
    int key;
    granule_data_t cur;
    key = line_key(g, l);
    op.is_wr = is_wr;
    op.g = g;
    op.l = l;
    op.strb = strb;
    op.data = data;
    op.expect_err = expect_err;
    op.check_data = check_data;
    op.state = 0;
    op.slot = -1;
    op.dep_wr = last_wr.exists(key) ? last_wr[key] : -1;
    op.dep_rd = {};
    cur = read_ref(g);
    if (is_wr) begin
      if (reads_since_wr.exists(key)) begin
        op.dep_rd = reads_since_wr[key];
        reads_since_wr[key] = {};
      end
      last_wr[key] = op_next;
      if (!expect_err) begin
        for (int i = 0; i < StrbW; i++) begin
          if (strb[i]) cur[512*l+8*i+:8] = data[8*i+:8];
        end
        ref_mem[g] = cur;
      end
      pend_wr.push_back(op_next);
    end else begin
      op.expect_data = expect_err ? '0 : cur[512*l+:512];
      reads_since_wr[key].push_back(op_next);
      pend_rd.push_back(op_next);
    end
    ops[op_next] = op;
    op_next++;
    return op_next - 1;
  endfunction

  function automatic bit op_done(int id);
    return (id < 0) || !ops.exists(id) || (ops[id].state == 2);
  endfunction

  function automatic bit wr_deps_done(int id);
    foreach (ops[id].dep_rd[i]) begin
      if (!op_done(ops[id].dep_rd[i])) return 0;
    end
    return 1;
  endfunction

  // read issue: the oldest few pending reads whose older same-line write has answered
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        rd_req_valid <= 1'b0;
        ops[rd_slot_op[int'(rd_req.slot)]].accept_cycle = cycle;
      end
      if (!rd_req_valid || rd_req_ready) begin
        int pick;
        pick = -1;
        for (int i = 0; i < pend_rd.size() && i < 8; i++) begin
          if (op_done(ops[pend_rd[i]].dep_wr)) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0 && rd_free.size() > 0 && $urandom_range(99) < 85) begin
          int id;
          int slot;
          id = pend_rd[pick];
          pend_rd.delete(pick);
          slot = rd_free.pop_front();
          ops[id].state = 1;
          ops[id].slot = slot;
          ops[id].issue_cycle = cycle;
          rd_slot_op[slot] = id;
          trace(ops[id].g, $sformatf("read %0d issued l%0d slot %0d", id, ops[id].l, slot));
          rd_req_valid <= 1'b1;
          rd_req.slot <= RdSlotW'(slot);
          rd_req.granule <= ops[id].g;
          rd_req.line <= ops[id].l;
        end
      end
    end
  end

  // write issue in program order
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_valid <= 1'b0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        wr_req_valid <= 1'b0;
      end
      if ((!wr_req_valid || wr_req_ready) && pend_wr.size() > 0 && wr_free.size() > 0 &&
          $urandom_range(
              99
          ) < wr_issue_pct) begin
        int id;
        id = pend_wr[0];
        if (wr_deps_done(id)) begin
          int slot;
          void'(pend_wr.pop_front());
          slot = wr_free.pop_front();
          ops[id].state = 1;
          ops[id].slot = slot;
          ops[id].issue_cycle = cycle;
          wr_slot_op[slot] = id;
          trace(ops[id].g, $sformatf("write %0d issued l%0d strb %h", id, ops[id].l, ops[id].strb));
          wr_req_valid <= 1'b1;
          wr_req.slot <= WrSlotW'(slot);
          wr_req.granule <= ops[id].g;
          wr_req.line <= ops[id].l;
          wr_req.strb <= ops[id].strb;
          wr_req.data <= ops[id].data;
        end
      end
    end
  end

  // The host model keeps all reads on one ID, so the oldest open read is next in its order and
  // is marked once issued. A test may set the marks itself instead.
  bit                           head_force;
  logic [Cfg.RdOutstanding-1:0] head_forced;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_head <= '0;
    end else if (head_force) begin
      rd_head <= head_forced;
    end else begin
      int                           oldest;
      logic [Cfg.RdOutstanding-1:0] marks;
      oldest = (pend_rd.size() > 0) ? pend_rd[0] : -1;
      foreach (rd_slot_op[slot]) begin
        if (oldest < 0 || rd_slot_op[slot] < oldest) oldest = rd_slot_op[slot];
      end
      marks = '0;
      if (oldest >= 0 && ops[oldest].state == 1) marks[ops[oldest].slot] = 1'b1;
      rd_head <= marks;
    end
  end

  // read and write responses
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_rsp_valid && rd_rsp_ready) begin
        int slot;
        int id;
        slot = int'(rd_rsp.slot);
        if (!rd_slot_op.exists(slot)) begin
          fail($sformatf("read response for idle slot %0d", slot));
        end else begin
          id = rd_slot_op[slot];
          trace(ops[id].g, $sformatf(
                "read %0d answered %h err %0b ok %0b store %0b",
                id,
                rd_rsp.data[15:0],
                rd_rsp.err,
                rd_rsp.data == ops[id].expect_data,
                rd_rsp.data == read_store(
                    ops[id].g
                ) [512*ops[id].l+:512]
                ));
          rd_slot_op.delete(slot);
          rd_free.push_back(slot);
          if (rd_rsp.err != ops[id].expect_err) begin
            fail($sformatf(
                 "read g%0h l%0d err %0b expected %0b",
                 ops[id].g,
                 ops[id].l,
                 rd_rsp.err,
                 ops[id].expect_err
                 ));
          end else if (ops[id].check_data && rd_rsp.data != ops[id].expect_data) begin
            fail($sformatf("read g%0h l%0d data mismatch", ops[id].g, ops[id].l));
          end
          if (measure_latency) begin
            longint lat;
            lat = cycle - ops[id].accept_cycle;
            if (lat < hit_latency_min) hit_latency_min = lat;
            if (lat > hit_latency_max) hit_latency_max = lat;
          end
          ops[id].state = 2;
          ops[id].rsp_cycle = cycle;
          op_done_count++;
        end
      end
      if (wr_rsp_valid) begin
        int slot;
        int id;
        slot = int'(wr_rsp.slot);
        if (!wr_slot_op.exists(slot)) begin
          fail($sformatf("write response for idle slot %0d", slot));
        end else begin
          id = wr_slot_op[slot];
          trace(ops[id].g, $sformatf("write %0d answered err %0b", id, wr_rsp.err));
          wr_slot_op.delete(slot);
          wr_free.push_back(slot);
          if (wr_rsp.err != ops[id].expect_err) begin
            fail($sformatf(
                 "write g%0h l%0d err %0b expected %0b",
                 ops[id].g,
                 ops[id].l,
                 wr_rsp.err,
                 ops[id].expect_err
                 ));
          end
          if (!op_done(ops[id].dep_wr)) begin
            fail($sformatf(
                 "write g%0h l%0d answered before an older write to its line", ops[id].g, ops[id].l
                 ));
          end
          ops[id].state = 2;
          op_done_count++;
          wr_ack_count[ops[id].g] = wr_ack_count.exists(ops[id].g) ? wr_ack_count[ops[id].g] + 1 :
              1;
        end
      end
      if (err_valid) begin
        err_events++;
        last_err = err;
      end
      if (stat.gbuf_hit) hit_events++;
    end
  end

  always @(posedge clk) begin
    rd_rsp_ready <= rst_n && chance(rd_rsp_ready_pct);
  end

  // tag and decoder model: fills answered from the backing store
  typedef struct {
    jg_gbuf_idx_t  entry;
    jg_granule_t   g;
    int            delay;
    int            next_line;
    int            bad_lines;
    granule_data_t data;
    int            kind;
    longint        last_line_cycle;
    int            accept_at;
    bit            accepted;
    longint        accept_cycle;
  } fill_t;

  // A decoder accepts a valid block at some point of its lines, before its response, and never
  // a failing one. With accept_hold set, the accept and a failure wait that many cycles after
  // the last line, and a response waits as long again after the accept.
  fill_t fills[$];
  longint block_accept_cycle[jg_granule_t];
  longint line_taken_cycle[int];

  // A test may script the decoders instead. The steps run in order, at most one per cycle: a
  // line of a fill (0 to 15, each fill's lines in order), the accept of a fill, or an idle cycle.
  // A step waits until its fill has been requested.
  localparam int StepAccept = -1;
  localparam int StepIdle = -2;

  typedef struct {
    jg_granule_t g;
    int          step;
  } script_step_t;

  bit           scripted;
  script_step_t script[$];
  bit    fill_open[jg_granule_t];
  bit    insert_open[jg_granule_t];
  int    fill_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_req_ready <= 1'b0;
      fill_rsp_valid <= 1'b0;
      line_valid     <= 1'b0;
      accept_valid   <= '0;
      fills.delete();
      fill_open.delete();
    end else begin
      if (fill_req_valid && fill_req_ready) begin
        fill_t f;
        f.entry = fill_req.entry;
        f.g = fill_req.granule;
        f.delay = $urandom_range(fill_delay_max);
        f.next_line = 0;
        f.last_line_cycle = 0;
        f.accept_at = (accept_hold > 0) ? Lines : $urandom_range(Lines);
        f.accepted = 0;
        f.accept_cycle = 0;
        f.data = read_store(f.g);
        if (store_fail.exists(f.g) && store_fail[f.g]) begin
          f.kind = 3;
          f.bad_lines = (accept_hold > 0) ? fail_prefix_max : $urandom_range(fail_prefix_max);
        end else if (store_poison.exists(f.g) && store_poison[f.g]) begin
          f.kind = 3;
          f.bad_lines = 0;
        end else begin
          f.kind = classify(f.data);
          f.bad_lines = 0;
        end
        if (fill_open.exists(f.g)) fail($sformatf("two fills of granule %0h", f.g));
        if (insert_open.exists(f.g)) fail($sformatf("fill of granule %0h during its insert", f.g));
        fill_open[f.g] = 1;
        trace(f.g, $sformatf("fill entry %0d kind %0d", f.entry, f.kind));
        fill_count++;
        fills.push_back(f);
      end
      fill_req_ready <= chance(fill_req_ready_pct);

      if (line_valid && line_ready) begin
        line_valid <= 1'b0;
        foreach (fills[i]) begin
          if (fills[i].entry == line.entry) begin
            line_taken_cycle[line_key(fills[i].g, line.line)] = cycle;
          end
        end
      end
      if (fill_rsp_valid && fill_rsp_ready) begin
        fill_rsp_valid <= 1'b0;
      end
      foreach (fills[i]) begin
        if (fills[i].delay > 0) fills[i].delay--;
      end
      accept_valid <= '0;
      begin
        int k;
        k = 0;
        foreach (fills[i]) begin
          if (!scripted && k < Cfg.NumDcmp && fills[i].kind == 2 && !fills[i].accepted &&
              fills[i].delay == 0 && fills[i].next_line >= fills[i].accept_at &&
              (accept_hold == 0 || cycle - fills[i].last_line_cycle >= accept_hold) &&
              chance(70)) begin
            accept_valid[k] <= 1'b1;
            accept_entry[k] <= fills[i].entry;
            fills[i].accepted = 1;
            fills[i].accept_cycle = cycle;
            block_accept_cycle[fills[i].g] = cycle;
            trace(fills[i].g, $sformatf("tb accept entry %0d", fills[i].entry));
            k++;
          end
        end
      end
      // decoded lines of several fills interleave, as from several decoders
      if (scripted && script.size() > 0) begin
        int i;
        i = -1;
        foreach (fills[k]) if (fills[k].g == script[0].g) i = k;
        if (script[0].step == StepIdle) begin
          void'(script.pop_front());
        end else if (i >= 0 && script[0].step == StepAccept) begin
          accept_valid[0] <= 1'b1;
          accept_entry[0] <= fills[i].entry;
          fills[i].accepted = 1;
          fills[i].accept_cycle = cycle;
          block_accept_cycle[fills[i].g] = cycle;
          void'(script.pop_front());
        end else if (i >= 0 && (!line_valid || line_ready)) begin
          line_valid <= 1'b1;
          line.entry <= fills[i].entry;
          line.line  <= jg_line_idx_t'(script[0].step);
          line.data  <= fills[i].data[512*script[0].step+:512];
          fills[i].next_line = script[0].step + 1;
          fills[i].last_line_cycle = cycle;
          void'(script.pop_front());
        end
      end else if (!scripted && (!line_valid || line_ready)) begin
        int cand[$];
        cand = {};
        foreach (fills[i]) begin
          if (fills[i].delay == 0 && ((fills[i].kind == 2 && fills[i].next_line < Lines) ||
              (fills[i].kind == 3 && fills[i].next_line < fills[i].bad_lines))) begin
            cand.push_back(i);
          end
        end
        if (cand.size() > 0 && chance(80)) begin
          int i;
          i = cand[$urandom_range(cand.size()-1)];
          line_valid <= 1'b1;
          line.entry <= fills[i].entry;
          line.line  <= jg_line_idx_t'(fills[i].next_line);
          line.data  <= fills[i].data[512*fills[i].next_line+:512];
          trace(fills[i].g, $sformatf(
                "tb line %0d entry %0d data %h",
                fills[i].next_line,
                fills[i].entry,
                fills[i].data[512*fills[i].next_line+:16]
                ));
          fills[i].next_line++;
          fills[i].last_line_cycle = cycle;
        end
      end
      if (!fill_rsp_valid || fill_rsp_ready) begin
        int pick;
        pick = -1;
        foreach (fills[i]) begin
          if (pick < 0 && fills[i].delay == 0 && fills[i].last_line_cycle != cycle &&
              !(line_valid && line.entry == fills[i].entry) &&
              ((fills[i].kind < 2) ||
               (fills[i].kind == 2 && fills[i].next_line == Lines && fills[i].accepted &&
                cycle - fills[i].accept_cycle >= accept_hold) ||
               (fills[i].kind == 3 && fills[i].next_line == fills[i].bad_lines &&
                cycle - fills[i].last_line_cycle >= accept_hold))) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          fill_rsp_valid <= 1'b1;
          fill_rsp.entry <= fills[pick].entry;
          fill_rsp.triv.fill <= fills[pick].data[7:0];
          fill_rsp.triv.tail <= fills[pick].data[GranuleBits-1-:40];
          case (fills[pick].kind)
            0: fill_rsp.kind <= FillZero;
            1: fill_rsp.kind <= FillTrivial;
            2: fill_rsp.kind <= FillDecoded;
            default: fill_rsp.kind <= FillError;
          endcase
          fill_open.delete(fills[pick].g);
          fills.delete(pick);
        end
      end
    end
  end

  // encoder and insert model
  typedef struct {
    jg_wb_job_t    job;
    granule_data_t data;
    int            lines_asked;
    int            lines_got;
    int            delay;
    int            acked_at_fire;
  } wb_t;

  wb_t   engines[2];
  bit    engine_busy[2];
  wb_t   done_q[$];
  int    enc_eng_q[$];
  int    claims_held;
  int    jobs_by_kind[3];
  int    enc_rr;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_ready       <= 1'b0;
      enc_rd_valid   <= 1'b0;
      ins_done_valid <= 1'b0;
      engine_busy = '{0, 0};
      done_q.delete();
      enc_eng_q.delete();
    end else begin
      ins_done_valid <= 1'b0;
      if (claim_valid && claim_ready) claims_held++;
      if (claim_rel) claims_held--;
      if (wb_valid && wb_ready) begin
        wb_t w;
        claims_held--;
        if (!wb_job.claim) fail("write-back job without its claim");
        if (insert_open.exists(wb_job.granule))
          fail("second write-back before the insert was done");
        insert_open[wb_job.granule] = 1;
        trace(wb_job.granule, $sformatf(
              "write-back entry %0d kind %s", wb_job.entry, wb_job.kind.name()));
        jobs_by_kind[wb_job.kind]++;
        w.job = wb_job;
        w.lines_asked = 0;
        w.lines_got = 0;
        w.delay = $urandom_range(ins_delay_max);
        w.acked_at_fire = wr_ack_count.exists(wb_job.granule) ? wr_ack_count[wb_job.granule] : 0;
        case (wb_job.kind)
          WbZero: begin
            w.data = '0;
            done_q.push_back(w);
          end
          WbTrivial: begin
            w.data = expand(wb_job.triv);
            if (classify(w.data) != 1) fail("trivial job whose payload is not trivial");
            done_q.push_back(w);
          end
          default: begin
            if (engine_busy[0] && engine_busy[1]) fail("compress job with both engines busy");
            if (!engine_busy[0]) begin
              engines[0] = w;
              engine_busy[0] = 1;
            end else begin
              engines[1] = w;
              engine_busy[1] = 1;
            end
          end
        endcase
      end
      wb_ready <= !wb_block && chance(
          wb_ready_pct
      ) && !(engine_busy[0] && engine_busy[1]) && !(wb_valid && wb_ready);

      // line reads, answered in order
      if (enc_rd_valid && enc_rd_ready) begin
        enc_rd_valid <= 1'b0;
        enc_eng_q.push_back(int'(enc_rd.eng));
      end
      if (enc_rsp_valid) begin
        int e;
        if (enc_eng_q.size() == 0) begin
          fail("encoder response with no request");
        end else begin
          e = enc_eng_q.pop_front();
          if (int'(enc_rsp.eng) != e) fail("encoder response out of order");
          engines[e].data[512*engines[e].lines_got+:512] = enc_rsp.data;
          engines[e].lines_got++;
          if (engines[e].lines_got == Lines) begin
            // with no host write to the granule since the job, the data must not be zero or trivial
            if ((wr_ack_count.exists(
                    engines[e].job.granule
                ) ? wr_ack_count[engines[e].job.granule] : 0) == engines[e].acked_at_fire &&
                    !engines[e].job.poison && classify(
                    engines[e].data
                ) != 2) begin
              fail($sformatf(
                   "zero or trivial granule %0h sent for compression", engines[e].job.granule));
            end
            done_q.push_back(engines[e]);
            engine_busy[e] = 0;
          end
        end
      end
      if (!enc_rd_valid || enc_rd_ready) begin
        int e;
        e = enc_rr;
        enc_rr = 1 - enc_rr;
        if (engine_busy[e] && engines[e].lines_asked < Lines && chance(40)) begin
          enc_rd_valid <= 1'b1;
          enc_rd.entry <= engines[e].job.entry;
          enc_rd.line  <= jg_line_idx_t'(engines[e].lines_asked);
          enc_rd.eng   <= CmpEngIdW'(e);
          engines[e].lines_asked++;
        end
      end

      // inserts finish in any order
      foreach (done_q[i]) begin
        if (done_q[i].delay > 0) done_q[i].delay--;
      end
      if (!ins_block) begin
        foreach (done_q[i]) begin
          if (done_q[i].delay == 0) begin
            trace(done_q[i].job.granule, "insert done");
            store[done_q[i].job.granule] = done_q[i].data;
            store_poison[done_q[i].job.granule] = done_q[i].job.poison;
            insert_open.delete(done_q[i].job.granule);
            ins_done_valid   <= 1'b1;
            ins_done.entry   <= done_q[i].job.entry;
            ins_done.granule <= done_q[i].job.granule;
            done_q.delete(i);
            break;
          end
        end
      end
    end
  end

  // sector manager model: claims granted at random, or refused while blocked. With
  // claim_refusals set, every grant is followed by that many refusals and the ready is high
  // otherwise. With claim_limit set, a claim is granted only when it fits under the limit.
  int claim_quiet;

  always @(posedge clk) begin
    if (claim_valid && claim_ready) begin
      claim_quiet <= claim_refusals;
    end else if (claim_quiet > 0) begin
      claim_quiet <= claim_quiet - 1;
    end
    if (claim_refusals > 0) begin
      claim_ready <= rst_n && !claim_block && !(claim_valid && claim_ready) && claim_quiet <= 1 &&
          (claim_limit == 0 || claims_held < claim_limit);
    end else begin
      claim_ready <= rst_n && !claim_block && chance(claim_ready_pct) &&
          (claim_limit == 0 || claims_held < claim_limit);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dirty_count > (GbufIdxW + 1)'(Cfg.DirtyMax)) begin
      fail("more than DIRTY_MAX dirty entries");
    end
  end

  task automatic dump_state();
    $display("open ops %0d, pending reads %0d writes %0d, fills %0d, inserts %0d",
             op_next - op_done_count, pend_rd.size(), pend_wr.size(), fills.size(), done_q.size());
    $display("valid %h dirty %h fill_want %h fill_run %h wb_want %h flight %h held %0b cm %0b",
             dut.valid_q, dut.dirty_q, dut.fill_want_q, dut.u_fill.fill_run_q, dut.wb_want_q,
             dut.flight_q, dut.u_write.held_valid_q, dut.cm_valid);
    foreach (fills[i])
      $display(
          "fill entry %0d g %0h kind %0d next %0d delay %0d",
          fills[i].entry,
          fills[i].g,
          fills[i].kind,
          fills[i].next_line,
          fills[i].delay
      );
    $display("fill_rsp v %0b r %0b line v %0b r %0b fs %0b exp %0b", fill_rsp_valid,
             fill_rsp_ready, line_valid, line_ready, dut.u_fill.fs_valid_q, dut.u_fill.exp_busy);
    $display("mnt state %s fire_wait %h ins_wait %h job idle %0b wb_ready %0b done_q %0d",
             dut.u_mnt.mnt_state_q.name(), dut.fire_wait_q, dut.ins_wait_q, dut.wb_idle, wb_ready,
             done_q.size());
  endtask

  // maintenance steps
  task automatic mnt_step(jg_unit_op_e op, jg_granule_t g = '0, int limit = 20000);
    longint start;
    @(posedge clk);
    mnt_valid <= 1'b1;
    mnt.op <= op;
    mnt.granule <= g;
    do @(posedge clk); while (!mnt_ready);
    mnt_valid <= 1'b0;
    start = cycle;
    while (!mnt_done) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        dump_state();
        fail($sformatf("maintenance step %s did not finish", op.name()));
        return;
      end
    end
  endtask

  // ZERO of one granule as the command runs it: buffer step, the tag side (the stored granule
  // becomes zero and loses its poison), buffer step again
  task automatic zero_granule(jg_granule_t g, int tag_cycles = 0, int limit = 20000);
    mnt_step(UnitZero, g, limit);
    repeat (tag_cycles) @(posedge clk);
    store[g] = '0;
    store_poison[g] = 0;
    mnt_step(UnitZero, g, limit);
    ref_mem[g] = '0;
  endtask

  task automatic wait_ops(int limit = 200000);
    longint start;
    start = cycle;
    while (op_done_count < op_next) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%0d host operations still open", op_next - op_done_count));
        return;
      end
    end
  endtask

  task automatic wait_idle(int limit = 50000);
    longint start;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("buffer did not go idle");
        return;
      end
    end while (busy || fills.size() > 0 || done_q.size() > 0 || engine_busy[0] || engine_busy[1]);
  endtask

  task automatic check_store(jg_granule_t lo, jg_granule_t hi);
    for (jg_granule_t g = lo; g <= hi; g++) begin
      if (read_store(g) != read_ref(g)) begin
        fail($sformatf("stored granule %0h differs from the reference", g));
      end
    end
  endtask

  task automatic check_claims();
    if (claims_held != int'(dirty_count)) begin
      fail($sformatf("claims held %0d, dirty entries %0d", claims_held, dirty_count));
    end
  endtask

  task automatic fill_range(jg_granule_t lo, jg_granule_t hi);
    for (jg_granule_t g = lo; g <= hi; g++) begin
      store[g] = random_granule($urandom_range(2));
      ref_mem[g] = store[g];
      store_poison[g] = 0;
      store_fail[g] = 0;
    end
  endtask

  function automatic jg_strb_t random_strb();
    jg_strb_t s;
    case ($urandom_range(
        3
    ))
      0, 1: s = '1;
      2: s = {$urandom, $urandom};
      default: s = jg_strb_t'(1) << $urandom_range(StrbW - 1);
    endcase
    return s;
  endfunction

  function automatic jg_data_t write_data(jg_granule_t g);
    int kind;
    kind = $urandom_range(9);
    return random_line(kind < 3 ? 0 : kind < 5 ? 1 : 2);
  endfunction

  task automatic begin_test(string name, longint limit);
    test_name = name;
    errors = 0;
    test_start = cycle;
    watchdog_limit = limit;
    rd_rsp_ready_pct = 90;
    fill_req_ready_pct = 80;
    wr_issue_pct = 85;
    wb_ready_pct = 60;
    claim_ready_pct = 70;
    fill_delay_max = 20;
    fail_prefix_max = 0;
    accept_hold = 0;
    ins_delay_max = 20;
    claim_block = 0;
    claim_limit = 0;
    claim_refusals = 0;
    claim_stop = 0;
    wb_block = 0;
    ins_block = 0;
    measure_latency = 0;
    scripted = 0;
  endtask

  int total_errors;

  task automatic end_test();
    if (errors == 0) $display("PASS %s", test_name);
    total_errors += errors;
  endtask

  // watchdog
  always @(posedge clk) begin
    if (watchdog_limit > 0 && cycle - test_start > watchdog_limit) begin
      dump_state();
      $error("FAIL %s watchdog after %0d cycles", test_name, watchdog_limit);
      $fatal(1);
    end
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    mnt_valid = 1'b0;
    claim_stop = 1'b0;
    repeat (5) @(posedge clk);
    rd_free = {};
    wr_free = {};
    for (int i = 0; i < Cfg.RdOutstanding; i++) rd_free.push_back(i);
    for (int i = 0; i < Cfg.WrOutstanding; i++) wr_free.push_back(i);
    rd_slot_op.delete();
    wr_slot_op.delete();
    claims_held = 0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic full_write(jg_granule_t g, jg_line_idx_t l, jg_data_t d);
    void'(push_op(1, g, l, '1, d));
  endtask

  task automatic read_line(jg_granule_t g, jg_line_idx_t l, bit expect_err = 0);
    void'(push_op(0, g, l, '0, '0, expect_err));
  endtask

  // tests
  task automatic t_hit_latency();
    begin_test("gbuf_hit_latency", 20000);
    rd_rsp_ready_pct = 100;
    fill_range(27'h100, 27'h101);
    full_write(27'h100, 4'd3, random_line(2));
    wait_ops();
    repeat (5) @(posedge clk);
    hit_latency_min = 1000;
    hit_latency_max = 0;
    measure_latency = 1;
    read_line(27'h100, 4'd3);
    wait_ops();
    repeat (5) @(posedge clk);
    read_line(27'h101, 4'd0);
    wait_ops();
    repeat (5) @(posedge clk);
    hit_latency_min = 1000;
    hit_latency_max = 0;
    for (int l = 0; l < Lines; l++) begin
      read_line(27'h101, jg_line_idx_t'(l));
      wait_ops();
      repeat (3) @(posedge clk);
    end
    measure_latency = 0;
    $display("hit latency, rd_req handshake to rd_rsp handshake: min %0d max %0d cycles",
             hit_latency_min, hit_latency_max);
    if (hit_latency_max > HitLatencyMax) begin
      fail($sformatf("hit latency %0d above %0d", hit_latency_max, HitLatencyMax));
    end
    wait_idle();
    end_test();
  endtask

  task automatic t_partial_granule();
    jg_granule_t g;
    begin_test("gbuf_partial_granule", 50000);
    g = 27'h200;
    fill_range(g, g);
    store[g]   = random_granule(2);
    ref_mem[g] = store[g];
    full_write(g, 4'd0, random_line(2));
    wait_ops();
    read_line(g, 4'd5);
    void'(push_op(1, g, 4'd9, 64'h00ff_0000_ffff_00f0, random_line(2)));
    read_line(g, 4'd9);
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(g, g);
    check_claims();
    // a write that covers all 16 lines needs no fill
    fill_count = 0;
    for (int l = 0; l < Lines; l++) full_write(27'h201, jg_line_idx_t'(l), random_line(1));
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    if (fill_count != 0) fail("fill started for a fully written granule");
    check_store(27'h201, 27'h201);
    end_test();
  endtask

  task automatic t_trivial_kinds();
    jg_data_t d;
    begin_test("gbuf_trivial_kinds", 80000);
    jobs_by_kind = '{0, 0, 0};
    fill_range(27'h300, 27'h304);
    // zero, trivial with a tail, trivial broken at byte 1018, mixed, and zero but for the tail
    for (int l = 0; l < Lines; l++) full_write(27'h300, jg_line_idx_t'(l), '0);
    for (int l = 0; l < Lines; l++) begin
      d = {LineBytes{8'h5a}};
      if (l == Lines - 1) d[DataW-1-:40] = 40'h01_02_03_04_05;
      full_write(27'h301, jg_line_idx_t'(l), d);
    end
    for (int l = 0; l < Lines; l++) begin
      d = {LineBytes{8'h5a}};
      if (l == Lines - 1) d[8*58+:8] = 8'h11;
      full_write(27'h302, jg_line_idx_t'(l), d);
    end
    for (int l = 0; l < Lines; l++) full_write(27'h303, jg_line_idx_t'(l), random_line(2));
    for (int l = 0; l < Lines; l++) begin
      d = '0;
      if (l == Lines - 1) d[DataW-8+:8] = 8'h80;
      full_write(27'h304, jg_line_idx_t'(l), d);
    end
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(27'h300, 27'h304);
    if (jobs_by_kind[WbZero] != 1 || jobs_by_kind[WbTrivial] != 2 || jobs_by_kind[WbCompress] != 2) begin
      fail($sformatf(
           "job kinds zero %0d trivial %0d compress %0d, expected 1 2 2",
           jobs_by_kind[WbZero],
           jobs_by_kind[WbTrivial],
           jobs_by_kind[WbCompress]
           ));
    end
    // drop everything and read it back through the expander and the line port
    mnt_step(UnitDrop);
    for (jg_granule_t g = 27'h300; g <= 27'h304; g++) begin
      for (int l = 0; l < Lines; l++) read_line(g, jg_line_idx_t'(l));
    end
    wait_ops();
    wait_idle();
    end_test();
  endtask

  task automatic t_random(string name, jg_granule_t base, int count, int granules, int seed_kind);
    begin_test(name, 2000000);
    fill_range(base, base + granules - 1);
    if (seed_kind == 1) begin
      claim_ready_pct = 30;
      wb_ready_pct = 20;
      rd_rsp_ready_pct = 50;
      fill_delay_max = 60;
      ins_delay_max = 80;
    end
    for (int n = 0; n < count; n++) begin
      jg_granule_t g;
      g = base + $urandom_range(granules - 1);
      while (op_next - op_done_count > 96) @(posedge clk);
      if ($urandom_range(99) < 50) begin
        void'(push_op(1, g, jg_line_idx_t'($urandom_range(15)), random_strb(), write_data(g)));
      end else begin
        read_line(g, jg_line_idx_t'($urandom_range(15)));
      end
      if ($urandom_range(999) == 0) mnt_step(UnitFlush);
      if (seed_kind == 1 && $urandom_range(499) == 0) begin
        claim_block = 1;
        repeat ($urandom_range(300)) @(posedge clk);
        claim_block = 0;
      end
      if ($urandom_range(3) == 0) @(posedge clk);
    end
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(base, base + granules - 1);
    check_claims();
    if (dirty_count != 0) fail("dirty entries left after the final flush");
    mnt_step(UnitDrop);
    for (int n = 0; n < 200; n++) begin
      read_line(base + $urandom_range(granules - 1), jg_line_idx_t'($urandom_range(15)));
    end
    wait_ops();
    wait_idle();
    $display(
        "%s: %0d operations, %0d fills, write-back jobs zero %0d trivial %0d compress %0d, hits %0d",
        name, count, fill_count, jobs_by_kind[WbZero], jobs_by_kind[WbTrivial],
        jobs_by_kind[WbCompress], hit_events);
    end_test();
  endtask

  task automatic t_dirty_max();
    jg_granule_t base;
    longint start;
    int count_before;
    begin_test("gbuf_dirty_max", 200000);
    base = 27'h2000;
    fill_range(base, base + 40);
    for (int i = 0; i < 32; i++) full_write(base + i, 4'd0, random_line(2));
    wait_ops();
    if (dirty_count > (GbufIdxW + 1)'(Cfg.DirtyMax)) fail("more than DIRTY_MAX dirty entries");
    wait_idle();
    wb_block = 1;
    count_before = fill_count;
    start = cycle;
    read_line(base + 40, 4'd2);
    while (fill_count == count_before && cycle - start < 100) @(posedge clk);
    if (fill_count == count_before) fail("read miss found no clean victim");
    else $display("read miss after 32 writes: fill requested after %0d cycles", cycle - start);
    wait_ops();
    wb_block = 0;
    mnt_step(UnitFlush);
    wait_idle();
    check_store(base, base + 40);
    check_claims();
    end_test();
  endtask

  task automatic t_fill_error();
    jg_granule_t g;
    int count_before;
    begin_test("gbuf_fill_error", 100000);
    fill_range(27'h3000, 27'h3004);
    // full write, then reads of another line: four fills fail and the entry is poisoned
    g = 27'h3000;
    store_fail[g] = 1;
    full_write(g, 4'd3, random_line(2));
    wait_ops();
    for (int n = 0; n < 4; n++) begin
      read_line(g, 4'd5, 1);
      wait_ops();
    end
    count_before = err_events;
    read_line(g, 4'd5, 1);
    wait_ops();
    repeat (5) @(posedge clk);
    if (err_events != count_before + 1) fail("no error event for a read of a poisoned entry");
    else if (last_err.code != ErrPoisonRead || last_err.addr != {g, 10'b0})
      fail("wrong error event");
    read_line(g, 4'd3);
    void'(push_op(1, g, 4'd7, 64'h1, random_line(2), 1));
    read_line(g, 4'd7, 1);
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    if (!store_poison[g]) fail("poisoned entry written back without poison");
    // a partial write waiting on a failed fill is answered with an error
    g = 27'h3001;
    store_fail[g] = 1;
    void'(push_op(1, g, 4'd2, 64'hf0, random_line(2), 1));
    read_line(g, 4'd1, 1);
    wait_ops();
    // a read of a failed granule with no writes
    g = 27'h3002;
    store_fail[g] = 1;
    read_line(g, 4'd0, 1);
    read_line(g, 4'd9, 1);
    wait_ops();
    // a malformed block can fail after some lines were decoded, and reads of those are refused
    fail_prefix_max = 4;
    for (int n = 0; n < 8; n++) begin
      g = 27'h3003 + n[0];
      store_fail[g] = 1;
      for (int l = 0; l < 6; l++) read_line(g, jg_line_idx_t'(l), 1);
      wait_ops();
    end
    fail_prefix_max = 0;
    wait_idle();
    check_claims();
    // all 16 lines written again make the granule good
    g = 27'h3000;
    store_fail[g] = 0;
    for (int l = 0; l < Lines; l++) full_write(g, jg_line_idx_t'(l), random_line(2));
    read_line(g, 4'd5);
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    if (store_poison[g]) fail("fully rewritten granule still poisoned");
    check_store(27'h3000, 27'h3000);
    end_test();
  endtask

  // A failed fill under a written line leaves the entry dirty and unpoisoned, and a read or the
  // write-back fills it again and keeps the line.
  task automatic t_fill_error_keeps_write();
    jg_granule_t g;
    int count_before;
    begin_test("gbuf_fill_error_keeps_write", 100000);
    g = 27'h3100;
    fill_range(g, g + 1);
    store[g]       = random_granule(2);
    ref_mem[g]     = store[g];
    store[g + 1]   = random_granule(2);
    ref_mem[g + 1] = store[g + 1];

    // refilled by a read
    full_write(g, 4'd0, random_line(2));
    wait_ops();
    store_fail[g] = 1;
    read_line(g, 4'd5, 1);
    wait_ops();
    store_fail[g] = 0;
    count_before = fill_count;
    read_line(g, 4'd5);
    read_line(g, 4'd0);
    wait_ops();
    if (fill_count != count_before + 1) fail("a read after the failed fill did not fill again");
    mnt_step(UnitFlush);
    wait_idle();
    if (store_poison[g]) fail("granule poisoned after one failed fill");
    check_store(g, g);

    // refilled by the write-back, with a partial write refused on the failed fill
    full_write(g + 1, 4'd0, random_line(2));
    wait_ops();
    store_fail[g + 1] = 1;
    read_line(g + 1, 4'd9, 1);
    wait_ops();
    void'(push_op(1, g + 1, 4'd7, 64'h0f0f, random_line(2), 1));
    wait_ops();
    store_fail[g + 1] = 0;
    mnt_step(UnitFlush);
    wait_idle();
    if (store_poison[g + 1]) fail("granule poisoned after two failed fills");
    check_store(g + 1, g + 1);
    mnt_step(UnitDrop);
    read_line(g + 1, 4'd0);
    read_line(g + 1, 4'd7);
    wait_ops();
    wait_idle();
    check_claims();
    end_test();
  endtask

  // Four failed fills of one entry in a row poison it, whether reads or its write-back asked for
  // them, and the entry then starts no fill.
  task automatic t_fill_error_four();
    jg_granule_t g;
    int count_before;
    begin_test("gbuf_fill_error_four", 100000);
    g = 27'h3200;
    fill_range(g, g + 1);
    store[g]       = random_granule(2);
    ref_mem[g]     = store[g];
    store[g + 1]   = random_granule(2);
    ref_mem[g + 1] = store[g + 1];

    // fills asked for by reads
    full_write(g, 4'd2, random_line(2));
    wait_ops();
    store_fail[g] = 1;
    for (int n = 1; n <= 4; n++) begin
      count_before = fill_count;
      read_line(g, 4'd5, 1);
      wait_ops();
      if (fill_count != count_before + 1)
        fail($sformatf("read %0d of an unfilled line asked for %0d fills, expected 1", n,
                       fill_count - count_before));
    end
    count_before = fill_count;
    read_line(g, 4'd6, 1);
    read_line(g, 4'd2);
    wait_ops();
    if (fill_count != count_before) fail("a poisoned entry asked for a fill");
    mnt_step(UnitFlush);
    wait_idle();
    if (!store_poison[g]) fail("entry not poisoned after four failed fills");
    store_fail[g] = 0;
    ref_mem[g] = '0;

    // fills asked for by the write-back, which ends with the poisoned job
    full_write(g + 1, 4'd0, random_line(2));
    wait_ops();
    store_fail[g + 1] = 1;
    count_before = fill_count;
    mnt_step(UnitFlush);
    wait_idle();
    if (fill_count != count_before + 4)
      fail($sformatf("write-back asked for %0d fills, expected 4", fill_count - count_before));
    if (!store_poison[g + 1]) fail("written-back entry not poisoned after four failed fills");
    store_fail[g + 1] = 0;
    ref_mem[g + 1] = '0;
    check_store(g, g + 1);
    check_claims();
    end_test();
  endtask

  // timing of the races between a failed fill and the host writes of its granule
  jg_granule_t race_g = '1;
  longint      race_load_cycle;
  longint      race_err_cycle;
  longint      race_meet_cycle;

  always @(posedge clk) begin
    if (rst_n && dut.u_write.held_to_cm && dut.u_write.held_q.granule == race_g) begin
      race_load_cycle <= cycle;
    end
    if (rst_n && dut.fill_err_fire && dut.granule_q[dut.fr_entry] == race_g) begin
      race_err_cycle <= cycle;
    end
    if (rst_n && dut.wq_done && dut.u_write.wq.granule == race_g && !(&dut.u_write.wq.strb) &&
        dut.cm_store && dut.granule_q[dut.cm_entry] == race_g &&
        dut.cm_line == dut.u_write.wq.line) begin
      race_meet_cycle <= cycle;
    end
  end

  // a full write of a line, and a partial write of the same line gap cycles behind it
  task automatic full_then_partial(jg_granule_t g, jg_line_idx_t l, int gap);
    jg_strb_t strb;
    strb = {$urandom, $urandom};
    strb[0] = 1'b1;
    strb[StrbW-1] = 1'b0;
    @(negedge clk);
    full_write(g, l, random_line(2));
    repeat (gap + 1) @(negedge clk);
    void'(push_op(1, g, l, strb, random_line(2)));
  endtask

  // A held full write whose claim is granted enters the commit stage and makes its entry dirty
  // while a failed fill of the entry is on its way. The entry holds no host line until the write
  // is stored, and must still be kept dirty with it. The fill request is let through at a sweep of
  // offsets from the grant, so that the error is taken 0 to 3 cycles after the write enters the
  // commit stage.
  task automatic t_fill_error_under_held_write();
    jg_granule_t g;
    longint start;
    int distance;
    int count_before;
    int hits[4];
    begin_test("gbuf_fill_error_under_held_write", 300000);
    fill_delay_max = 0;
    claim_ready_pct = 100;
    hits = '{0, 0, 0, 0};
    for (int offset = -2; offset <= 3; offset++) begin
      g = 27'h3400 + jg_granule_t'(offset + 2);
      fill_range(g, g);
      store[g] = random_granule(2);
      ref_mem[g] = store[g];
      store_fail[g] = 1;
      race_g = g;
      race_load_cycle = -1;
      race_err_cycle = -1;

      // a read starts the fill, and the write waits for its claim
      fill_req_ready_pct = 0;
      claim_block = 1;
      read_line(g, 4'd5, 1);
      start = cycle;
      while (!(fill_req_valid && fill_req.granule == g) && cycle - start < 1000) @(posedge clk);
      if (!(fill_req_valid && fill_req.granule == g)) fail("the read miss asked for no fill");
      full_write(g, 4'd2, random_line(2));
      start = cycle;
      while (!claim_valid && cycle - start < 1000) @(posedge clk);
      if (!claim_valid) fail("the write asked for no claim");

      @(negedge clk);
      if (offset < 0) begin
        fill_req_ready_pct = 100;
        repeat (-offset) @(negedge clk);
        claim_block = 0;
      end else begin
        claim_block = 0;
        repeat (offset) @(negedge clk);
        fill_req_ready_pct = 100;
      end
      wait_ops();
      wait_idle();
      if (race_load_cycle < 0 || race_err_cycle < 0) begin
        fail($sformatf("offset %0d: held write loaded in cycle %0d, fill error in cycle %0d",
                       offset, race_load_cycle, race_err_cycle));
        distance = -1;
      end else begin
        distance = int'(race_err_cycle - race_load_cycle) - 1;
        if (distance >= 0 && distance < 4) hits[distance]++;
      end

      // the entry keeps the written line, which is read without a fill and written back
      if (dirty_count != 1) begin
        fail($sformatf("fill error %0d cycles into the commit stage: %0d dirty entries, expected 1",
                       distance, dirty_count));
      end
      check_claims();
      store_fail[g] = 0;
      count_before = fill_count;
      read_line(g, 4'd2);
      wait_ops();
      if (fill_count != count_before) begin
        fail($sformatf("fill error %0d cycles into the commit stage: the written line was refilled",
                       distance));
      end
      mnt_step(UnitFlush);
      wait_idle();
      if (store_poison[g]) fail("granule poisoned after one failed fill");
      check_store(g, g);
      check_claims();
    end
    foreach (hits[i]) begin
      if (hits[i] == 0) begin
        fail($sformatf("no fill error taken %0d cycles into the commit stage of the held write", i));
      end
    end
    end_test();
  endtask

  // A partial write looked up in the cycle that the commit stage stores a full write of its line
  // must merge with it. Into a poisoned entry the partial write goes straight to the commit stage.
  // Into an entry whose fill fails it could be held, so the fill answer is let through at a sweep
  // of offsets, and one of them must fail the fill in the cycle after the lookup.
  task automatic t_partial_behind_full_write();
    jg_granule_t g;
    int count_before;
    int meets;
    int err_next;
    begin_test("gbuf_partial_behind_full_write", 600000);
    fill_delay_max = 0;
    wr_issue_pct = 100;

    // poisoned entry
    meets = 0;
    for (int gap = 0; gap < 3; gap++) begin
      g = 27'h3a00 + jg_granule_t'(gap);
      fill_range(g, g);
      store[g] = random_granule(2);
      ref_mem[g] = store[g];
      full_write(g, 4'd3, random_line(2));
      wait_ops();
      store_fail[g] = 1;
      for (int n = 0; n < 4; n++) begin
        read_line(g, 4'd5, 1);
        wait_ops();
      end
      count_before = fill_count;
      read_line(g, 4'd6, 1);
      wait_ops();
      if (fill_count != count_before) fail("entry not poisoned after four failed fills");

      race_g = g;
      race_meet_cycle = -1;
      full_then_partial(g, 4'd9, gap);
      wait_ops();
      if (race_meet_cycle >= 0) meets++;
      read_line(g, 4'd9);
      wait_ops();
      mnt_step(UnitFlush);
      wait_idle();
      if (!store_poison[g]) fail("poisoned entry written back without poison");
      store_fail[g] = 0;
      check_claims();
    end
    if (meets == 0) fail("no partial write into a poisoned entry looked up as its line was stored");

    // failed fill
    meets = 0;
    err_next = 0;
    for (int gap = 0; gap < 3; gap++) begin
      for (int offset = gap; offset < gap + 5; offset++) begin
        g = 27'h3b00 + jg_granule_t'(8 * gap + offset);
        fill_range(g, g);
        store[g] = random_granule(2);
        ref_mem[g] = store[g];
        full_write(g, 4'd0, random_line(2));
        wait_ops();
        store_fail[g] = 1;
        fill_req_ready_pct = 0;
        read_line(g, 4'd5, 1);
        while (!(fill_req_valid && fill_req.granule == g)) @(posedge clk);

        race_g = g;
        race_meet_cycle = -1;
        race_err_cycle = -1;
        fork
          full_then_partial(g, 4'd9, gap);
          begin
            @(negedge clk);
            repeat (offset) @(negedge clk);
            fill_req_ready_pct = 100;
          end
        join
        wait_ops();
        if (race_meet_cycle >= 0) meets++;
        if (race_meet_cycle >= 0 && race_err_cycle == race_meet_cycle + 1) err_next++;
        store_fail[g] = 0;
        read_line(g, 4'd9);
        wait_ops();
        mnt_step(UnitFlush);
        wait_idle();
        if (store_poison[g]) fail("granule poisoned after one failed fill");
        check_store(g, g);
        check_claims();
      end
    end
    if (meets == 0) fail("no partial write looked up as the full write of its line was stored");
    if (err_next == 0) fail("no fill error taken in the cycle after such a lookup");
    end_test();
  endtask

  // Entries of the granules in unwritten_g get no host line, so a failed fill must drop them.
  // The entry is checked in the cycle after the failure, before it can be allocated again.
  bit           unwritten_g      [jg_granule_t];
  logic         unwritten_err_q;
  jg_gbuf_idx_t unwritten_entry_q;
  int           err_write_meets;

  always @(posedge clk) begin
    unwritten_err_q   <= rst_n && dut.fill_err_fire &&
                         unwritten_g.exists(dut.granule_q[dut.fr_entry]);
    unwritten_entry_q <= dut.fr_entry;
    if (rst_n && unwritten_err_q && dut.valid_q[unwritten_entry_q]) begin
      fail($sformatf("entry %0d without host lines kept by its failed fill", unwritten_entry_q));
    end
    if (rst_n && dut.fill_err_fire && dut.cm_valid && dut.u_write.u_commit.err_q &&
        dut.cm_entry == dut.fr_entry) begin
      err_write_meets++;
    end
  end

  // A partial write that reaches the held slot in the cycle before the failed fill of its entry
  // is taken loses that entry unbound, and its error write enters the commit stage with entry 0.
  // Entry 0, whose own fill fails two cycles after the first, must still be dropped. Entry 0 is
  // freed by a ZERO after the first granule took entry 1, so that its fill is requested second.
  // The write is sent at a sweep of offsets from the release of both fill requests, and one of
  // them must meet the failure of entry 0 with the error write.
  task automatic t_fill_error_meets_error_write();
    jg_granule_t spare;
    jg_granule_t g;
    jg_granule_t other;
    jg_strb_t strb;
    longint start;
    begin_test("gbuf_fill_error_meets_error_write", 200000);
    fill_delay_max = 0;
    wr_issue_pct = 100;
    err_write_meets = 0;
    mnt_step(UnitFlush);
    wait_idle();
    for (int offset = -3; offset <= 3; offset++) begin
      spare = 27'h3c00 + jg_granule_t'(4 * (offset + 3));
      g = spare + 1;
      other = spare + 2;
      fill_range(spare, other);
      store_fail[g] = 1;
      store_fail[other] = 1;
      unwritten_g[g] = 1;
      unwritten_g[other] = 1;
      mnt_step(UnitDrop);

      // g in entry 1 with its fill request held, then other in entry 0
      read_line(spare, 4'd0);
      wait_ops();
      fill_req_ready_pct = 0;
      read_line(g, 4'd5, 1);
      start = cycle;
      while (!(fill_req_valid && fill_req.granule == g) && cycle - start < 1000) @(posedge clk);
      zero_granule(spare);
      read_line(other, 4'd3, 1);
      start = cycle;
      while (!(dut.valid_q[0] && dut.granule_q[0] == other) && cycle - start < 1000)
        @(posedge clk);
      if (!(dut.valid_q[1] && dut.granule_q[1] == g && dut.valid_q[0] &&
            dut.granule_q[0] == other)) begin
        fail($sformatf("offset %0d: granules %0h and %0h not in entries 1 and 0", offset, g,
                       other));
      end

      // both fills fail, one cycle apart
      strb = {$urandom, $urandom};
      strb[0] = 1'b1;
      strb[StrbW-1] = 1'b0;
      @(negedge clk);
      if (offset < 0) begin
        void'(push_op(1, g, 4'd9, strb, random_line(2), 1));
        repeat (-offset) @(negedge clk);
        fill_req_ready_pct = 100;
      end else begin
        fill_req_ready_pct = 100;
        repeat (offset) @(negedge clk);
        void'(push_op(1, g, 4'd9, strb, random_line(2), 1));
      end
      wait_ops();
      wait_idle();

      // the granules fill and read back once the store answers
      store_fail[g] = 0;
      store_fail[other] = 0;
      unwritten_g.delete(g);
      unwritten_g.delete(other);
      read_line(g, 4'd5);
      read_line(g, 4'd9);
      read_line(other, 4'd3);
      wait_ops();
      wait_idle();
      check_claims();
    end
    if (err_write_meets == 0) fail("no failed fill met an error write naming its entry");
    end_test();
  endtask

  // A failed fill records no error in the buffer, and a read refused by a poisoned entry records
  // code 3 with the granule address.
  task automatic t_error_codes();
    jg_granule_t g;
    int count_before;
    begin_test("gbuf_error_codes", 100000);
    g = 27'h3300;
    fill_range(g, g + 1);
    store[g]       = random_granule(2);
    ref_mem[g]     = store[g];
    store[g + 1]   = random_granule(2);
    ref_mem[g + 1] = store[g + 1];
    count_before = err_events;
    store_fail[g] = 1;
    read_line(g, 4'd3, 1);
    read_line(g, 4'd4, 1);
    wait_ops();
    repeat (10) @(posedge clk);
    if (err_events != count_before) fail("a failed fill recorded an error in the buffer");

    full_write(g + 1, 4'd0, random_line(2));
    wait_ops();
    store_fail[g + 1] = 1;
    for (int n = 0; n < 4; n++) begin
      read_line(g + 1, 4'd4, 1);
      wait_ops();
    end
    repeat (10) @(posedge clk);
    if (err_events != count_before) fail("a failed fill under a written line recorded an error");
    read_line(g + 1, 4'd8, 1);
    wait_ops();
    repeat (10) @(posedge clk);
    if (err_events != count_before + 1) begin
      fail($sformatf("%0d error events for one read of a poisoned entry",
                     err_events - count_before));
    end else if (last_err.code != ErrPoisonRead || last_err.addr != {g + 1, 10'b0}) begin
      fail($sformatf("error code %0d address %h for a read of a poisoned entry", last_err.code,
                     last_err.addr));
    end
    store_fail[g] = 0;
    store_fail[g + 1] = 0;
    mnt_step(UnitFlush);
    wait_idle();
    ref_mem[g + 1] = '0;
    check_store(g, g + 1);
    check_claims();
    end_test();
  endtask

  // Reads parked on lines that a fill has stored are answered only after the decoder accepts the
  // block, and refused when the fill fails after storing every line.
  task automatic t_fill_accept();
    jg_granule_t good;
    jg_granule_t bad;
    int ids[$];
    begin_test("gbuf_fill_accept", 100000);
    fill_delay_max = 0;
    rd_rsp_ready_pct = 100;
    accept_hold = 40;
    fail_prefix_max = Lines;
    for (int n = 0; n < 4; n++) begin
      good = 27'h3600 + jg_granule_t'(2 * n);
      bad = good + 1;
      fill_range(good, bad);
      store[good] = random_granule(2);
      ref_mem[good] = store[good];
      store_fail[bad] = 1;
      block_accept_cycle.delete(good);
      ids = {};
      ids.push_back(push_op(0, good, 4'd0, '0, '0));
      ids.push_back(push_op(0, good, 4'd15, '0, '0));
      ids.push_back(push_op(0, good, jg_line_idx_t'($urandom_range(1, 14)), '0, '0));
      read_line(bad, 4'd0, 1);
      read_line(bad, 4'd15, 1);
      wait_ops();
      wait_idle();
      if (!block_accept_cycle.exists(good)) begin
        fail("no accept for a valid block");
      end else begin
        foreach (ids[i]) begin
          if (ops[ids[i]].rsp_cycle <= block_accept_cycle[good]) begin
            fail($sformatf("read of line %0d answered %0d cycles before the accept", ops[ids[i]].l,
                           block_accept_cycle[good] - ops[ids[i]].rsp_cycle));
          end
        end
      end
      // lines of an accepted fill are read at once
      read_line(good, 4'd7);
      wait_ops();
    end
    accept_hold = 0;
    fail_prefix_max = 0;
    wait_idle();
    check_claims();
    end_test();
  endtask

  // Reads held on a fill until its accept become ready together, and the one marked next in its
  // ID order must be answered first. Of two reads waiting on a line of an expanded fill, the
  // marked one must take the line from the fill stage and be answered first.
  task automatic t_read_order();
    jg_granule_t g;
    int ids[$];
    int first;
    int marked;
    begin_test("gbuf_read_order", 100000);
    fill_delay_max = 0;
    rd_rsp_ready_pct = 100;
    accept_hold = 40;
    for (int n = 0; n < 8; n++) begin
      g = 27'h3800 + jg_granule_t'(n);
      fill_range(g, g);
      store[g] = random_granule(2);
      ref_mem[g] = store[g];
      block_accept_cycle.delete(g);
      ids = {};
      for (int l = 0; l < 12; l++) ids.push_back(push_op(0, g, jg_line_idx_t'(l), '0, '0));
      ids.shuffle();
      while (pend_rd.size() > 0) begin
        @(posedge clk);
      end
      marked = ids[0];
      head_forced = '0;
      head_forced[ops[marked].slot] = 1'b1;
      head_force = 1;
      if (block_accept_cycle.exists(g)) fail("block accepted before the mark was set");
      wait_ops();
      first = ids[0];
      foreach (ids[i]) if (ops[ids[i]].rsp_cycle < ops[first].rsp_cycle) first = ids[i];
      if (first != marked) begin
        fail($sformatf("slot %0d answered first after the accept, marked slot %0d",
                       ops[first].slot, ops[marked].slot));
      end
      head_force = 0;
    end
    accept_hold = 0;
    fill_delay_max = 20;
    for (int n = 0; n < 8; n++) begin
      int other;
      g = 27'h3810 + jg_granule_t'(n);
      fill_range(g, g);
      store[g] = random_granule(n % 2);
      ref_mem[g] = store[g];
      ids = {};
      ids.push_back(push_op(0, g, 4'd15, '0, '0));
      ids.push_back(push_op(0, g, 4'd15, '0, '0));
      while (ops[ids[0]].state == 0 || ops[ids[1]].state == 0) @(posedge clk);
      marked = (ops[ids[0]].slot > ops[ids[1]].slot) ? ids[0] : ids[1];
      other = (marked == ids[0]) ? ids[1] : ids[0];
      head_forced = '0;
      head_forced[ops[marked].slot] = 1'b1;
      head_force = 1;
      if (ops[marked].state == 2 || ops[other].state == 2) fail("read answered before the mark");
      wait_ops();
      if (ops[marked].rsp_cycle >= ops[other].rsp_cycle) begin
        fail($sformatf("slot %0d answered %0d cycles after slot %0d on the stored line",
                       ops[marked].slot, ops[marked].rsp_cycle - ops[other].rsp_cycle,
                       ops[other].slot));
      end
      head_force = 0;
    end
    wait_idle();
    check_claims();
    end_test();
  endtask

  // With one ID the R channel waits for the lines of the oldest fill as they are decoded. Such a
  // line must reach its waiting read from the fill stage while the accept of a newer fill keeps
  // the read issue busy in every cycle with the reads it made ready. No read is marked next in
  // its ID order, as in a stream whose ID is answered out of order.
  task automatic t_oldest_fill_forward();
    jg_granule_t older;
    jg_granule_t newer;
    int waiting;
    longint latency;
    longint worst;
    begin_test("gbuf_oldest_fill_forward", 100000);
    fill_delay_max = 0;
    rd_rsp_ready_pct = 100;
    scripted = 1;
    head_forced = '0;
    head_force = 1;
    worst = 0;
    for (int n = 0; n < 8; n++) begin
      older = 27'h3900 + jg_granule_t'(2 * n);
      newer = older + 1;
      fill_range(older, newer);
      store[older] = random_granule(2);
      store[newer] = random_granule(2);
      ref_mem[older] = store[older];
      ref_mem[newer] = store[newer];
      waiting = push_op(0, older, 4'd15, '0, '0);
      while (!fill_open.exists(older)) @(posedge clk);
      for (int l = 0; l < Lines; l++) read_line(newer, jg_line_idx_t'(l));
      while (pend_rd.size() > 0 || !fill_open.exists(newer)) @(posedge clk);
      repeat (4) @(posedge clk);
      for (int l = 0; l < Lines - 1; l++) script.push_back('{older, l});
      script.push_back('{older, StepAccept});
      for (int l = 0; l < Lines; l++) script.push_back('{newer, l});
      script.push_back('{newer, StepAccept});
      for (int k = 0; k < 2 + n; k++) script.push_back('{newer, StepIdle});
      script.push_back('{older, Lines - 1});
      wait_ops();
      latency = ops[waiting].rsp_cycle - line_taken_cycle[line_key(older, 4'd15)];
      if (latency > worst) worst = latency;
    end
    scripted = 0;
    head_force = 0;
    $display("line of the oldest fill, port handshake to read response: worst %0d cycles", worst);
    if (worst > ForwardLatencyMax) begin
      fail($sformatf("line of the oldest fill answered after %0d cycles, limit %0d", worst,
                     ForwardLatencyMax));
    end
    wait_idle();
    check_claims();
    end_test();
  endtask

  task automatic t_write_during_write_back();
    jg_granule_t g;
    bit drop_done;
    int claims_before;
    longint start;
    begin_test("gbuf_write_during_write_back", 100000);
    g = 27'h4000;
    fill_range(g, g);
    ins_delay_max = 0;
    full_write(g, 4'd1, random_line(2));
    wait_ops();
    ins_block = 1;
    fork
      mnt_step(UnitFlush);
    join_none
    start = cycle;
    while (!insert_open.exists(g) && cycle - start < 1000) @(posedge clk);
    if (!insert_open.exists(g)) fail("flush started no write-back");
    // the entry is clean in flight, so a new write needs a new claim
    claims_before = claims_held;
    full_write(g, 4'd2, random_line(2));
    wait_ops();
    if (claims_held != claims_before + 1) fail("write during write-back took no claim");
    read_line(g, 4'd2);
    wait_ops();
    // neither a drop nor a second write-back may pass the open insert
    fork
      begin
        repeat (200) @(posedge clk);
        if (!insert_open.exists(g)) fail("insert closed early");
        ins_block = 0;
      end
    join_none
    wait fork;
    mnt_step(UnitFlush);
    wait_idle();
    check_store(g, g);
    check_claims();
    // a drop waits for the insert of a write-back started by DIRTY_MAX
    fill_range(27'h4100, 27'h4100 + Cfg.DirtyMax);
    ins_block = 1;
    for (int i = 0; i <= Cfg.DirtyMax; i++) full_write(27'h4100 + i, 4'd0, random_line(2));
    start = cycle;
    while (done_q.size() == 0 && cycle - start < 5000) @(posedge clk);
    if (done_q.size() == 0) fail("no write-back started at DIRTY_MAX");
    // every write is stored, and the write that forced the write-back is not answered yet
    start = cycle;
    while ((wr_req_valid || dut.u_write.wr_in_valid || dut.u_write.wq_valid_q ||
            dut.u_write.held_valid_q || dut.cm_valid) && cycle - start < 5000)
      @(posedge clk);
    repeat (20) @(posedge clk);
    if (op_done_count == op_next) fail("writes answered while the insert they forced was open");
    drop_done = 0;
    fork
      begin
        mnt_step(UnitDrop);
        drop_done = 1;
      end
    join_none
    repeat (200) @(posedge clk);
    if (drop_done) fail("drop finished while an insert was open");
    ins_block = 0;
    wait fork;
    wait_idle();
    // dirty entries dropped lose their data, as for FORMAT
    for (jg_granule_t x = 27'h4100; x <= 27'h4100 + Cfg.DirtyMax; x++) ref_mem[x] = read_store(x);
    check_claims();
    if (dirty_count != 0) fail("dirty entries left after a drop");
    for (int i = 0; i <= Cfg.DirtyMax; i++) read_line(27'h4100 + i, 4'd0);
    wait_ops();
    wait_idle();
    end_test();
  endtask

  task automatic t_write_while_job_waits();
    jg_granule_t g;
    longint start;
    begin_test("gbuf_write_while_job_waits", 50000);
    g = 27'h4800;
    fill_range(g, g);
    for (int l = 0; l < Lines; l++) full_write(g, jg_line_idx_t'(l), '0);
    wait_ops();
    // the zero job waits for the encoders while the host writes its granule
    wb_block = 1;
    fork
      mnt_step(UnitFlush);
    join_none
    start = cycle;
    while (!(wb_valid && wb_job.granule == g) && cycle - start < 1000) @(posedge clk);
    if (!(wb_valid && wb_job.granule == g)) fail("no write-back job presented");
    full_write(g, 4'd3, random_line(2));
    repeat (50) @(posedge clk);
    wb_block = 0;
    wait fork;
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(g, g);
    check_claims();
    end_test();
  endtask

  task automatic t_zero_passes_held_write();
    jg_granule_t g;
    jg_data_t d;
    longint start;
    begin_test("gbuf_zero_passes_held_write", 100000);
    g = 27'h5000;
    fill_range(g, g + 1);
    store[g]   = random_granule(2);
    ref_mem[g] = store[g];
    full_write(g, 4'd0, random_line(2));
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    claim_block = 1;
    d = random_line(2);
    void'(push_op(1, g, 4'd4, '1, d, 0, 1));
    start = cycle;
    while (!claim_valid && cycle - start < 1000) @(posedge clk);
    if (!claim_valid) fail("write not held on its claim");
    // the zero completes while the write still waits, and the write lands after it
    zero_granule(g, 0, 2000);
    ref_mem[g][512*4+:512] = d;
    if (!claim_valid) fail("held write finished before the zero");
    claim_block = 0;
    wait_ops();
    for (int l = 0; l < Lines; l++) read_line(g, jg_line_idx_t'(l));
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(g, g);
    check_claims();
    // a dirty granule zeroed releases its claim
    full_write(g + 1, 4'd6, random_line(2));
    wait_ops();
    zero_granule(g + 1);
    wait_idle();
    check_claims();
    read_line(g + 1, 4'd6);
    wait_ops();
    end_test();
  endtask

  // UnitZero of an entry whose write-back waits for its fill: the fill ends while the step waits,
  // and the entry is dropped with no job of it started. An expanded fill makes the last line
  // valid in the cycle the fill ends, so the job could be selected in the cycle the step samples
  // the entry idle. Then UnitZero of an entry whose job has started waits for its insert.
  task automatic t_zero_meets_write_back();
    jg_granule_t g;
    bit zero_done;
    longint start;
    begin_test("gbuf_zero_meets_write_back", 100000);
    g = 27'h5400;
    fill_range(g, g + 3);
    store[g]   = random_granule(1);
    ref_mem[g] = store[g];
    full_write(g, 4'd0, random_line(2));
    wait_ops();
    wait_idle();

    // a refused claim wants the write-back of g, and its fill request is held
    fill_req_ready_pct = 0;
    claim_block = 1;
    full_write(g + 1, 4'd1, random_line(2));
    start = cycle;
    while (!(fill_req_valid && fill_req.granule == g) && cycle - start < 1000) @(posedge clk);
    if (!(fill_req_valid && fill_req.granule == g)) fail("the write-back asked for no fill");
    fork
      zero_granule(g);
    join_none
    repeat (10) @(posedge clk);
    fill_req_ready_pct = 100;
    wait fork;
    claim_block = 0;
    wait_ops();
    wait_idle();
    for (int l = 0; l < Lines; l++) read_line(g, jg_line_idx_t'(l));
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(g, g + 1);
    check_claims();

    // the job has been sent and the insert is held
    for (int l = 0; l < Lines; l++) full_write(g + 2, jg_line_idx_t'(l), random_line(2));
    wait_ops();
    ins_block = 1;
    claim_block = 1;
    full_write(g + 3, 4'd1, random_line(2));
    start = cycle;
    while (!insert_open.exists(g + 2) && cycle - start < 1000) @(posedge clk);
    if (!insert_open.exists(g + 2)) fail("no write-back job sent");
    zero_done = 0;
    fork
      begin
        zero_granule(g + 2);
        zero_done = 1;
      end
    join_none
    repeat (200) @(posedge clk);
    if (zero_done) fail("UnitZero finished while the insert was open");
    ins_block = 0;
    wait fork;
    claim_block = 0;
    wait_ops();
    wait_idle();
    for (int l = 0; l < Lines; l++) read_line(g + 2, jg_line_idx_t'(l));
    wait_ops();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(g, g + 3);
    check_claims();
    end_test();
  endtask

  // Reads that miss between the buffer step of a ZERO and the tag side must not be filled from
  // the older stored copy, because the buffer step has dropped the newer dirty lines. Both
  // reads are answered with zero.
  task automatic t_zero_read_before_tag();
    jg_granule_t g;
    int fills_between;
    begin_test("gbuf_zero_read_before_tag", 100000);
    g = 27'h5600;
    fill_range(g, g);
    store[g] = random_granule(2);
    ref_mem[g] = store[g];
    full_write(g, 4'd3, random_line(2));
    wait_ops();
    wait_idle();
    mnt_step(UnitZero, g);
    ref_mem[g] = '0;
    read_line(g, 4'd3);
    read_line(g, 4'd9);
    fills_between = 0;
    repeat (150) begin
      @(posedge clk);
      if (fill_req_valid && fill_req_ready && fill_req.granule == g) fills_between++;
    end
    if (fills_between != 0) fail("granule filled from its older copy before the tag side of the ZERO");
    store[g] = '0;
    store_poison[g] = 0;
    mnt_step(UnitZero, g);
    wait_ops();
    wait_idle();
    mnt_step(UnitFlush);
    wait_idle();
    check_store(g, g);
    check_claims();
    end_test();
  endtask

  // A claim granted to the held write is kept by it, and a write shown as held has no request
  // up, so the drain of INVALIDATE and FORMAT never ends on a write that is being granted.
  logic claim_grant_q;
  logic claim_stop_q;
  int   claim_grants;

  always @(posedge clk) begin
    claim_grant_q <= rst_n && claim_valid && claim_ready;
    claim_stop_q  <= claim_stop;
    if (rst_n && claim_valid && claim_ready) claim_grants++;
    if (rst_n && claim_grant_q && !dut.claim_own_q)
      fail("a granted claim was not kept by the held write");
    if (rst_n && wr_held && claim_valid) fail("claim requested while the write is shown as held");
    if (rst_n && wr_held && !claim_stop_q) fail("write shown as held outside a hold");
  end

  // Held writes against a sector manager that follows each grant with four to seven refusals,
  // then during a hold as in the drain of INVALIDATE, then against one that grants only when
  // the claim fits under its sector limit.
  task automatic t_claim_handshake();
    jg_granule_t base;
    jg_granule_t g;
    int id;
    int grants;
    longint start;
    begin_test("gbuf_claim_handshake", 600000);
    base = 27'h7800;
    fill_range(base, base + 39);
    for (int refusals = 4; refusals < 8; refusals++) begin
      claim_refusals = refusals;
      for (int i = 0; i < 10; i++) begin
        g = base + jg_granule_t'(10 * (refusals - 4) + i);
        full_write(g, jg_line_idx_t'(i), random_line(2));
      end
      wait_ops(20000);
      mnt_step(UnitFlush);
      wait_idle();
    end
    check_store(base, base + 39);
    check_claims();

    // a write refused during the hold is held until the hold ends, and then completes
    for (int round = 0; round < 8; round++) begin
      claim_refusals = 4 + round % 4;
      claim_block = (round % 2 == 1);
      claim_stop = 1;
      g = base + jg_granule_t'(round);
      grants = claim_grants;
      id = push_op(1, g, jg_line_idx_t'(round), '1, random_line(2));
      start = cycle;
      while (!wr_held && !op_done(id) && cycle - start < 2000) @(posedge clk);
      if (claim_block && !wr_held) fail("write refused during the hold not shown as held");
      if (wr_held) begin
        repeat (300) @(posedge clk);
        if (op_done(id)) fail("write shown as held completed during the hold");
        if (claim_grants != grants) fail("claim granted during the hold after the write was held");
        if (!wr_held) fail("write no longer shown as held during the hold");
      end
      claim_stop  = 0;
      claim_block = 0;
      wait_ops(20000);
    end
    claim_refusals = 0;
    mnt_step(UnitFlush);
    wait_idle();
    check_store(base, base + 39);
    check_claims();

    // claims granted only when they fit: the held write completes once a write-back frees one
    claim_ready_pct = 100;
    claim_limit = 3;
    for (int i = 0; i < 12; i++) begin
      full_write(base + jg_granule_t'(i), jg_line_idx_t'(i), random_line(2));
    end
    wait_ops(50000);
    if (claims_held > 3) fail("claims above the sector limit");
    claim_limit = 0;
    mnt_step(UnitFlush);
    wait_idle();
    check_store(base, base + 39);
    check_claims();
    end_test();
  endtask

  // selection and direct write to the same entry in one cycle
  int select_meets;

  always @(posedge clk) begin
    if (rst_n && dut.u_wb.select_q && dut.cm_valid && dut.cm_entry == dut.u_wb.select_entry_q) begin
      select_meets++;
    end
  end

  // The flush is started at a sweep of offsets behind the handshake of a direct write, so that
  // one offset selects the entry for write-back in the cycle the write enters the commit stage.
  // The job of a uniform entry carries only the line flags, which miss that write.
  task automatic t_select_meets_write();
    jg_granule_t g;
    jg_data_t line;
    int meets[2];
    begin_test("gbuf_select_meets_write", 400000);
    wb_ready_pct = 100;
    ins_delay_max = 0;
    meets = '{0, 0};
    for (int offset = 0; offset < 6; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        g = 27'h5800 + jg_granule_t'(2 * offset + kind);
        fill_range(g, g);
        line = random_line(kind);
        for (int l = 0; l < Lines; l++) full_write(g, jg_line_idx_t'(l), line);
        wait_ops();
        wait_idle();

        // the flush is requested between edges, because a step sent from the clock edge
        // reaches the selection one cycle after the write
        void'(push_op(1, g, 4'd5, '1, random_line(2)));
        do @(negedge clk); while (!(wr_req_valid && wr_req.granule == g));
        repeat (offset) @(negedge clk);
        select_meets = 0;
        mnt_valid = 1'b1;
        mnt.op = UnitFlush;
        mnt.granule = '0;
        do @(posedge clk); while (!mnt_ready);
        mnt_valid <= 1'b0;
        while (!mnt_done) @(posedge clk);
        meets[kind] += select_meets;
        wait_ops();
        mnt_step(UnitFlush);
        wait_idle();
        check_store(g, g);
        check_claims();
      end
    end
    if (meets[0] == 0) fail("no zero entry selected in the cycle of its direct write");
    if (meets[1] == 0) fail("no trivial entry selected in the cycle of its direct write");
    end_test();
  endtask

  // sectors for four claims only: a held write must write back dirty entries to get its claim
  task automatic t_demand();
    jg_granule_t base;
    begin_test("gbuf_demand", 100000);
    base = 27'h7000;
    fill_range(base, base + 11);
    claim_limit = 4;
    for (int i = 0; i < 12; i++) full_write(base + i, jg_line_idx_t'(i), random_line(2));
    wait_ops();
    if (claims_held > 4) fail("claims above the sector limit");
    claim_limit = 0;
    mnt_step(UnitFlush);
    wait_idle();
    check_store(base, base + 11);
    check_claims();
    end_test();
  endtask

  // write-back jobs and inserts by granule
  longint job_cycle[jg_granule_t];
  longint ins_cycle[jg_granule_t];

  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready) job_cycle[wb_job.granule] = cycle;
    if (rst_n && ins_done_valid) ins_cycle[ins_done.granule] = cycle;
  end

  // With every entry dirty or filling, a read of another granule starts a write-back and is
  // answered only after that write-back's insert. In odd rounds the fills end while the insert
  // is held, so another entry becomes free first.
  task automatic t_starved_read();
    localparam int Filling = Cfg.GbufEntries - Cfg.DirtyMax;
    jg_granule_t base;
    jg_granule_t g;
    int fill_reads[$];
    int id;
    bit fill_first;
    longint start;
    begin_test("gbuf_starved_read", 400000);
    claim_ready_pct = 100;
    for (int round = 0; round < 4; round++) begin
      fill_first = round[0];
      base = 27'h8800 + jg_granule_t'(64 * round);
      fill_range(base, base + 40);
      for (int i = 0; i < Cfg.DirtyMax; i++) begin
        for (int l = 0; l < Lines; l++) full_write(base + i, jg_line_idx_t'(l), random_line(2));
      end
      wait_ops();
      wait_idle();
      if (dirty_count != (GbufIdxW + 1)'(Cfg.DirtyMax))
        fail($sformatf("round %0d: %0d dirty entries", round, dirty_count));

      // the other entries wait for fills that the tag side does not take yet
      fill_req_ready_pct = 0;
      fill_reads = {};
      for (int i = 0; i < Filling; i++) begin
        fill_reads.push_back(push_op(0, base + 32 + i, 4'd0, '0, '0));
      end
      start = cycle;
      while (dut.valid_q != '1 && cycle - start < 1000) @(posedge clk);
      if (dut.valid_q != '1) fail("entries left free");

      job_cycle.delete();
      ins_cycle.delete();
      ins_block = 1;
      g = base + 40;
      id = push_op(0, g, jg_line_idx_t'(3 + round), '0, '0);
      start = cycle;
      while (job_cycle.size() == 0 && cycle - start < 2000) @(posedge clk);
      if (job_cycle.size() == 0)
        fail($sformatf("round %0d: no write-back for a read with no free entry", round));
      if (fill_first) fill_req_ready_pct = 100;
      repeat (400) @(posedge clk);
      if (fill_first) begin
        foreach (fill_reads[i]) begin
          if (!op_done(fill_reads[i]))
            fail($sformatf("round %0d: fills did not end while the insert was held", round));
        end
      end
      if (op_done(id))
        fail($sformatf("round %0d: read answered while its write-back was not inserted", round));
      ins_block = 0;
      fill_req_ready_pct = 80;
      wait_ops();
      if (job_cycle.size() != 1)
        fail($sformatf("round %0d: %0d write-backs for one read", round, job_cycle.size()));
      foreach (job_cycle[j]) begin
        if (!ins_cycle.exists(j) || ops[id].rsp_cycle <= ins_cycle[j])
          fail($sformatf("round %0d: read answered before the insert of granule %0h", round, j));
        else
          $display("starved read, round %0d: answered %0d cycles after the insert", round,
                   ops[id].rsp_cycle - ins_cycle[j]);
      end
      mnt_step(UnitFlush);
      wait_idle();
      check_store(base, base + 40);
      check_claims();
      mnt_step(UnitDrop);
      wait_idle();
    end
    end_test();
  endtask

  task automatic t_read_flood();
    jg_granule_t base;
    begin_test("gbuf_read_flood", 200000);
    base = 27'h6000;
    fill_range(base, base + 39);
    rd_rsp_ready_pct = 5;
    fill_delay_max   = 100;
    for (int n = 0; n < 300; n++) begin
      while (op_next - op_done_count > 64) @(posedge clk);
      read_line(base + $urandom_range(39), jg_line_idx_t'($urandom_range(15)));
    end
    wait_ops();
    wait_idle();
    end_test();
  endtask

  initial begin
    string only;
    errors = 0;
    total_errors = 0;
    cycle = 0;
    op_next = 0;
    op_done_count = 0;
    fill_count = 0;
    watchdog_limit = 0;
    enc_rr = 0;
    rd_rsp_ready_pct = 90;
    test_name = "reset";
    head_force = 0;
    reset_dut();
    t_hit_latency();
    t_partial_granule();
    t_trivial_kinds();
    t_fill_error();
    t_fill_error_keeps_write();
    t_fill_error_four();
    t_fill_error_under_held_write();
    t_partial_behind_full_write();
    t_fill_error_meets_error_write();
    t_error_codes();
    t_fill_accept();
    t_read_order();
    t_oldest_fill_forward();
    t_write_during_write_back();
    t_write_while_job_waits();
    t_zero_passes_held_write();
    t_zero_meets_write_back();
    t_zero_read_before_tag();
    t_select_meets_write();
    t_dirty_max();
    t_demand();
    t_starved_read();
    t_claim_handshake();
    t_read_flood();
    t_random("gbuf_random", 27'h10000, 4000, 48, 0);
    t_random("gbuf_random_pressure", 27'h20000, 3000, 40, 1);
    watchdog_limit = 0;
    if (total_errors != 0) $fatal(1, "FAIL tb_gbuf %0d errors", total_errors);
    $display("PASS tb_gbuf");
    $finish;
  end

endmodule
