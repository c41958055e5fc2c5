module jg_tb_dram (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         awvalid,
  output logic         awready,
  input  logic [  5:0] awid,
  input  logic [ 35:0] awaddr,
  input  logic [  7:0] awlen,
  input  logic [  2:0] awsize,
  input  logic [  1:0] awburst,
  input  logic         wvalid,
  output logic         wready,
  input  logic [511:0] wdata,
  input  logic [ 63:0] wstrb,
  input  logic         wlast,
  output logic         bvalid,
  input  logic         bready,
  output logic [  5:0] bid,
  output logic [  1:0] bresp,
  input  logic         arvalid,
  output logic         arready,
  input  logic [  5:0] arid,
  input  logic [ 35:0] araddr,
  input  logic [  7:0] arlen,
  input  logic [  2:0] arsize,
  input  logic [  1:0] arburst,
  output logic         rvalid,
  input  logic         rready,
  output logic [  5:0] rid,
  output logic [511:0] rdata,
  output logic [  1:0] rresp,
  output logic         rlast
);

  localparam int RdMax = 32;
  localparam int WrMax = 16;

  typedef struct {
    bit [5:0]  id;
    bit [35:0] addr;
    int        beats;
    int        beats_done;
    longint    due;
    bit [1:0]  resp;
    bit [1:0]  refused;
  } burst_t;

  // storage, one entry per 64-B beat
  bit [511:0] mem[bit [29:0]];

  // knobs
  int rd_latency = 24;
  int wr_latency = 12;
  int jitter = 8;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  bit [1:0] rd_err[bit [27:0]];
  bit [1:0] wr_err[bit [27:0]];
  bit [1:0] wr_err_table = 0;
  bit [27:0] data_first = 0;
  bit [27:0] data_last = 0;
  bit [4:0] stt_base = 0;

  // random refusal of one burst in refuse_one_in, inside an address range and a cycle window
  int refuse_one_in = 0;
  bit [35:0] refuse_low = 0;
  bit [35:0] refuse_high = 0;
  longint refuse_from = 0;
  longint refuse_until = 0;
  int unsigned rd_refused = 0;
  int unsigned wr_refused = 0;
  bit refused_line[bit [29:0]];
  bit [29:0] refusal_line[$];
  longint refusal_cycle[$];
  int refused_run[bit [29:0]];
  bit refused_thrice[bit [29:0]];

  // counters
  longint cycle = 0;
  int unsigned rd_beats = 0;
  int unsigned wr_beats = 0;
  int unsigned rd_beats_data = 0;
  int unsigned rd_beats_table = 0;
  int unsigned wr_beats_data = 0;
  int unsigned rd_errs_sent = 0;
  int unsigned wr_errs_sent = 0;
  int unsigned wr_errs_answered = 0;
  int unsigned wr_errs_table = 0;
  int unsigned wr_to_sector[bit [27:0]];
  int protocol_errors = 0;
  string protocol_msg = "";
  int rd_outstanding_max = 0;
  int wr_outstanding_max = 0;

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  bit [511:0] w_early_data[$];
  bit w_early_last[$];
  bit [63:0] w_early_strb[$];
  int rd_active;
  bit [35:0] r_addr;
  bit rd_busy;
  bit [63:0] rnd_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 7;
    rnd_state ^= rnd_state << 17;
    return rnd_state[31:0];
  endfunction

  function automatic void seed(int unsigned value);
    rnd_state = {32'h5bd1_e995, value} ^ 64'h9e37_79b9_7f4a_7c15;
    if (rnd_state == 0) rnd_state = 1;
  endfunction

  function automatic void proto_err(string msg);
    protocol_errors++;
    if (protocol_msg == "") protocol_msg = msg;
  endfunction

  function automatic bit [511:0] read_beat(bit [35:0] addr);
    if (mem.exists(addr[35:6])) return mem[addr[35:6]];
    return '0;
  endfunction

  function automatic void write_beat(bit [35:0] addr, bit [511:0] data);
    mem[addr[35:6]] = data;
  endfunction

  function automatic bit [7:0] read_byte(bit [35:0] addr);
    bit [511:0] beat;
    beat = read_beat(addr);
    return beat[8*addr[5:0]+:8];
  endfunction

  function automatic void write_byte(bit [35:0] addr, bit [7:0] value);
    bit [511:0] beat;
    beat = read_beat(addr);
    beat[8*addr[5:0]+:8] = value;
    mem[addr[35:6]] = beat;
  endfunction

  function automatic bit in_data(bit [35:0] addr);
    return addr[35:8] >= data_first && addr[35:8] <= data_last;
  endfunction

  function automatic bit in_table(bit [35:0] addr);
    return addr[35:31] == stt_base;
  endfunction

  // the random stream is drawn only while refusals are on, so that other tests see the same stream
  function automatic bit [1:0] refuse(bit [35:0] addr, bit [7:0] len, bit write);
    bit [1:0] resp;
    if (refuse_one_in <= 0 || cycle < refuse_from || cycle >= refuse_until) return 0;
    if (addr < refuse_low || addr > refuse_high) return 0;
    resp = 0;
    if (rnd() % refuse_one_in == 0) resp = rnd() % 2 == 0 ? 2'd2 : 2'd3;
    for (int b = 0; b <= int'(len); b++) begin
      bit [29:0] line;
      line = addr[35:6] + 30'(b);
      if (resp != 0) begin
        refused_line[line] = 1;
        refusal_line.push_back(line);
        refusal_cycle.push_back(cycle);
      end
      if (write) begin
        refused_run[line] = resp != 0 ? (refused_run.exists(line) ? refused_run[line] + 1 : 1) : 0;
        if (refused_run[line] >= 3) refused_thrice[line] = 1;
      end
    end
    return resp;
  endfunction

  function automatic void check_burst(string kind, bit [35:0] addr, bit [7:0] len, bit [2:0] size,
                                      bit [1:0] burst);
    if (len > 3) proto_err($sformatf("%s len %0d", kind, len));
    if (size != 3'd6) proto_err($sformatf("%s size %0d", kind, size));
    if (burst != 2'd1) proto_err($sformatf("%s burst %0d", kind, burst));
    if (addr[5:0] != 0) proto_err($sformatf("%s address %h not beat aligned", kind, addr));
    if (32'(addr[7:6]) + 32'(len) > 3)
      proto_err($sformatf("%s address %h len %0d crosses a sector", kind, addr, len));
  endfunction

  function automatic void abort_all();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_early_data.delete();
    w_early_last.delete();
    w_early_strb.delete();
    rd_busy = 0;
  endfunction

  // write data to the oldest address with beats left
  function automatic void take_w(bit [511:0] data, bit [63:0] strb, bit last);
    int k;
    bit [511:0] beat;
    bit [35:0] addr;
    k = -1;
    foreach (aw_q[i]) begin
      if (aw_q[i].beats_done < aw_q[i].beats) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      w_early_data.push_back(data);
      w_early_strb.push_back(strb);
      w_early_last.push_back(last);
      return;
    end
    addr = aw_q[k].addr + 36'(64 * aw_q[k].beats_done);
    if (wr_err.exists(addr[35:8])) begin
      aw_q[k].resp = wr_err[addr[35:8]];
    end else if (wr_err_table != 0 && in_table(addr)) begin
      aw_q[k].resp = wr_err_table;
    end else if (aw_q[k].refused != 0) begin
      aw_q[k].resp = aw_q[k].refused;
    end else begin
      beat = read_beat(addr);
      for (int b = 0; b < 64; b++) if (strb[b]) beat[8*b+:8] = data[8*b+:8];
      mem[addr[35:6]] = beat;
    end
    if (wr_to_sector.exists(addr[35:8])) wr_to_sector[addr[35:8]]++;
    else wr_to_sector[addr[35:8]] = 1;
    wr_beats++;
    if (in_data(addr)) wr_beats_data++;
    aw_q[k].beats_done++;
    if (last != (aw_q[k].beats_done == aw_q[k].beats))
      proto_err($sformatf("wlast %0d on beat %0d of %0d", last, aw_q[k].beats_done, aw_q[k].beats));
    if (aw_q[k].beats_done == aw_q[k].beats) begin
      aw_q[k].due = cycle + longint'(wr_latency) + longint'(jitter > 0 ? rnd() % jitter : 0);
      if (aw_q[k].resp != 0) wr_errs_sent++;
      b_q.push_back(aw_q[k]);
      aw_q.delete(k);
    end
  endfunction

  // oldest burst of a randomly chosen ID whose response is due
  function automatic int pick(ref burst_t q[$]);
    bit [5:0] seen[$];
    int cand[$];
    foreach (q[i]) begin
      bit older;
      older = 0;
      foreach (seen[j]) if (seen[j] == q[i].id) older = 1;
      if (!older) begin
        seen.push_back(q[i].id);
        if (q[i].due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[rnd()%cand.size()];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_all();
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      bvalid  <= 0;
      rvalid  <= 0;
      rlast   <= 0;
      rid     <= 0;
      bid     <= 0;
      rdata   <= 0;
      rresp   <= 0;
      bresp   <= 0;
    end else begin
      cycle++;

      // address and data handshakes
      if (arvalid && arready) begin
        burst_t t;
        check_burst("AR", araddr, arlen, arsize, arburst);
        t.id = arid;
        t.addr = araddr;
        t.beats = int'(arlen) + 1;
        t.beats_done = 0;
        t.due = cycle + longint'(rd_latency) + longint'(jitter > 0 ? rnd() % jitter : 0);
        t.resp = 0;
        t.refused = refuse(araddr, arlen, 0);
        if (t.refused != 0) rd_refused++;
        rd_q.push_back(t);
        if (rd_q.size() > RdMax) proto_err($sformatf("%0d reads outstanding", rd_q.size()));
        if (rd_q.size() > rd_outstanding_max) rd_outstanding_max = rd_q.size();
      end
      if (awvalid && awready) begin
        burst_t t;
        check_burst("AW", awaddr, awlen, awsize, awburst);
        t.id = awid;
        t.addr = awaddr;
        t.beats = int'(awlen) + 1;
        t.beats_done = 0;
        t.due = 0;
        t.resp = 0;
        t.refused = refuse(awaddr, awlen, 1);
        if (t.refused != 0) wr_refused++;
        aw_q.push_back(t);
        if (aw_q.size() + b_q.size() > WrMax)
          proto_err($sformatf("%0d writes outstanding", aw_q.size() + b_q.size()));
        if (aw_q.size() + b_q.size() > wr_outstanding_max)
          wr_outstanding_max = aw_q.size() + b_q.size();
        while (w_early_data.size() > 0 && aw_q[aw_q.size()-1].beats_done < aw_q[aw_q.size()-1].beats) begin
          bit [511:0] d;
          bit [63:0] m;
          bit l;
          d = w_early_data.pop_front();
          m = w_early_strb.pop_front();
          l = w_early_last.pop_front();
          take_w(d, m, l);
        end
      end
      if (wvalid && wready) take_w(wdata, wstrb, wlast);

      // read data
      if (rvalid && rready) begin
        rd_beats++;
        if (in_data(r_addr)) rd_beats_data++;
        if (in_table(r_addr)) rd_beats_table++;
        if (rresp != 0) rd_errs_sent++;
        rd_q[rd_active].beats_done++;
        if (rd_q[rd_active].beats_done == rd_q[rd_active].beats) begin
          rd_q.delete(rd_active);
          rd_busy = 0;
        end
      end
      if (!(rvalid && !rready)) begin
        if (!rd_busy) begin
          rd_active = pick(rd_q);
          rd_busy = rd_active >= 0;
        end
        if (rd_busy) begin
          r_addr = rd_q[rd_active].addr + 36'(64 * rd_q[rd_active].beats_done);
          rvalid <= 1;
          rid <= rd_q[rd_active].id;
          rlast <= rd_q[rd_active].beats_done + 1 == rd_q[rd_active].beats;
          if (rd_err.exists(r_addr[35:8])) begin
            rresp <= rd_err[r_addr[35:8]];
            rdata <= {16{32'hdead_beef}};
          end else if (rd_q[rd_active].refused != 0) begin
            rresp <= rd_q[rd_active].refused;
            rdata <= {16{32'hdead_beef}};
          end else begin
            rresp <= 0;
            rdata <= read_beat(r_addr);
          end
        end else begin
          rvalid <= 0;
          rlast  <= 0;
        end
      end

      // write responses
      if (bvalid && bready) begin
        if (bresp != 0) wr_errs_answered++;
        if (bresp != 0 && in_table(b_q[0].addr)) wr_errs_table++;
        void'(b_q.pop_front());
      end
      if (!(bvalid && !bready)) begin
        int k;
        k = pick(b_q);
        if (k >= 0) begin
          burst_t t;
          t = b_q[k];
          b_q.delete(k);
          b_q.push_front(t);
          bvalid <= 1;
          bid <= t.id;
          bresp <= t.resp;
        end else begin
          bvalid <= 0;
        end
      end

      arready <= (rnd() % 100) < ar_ready_pct;
      awready <= (rnd() % 100) < aw_ready_pct;
      wready  <= (rnd() % 100) < w_ready_pct;
    end
  end

endmodule
