module jg_tb_dram #(
    parameter int Channels = 1,
    parameter int AddrW = 36
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic [Channels-1:0]               awvalid,
  output logic [Channels-1:0]               awready,
  input  logic [Channels-1:0][   5:0]       awid,
  input  logic [Channels-1:0][AddrW-1:0]    awaddr,
  input  logic [Channels-1:0][   7:0]       awlen,
  input  logic [Channels-1:0][   2:0]       awsize,
  input  logic [Channels-1:0][   1:0]       awburst,
  input  logic [Channels-1:0]               wvalid,
  output logic [Channels-1:0]               wready,
  input  logic [Channels-1:0][ 511:0]       wdata,
  input  logic [Channels-1:0][  63:0]       wstrb,
  input  logic [Channels-1:0]               wlast,
  output logic [Channels-1:0]               bvalid,
  input  logic [Channels-1:0]               bready,
  output logic [Channels-1:0][   5:0]       bid,
  output logic [Channels-1:0][   1:0]       bresp,
  input  logic [Channels-1:0]               arvalid,
  output logic [Channels-1:0]               arready,
  input  logic [Channels-1:0][   5:0]       arid,
  input  logic [Channels-1:0][AddrW-1:0]    araddr,
  input  logic [Channels-1:0][   7:0]       arlen,
  input  logic [Channels-1:0][   2:0]       arsize,
  input  logic [Channels-1:0][   1:0]       arburst,
  output logic [Channels-1:0]               rvalid,
  input  logic [Channels-1:0]               rready,
  output logic [Channels-1:0][   5:0]       rid,
  output logic [Channels-1:0][ 511:0]       rdata,
  output logic [Channels-1:0][   1:0]       rresp,
  output logic [Channels-1:0]               rlast
);

  localparam int RdMax = 32;
  localparam int WrMax = 16;
  localparam int MaxChannels = 2;

  typedef struct {
    bit [5:0]  id;
    bit [35:0] addr;
    int        beats;
    int        beats_done;
    longint    due;
    bit [1:0]  resp;
    bit [1:0]  refused;
    bit [1:0]  injected;
  } burst_t;

  // one global image, one entry per 64-B beat, and the sectors that tests placed by backdoor
  bit [511:0] mem[bit [29:0]];
  bit placed[bit [27:0]];

  // knobs of every channel
  int rd_latency = 24;
  int wr_latency = 12;
  int jitter = 8;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  bit [1:0] rd_err[bit [27:0]];
  bit [1:0] wr_err[bit [27:0]];
  bit [1:0] wr_err_table = 0;
  // the next read burst of a sector only, then the entry is removed
  bit [1:0] rd_err_next[bit [27:0]];
  int unsigned rd_err_next_taken = 0;
  bit [27:0] data_first = 0;
  bit [27:0] data_last = 0;
  bit [4:0] stt_base = 0;

  // channel knobs, where -1 takes the knob of every channel
  int channel_rd_latency[MaxChannels] = '{-1, -1};
  int channel_wr_latency[MaxChannels] = '{-1, -1};
  int channel_jitter[MaxChannels] = '{-1, -1};
  int channel_ar_ready_pct[MaxChannels] = '{-1, -1};
  int channel_aw_ready_pct[MaxChannels] = '{-1, -1};
  int channel_w_ready_pct[MaxChannels] = '{-1, -1};
  int channel_r_gap[MaxChannels] = '{0, 0};
  longint channel_stall_from[MaxChannels] = '{0, 0};
  longint channel_stall_until[MaxChannels] = '{0, 0};
  bit channel_r_hold[MaxChannels] = '{0, 0};
  bit channel_b_hold[MaxChannels] = '{0, 0};

  // channel error injection on the next bursts
  int channel_rd_err_count[MaxChannels] = '{0, 0};
  int channel_wr_err_count[MaxChannels] = '{0, 0};
  bit [1:0] channel_err_resp[MaxChannels] = '{2'd2, 2'd2};
  bit [27:0] channel_rd_err_sector[MaxChannels] = '{0, 0};
  bit [27:0] channel_wr_err_sector[MaxChannels] = '{0, 0};
  int unsigned channel_rd_errs_injected[MaxChannels] = '{0, 0};
  int unsigned channel_wr_errs_injected[MaxChannels] = '{0, 0};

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

  // counters of every channel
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

  // counters per channel
  int unsigned channel_rd_beats[MaxChannels];
  int unsigned channel_wr_beats[MaxChannels];
  int unsigned channel_rd_beats_data[MaxChannels];
  int unsigned channel_wr_beats_data[MaxChannels];
  int unsigned channel_rd_beats_table[MaxChannels];
  int unsigned channel_wr_beats_table[MaxChannels];
  int unsigned channel_rd_bursts[MaxChannels];
  int unsigned channel_wr_bursts[MaxChannels];
  int channel_rd_outstanding_max[MaxChannels];
  int channel_wr_outstanding_max[MaxChannels];
  longint r_both_cycles = 0;
  longint ar_both_cycles = 0;
  longint aw_both_cycles = 0;
  longint w_both_cycles = 0;

  burst_t rd_q[Channels][$];
  burst_t aw_q[Channels][$];
  burst_t b_q[Channels][$];
  bit [511:0] w_early_data[Channels][$];
  bit w_early_last[Channels][$];
  bit [63:0] w_early_strb[Channels][$];
  int rd_active[Channels];
  bit [35:0] r_addr[Channels];
  bit rd_busy[Channels];
  longint r_next_cycle[Channels];
  int unsigned rd_in_flight[bit [27:0]];
  int unsigned wr_in_flight[bit [27:0]];
  bit [63:0] rnd_state = 64'h9e37_79b9_7f4a_7c15;
  bit [63:0] channel_rnd_state[MaxChannels] = '{64'h2f6b_3c11_c2b2_ae3d, 64'h27d4_eb4f_1656_67b1};

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 7;
    rnd_state ^= rnd_state << 17;
    return rnd_state[31:0];
  endfunction

  function automatic int unsigned channel_rnd(int c);
    bit [63:0] state;
    state = channel_rnd_state[c];
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    channel_rnd_state[c] = state;
    return state[31:0];
  endfunction

  function automatic void seed(int unsigned value);
    rnd_state = {32'h5bd1_e995, value} ^ 64'h9e37_79b9_7f4a_7c15;
    if (rnd_state == 0) rnd_state = 1;
    for (int c = 0; c < Channels; c++) begin
      channel_rnd_state[c] = {32'h2f6b_3c11 + 32'(c), value} ^ 64'hc2b2_ae3d_27d4_eb4f;
      if (channel_rnd_state[c] == 0) channel_rnd_state[c] = 1;
    end
  endfunction

  function automatic void proto_err(string msg);
    protocol_errors++;
    if (protocol_msg == "") protocol_msg = msg;
  endfunction

  // address map
  function automatic int channel_of(bit [35:0] addr);
    bit hash;
    hash = addr[8] ^ addr[13] ^ addr[18] ^ addr[23] ^ addr[28] ^ addr[33];
    return Channels == 1 ? 0 : int'(hash);
  endfunction

  function automatic int sector_channel(bit [27:0] sector);
    return channel_of({sector, 8'b0});
  endfunction

  function automatic bit [35:0] local_addr(bit [35:0] addr);
    if (Channels == 1) return addr;
    return {1'b0, addr[35:9], addr[7:0]};
  endfunction

  // bit 8 is the only one dropped, and every other hash bit is at 9 or above
  function automatic bit [35:0] global_addr(int c, bit [35:0] local_address);
    bit [35:0] addr;
    if (Channels == 1) return local_address;
    addr = {local_address[34:8], 1'b0, local_address[7:0]};
    addr[8] = 1'(c) ^ addr[13] ^ addr[18] ^ addr[23] ^ addr[28] ^ addr[33];
    return addr;
  endfunction

  // knobs in force on a channel
  function automatic int rd_latency_of(int c);
    return channel_rd_latency[c] >= 0 ? channel_rd_latency[c] : rd_latency;
  endfunction

  function automatic int wr_latency_of(int c);
    return channel_wr_latency[c] >= 0 ? channel_wr_latency[c] : wr_latency;
  endfunction

  function automatic int jitter_of(int c);
    return channel_jitter[c] >= 0 ? channel_jitter[c] : jitter;
  endfunction

  function automatic longint delay(int c, int latency);
    int unsigned spread;
    int unsigned extra;
    spread = unsigned'(jitter_of(c));
    extra = jitter_of(c) > 0 ? channel_rnd(c) % spread : 0;
    return longint'(latency) + longint'(extra);
  endfunction

  function automatic bit ready_draw(int c, int channel_pct, int pct, longint when);
    bit draw;
    draw = (channel_rnd(c) % 100) < (channel_pct >= 0 ? channel_pct : pct);
    return draw && !(when >= channel_stall_from[c] && when < channel_stall_until[c]);
  endfunction

  function automatic void clear_channel_counts();
    for (int c = 0; c < MaxChannels; c++) begin
      channel_rd_beats[c] = 0;
      channel_wr_beats[c] = 0;
      channel_rd_beats_data[c] = 0;
      channel_wr_beats_data[c] = 0;
      channel_rd_beats_table[c] = 0;
      channel_wr_beats_table[c] = 0;
      channel_rd_bursts[c] = 0;
      channel_wr_bursts[c] = 0;
      channel_rd_outstanding_max[c] = 0;
      channel_wr_outstanding_max[c] = 0;
    end
    r_both_cycles = 0;
    ar_both_cycles = 0;
    aw_both_cycles = 0;
    w_both_cycles = 0;
  endfunction

  // backdoor on global addresses
  function automatic bit [511:0] read_beat(bit [35:0] addr);
    if (mem.exists(addr[35:6])) return mem[addr[35:6]];
    return '0;
  endfunction

  function automatic void write_beat(bit [35:0] addr, bit [511:0] data);
    mem[addr[35:6]] = data;
    placed[addr[35:8]] = 1;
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
    placed[addr[35:8]] = 1;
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

  // burst shape is checked on the local address and the region on the global one. Blocks that a
  // test placed outside the data region may be read and written like any other sector.
  function automatic void check_burst(string kind, int c, bit [35:0] local_address,
                                      bit [35:0] addr, bit [7:0] len, bit [2:0] size,
                                      bit [1:0] burst);
    string where;
    where = $sformatf("%s channel %0d", kind, c);
    if (len > 3) proto_err($sformatf("%s len %0d", where, len));
    if (size != 3'd6) proto_err($sformatf("%s size %0d", where, size));
    if (burst != 2'd1) proto_err($sformatf("%s burst %0d", where, burst));
    if (local_address[5:0] != 0)
      proto_err($sformatf("%s address %h not beat aligned", where, local_address));
    if (32'(local_address[7:6]) + 32'(len) > 3)
      proto_err($sformatf("%s address %h len %0d crosses a sector", where, local_address, len));
    if (!in_data(addr) && !in_table(addr) && !placed.exists(addr[35:8]))
      proto_err($sformatf("%s address %h (global %h) outside the table and data regions", where,
                          local_address, addr));
  endfunction

  function automatic void count_in(ref int unsigned counts[bit [27:0]], input bit [27:0] sector);
    if (counts.exists(sector)) counts[sector]++;
    else counts[sector] = 1;
  endfunction

  function automatic void count_out(ref int unsigned counts[bit [27:0]], input bit [27:0] sector);
    if (counts.exists(sector)) begin
      counts[sector]--;
      if (counts[sector] == 0) counts.delete(sector);
    end
  endfunction

  function automatic void abort_all();
    for (int c = 0; c < Channels; c++) begin
      rd_q[c].delete();
      aw_q[c].delete();
      b_q[c].delete();
      w_early_data[c].delete();
      w_early_last[c].delete();
      w_early_strb[c].delete();
      rd_busy[c] = 0;
      r_next_cycle[c] = 0;
    end
    rd_in_flight.delete();
    wr_in_flight.delete();
  endfunction

  // write data to the oldest address of the channel with beats left
  function automatic void take_w(int c, bit [511:0] data, bit [63:0] strb, bit last);
    int k;
    bit [511:0] beat;
    bit [35:0] addr;
    k = -1;
    for (int i = 0; i < aw_q[c].size(); i++) begin
      if (aw_q[c][i].beats_done < aw_q[c][i].beats) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      w_early_data[c].push_back(data);
      w_early_strb[c].push_back(strb);
      w_early_last[c].push_back(last);
      return;
    end
    addr = aw_q[c][k].addr + 36'(64 * aw_q[c][k].beats_done);
    if (wr_err.exists(addr[35:8])) begin
      aw_q[c][k].resp = wr_err[addr[35:8]];
    end else if (wr_err_table != 0 && in_table(addr)) begin
      aw_q[c][k].resp = wr_err_table;
    end else if (aw_q[c][k].refused != 0) begin
      aw_q[c][k].resp = aw_q[c][k].refused;
    end else if (aw_q[c][k].injected != 0) begin
      aw_q[c][k].resp = aw_q[c][k].injected;
    end else begin
      beat = read_beat(addr);
      for (int b = 0; b < 64; b++) if (strb[b]) beat[8*b+:8] = data[8*b+:8];
      mem[addr[35:6]] = beat;
    end
    if (wr_to_sector.exists(addr[35:8])) wr_to_sector[addr[35:8]]++;
    else wr_to_sector[addr[35:8]] = 1;
    wr_beats++;
    channel_wr_beats[c]++;
    if (in_data(addr)) begin
      wr_beats_data++;
      channel_wr_beats_data[c]++;
    end
    if (in_table(addr)) channel_wr_beats_table[c]++;
    aw_q[c][k].beats_done++;
    if (last != (aw_q[c][k].beats_done == aw_q[c][k].beats))
      proto_err($sformatf("channel %0d wlast %0d on beat %0d of %0d", c, last,
                          aw_q[c][k].beats_done, aw_q[c][k].beats));
    if (aw_q[c][k].beats_done == aw_q[c][k].beats) begin
      aw_q[c][k].due = cycle + delay(c, wr_latency_of(c));
      if (aw_q[c][k].resp != 0) wr_errs_sent++;
      b_q[c].push_back(aw_q[c][k]);
      aw_q[c].delete(k);
    end
  endfunction

  // oldest burst of a randomly chosen ID whose response is due
  function automatic int pick(int c, bit write);
    bit [5:0] seen[$];
    int cand[$];
    int size;
    size = write ? b_q[c].size() : rd_q[c].size();
    for (int i = 0; i < size; i++) begin
      burst_t t;
      bit older;
      t = write ? b_q[c][i] : rd_q[c][i];
      older = 0;
      foreach (seen[j]) if (seen[j] == t.id) older = 1;
      if (!older) begin
        seen.push_back(t.id);
        if (t.due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[channel_rnd(c)%cand.size()];
  endfunction

  function automatic void take_ar(int c);
    burst_t t;
    bit [35:0] local_address;
    local_address = 36'(araddr[c]);
    t.id = arid[c];
    t.addr = global_addr(c, local_address);
    check_burst("AR", c, local_address, t.addr, arlen[c], arsize[c], arburst[c]);
    if (wr_in_flight.exists(t.addr[35:8]))
      proto_err($sformatf("AR channel %0d of sector %h with a write in flight", c, t.addr[35:8]));
    count_in(rd_in_flight, t.addr[35:8]);
    t.beats = int'(arlen[c]) + 1;
    t.beats_done = 0;
    t.due = cycle + delay(c, rd_latency_of(c));
    t.resp = 0;
    t.refused = refuse(t.addr, arlen[c], 0);
    if (t.refused != 0) rd_refused++;
    t.injected = 0;
    if (rd_err_next.exists(t.addr[35:8])) begin
      t.injected = rd_err_next[t.addr[35:8]];
      rd_err_next.delete(t.addr[35:8]);
      rd_err_next_taken++;
    end
    if (channel_rd_err_count[c] > 0) begin
      channel_rd_err_count[c]--;
      t.injected = channel_err_resp[c];
      channel_rd_err_sector[c] = t.addr[35:8];
      channel_rd_errs_injected[c]++;
    end
    rd_q[c].push_back(t);
    channel_rd_bursts[c]++;
    if (rd_q[c].size() > RdMax)
      proto_err($sformatf("channel %0d: %0d reads outstanding", c, rd_q[c].size()));
    if (rd_q[c].size() > channel_rd_outstanding_max[c]) channel_rd_outstanding_max[c] = rd_q[c].size();
    if (rd_q[c].size() > rd_outstanding_max) rd_outstanding_max = rd_q[c].size();
  endfunction

  function automatic void take_aw(int c);
    burst_t t;
    bit [35:0] local_address;
    int writes;
    local_address = 36'(awaddr[c]);
    t.id = awid[c];
    t.addr = global_addr(c, local_address);
    check_burst("AW", c, local_address, t.addr, awlen[c], awsize[c], awburst[c]);
    if (rd_in_flight.exists(t.addr[35:8]))
      proto_err($sformatf("AW channel %0d of sector %h with a read in flight", c, t.addr[35:8]));
    count_in(wr_in_flight, t.addr[35:8]);
    t.beats = int'(awlen[c]) + 1;
    t.beats_done = 0;
    t.due = 0;
    t.resp = 0;
    t.refused = refuse(t.addr, awlen[c], 1);
    if (t.refused != 0) wr_refused++;
    t.injected = 0;
    if (channel_wr_err_count[c] > 0) begin
      channel_wr_err_count[c]--;
      t.injected = channel_err_resp[c];
      channel_wr_err_sector[c] = t.addr[35:8];
      channel_wr_errs_injected[c]++;
    end
    aw_q[c].push_back(t);
    channel_wr_bursts[c]++;
    writes = aw_q[c].size() + b_q[c].size();
    if (writes > WrMax) proto_err($sformatf("channel %0d: %0d writes outstanding", c, writes));
    if (writes > channel_wr_outstanding_max[c]) channel_wr_outstanding_max[c] = writes;
    if (writes > wr_outstanding_max) wr_outstanding_max = writes;
    while (w_early_data[c].size() > 0 &&
           aw_q[c][aw_q[c].size()-1].beats_done < aw_q[c][aw_q[c].size()-1].beats) begin
      bit [511:0] data;
      bit [63:0] strb;
      bit last;
      data = w_early_data[c].pop_front();
      strb = w_early_strb[c].pop_front();
      last = w_early_last[c].pop_front();
      take_w(c, data, strb, last);
    end
  endfunction

  // R beat taken
  function automatic void take_r(int c);
    int k;
    k = rd_active[c];
    rd_beats++;
    channel_rd_beats[c]++;
    if (in_data(r_addr[c])) begin
      rd_beats_data++;
      channel_rd_beats_data[c]++;
    end
    if (in_table(r_addr[c])) begin
      rd_beats_table++;
      channel_rd_beats_table[c]++;
    end
    if (rresp[c] != 0) rd_errs_sent++;
    rd_q[c][k].beats_done++;
    if (rd_q[c][k].beats_done == rd_q[c][k].beats) begin
      count_out(rd_in_flight, rd_q[c][k].addr[35:8]);
      rd_q[c].delete(k);
      rd_busy[c] = 0;
    end
    if (channel_r_gap[c] > 1) r_next_cycle[c] = cycle + longint'(channel_r_gap[c]);
  endfunction

  // next R beat, shown from the following cycle
  task automatic show_r(int c);
    int k;
    if (!rd_busy[c] && !channel_r_hold[c]) begin
      rd_active[c] = pick(c, 0);
      rd_busy[c] = rd_active[c] >= 0;
    end
    if (rd_busy[c] && cycle + 1 >= r_next_cycle[c]) begin
      k = rd_active[c];
      r_addr[c] = rd_q[c][k].addr + 36'(64 * rd_q[c][k].beats_done);
      rvalid[c] <= 1;
      rid[c] <= rd_q[c][k].id;
      rlast[c] <= rd_q[c][k].beats_done + 1 == rd_q[c][k].beats;
      if (rd_err.exists(r_addr[c][35:8])) begin
        rresp[c] <= rd_err[r_addr[c][35:8]];
        rdata[c] <= {16{32'hdead_beef}};
      end else if (rd_q[c][k].refused != 0) begin
        rresp[c] <= rd_q[c][k].refused;
        rdata[c] <= {16{32'hdead_beef}};
      end else if (rd_q[c][k].injected != 0) begin
        rresp[c] <= rd_q[c][k].injected;
        rdata[c] <= {16{32'hdead_beef}};
      end else begin
        rresp[c] <= 0;
        rdata[c] <= read_beat(r_addr[c]);
      end
    end else begin
      rvalid[c] <= 0;
      rlast[c]  <= 0;
    end
  endtask

  // B taken, which is always the one at the head
  function automatic void take_b(int c);
    if (bresp[c] != 0) wr_errs_answered++;
    if (bresp[c] != 0 && in_table(b_q[c][0].addr)) wr_errs_table++;
    count_out(wr_in_flight, b_q[c][0].addr[35:8]);
    void'(b_q[c].pop_front());
  endfunction

  task automatic show_b(int c);
    int k;
    k = channel_b_hold[c] ? -1 : pick(c, 1);
    if (k >= 0) begin
      burst_t t;
      t = b_q[c][k];
      b_q[c].delete(k);
      b_q[c].push_front(t);
      bvalid[c] <= 1;
      bid[c] <= t.id;
      bresp[c] <= t.resp;
    end else begin
      bvalid[c] <= 0;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_all();
      awready <= '0;
      wready  <= '0;
      arready <= '0;
      bvalid  <= '0;
      rvalid  <= '0;
      rlast   <= '0;
      rid     <= '0;
      bid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      bresp   <= '0;
    end else begin
      cycle++;
      if (Channels > 1) begin
        if (&(arvalid & arready)) ar_both_cycles++;
        if (&(awvalid & awready)) aw_both_cycles++;
        if (&(wvalid & wready)) w_both_cycles++;
        if (&(rvalid & rready)) r_both_cycles++;
      end

      for (int c = 0; c < Channels; c++) begin
        // address and data handshakes, AR first
        if (arvalid[c] && arready[c]) take_ar(c);
        if (awvalid[c] && awready[c]) take_aw(c);
        if (wvalid[c] && wready[c]) take_w(c, wdata[c], wstrb[c], wlast[c]);

        // read data and write responses
        if (rvalid[c] && rready[c]) take_r(c);
        if (!(rvalid[c] && !rready[c])) show_r(c);
        if (bvalid[c] && bready[c]) take_b(c);
        if (!(bvalid[c] && !bready[c])) show_b(c);

        arready[c] <= ready_draw(c, channel_ar_ready_pct[c], ar_ready_pct, cycle + 1);
        awready[c] <= ready_draw(c, channel_aw_ready_pct[c], aw_ready_pct, cycle + 1);
        wready[c]  <= ready_draw(c, channel_w_ready_pct[c], w_ready_pct, cycle + 1);
      end
    end
  end

endmodule
