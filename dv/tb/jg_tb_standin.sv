module jg_tb_standin
  import jg_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 s_awvalid_i,
  output logic                 s_awready_o,
  input  logic [  HostIdW-1:0] s_awid_i,
  input  logic [HostAddrW-1:0] s_awaddr_i,
  input  logic [          7:0] s_awlen_i,
  input  logic [          2:0] s_awsize_i,
  input  logic [          1:0] s_awburst_i,
  input  logic                 s_wvalid_i,
  output logic                 s_wready_o,
  input  logic [    DataW-1:0] s_wdata_i,
  input  logic [    StrbW-1:0] s_wstrb_i,
  input  logic                 s_wlast_i,
  output logic                 s_bvalid_o,
  input  logic                 s_bready_i,
  output logic [  HostIdW-1:0] s_bid_o,
  output logic [          1:0] s_bresp_o,
  input  logic                 s_arvalid_i,
  output logic                 s_arready_o,
  input  logic [  HostIdW-1:0] s_arid_i,
  input  logic [HostAddrW-1:0] s_araddr_i,
  input  logic [          7:0] s_arlen_i,
  input  logic [          2:0] s_arsize_i,
  input  logic [          1:0] s_arburst_i,
  output logic                 s_rvalid_o,
  input  logic                 s_rready_i,
  output logic [  HostIdW-1:0] s_rid_o,
  output logic [    DataW-1:0] s_rdata_o,
  output logic [          1:0] s_rresp_o,
  output logic                 s_rlast_o,
  output logic                 m_awvalid_o,
  input  logic                 m_awready_i,
  output logic [  DramIdW-1:0] m_awid_o,
  output logic [DramAddrW-1:0] m_awaddr_o,
  output logic [          7:0] m_awlen_o,
  output logic [          2:0] m_awsize_o,
  output logic [          1:0] m_awburst_o,
  output logic                 m_wvalid_o,
  input  logic                 m_wready_i,
  output logic [    DataW-1:0] m_wdata_o,
  output logic [    StrbW-1:0] m_wstrb_o,
  output logic                 m_wlast_o,
  input  logic                 m_bvalid_i,
  output logic                 m_bready_o,
  input  logic [  DramIdW-1:0] m_bid_i,
  input  logic [          1:0] m_bresp_i,
  output logic                 m_arvalid_o,
  input  logic                 m_arready_i,
  output logic [  DramIdW-1:0] m_arid_o,
  output logic [DramAddrW-1:0] m_araddr_o,
  output logic [          7:0] m_arlen_o,
  output logic [          2:0] m_arsize_o,
  output logic [          1:0] m_arburst_o,
  input  logic                 m_rvalid_i,
  output logic                 m_rready_o,
  input  logic [  DramIdW-1:0] m_rid_i,
  input  logic [    DataW-1:0] m_rdata_i,
  input  logic [          1:0] m_rresp_i,
  input  logic                 m_rlast_i,
  input  logic                 psel_i,
  input  logic                 penable_i,
  input  logic                 pwrite_i,
  input  logic [         11:0] paddr_i,
  input  logic [         31:0] pwdata_i,
  output logic [         31:0] prdata_o,
  output logic                 pready_o,
  output logic                 pslverr_o,
  output logic                 irq_o
);

  typedef struct {
    bit [7:0]   id;
    bit [30:0]  key;
    int         beats;
    int         sent;
    bit         legal;
    int unsigned needed;
    bit         snapped;
    bit [511:0] data;
    longint     due;
  } rd_t;

  typedef struct {
    bit [7:0]   id;
    bit [30:0]  key;
    int         beats;
    int         got;
    bit         legal;
    bit [511:0] data;
    bit [63:0]  strb;
    longint     due;
  } wr_t;

  bit [511:0] mem[bit [30:0]];
  bit [511:0] w_early_data[$];
  bit [63:0] w_early_strb[$];
  bit [31:0] regs[bit [11:0]];
  rd_t rd_q[$];
  wr_t wr_q[$];
  wr_t b_q[$];
  int unsigned aw_count;
  int unsigned applied;
  longint cycle;
  int r_cur;
  bit [63:0] rnd_state = 64'h0123_4567_89ab_cdef;

  // DRAM write-through and read-along traffic
  bit [35:0] m_wr_q[$];
  bit [511:0] m_wd_q[$];
  bit [35:0] m_rd_q[$];
  bit [511:0] m_w_pending[$];
  int m_wr_out;
  int m_rd_out;
  int unsigned m_b_seen;
  int unsigned m_r_seen;
  int unsigned m_errs;

  // image registers that a test can set through the hierarchy
  bit [31:0] free_head_value = 0;
  bit [31:0] bump_value = 0;
  bit [31:0] free_count_value = 0;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 7;
    rnd_state ^= rnd_state << 17;
    return rnd_state[31:0];
  endfunction

  function automatic bit [511:0] get(bit [30:0] key);
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void serve();
    foreach (rd_q[i]) begin
      if (!rd_q[i].snapped && rd_q[i].needed <= applied) begin
        rd_q[i].snapped = 1;
        rd_q[i].data = rd_q[i].legal ? get(rd_q[i].key) : '0;
        rd_q[i].due = cycle + 2 + rnd() % 12;
      end
    end
  endfunction

  function automatic void apply_writes();
    serve();
    while (wr_q.size() > 0 && wr_q[0].got == wr_q[0].beats) begin
      wr_t w;
      bit [511:0] value;
      w = wr_q.pop_front();
      if (w.legal) begin
        value = get(w.key);
        for (int b = 0; b < 64; b++) if (w.strb[b]) value[8*b+:8] = w.data[8*b+:8];
        mem[w.key] = value;
        m_wr_q.push_back({w.key[29:0], 6'b0});
        m_wd_q.push_back(value);
      end
      applied++;
      w.due = cycle + 1 + rnd() % 10;
      b_q.push_back(w);
      serve();
    end
  endfunction

  function automatic bit mapped(bit [11:0] addr);
    case (addr)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024,
      12'h028, 12'h02C, 12'h030, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h060, 12'h064,
      12'h068, 12'h06C, 12'h070, 12'h074, 12'h078, 12'h080, 12'h084, 12'h088, 12'h08C, 12'h090,
      12'h094, 12'h098, 12'h09C, 12'h0A0, 12'h0A4, 12'h0FC:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit [31:0] reg_value(bit [11:0] addr);
    case (addr)
      12'h000: return 32'h4a47_0001;
      12'h008: return 32'h2;
      12'h00C: return 0;
      12'h060: return free_count_value;
      12'h068: return free_count_value;
      12'h074: return free_head_value;
      12'h078: return bump_value;
      12'h0FC: return 0;
      default: return regs.exists(addr) ? regs[addr] : (addr == 12'h02C ? 32'd1024 : (addr == 12'h030 ? 32'd64 : 0));
    endcase
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem.delete();
      regs.delete();
      w_early_data.delete();
      w_early_strb.delete();
      rd_q.delete();
      wr_q.delete();
      b_q.delete();
      m_wr_q.delete();
      m_wd_q.delete();
      m_rd_q.delete();
      m_w_pending.delete();
      m_wr_out = 0;
      m_rd_out = 0;
      aw_count = 0;
      applied = 0;
      r_cur = -1;
      s_awready_o <= 0;
      s_wready_o <= 0;
      s_arready_o <= 0;
      s_bvalid_o <= 0;
      s_rvalid_o <= 0;
      s_rlast_o <= 0;
      s_rid_o <= 0;
      s_rdata_o <= 0;
      s_rresp_o <= 0;
      s_bid_o <= 0;
      s_bresp_o <= 0;
      pready_o <= 0;
      prdata_o <= 0;
      pslverr_o <= 0;
      irq_o <= 0;
      m_awvalid_o <= 0;
      m_wvalid_o <= 0;
      m_arvalid_o <= 0;
      m_bready_o <= 0;
      m_rready_o <= 0;
      m_awid_o <= 0;
      m_awaddr_o <= 0;
      m_awlen_o <= 0;
      m_awsize_o <= 0;
      m_awburst_o <= 0;
      m_wdata_o <= 0;
      m_wstrb_o <= 0;
      m_wlast_o <= 0;
      m_arid_o <= 0;
      m_araddr_o <= 0;
      m_arlen_o <= 0;
      m_arsize_o <= 0;
      m_arburst_o <= 0;
    end else begin
      cycle++;

      // host address and data, AR ahead of AW
      if (s_arvalid_i && s_arready_o) begin
        rd_t r;
        r.id = s_arid_i;
        r.key = s_araddr_i[36:6];
        r.beats = int'(s_arlen_i) + 1;
        r.sent = 0;
        r.legal = s_arlen_i == 0 && s_arsize_i == 3'd6 && regs.exists(12'h004) && regs[12'h004][0];
        r.needed = aw_count;
        r.snapped = 0;
        rd_q.push_back(r);
        if (r.legal) m_rd_q.push_back({r.key[29:0], 6'b0});
      end
      if (s_awvalid_i && s_awready_o) begin
        wr_t w;
        w.id = s_awid_i;
        w.key = s_awaddr_i[36:6];
        w.beats = int'(s_awlen_i) + 1;
        w.got = 0;
        w.legal = s_awlen_i == 0 && s_awsize_i == 3'd6 && regs.exists(12'h004) && regs[12'h004][0];
        while (w_early_data.size() > 0 && w.got < w.beats) begin
          if (w.got == 0) begin
            w.data = w_early_data[0];
            w.strb = w_early_strb[0];
          end
          void'(w_early_data.pop_front());
          void'(w_early_strb.pop_front());
          w.got++;
        end
        wr_q.push_back(w);
        aw_count++;
      end
      if (s_wvalid_i && s_wready_o) begin
        int k;
        k = -1;
        foreach (wr_q[i])
          if (wr_q[i].got < wr_q[i].beats) begin
            k = i;
            break;
          end
        if (k < 0) begin
          w_early_data.push_back(s_wdata_i);
          w_early_strb.push_back(s_wstrb_i);
        end else begin
          if (wr_q[k].got == 0) begin
            wr_q[k].data = s_wdata_i;
            wr_q[k].strb = s_wstrb_i;
          end
          wr_q[k].got++;
        end
      end
      apply_writes();

      // read data, oldest of each ID
      if (s_rvalid_o && s_rready_i) begin
        rd_q[r_cur].sent++;
        if (rd_q[r_cur].sent == rd_q[r_cur].beats) rd_q.delete(r_cur);
        r_cur = -1;
      end
      if (!(s_rvalid_o && !s_rready_i)) begin
        bit [7:0] seen[$];
        int cand[$];
        seen.delete();
        cand.delete();
        r_cur = -1;
        foreach (rd_q[i]) begin
          bit older;
          older = 0;
          foreach (seen[j]) if (seen[j] == rd_q[i].id) older = 1;
          if (!older) begin
            seen.push_back(rd_q[i].id);
            if (rd_q[i].snapped && rd_q[i].due <= cycle) cand.push_back(i);
          end
        end
        if (cand.size() > 0) begin
          r_cur = cand[rnd()%cand.size()];
          s_rvalid_o <= 1;
          s_rid_o <= rd_q[r_cur].id;
          s_rdata_o <= rd_q[r_cur].data;
          s_rresp_o <= rd_q[r_cur].legal ? 2'd0 : 2'd2;
          s_rlast_o <= rd_q[r_cur].sent + 1 == rd_q[r_cur].beats;
        end else begin
          s_rvalid_o <= 0;
        end
      end

      // write responses in AW order
      if (s_bvalid_o && s_bready_i) void'(b_q.pop_front());
      if (!(s_bvalid_o && !s_bready_i)) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && (!s_bvalid_o || s_bready_i)) begin
          s_bvalid_o <= 1;
          s_bid_o <= b_q[0].id;
          s_bresp_o <= b_q[0].legal ? 2'd0 : 2'd2;
        end else begin
          s_bvalid_o <= 0;
        end
      end

      s_arready_o <= rd_q.size() < 64 && rnd() % 4 != 0;
      s_awready_o <= wr_q.size() + b_q.size() < 32 && rnd() % 4 != 0;
      s_wready_o <= rnd() % 4 != 0;

      // APB
      pready_o <= 0;
      pslverr_o <= 0;
      if (psel_i && !penable_i) begin
        pready_o <= 1;
        if (!mapped(paddr_i)) begin
          pslverr_o <= 1;
          prdata_o <= 0;
        end else if (pwrite_i) begin
          prdata_o <= 0;
          case (paddr_i)
            12'h040, 12'h048: regs[paddr_i] = reg_value(paddr_i) & ~pwdata_i;
            12'h00C: begin
              if (pwdata_i[2:0] == 3'd4) begin
                bit [30:0] keys[$];
                foreach (mem[k])
                  if (k[30:4] >= reg_value(12'h010) && k[30:4] < reg_value(12'h010) + reg_value(12'h014))
                    keys.push_back(k);
                foreach (keys[i]) mem.delete(keys[i]);
              end
            end
            12'h000, 12'h008, 12'h060, 12'h064, 12'h068, 12'h06C, 12'h070, 12'h074, 12'h078: ;
            default: regs[paddr_i] = pwdata_i;
          endcase
        end else begin
          prdata_o <= reg_value(paddr_i);
        end
      end

      // DRAM side
      if (m_awvalid_o && m_awready_i) m_awvalid_o <= 0;
      if (m_wvalid_o && m_wready_i) begin
        void'(m_w_pending.pop_front());
        m_wvalid_o <= 0;
      end
      if (m_arvalid_o && m_arready_i) m_arvalid_o <= 0;
      if (m_bvalid_i && m_bready_o) begin
        m_wr_out--;
        m_b_seen++;
        if (m_bresp_i != 0) m_errs++;
      end
      if (m_rvalid_i && m_rready_o) begin
        m_rd_out--;
        m_r_seen++;
        if (m_rresp_i != 0) m_errs++;
      end
      if ((!m_awvalid_o || m_awready_i) && m_wr_q.size() > 0 && m_wr_out < 16) begin
        m_awvalid_o <= 1;
        m_awid_o <= 6'(rnd() % 8);
        m_awaddr_o <= m_wr_q.pop_front();
        m_awlen_o <= 0;
        m_awsize_o <= 3'd6;
        m_awburst_o <= 2'd1;
        m_w_pending.push_back(m_wd_q.pop_front());
        m_wr_out++;
      end
      if ((!m_wvalid_o || m_wready_i) && m_w_pending.size() > 0) begin
        m_wvalid_o <= 1;
        m_wdata_o <= m_w_pending[0];
        m_wstrb_o <= '1;
        m_wlast_o <= 1;
      end
      if ((!m_arvalid_o || m_arready_i) && m_rd_q.size() > 0 && m_rd_out < 32) begin
        m_arvalid_o <= 1;
        m_arid_o <= 6'(rnd() % 8);
        m_araddr_o <= m_rd_q.pop_front();
        m_arlen_o <= 0;
        m_arsize_o <= 3'd6;
        m_arburst_o <= 2'd1;
        m_rd_out++;
      end
      m_bready_o <= rnd() % 3 != 0;
      m_rready_o <= rnd() % 3 != 0;
    end
  end

endmodule
