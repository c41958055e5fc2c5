  // knobs
  int ar_gap_pct = 0;
  int aw_gap_pct = 0;
  int w_gap_pct = 0;
  int w_lag = 0;
  int rready_pct = 100;
  int bready_pct = 100;
  int ar_limit = 0;
  bit drive_in_reset = 0;
  bit reset_checks = 1;

  // requests waiting to be presented, and those accepted
  wr_rec aw_todo[$];
  wr_rec w_todo[$];
  longint w_ready_at[$];
  int w_beat = 0;
  rd_rec ar_todo[$];
  rd_rec rd_out[$];
  wr_rec b_out[$];
  wr_rec aw_cur;
  rd_rec ar_cur;
  int unsigned rd_seq = 0;
  int unsigned wr_seq = 0;

  // figures
  int rd_out_max = 0;
  int wr_out_max = 0;
  int unsigned r_beats = 0;
  int unsigned rd_done = 0;
  int unsigned wr_done = 0;
  longint first_ar_cycle = -1;
  longint first_r_cycle = -1;
  longint last_r_cycle = 0;
  longint last_rd_latency = 0;
  longint last_aw_cycle = 0;
  longint last_ar_cycle = 0;
  longint last_rsp_cycle = 0;
  int unsigned ar_handshakes = 0;
  int unsigned aw_handshakes = 0;

  // reference model
  line_t ref_line[bit [32:0]];
  bit touched[bit [26:0]];
  bit poisoned[bit [26:0]];
  bit zeroing[bit [26:0]];
  bit resp_any_g[bit [26:0]];
  bit unknown_g[bit [26:0]];
  bit wr_fail_g[bit [26:0]];
  bit poison_any[bit [26:0]];
  bit model_enable = 0;

  function automatic line_t ref_get(bit [32:0] key);
    if (ref_line.exists(key)) return ref_line[key];
    return '0;
  endfunction

  function automatic granule_t ref_granule(bit [26:0] g);
    granule_t value;
    for (int l = 0; l < 16; l++) value[512*l+:512] = ref_get({g, 4'(l)});
    return value;
  endfunction

  function automatic void model_set_granule(bit [26:0] g, granule_t value);
    for (int l = 0; l < 16; l++) ref_line[{g, 4'(l)}] = value[512*l+:512];
    touched[g] = 1;
  endfunction

  function automatic void model_zero(bit [26:0] g);
    for (int l = 0; l < 16; l++) if (ref_line.exists({g, 4'(l)})) ref_line.delete({g, 4'(l)});
    if (poisoned.exists(g)) poisoned.delete(g);
    if (unknown_g.exists(g)) unknown_g.delete(g);
    if (poison_any.exists(g)) poison_any.delete(g);
    touched[g] = 1;
  endfunction

  function automatic void model_clear();
    ref_line.delete();
    touched.delete();
    poisoned.delete();
    zeroing.delete();
    resp_any_g.delete();
    unknown_g.delete();
    wr_fail_g.delete();
    poison_any.delete();
  endfunction

  function automatic void bfm_abort(bit keep_todo);
    if (!keep_todo) begin
      aw_todo.delete();
      ar_todo.delete();
    end
    w_todo.delete();
    w_ready_at.delete();
    w_beat = 0;
    rd_out.delete();
    b_out.delete();
    aw_cur = null;
    ar_cur = null;
  endfunction

  // address handshakes, AR ordered before AW of the same cycle
  function automatic void on_ar(rd_rec r);
    bit [26:0] g;
    g = r.addr[36:10];
    r.ar_cycle = cycle;
    r.first_cycle = -1;
    r.beats_seen = 0;
    if (first_ar_cycle < 0) first_ar_cycle = cycle;
    last_ar_cycle = cycle;
    ar_handshakes++;
    if (r.beats != 1 || r.size != 3'd6 || !model_enable) begin
      r.exp_resp = RespSlverr;
      r.snap = '0;
    end else if (poisoned.exists(g)) begin
      r.exp_resp = RespSlverr;
      r.snap = '0;
    end else begin
      r.exp_resp = RespOkay;
      r.snap = ref_get(r.addr[36:6]);
      r.zero_ok = zeroing.exists(g);
      r.resp_any = resp_any_g.exists(g);
      r.unchecked = unknown_g.exists(g);
    end
    rd_out.push_back(r);
  endfunction

  function automatic void on_aw(wr_rec w);
    bit [26:0] g;
    line_t value;
    g = w.addr[36:10];
    w.aw_cycle = cycle;
    last_aw_cycle = cycle;
    aw_handshakes++;
    w.applied = 0;
    if (w.len != 0 || w.size != 3'd6 || !model_enable) begin
      w.exp_resp = RespSlverr;
    end else if (wr_fail_g.exists(g)) begin
      w.exp_resp = RespSlverr;
    end else begin
      w.exp_resp = RespOkay;
      w.resp_any = resp_any_g.exists(g);
      value = ref_get(w.addr[36:6]);
      for (int b = 0; b < 64; b++) if (w.strb[b]) value[8*b+:8] = w.data[8*b+:8];
      ref_line[w.addr[36:6]] = value;
      touched[g] = 1;
      w.applied = 1;
    end
    b_out.push_back(w);
  endfunction

  function automatic string first_diff(line_t want, line_t got);
    for (int b = 0; b < 64; b++)
      if (want[8*b+:8] != got[8*b+:8])
        return $sformatf("byte %0d expected %02h got %02h", b, want[8*b+:8], got[8*b+:8]);
    return "";
  endfunction

  function automatic void on_r(bit [7:0] id, line_t data, bit [1:0] resp, bit last);
    int k;
    rd_rec r;
    string why;
    k = -1;
    foreach (rd_out[i]) begin
      if (rd_out[i].id == id) begin
        k = i;
        break;
      end
    end
    if (k < 0) fail($sformatf("R beat with id %0h and no read outstanding", id));
    r = rd_out[k];
    why = "";
    if (!r.unchecked) begin
      if (resp == RespOkay && (r.exp_resp == RespOkay || r.resp_any)) begin
        if (r.exp_resp != RespOkay && !r.resp_any) why = "OKAY where SLVERR was expected";
        else if (data != r.snap && !(r.zero_ok && data == '0)) why = first_diff(r.snap, data);
      end else if (resp == RespSlverr && (r.exp_resp == RespSlverr || r.resp_any)) begin
        if (data != '0) why = "SLVERR with data not zero";
      end else begin
        why = $sformatf("resp %0d, expected %0d", resp, r.exp_resp);
      end
    end
    if (why != "")
      fail($sformatf("read %0d id %0h addr %h (AR at %0d): %s", r.idx, r.id, r.addr, r.ar_cycle, why));
    if (last != (r.beats_seen == r.beats - 1))
      fail($sformatf("read %0d rlast %0d on beat %0d of %0d", r.idx, last, r.beats_seen, r.beats));
    if (r.first_cycle < 0) r.first_cycle = cycle;
    r.beats_seen++;
    r_beats++;
    if (first_r_cycle < 0) first_r_cycle = cycle;
    last_r_cycle = cycle;
    last_rsp_cycle = cycle;
    if (r.beats_seen == r.beats) begin
      last_rd_latency = r.first_cycle - r.ar_cycle;
      rd_done++;
      rd_out.delete(k);
    end
  endfunction

  function automatic void on_b(bit [7:0] id, bit [1:0] resp);
    wr_rec w;
    if (b_out.size() == 0) fail($sformatf("B with id %0h and no write outstanding", id));
    w = b_out.pop_front();
    if (w.id != id) fail($sformatf("B id %0h, expected %0h (write %0d, AW order)", id, w.id, w.idx));
    if (resp != w.exp_resp && !(w.resp_any && (resp == RespOkay || resp == RespSlverr)))
      fail($sformatf("write %0d addr %h B resp %0d, expected %0d", w.idx, w.addr, resp, w.exp_resp));
    wr_done++;
    last_rsp_cycle = cycle;
  endfunction


  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      bfm_abort(drive_in_reset);
      s_wvalid <= 0;
      s_rready <= 0;
      s_bready <= 0;
      if (!drive_in_reset) begin
        s_awvalid <= 0;
        s_arvalid <= 0;
      end else begin
        if (ar_todo.size() > 0) begin
          s_arvalid <= 1;
          s_arid <= ar_todo[0].id;
          s_araddr <= ar_todo[0].addr;
          s_arlen <= 8'(ar_todo[0].beats - 1);
          s_arsize <= ar_todo[0].size;
          s_arburst <= 2'd1;
        end
        if (aw_todo.size() > 0) begin
          s_awvalid <= 1;
          s_awid <= aw_todo[0].id;
          s_awaddr <= aw_todo[0].addr;
          s_awlen <= aw_todo[0].len;
          s_awsize <= aw_todo[0].size;
          s_awburst <= 2'd1;
        end
      end
    end else begin
      // requests shown during reset
      if (s_arvalid && ar_cur == null) ar_cur = ar_todo.pop_front();
      if (s_awvalid && aw_cur == null) begin
        aw_cur = aw_todo.pop_front();
        w_todo.push_back(aw_cur);
        w_ready_at.push_back(cycle);
      end

      // handshakes
      if (s_arvalid && s_arready) begin
        if (ar_cur == null) ar_cur = ar_todo.pop_front();
        on_ar(ar_cur);
        ar_cur = null;
      end
      if (s_awvalid && s_awready) begin
        if (aw_cur == null) begin
          aw_cur = aw_todo.pop_front();
          w_todo.push_back(aw_cur);
          w_ready_at.push_back(cycle + longint'(w_lag));
        end
        on_aw(aw_cur);
        aw_cur = null;
      end
      if (s_wvalid && s_wready) begin
        w_beat++;
        if (w_beat == int'(w_todo[0].len) + 1) begin
          void'(w_todo.pop_front());
          void'(w_ready_at.pop_front());
          w_beat = 0;
        end
      end
      if (s_rvalid && s_rready) on_r(s_rid, s_rdata, s_rresp, s_rlast);
      if (s_bvalid && s_bready) on_b(s_bid, s_bresp);
      if (rd_out.size() > rd_out_max) rd_out_max = rd_out.size();
      if (b_out.size() > wr_out_max) wr_out_max = b_out.size();

      // read address, held back while ar_limit reads are outstanding
      if (!(s_arvalid && !s_arready)) begin
        if (ar_cur == null && ar_todo.size() > 0 && !chance(ar_gap_pct) &&
            (ar_limit == 0 || rd_out.size() < ar_limit))
          ar_cur = ar_todo.pop_front();
        if (ar_cur != null) begin
          s_arvalid <= 1;
          s_arid <= ar_cur.id;
          s_araddr <= ar_cur.addr;
          s_arlen <= 8'(ar_cur.beats - 1);
          s_arsize <= ar_cur.size;
          s_arburst <= 2'(rnd() % 3);
        end else begin
          s_arvalid <= 0;
        end
      end

      // write address, with its data queued once the address is shown
      if (!(s_awvalid && !s_awready)) begin
        if (aw_cur == null && aw_todo.size() > 0 && !chance(aw_gap_pct)) begin
          aw_cur = aw_todo.pop_front();
          w_todo.push_back(aw_cur);
          w_ready_at.push_back(cycle + longint'(w_lag));
        end
        if (aw_cur != null) begin
          s_awvalid <= 1;
          s_awid <= aw_cur.id;
          s_awaddr <= aw_cur.addr;
          s_awlen <= aw_cur.len;
          s_awsize <= aw_cur.size;
          s_awburst <= 2'(rnd() % 3);
        end else begin
          s_awvalid <= 0;
        end
      end

      // write data
      if (!(s_wvalid && !s_wready)) begin
        if (w_todo.size() > 0 && w_ready_at[0] <= cycle && !chance(w_gap_pct)) begin
          s_wvalid <= 1;
          s_wdata <= w_beat == 0 ? w_todo[0].data : {16{rnd()}};
          s_wstrb <= w_todo[0].strb;
          s_wlast <= w_beat == int'(w_todo[0].len);
        end else begin
          s_wvalid <= 0;
        end
      end

      s_rready <= chance(rready_pct);
      s_bready <= chance(bready_pct);
    end
  end

  // request helpers
  function automatic wr_rec wr_line_rec(bit [26:0] g, int l, line_t data, bit [63:0] strb = '1,
                                        bit [7:0] id = 0);
    wr_rec w;
    w = new();
    w.idx = wr_seq++;
    w.id = id;
    w.addr = {g, 4'(l), 6'(rnd())};
    w.len = 0;
    w.size = 3'd6;
    w.data = data;
    w.strb = strb;
    w.resp_any = 0;
    aw_todo.push_back(w);
    return w;
  endfunction

  function automatic void wr_line(bit [26:0] g, int l, line_t data, bit [63:0] strb = '1,
                                  bit [7:0] id = 0);
    void'(wr_line_rec(g, l, data, strb, id));
  endfunction

  // index of the oldest write not yet answered
  function automatic int unsigned oldest_write();
    if (b_out.size() > 0) return b_out[0].idx;
    if (aw_cur != null) return aw_cur.idx;
    if (aw_todo.size() > 0) return aw_todo[0].idx;
    return wr_seq;
  endfunction

  function automatic void wr_bad(bit [36:0] addr, bit [7:0] len, bit [2:0] size, bit [7:0] id = 0);
    wr_rec w;
    w = new();
    w.idx = wr_seq++;
    w.id = id;
    w.addr = addr;
    w.len = len;
    w.size = size;
    w.data = {16{rnd()}};
    w.strb = '1;
    aw_todo.push_back(w);
  endfunction

  function automatic void rd_line(bit [26:0] g, int l, bit [7:0] id = 0);
    rd_rec r;
    r = new();
    r.idx = rd_seq++;
    r.id = id;
    r.addr = {g, 4'(l), 6'(rnd())};
    r.size = 3'd6;
    r.beats = 1;
    r.exp_resp = RespOkay;
    ar_todo.push_back(r);
  endfunction

  function automatic void rd_bad(bit [36:0] addr, bit [7:0] len, bit [2:0] size, bit [7:0] id = 0);
    rd_rec r;
    r = new();
    r.idx = rd_seq++;
    r.id = id;
    r.addr = addr;
    r.size = size;
    r.beats = int'(len) + 1;
    r.exp_resp = RespSlverr;
    ar_todo.push_back(r);
  endfunction

  function automatic void wr_granule(bit [26:0] g, granule_t data, bit [7:0] id = 0);
    for (int l = 0; l < 16; l++) wr_line(g, l, data[512*l+:512], '1, id);
  endfunction

  function automatic void rd_granule(bit [26:0] g, bit [7:0] id = 0);
    for (int l = 0; l < 16; l++) rd_line(g, l, id);
  endfunction

  function automatic int pending();
    return aw_todo.size() + ar_todo.size() + w_todo.size() + rd_out.size() + b_out.size() +
        (aw_cur != null) + (ar_cur != null);
  endfunction

  task automatic drain(int limit = 200000, string what = "traffic");
    longint start;
    start = cycle;
    while (pending() != 0) begin
      @(posedge clk);
      if (cycle - start > limit)
        fail($sformatf("%s did not drain in %0d cycles (%0d reads, %0d writes outstanding)", what,
                       limit, rd_out.size(), b_out.size()));
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask



