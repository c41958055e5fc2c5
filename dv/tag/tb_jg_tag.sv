module tb;
  import jg_pkg::*;

  localparam jg_cfg_t Cfg = JgCfgSmall;
  localparam int unsigned NumTags = Cfg.TagSets * Cfg.TagWays;
  localparam int unsigned NumGranules = 96;
  localparam int unsigned NumEntries = 32;
  localparam int unsigned FirstSector = 4096;
  localparam int unsigned NumSectors = 2048;

  typedef struct {
    jg_fmt_e       fmt;
    int            length;
    logic [8191:0] bytes;
    jg_triv_t      triv;
    bit            poison;
  } gran_t;

  localparam gran_t ZeroGran = '{fmt: FmtZero, length: 0, bytes: '0, triv: '0, poison: 1'b0};

  logic clk;
  logic rst_n;
  jg_regs_t regs;
  string test_name;
  int unsigned seed;
  int cycle;
  int errors;

  // dut ports
  logic fill_req_valid, fill_req_ready;
  jg_fill_req_t fill_req;
  logic fill_rsp_valid, fill_rsp_ready;
  jg_fill_rsp_t fill_rsp;
  logic dcmp_job_valid, dcmp_job_ready;
  jg_dcmp_job_t dcmp_job;
  logic dcmp_done_valid, dcmp_done_ready;
  jg_dcmp_done_t dcmp_done;
  logic ins_valid, ins_ready;
  jg_ins_req_t ins;
  logic obuf_rd_valid, obuf_rd_ready;
  jg_obuf_rd_req_t obuf_rd;
  logic obuf_rsp_valid;
  jg_data_t obuf_rsp_data;
  logic release_valid;
  logic [CmpEngIdW-1:0] release_eng;
  logic ins_done_valid;
  jg_ins_done_t ins_done;
  logic sba_wr_valid, sba_wr_ready;
  jg_sba_wr_t sba_wr;
  logic sb_free_valid, sb_free_ready;
  jg_sb_ptr_t sb_free_ptr;
  logic sb_ret_valid, sb_ret_ready;
  jg_sb_ptr_t sb_ret_ptr;
  logic [SbPtrW:0] sb_free_count;
  logic stt_req_valid, stt_req_ready;
  jg_stt_req_t stt_req;
  logic stt_rsp_valid, stt_rsp_ready;
  jg_stt_rsp_t stt_rsp;
  logic gather_valid, gather_ready;
  jg_xfer_req_t gather;
  logic gather_done_valid;
  jg_xfer_rsp_t gather_done;
  logic scatter_valid, scatter_ready;
  jg_xfer_req_t scatter;
  logic scatter_done_valid;
  jg_xfer_rsp_t scatter_done;
  logic sec_alloc_valid, sec_alloc_ready;
  jg_sector_t sec_alloc;
  logic sec_free_valid, sec_free_ready;
  jg_sector_t sec_free;
  logic claim_rel;
  logic demand;
  logic [1:0] gen_evt_valid;
  jg_gen_evt_t gen_evt[2];
  logic lookup;
  logic vic_valid, vic_ready, vic_need;
  jg_tag_idx_t vic_idx;
  logic mnt_valid, mnt_ready, mnt_done, mnt_err;
  jg_mnt_req_t mnt;
  logic tag_busy;
  jg_stat_evt_t stat;
  logic err_valid;
  jg_err_t err;
  logic gen_clk_en;

  // models
  gran_t ref_db[int];
  logic [SectorBytes*8-1:0] dram[int];
  jg_stt_entry_t stt_db[int];
  logic [SubBlockBytes*8-1:0] sba_mem[Cfg.SubBlocks];
  logic sb_is_free[Cfg.SubBlocks];
  jg_sb_ptr_t sb_pool[$];
  jg_sector_t sec_pool[$];
  bit sec_in_use[int];
  bit locked[NumGranules];
  int entry_granule[NumEntries];
  bit entry_busy[NumEntries];
  bit entry_decoded[NumEntries];
  int claims_held;
  int fills_done;
  int inserts_done;
  int zeros_done;
  int hits;
  int misses;
  int evictions;
  bit inject_gather_err;
  bit inject_scatter_err;
  int gather_errs;
  int scatter_errs;
  int gather_errs_seen;
  int gather_fails_seen;
  int scatter_errs_seen;
  int fill_lat_start[NumEntries];
  int fill_lat_job[NumEntries];
  bit fast;
  int poison_rate;
  int scatter_err_rate;
  bit demand_force;
  bit zero_enable;
  int zero_g;
  int dir_fill_g;
  int dir_fill_entry;
  int dir_ins_g;
  int race_g;
  int race_accept;
  int race_kind;
  bit race_seen;
  int stt_fail_g;
  int stt_fail_reads;
  int zero_err_g;
  int zero_errs_seen;
  int poison_errs_seen;
  int poisoned_fills;
  int window_g;
  int window_start;
  int fill_accepted[int];
  bit demand_auto;
  int stt_delay;
  bit sb_hold;
  jg_sb_ptr_t sb_hidden[$];
  int last_host_take;
  int last_vic_take;
  int last_vic_need;
  int evict_reads;
  int scatter_delay;
  int last_answer;
  int last_work;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  jg_tag #(
      .Cfg(Cfg)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .regs_i(regs),
      .fill_req_valid_i(fill_req_valid),
      .fill_req_ready_o(fill_req_ready),
      .fill_req_i(fill_req),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_ready_i(fill_rsp_ready),
      .fill_rsp_o(fill_rsp),
      .dcmp_job_valid_o(dcmp_job_valid),
      .dcmp_job_ready_i(dcmp_job_ready),
      .dcmp_job_o(dcmp_job),
      .dcmp_done_valid_i(dcmp_done_valid),
      .dcmp_done_ready_o(dcmp_done_ready),
      .dcmp_done_i(dcmp_done),
      .ins_valid_i(ins_valid),
      .ins_ready_o(ins_ready),
      .ins_i(ins),
      .obuf_rd_valid_o(obuf_rd_valid),
      .obuf_rd_ready_i(obuf_rd_ready),
      .obuf_rd_o(obuf_rd),
      .obuf_rsp_valid_i(obuf_rsp_valid),
      .obuf_rsp_data_i(obuf_rsp_data),
      .release_valid_o(release_valid),
      .release_eng_o(release_eng),
      .ins_done_valid_o(ins_done_valid),
      .ins_done_o(ins_done),
      .sba_wr_valid_o(sba_wr_valid),
      .sba_wr_ready_i(sba_wr_ready),
      .sba_wr_o(sba_wr),
      .sb_free_valid_i(sb_free_valid),
      .sb_free_ready_o(sb_free_ready),
      .sb_free_ptr_i(sb_free_ptr),
      .sb_ret_valid_o(sb_ret_valid),
      .sb_ret_ready_i(sb_ret_ready),
      .sb_ret_ptr_o(sb_ret_ptr),
      .sb_free_count_i(sb_free_count),
      .stt_req_valid_o(stt_req_valid),
      .stt_req_ready_i(stt_req_ready),
      .stt_req_o(stt_req),
      .stt_rsp_valid_i(stt_rsp_valid),
      .stt_rsp_ready_o(stt_rsp_ready),
      .stt_rsp_i(stt_rsp),
      .gather_valid_o(gather_valid),
      .gather_ready_i(gather_ready),
      .gather_o(gather),
      .gather_done_valid_i(gather_done_valid),
      .gather_done_i(gather_done),
      .scatter_valid_o(scatter_valid),
      .scatter_ready_i(scatter_ready),
      .scatter_o(scatter),
      .scatter_done_valid_i(scatter_done_valid),
      .scatter_done_i(scatter_done),
      .sec_alloc_valid_i(sec_alloc_valid),
      .sec_alloc_ready_o(sec_alloc_ready),
      .sec_alloc_i(sec_alloc),
      .sec_free_valid_o(sec_free_valid),
      .sec_free_ready_i(sec_free_ready),
      .sec_free_o(sec_free),
      .claim_rel_o(claim_rel),
      .demand_i(demand),
      .gen_evt_valid_o(gen_evt_valid),
      .gen_evt_o(gen_evt),
      .lookup_o(lookup),
      .vic_valid_i(vic_valid),
      .vic_ready_o(vic_ready),
      .vic_idx_i(vic_idx),
      .vic_need_o(vic_need),
      .mnt_valid_i(mnt_valid),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt),
      .mnt_done_o(mnt_done),
      .mnt_err_o(mnt_err),
      .busy_o(tag_busy),
      .stat_o(stat),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  jg_gen #(
      .Cfg(Cfg)
  ) u_gen (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cg_force_i(1'b0),
      .gen_period_i(regs.gen_period),
      .evt_valid_i(gen_evt_valid),
      .evt_i(gen_evt),
      .lookup_i(lookup),
      .vic_valid_o(vic_valid),
      .vic_ready_i(vic_ready),
      .vic_idx_o(vic_idx),
      .vic_need_i(vic_need),
      .clk_en_o(gen_clk_en)
  );

  // port arbiter on its own
  logic [2:0] arb_req;
  logic arb_ready;
  logic arb_valid;
  logic [2:0] arb_gnt;
  logic [1:0] arb_idx;

  jg_tag_arb #(
      .N(3)
  ) u_arb (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (arb_req),
      .ready_i(arb_ready),
      .valid_o(arb_valid),
      .gnt_o  (arb_gnt),
      .idx_o  (arb_idx)
  );

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic fail(string reason);
    errors++;
    $error("FAIL %s %s (cycle %0d)", test_name, reason, cycle);
  endtask

  function automatic logic [7:0] stored_byte(gran_t g, int k);
    return g.bytes[8*k+:8];
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // sub-block pool
  // pool outputs are driven after the edge, so the design never sees a pop of the same edge
  always @(posedge clk) begin
    #1;
    sb_free_valid = (sb_pool.size() != 0);
    sb_free_ptr = sb_free_valid ? sb_pool[0] : '0;
    sb_free_count = (SbPtrW + 1)'(sb_pool.size());
    sec_alloc_valid = (sec_pool.size() != 0);
    sec_alloc = sec_alloc_valid ? sec_pool[0] : '0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (sb_free_valid && sb_free_ready) begin
        sb_is_free[sb_pool[0]] = 1'b0;
        void'(sb_pool.pop_front());
      end
      if (sb_ret_valid && sb_ret_ready) begin
        if (sb_is_free[sb_ret_ptr]) begin
          fail($sformatf("sub-block %0d returned twice", sb_ret_ptr));
        end
        sb_is_free[sb_ret_ptr] = 1'b1;
        if (sb_hold) sb_hidden.push_back(sb_ret_ptr);
        else sb_pool.push_back(sb_ret_ptr);
      end
      if (sb_free_valid && sb_free_ready) last_host_take = cycle;
      if ((fill_req_valid && fill_req_ready) || (ins_valid && ins_ready)) last_host_take = cycle;
      if (vic_valid && vic_ready) last_vic_take = cycle;
      if (vic_need) last_vic_need = cycle;
      sb_ret_ready <= fast || chance(80);
      sba_wr_ready <= fast || chance(85);
      if (sba_wr_valid && sba_wr_ready) begin
        sba_mem[sba_wr.addr.ptr][512*sba_wr.addr.half+:512] = sba_wr.data;
      end
    end
  end

  // sectors

  always @(posedge clk) begin
    if (rst_n) begin
      if (sec_alloc_valid && sec_alloc_ready) begin
        sec_in_use[sec_pool[0]] = 1'b1;
        void'(sec_pool.pop_front());
      end
      if (sec_free_valid && sec_free_ready) begin
        if (!sec_in_use.exists(sec_free) || !sec_in_use[sec_free]) begin
          fail($sformatf("sector %0d freed but not in use", sec_free));
        end
        sec_in_use[sec_free] = 1'b0;
        sec_pool.push_back(sec_free);
      end
      sec_free_ready <= fast || chance(75);
      if (claim_rel) begin
        claims_held--;
      end
      demand <= demand_force || (demand_auto && (cycle % 4000) > 3000);
    end
  end

  // translation table: reads answer out of order after a few cycles
  typedef struct {
    jg_stt_rsp_t rsp;
    int          due;
  } stt_pend_t;
  stt_pend_t stt_pend[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      stt_rsp_valid <= 1'b0;
      stt_req_ready <= 1'b0;
    end else begin
      if (stt_req_valid && stt_req_ready) begin
        if (stt_req.op == SttWrite) begin
          stt_db[int'(stt_req.granule)] = stt_req.entry;
          if (int'(stt_req.granule) == window_g) window_g = -1;
        end else begin
          stt_pend_t p;
          if (int'(stt_req.id) >= jg_tag_pkg::FillSlots) evict_reads++;
          // A fill accepted after the start of the granule's UnitZero misses during it and must
          // not read the entry before the ZERO write. The driver runs one fill per granule.
          if (int'(stt_req.granule) == window_g && int'(stt_req.id) < jg_tag_pkg::FillSlots &&
              fill_accepted.exists(window_g) && fill_accepted[window_g] >= window_start) begin
            fail($sformatf("fill %0d read the entry of granule %0d %0d cycles into its UnitZero",
                           stt_req.id, window_g, cycle - window_start));
          end
          p.rsp.id = stt_req.id;
          p.rsp.granule = stt_req.granule;
          p.rsp.entry = '0;
          if (stt_db.exists(int'(stt_req.granule))) p.rsp.entry = stt_db[int'(stt_req.granule)];
          p.rsp.err = 1'b0;
          if (int'(stt_req.granule) == stt_fail_g) begin
            p.rsp.entry = {4{$urandom}};
            p.rsp.err = 1'b1;
            stt_fail_reads++;
          end
          p.due = cycle + (fast ? 2 : 2 + $urandom_range(12));
          if (stt_delay > 0) p.due = cycle + stt_delay;
          stt_pend.push_back(p);
        end
      end
      stt_req_ready <= fast || chance(70);
      stt_rsp_valid <= 1'b0;
      if (!stt_rsp_valid || stt_rsp_ready) begin
        for (int i = 0; i < stt_pend.size(); i++) begin
          if (stt_pend[i].due <= cycle) begin
            stt_rsp_valid <= 1'b1;
            stt_rsp <= stt_pend[i].rsp;
            stt_pend.delete(i);
            break;
          end
        end
      end
    end
  end

  // gather and scatter through a DRAM model
  typedef struct {
    jg_xfer_req_t req;
    int           due;
  } xfer_pend_t;
  xfer_pend_t gather_pend [$];
  xfer_pend_t scatter_pend[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      gather_done_valid  <= 1'b0;
      scatter_done_valid <= 1'b0;
      gather_ready       <= 1'b0;
      scatter_ready      <= 1'b0;
    end else begin
      if (gather_valid && gather_ready) begin
        xfer_pend_t p;
        p.req = gather;
        p.due = cycle + 10 + $urandom_range(30);
        gather_pend.push_back(p);
      end
      if (scatter_valid && scatter_ready) begin
        xfer_pend_t p;
        p.req = scatter;
        p.due = cycle + 10 + $urandom_range(30);
        if (scatter_delay > 0) p.due = cycle + scatter_delay;
        scatter_pend.push_back(p);
      end
      gather_ready <= fast || chance(70);
      scatter_ready <= fast || chance(70);
      gather_done_valid <= 1'b0;
      scatter_done_valid <= 1'b0;
      if (gather_pend.size() != 0 && gather_pend[0].due <= cycle) begin
        jg_xfer_req_t r;
        bit bad;
        r = gather_pend[0].req;
        void'(gather_pend.pop_front());
        for (int b = 0; b < r.beats; b++) begin
          logic [SectorBytes*8-1:0] sec;
          sec = '0;
          if (dram.exists(int'(r.sector[b/4]))) sec = dram[int'(r.sector[b/4])];
          sba_mem[r.ptr[b/2]][512*(b%2)+:512] = sec[512*(b%4)+:512];
        end
        bad = inject_gather_err && chance(30);
        gather_done_valid <= 1'b1;
        gather_done.tag   <= r.tag;
        gather_done.err   <= bad;
        if (bad) gather_errs++;
      end
      if (scatter_pend.size() != 0 && scatter_pend[0].due <= cycle) begin
        jg_xfer_req_t r;
        bit bad;
        r = scatter_pend[0].req;
        void'(scatter_pend.pop_front());
        bad = inject_scatter_err && chance(scatter_err_rate);
        if (!bad) begin
          for (int b = 0; b < r.beats; b++) begin
            logic [SectorBytes*8-1:0] sec;
            sec = '0;
            if (dram.exists(int'(r.sector[b/4]))) sec = dram[int'(r.sector[b/4])];
            sec[512*(b%4)+:512] = sba_mem[r.ptr[b/2]][512*(b%2)+:512];
            dram[int'(r.sector[b/4])] = sec;
          end
        end else begin
          scatter_errs++;
        end
        scatter_done_valid <= 1'b1;
        scatter_done.tag   <= r.tag;
        scatter_done.err   <= bad;
        evictions++;
      end
    end
  end

  // decoder: checks the stored bytes the job points at
  typedef struct {
    jg_dcmp_done_t done;
    int            due;
  } dcmp_pend_t;
  dcmp_pend_t dcmp_pend[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dcmp_done_valid <= 1'b0;
      dcmp_job_ready  <= 1'b0;
    end else begin
      if (dcmp_job_valid && dcmp_job_ready) begin
        dcmp_pend_t p;
        int g;
        gran_t exp;
        g = entry_granule[dcmp_job.entry];
        if (!entry_busy[dcmp_job.entry]) begin
          fail($sformatf("decode job for idle entry %0d", dcmp_job.entry));
        end else if (!ref_db.exists(g)) begin
          fail($sformatf("decode job for granule %0d that was never stored", g));
        end else begin
          exp = ref_db[g];
          if (dcmp_job.fmt != exp.fmt || int'(dcmp_job.length) != exp.length) begin
            fail($sformatf(
                 "granule %0d decoded as fmt %0d len %0d, stored fmt %0d len %0d",
                 g,
                 dcmp_job.fmt,
                 dcmp_job.length,
                 exp.fmt,
                 exp.length
                 ));
          end else begin
            for (int k = 0; k < exp.length; k++) begin
              if (sba_mem[dcmp_job.ptr[k/128]][8*(k%128)+:8] != stored_byte(exp, k)) begin
                fail($sformatf("granule %0d byte %0d differs in the sub-blocks", g, k));
                break;
              end
            end
          end
        end
        entry_decoded[dcmp_job.entry] = 1'b1;
        if (fill_lat_start[dcmp_job.entry] >= 0) begin
          fill_lat_job[dcmp_job.entry] = cycle - fill_lat_start[dcmp_job.entry];
        end
        p.done.entry = dcmp_job.entry;
        p.done.tag = dcmp_job.tag;
        p.done.err = 1'b0;
        p.due = cycle + 4 + $urandom_range(20);
        dcmp_pend.push_back(p);
      end
      dcmp_job_ready  <= fast || chance(60);
      dcmp_done_valid <= 1'b0;
      for (int i = 0; i < dcmp_pend.size(); i++) begin
        if (dcmp_pend[i].due <= cycle) begin
          dcmp_done_valid <= 1'b1;
          dcmp_done <= dcmp_pend[i].done;
          dcmp_pend.delete(i);
          break;
        end
      end
    end
  end

  // fills from the buffer
  bit fill_enable;
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_req_valid <= 1'b0;
      fill_rsp_ready <= 1'b0;
    end else begin
      if (fill_req_valid && fill_req_ready) begin
        fill_req_valid <= 1'b0;
        fill_lat_start[fill_req.entry] = cycle;
        fill_accepted[int'(fill_req.granule)] = cycle;
        if (int'(fill_req.granule) == race_g) race_accept = cycle;
      end
      if (fill_rsp_valid && fill_rsp_ready) begin
        int g;
        gran_t exp;
        g   = entry_granule[fill_rsp.entry];
        exp = ZeroGran;
        if (ref_db.exists(g)) exp = ref_db[g];
        if (fill_lat_start[fill_rsp.entry] >= 0 && fill_lat_job[fill_rsp.entry] < 0) begin
          fill_lat_job[fill_rsp.entry] = cycle - fill_lat_start[fill_rsp.entry];
        end
        if (g == race_g) begin
          race_kind = int'(fill_rsp.kind);
          race_seen = 1'b1;
          if (fill_rsp.kind == FillDecoded && !entry_decoded[fill_rsp.entry])
            fail($sformatf("granule %0d answered decoded without a decode job", g));
        end else if (exp.poison) begin
          if (fill_rsp.kind != FillError)
            fail($sformatf("granule %0d is poisoned but filled as %0d", g, fill_rsp.kind));
          poisoned_fills++;
        end else
          case (exp.fmt)
            FmtZero:
            if (fill_rsp.kind != FillZero)
              fail($sformatf("granule %0d: kind %0d, expected zero", g, fill_rsp.kind));
            FmtTrivial: begin
              if (fill_rsp.kind != FillTrivial || fill_rsp.triv != exp.triv) begin
                fail($sformatf(
                     "granule %0d: kind %0d triv %h, expected trivial %h",
                     g,
                     fill_rsp.kind,
                     fill_rsp.triv,
                     exp.triv
                     ));
              end
            end
            default: begin
              if (fill_rsp.kind == FillError && inject_gather_err) begin
                gather_fails_seen++;
              end else if (fill_rsp.kind != FillDecoded || !entry_decoded[fill_rsp.entry]) begin
                fail($sformatf(
                     "granule %0d: kind %0d decoded %0d, expected a decode",
                     g,
                     fill_rsp.kind,
                     entry_decoded[fill_rsp.entry]
                     ));
              end
            end
          endcase
        entry_busy[fill_rsp.entry] = 1'b0;
        locked[g] = 1'b0;
        fills_done++;
      end
      fill_rsp_ready <= fast || chance(80);
      if ((fill_enable || dir_fill_g >= 0) && (!fill_req_valid || fill_req_ready) && chance(
              fast ? 100 : 30
          )) begin
        int g;
        int e;
        g = $urandom_range(NumGranules - 1);
        if (dir_fill_g >= 0) begin
          g = dir_fill_g;
          dir_fill_g = -1;
          dir_fill_entry = -1;
        end
        e = $urandom_range(NumEntries - 1);
        if (!locked[g] && !entry_busy[e] && !(fill_req_valid && !fill_req_ready)) begin
          locked[g] = 1'b1;
          entry_busy[e] = 1'b1;
          entry_decoded[e] = 1'b0;
          entry_granule[e] = g;
          if (dir_fill_entry == -1) dir_fill_entry = e;
          fill_lat_start[e] = -1;
          fill_lat_job[e]   = -1;
          fill_req_valid   <= 1'b1;
          fill_req.entry   <= jg_gbuf_idx_t'(e);
          fill_req.granule <= jg_granule_t'(g);
        end
      end
      if (stat.tag_hit) hits++;
      if (stat.tag_miss) misses++;
      if (err_valid) begin
        if (err.code == ErrGather && inject_gather_err) begin
          gather_errs_seen++;
        end else if ((err.code == ErrDramWrite || err.code == ErrFlushRetry) && inject_scatter_err) begin
          scatter_errs_seen++;
        end else if (err.code == ErrPoisonRead) begin
          // a fill that finds its granule poisoned records code 3 with the granule's address
          if (!ref_db.exists(jg_granule_t'(err.addr >> 10)) || !ref_db[jg_granule_t'(err.addr >> 10)].poison)
            fail($sformatf("code 3 for granule %h, which is not poisoned", err.addr >> 10));
          poison_errs_seen++;
        end else if (err.code == jg_err_code_e'(4'd7) && zero_err_g >= 0) begin
          if (err.addr != {jg_granule_t'(zero_err_g), 10'b0})
            fail($sformatf("code 7 with address %h for granule %0d", err.addr, zero_err_g));
          zero_errs_seen++;
        end else begin
          fail($sformatf("unexpected error code %0d address %h", err.code, err.addr));
        end
      end
    end
  end

  // inserts from the encoders
  bit ins_enable;
  gran_t ins_gran;
  int ins_g;
  int obuf_words;
  int obuf_pend[$];
  int obuf_due[$];
  bit release_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      ins_valid <= 1'b0;
      obuf_rd_ready <= 1'b0;
      obuf_rsp_valid <= 1'b0;
    end else begin
      obuf_rd_ready  <= fast || chance(75);
      obuf_rsp_valid <= 1'b0;
      if (obuf_rd_valid && obuf_rd_ready) begin
        if (obuf_rd.eng != ins.eng) fail("output buffer read from the wrong engine");
        if (int'(obuf_rd.word) >= obuf_words)
          fail($sformatf("output buffer word %0d past %0d", obuf_rd.word, obuf_words));
        obuf_pend.push_back(int'(obuf_rd.word));
        obuf_due.push_back(cycle + 1 + $urandom_range(2));
      end
      if (obuf_pend.size() != 0 && obuf_due[0] <= cycle) begin
        obuf_rsp_valid <= 1'b1;
        obuf_rsp_data  <= ins_gran.bytes[512*obuf_pend[0]+:512];
        void'(obuf_pend.pop_front());
        void'(obuf_due.pop_front());
      end
      if (release_valid) begin
        if (release_seen) fail("engine released twice");
        release_seen = 1'b1;
      end
      if (ins_valid && ins_ready) begin
        ins_valid <= 1'b0;
      end
      if (ins_done_valid) begin
        if (int'(ins_done.granule) != ins_g) fail("insert done for the wrong granule");
        if ((ins_gran.fmt == FmtLz4 || ins_gran.fmt == FmtRaw) != release_seen)
          fail("engine release missing or extra");
        ref_db[ins_g] = ins_gran;
        locked[ins_g] = 1'b0;
        ins_g = -1;
        inserts_done++;
      end
      if ((ins_enable || dir_ins_g >= 0) && ins_g < 0 && !ins_valid && chance(
              fast ? 100 : 20
          )) begin
        int g;
        g = $urandom_range(NumGranules - 1);
        if (dir_ins_g >= 0) g = dir_ins_g;
        if (!locked[g]) begin
          int r;
          gran_t n;
          locked[g] = 1'b1;
          ins_g = g;
          r = (dir_ins_g >= 0) ? 50 : $urandom_range(99);
          dir_ins_g = -1;
          n.bytes = '0;
          n.triv = '0;
          if (r < 10) begin
            n.fmt = FmtZero;
            n.length = 0;
          end else if (r < 25) begin
            n.fmt = FmtTrivial;
            n.length = 14;
            n.triv.fill = 8'($urandom);
            n.triv.tail = {$urandom, 8'($urandom)};
          end else if (r < 80) begin
            n.fmt = FmtLz4;
            n.length = 1 + $urandom_range(767);
            for (int k = 0; k < n.length; k++) n.bytes[8*k+:8] = 8'($urandom);
          end else begin
            n.fmt = FmtRaw;
            n.length = 1024;
            for (int k = 0; k < 1024; k++) n.bytes[8*k+:8] = 8'($urandom);
          end
          n.poison = (n.fmt != FmtZero) && chance(poison_rate);
          ins_gran = n;
          obuf_words = (n.fmt == FmtLz4) ? (n.length + 63) / 64 : (n.fmt == FmtRaw) ? 16 : 0;
          release_seen = 1'b0;
          ins_valid <= 1'b1;
          ins.entry <= jg_gbuf_idx_t'($urandom_range(NumEntries - 1));
          ins.granule <= jg_granule_t'(g);
          ins.fmt <= n.fmt;
          ins.length <= jg_len_t'(n.length);
          ins.triv <= n.triv;
          ins.poison <= n.poison;
          ins.claim <= 1'b1;
          ins.eng <= CmpEngIdW'($urandom_range(1));
          claims_held++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (mnt_valid && mnt_ready && mnt.op == UnitZero) begin
        window_g = int'(mnt.granule);
        window_start = cycle;
      end
      if (mnt_done) window_g = -1;
    end
  end

  // the last answer to the buffer and the last cycle in which the unit did any work
  always @(posedge clk) begin
    if (rst_n) begin
      if ((fill_rsp_valid && fill_rsp_ready) || ins_done_valid) last_answer = cycle;
      if (tag_busy || (stt_req_valid && stt_req_ready) || (scatter_valid && scatter_ready) ||
          scatter_done_valid || (gather_valid && gather_ready) || (sec_alloc_valid && sec_alloc_ready) ||
          (sec_free_valid && sec_free_ready) || (sb_free_valid && sb_free_ready) ||
          (sb_ret_valid && sb_ret_ready) || claim_rel || (vic_valid && vic_ready))
        last_work = cycle;
    end
  end

  // maintenance
  task automatic mnt_step(jg_unit_op_e op, int g);
    @(posedge clk);
    mnt_valid <= 1'b1;
    mnt.op <= op;
    mnt.granule <= jg_granule_t'(g);
    do @(posedge clk); while (!(mnt_valid && mnt_ready));
    mnt_valid <= 1'b0;
    while (!mnt_done) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int idle;
    idle = 0;
    while (idle < 200) begin
      @(posedge clk);
      if (ins_g < 0 && !fill_req_valid && !tag_busy && (stt_pend.size() == 0)) begin
        bit any;
        any = 1'b0;
        for (int e = 0; e < NumEntries; e++) any |= entry_busy[e];
        idle = any ? 0 : idle + 1;
      end else begin
        idle = 0;
      end
    end
  endtask

  // the DRAM image must hold every granule as last stored
  task automatic check_image();
    int checked;
    checked = 0;
    foreach (ref_db[g]) begin
      jg_stt_entry_t e;
      gran_t exp;
      exp = ref_db[g];
      e   = '0;
      if (stt_db.exists(g)) e = stt_db[g];
      checked++;
      if (e.poison != exp.poison) begin
        fail($sformatf("image: granule %0d poison %0d, expected %0d", g, e.poison, exp.poison));
      end
      if (e.fmt != exp.fmt) begin
        fail($sformatf("image: granule %0d fmt %0d, expected %0d", g, e.fmt, exp.fmt));
        continue;
      end
      case (exp.fmt)
        FmtZero:
        if (e.length != 0 || e.body != '0)
          fail($sformatf("image: granule %0d zero entry not clear", g));
        FmtTrivial: begin
          if (e.body != triv_to_block(exp.triv) || e.length != 14) begin
            fail($sformatf("image: granule %0d trivial block differs", g));
          end
        end
        default: begin
          if (int'(e.length) != exp.length) begin
            fail($sformatf("image: granule %0d length %0d, expected %0d", g, e.length, exp.length));
          end else begin
            for (int k = 0; k < exp.length; k++) begin
              jg_sector_t s;
              logic [SectorBytes*8-1:0] sec;
              s   = e.body[SectorW*(k/256)+:SectorW];
              sec = '0;
              if (dram.exists(int'(s))) sec = dram[int'(s)];
              if (sec[8*(k%256)+:8] != stored_byte(exp, k)) begin
                fail($sformatf("image: granule %0d byte %0d differs in DRAM", g, k));
                break;
              end
            end
          end
        end
      endcase
    end
    $display("image checked for %0d granules", checked);
  endtask

  // sector accounting: every sector in use is named by exactly one table entry
  task automatic check_sectors();
    int owner[int];
    foreach (stt_db[g]) begin
      int n;
      n = sectors_for(stt_db[g].fmt, stt_db[g].length);
      for (int i = 0; i < n; i++) begin
        int s;
        s = int'(stt_db[g].body[SectorW*i+:SectorW]);
        if (owner.exists(s))
          fail($sformatf("sector %0d held by granules %0d and %0d", s, owner[s], g));
        owner[s] = g;
        if (!sec_in_use.exists(s) || !sec_in_use[s])
          fail($sformatf("sector %0d of granule %0d is free", s, g));
      end
    end
    foreach (sec_in_use[s]) begin
      if (sec_in_use[s] && !owner.exists(s)) fail($sformatf("sector %0d leaked", s));
    end
  endtask

  // zeroing beside the traffic
  initial begin
    zero_g = -1;
    forever begin
      @(posedge clk);
      if (zero_enable && rst_n && ($urandom_range(999) < 3)) begin
        int g;
        g = $urandom_range(NumGranules - 1);
        if (!locked[g]) begin
          locked[g] = 1'b1;
          zero_g = g;
          mnt_step(UnitZero, g);
          ref_db[g] = ZeroGran;
          locked[g] = 1'b0;
          zero_g = -1;
          zeros_done++;
        end
      end
    end
  end

  function automatic int fold(int g, int bits);
    int f;
    f = 0;
    for (int b = 0; b < GranuleW; b++) f ^= ((g >> b) & 1) << (b % bits);
    return f;
  endfunction

  task automatic insert_one(int g);
    int start_count;
    start_count = inserts_done;
    while (locked[g]) @(posedge clk);
    dir_ins_g = g;
    while (inserts_done == start_count) @(posedge clk);
  endtask

  task automatic fill_one(int g, output int latency);
    int start_count;
    int e;
    start_count = fills_done;
    while (locked[g]) @(posedge clk);
    dir_fill_entry = -2;
    dir_fill_g = g;
    while (dir_fill_g >= 0 || dir_fill_entry < 0) @(posedge clk);
    e = dir_fill_entry;
    while (fills_done == start_count) @(posedge clk);
    latency = fill_lat_job[e];
  endtask

  task automatic run_random(int inserts);
    fill_enable = 1'b1;
    ins_enable  = 1'b1;
    zero_enable = 1'b1;
    while (inserts_done < inserts && errors == 0) @(posedge clk);
    fill_enable = 1'b0;
    ins_enable  = 1'b0;
    zero_enable = 1'b0;
    while (zero_g >= 0) @(posedge clk);
    wait_quiet();
  endtask

  task automatic flush_and_check(bit expect_err);
    mnt_step(UnitFlush, 0);
    if (mnt_err != expect_err)
      fail($sformatf("flush ended with error %0d, expected %0d", mnt_err, expect_err));
    wait_quiet();
    if (!expect_err) begin
      if (claims_held != 0) fail($sformatf("%0d claims still held after flush", claims_held));
      check_image();
    end
    check_sectors();
  endtask

  task automatic drop_all();
    mnt_step(UnitDrop, 0);
    sb_pool.delete();
    for (int i = 0; i < Cfg.SubBlocks; i++) begin
      sb_pool.push_back(jg_sb_ptr_t'(i));
      sb_is_free[i] = 1'b1;
    end
  endtask

  task automatic read_back(int fills);
    int target;
    target = fills_done + fills;
    fill_enable = 1'b1;
    while (fills_done < target && errors == 0) @(posedge clk);
    fill_enable = 1'b0;
    wait_quiet();
  endtask

  // nine granules of one set: four home ways, a full chain and one more
  task automatic test_chain();
    int set_g[$];
    int lat[9];
    int worst_home;
    int worst_chain;
    fast = 1'b1;
    for (int g = 0; g < NumGranules && set_g.size() < 9; g++) begin
      if (fold(g, $clog2(Cfg.TagSets)) == 0) set_g.push_back(g);
    end
    for (int k = 0; k < 8; k++) insert_one(set_g[k]);
    wait_quiet();
    worst_home  = 0;
    worst_chain = 0;
    for (int k = 0; k < 8; k++) begin
      fill_one(set_g[k], lat[k]);
      $display("granule %0d: fill to decode job %0d cycles", set_g[k], lat[k]);
      if (k < 4 && lat[k] > worst_home) worst_home = lat[k];
    end
    // the first chain member inserted is now the fourth in the chain
    worst_chain = lat[4];
    if (worst_home > 8) fail($sformatf("home hit took %0d cycles, budget 8", worst_home));
    if (worst_chain > 16)
      fail($sformatf("hit on the fourth chain entry took %0d cycles, budget 16", worst_chain));
    insert_one(set_g[8]);
    wait_quiet();
    for (int k = 0; k < 9; k++) fill_one(set_g[k], lat[0]);
    wait_quiet();
    $display("home hit %0d cycles, fourth chain entry %0d cycles", worst_home, worst_chain);
    fast = 1'b0;
  endtask

  // requesters are served in turn, and a winner that waits for ready keeps its turn
  task automatic test_arb_order();
    int last;
    int offered;
    int served;
    int transfers;
    int stalls;
    int arrivals;
    last      = 2;
    offered   = -1;
    served    = -1;
    transfers = 0;
    stalls    = 0;
    arrivals  = 0;
    for (int c = 0; c < 2000 && errors == 0; c++) begin
      @(negedge clk);
      if (served >= 0) arb_req[served] = chance(50);
      served = -1;
      // new requests also arrive while the winner is held
      for (int i = 0; i < 3; i++) begin
        if (!arb_req[i]) begin
          arb_req[i] = chance(30);
          if (arb_req[i] && offered >= 0) arrivals++;
        end
      end
      arb_ready = chance(50);
      #1;
      if (arb_valid != (arb_req != '0))
        fail($sformatf("arbiter valid %0d for requests %b", arb_valid, arb_req));
      if (arb_valid) begin
        if (offered < 0) begin
          for (int k = 1; k <= 3; k++) begin
            if (arb_req[(last+k)%3]) begin
              offered = (last + k) % 3;
              break;
            end
          end
        end
        if (int'(arb_idx) != offered) begin
          fail($sformatf(
               "arbiter offers requester %0d, expected %0d after %0d", arb_idx, offered, last));
        end
        if (arb_ready) begin
          if (arb_gnt != 3'(1 << offered))
            fail($sformatf("arbiter grant %b for requester %0d", arb_gnt, offered));
          last    = offered;
          served  = offered;
          offered = -1;
          transfers++;
        end else begin
          if (arb_gnt != '0) fail($sformatf("arbiter grant %b while not ready", arb_gnt));
          stalls++;
        end
      end
    end
    @(negedge clk);
    arb_req   = '0;
    arb_ready = 1'b0;
    if (transfers < 500 || stalls < 200 || arrivals < 50)
      fail($sformatf(
           "only %0d transfers, %0d stalls and %0d arrivals during a stall",
           transfers,
           stalls,
           arrivals
           ));
    $display("arbiter: %0d transfers, %0d stalls, %0d arrivals during a stall", transfers, stalls,
             arrivals);
  endtask

  // one hit or miss pulse per fill: inserted granules hit, dropped ones miss
  task automatic test_stats();
    int granules[4];
    int hits_before;
    int misses_before;
    int latency;
    for (int k = 0; k < 4; k++) granules[k] = 7 + 20 * k;
    fast = 1'b1;
    for (int k = 0; k < 4; k++) insert_one(granules[k]);
    wait_quiet();
    hits_before   = hits;
    misses_before = misses;
    for (int k = 0; k < 4; k++) fill_one(granules[k], latency);
    wait_quiet();
    if (hits - hits_before != 4 || misses - misses_before != 0) begin
      fail($sformatf(
           "fills of cached granules gave %0d hits and %0d misses, expected 4 and 0",
           hits - hits_before,
           misses - misses_before
           ));
    end
    flush_and_check(1'b0);
    drop_all();
    hits_before   = hits;
    misses_before = misses;
    for (int k = 0; k < 4; k++) fill_one(granules[k], latency);
    wait_quiet();
    if (hits - hits_before != 0 || misses - misses_before != 4) begin
      fail($sformatf(
           "fills of dropped granules gave %0d hits and %0d misses, expected 0 and 4",
           hits - hits_before,
           misses - misses_before
           ));
    end
    fast = 1'b0;
    run_random(300);
    flush_and_check(1'b0);
    if (hits + misses != fills_done) begin
      fail($sformatf("%0d hits and %0d misses for %0d fills", hits, misses, fills_done));
    end
  endtask

  // A fill of a granule held only in DRAM starts some cycles before or after the granule's
  // UnitZero. A fill accepted after the UnitZero must answer zero, and no tag with the old data
  // may be left: a fill after the step answers zero too.
  task automatic zero_fill_race(int g, int offset);
    int zero_start;
    int latency;
    race_g    = g;
    race_seen = 1'b0;
    race_accept = -1;
    zero_start = -1;
    fork
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        dir_fill_entry = -2;
        dir_fill_g = g;
      end
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        fork
          mnt_step(UnitZero, g);
          begin
            while (!(mnt_valid && mnt_ready)) @(posedge clk);
            zero_start = cycle;
          end
        join
        if (mnt_err) fail($sformatf("UnitZero of granule %0d ended with an error", g));
      end
    join
    while (!race_seen) @(posedge clk);
    if (race_accept >= zero_start && race_kind != int'(FillZero)) begin
      fail($sformatf(
           "granule %0d: fill accepted %0d cycles into its UnitZero answered %0d, expected zero",
           g,
           race_accept - zero_start,
           race_kind
           ));
    end
    race_g = -1;
    ref_db[g] = ZeroGran;
    wait_quiet();
    fill_one(g, latency);
  endtask

  task automatic test_zero_fill();
    int granules[$];
    fast = 1'b1;
    for (int g = 0; g < 80; g++) begin
      insert_one(g);
      granules.push_back(g);
    end
    wait_quiet();
    flush_and_check(1'b0);
    drop_all();
    for (int k = 0; k < 40; k++) zero_fill_race(granules[k], k - 8);
    fast = 1'b0;
    for (int k = 40; k < 80; k++) zero_fill_race(granules[k], $urandom_range(40) - 10);
    flush_and_check(1'b0);
  endtask

  // The ninth granule of a full chain of dirty tags waits for an eviction before its insert
  // finds a tag. A UnitZero that starts after the insert was accepted must drop or zero it.
  task automatic test_zero_insert();
    int set_g[$];
    int g;
    int latency;
    for (int gr = 0; gr < NumGranules && set_g.size() < 9; gr++) begin
      if (fold(gr, $clog2(Cfg.TagSets)) == 0) set_g.push_back(gr);
    end
    g = set_g[8];
    for (int round = 0; round < 16; round++) begin
      fast = (round < 8);
      for (int k = 0; k < 8; k++) insert_one(set_g[k]);
      wait_quiet();
      fork
        insert_one(g);
        begin
          do @(posedge clk); while (!(ins_valid && ins_ready && int'(ins.granule) == g));
          repeat (round % 8) @(posedge clk);
          mnt_step(UnitZero, g);
          if (mnt_err) fail($sformatf("UnitZero of granule %0d ended with an error", g));
        end
      join
      ref_db[g] = ZeroGran;
      wait_quiet();
      fill_one(g, latency);
      wait_quiet();
    end
    flush_and_check(1'b0);
  endtask

  // Every read of the entry fails. The entry and its sectors stay, the tag is dropped, code 7 is
  // reported with the granule's address and the step ends with mnt_err_o.
  task automatic zero_read_fail(int g);
    jg_stt_entry_t saved;
    saved = stt_db[g];
    stt_fail_g = g;
    stt_fail_reads = 0;
    zero_err_g = g;
    zero_errs_seen = 0;
    mnt_step(UnitZero, g);
    if (!mnt_err) fail($sformatf("UnitZero of granule %0d ended without an error", g));
    stt_fail_g = -1;
    wait_quiet();
    if (stt_fail_reads != 4)
      fail($sformatf("granule %0d: %0d reads of its entry, expected 4", g, stt_fail_reads));
    if (stt_db[g] != saved) fail($sformatf("granule %0d: entry changed", g));
    if (zero_errs_seen != 1)
      fail($sformatf("granule %0d: %0d code 7 reports, expected 1", g, zero_errs_seen));
    zero_err_g = -1;
    check_sectors();
  endtask

  task automatic test_zero_read_err();
    int g_clean;
    int g_dirty;
    gran_t stored;
    int latency;
    g_clean = 11;
    g_dirty = 12;
    fast = 1'b1;
    insert_one(g_clean);
    insert_one(g_dirty);
    wait_quiet();
    flush_and_check(1'b0);
    drop_all();
    stored = ref_db[g_dirty];
    insert_one(g_dirty);
    wait_quiet();

    zero_read_fail(g_clean);
    zero_read_fail(g_dirty);

    // the dirty copy is gone and the granules read as their entries name
    ref_db[g_dirty] = stored;
    if (claims_held != 0) fail($sformatf("%0d claims held after the failed steps", claims_held));
    fill_one(g_clean, latency);
    fill_one(g_dirty, latency);
    wait_quiet();

    // a read that succeeds zeroes as usual
    fast = 1'b0;
    mnt_step(UnitZero, g_clean);
    if (mnt_err) fail("UnitZero with good reads ended with an error");
    ref_db[g_clean] = ZeroGran;
    wait_quiet();
    fill_one(g_clean, latency);
    fill_one(g_dirty, latency);
    flush_and_check(1'b0);
  endtask

  // Free sub-blocks stay below SBA_LOW while the host is idle. Victims for the reserve must stop
  // within the window after the last fill, insert or sub-block take and must never start an
  // eviction, and a fill that waits on the empty pool long after the window must still get them.
  task automatic test_reserve();
    localparam int Window = 16;
    int table_rsp;
    int fill_start;
    int first_demand_take;
    int reads;
    int latency;
    fast = 1'b1;
    demand_auto = 1'b0;
    for (int g = 0; g < 24; g++) insert_one(g);
    wait_quiet();
    flush_and_check(1'b0);
    drop_all();

    // every tag is dirty, and fills of granules that were never stored keep the replacement
    // engine awake until its pool holds them
    for (int g = 0; g < 12; g++) insert_one(g);
    for (int g = 40; g < 80; g++) fill_one(g, latency);
    wait_quiet();

    // the pool is hidden, so the free count stays below SBA_LOW until it is given back
    sb_hold = 1'b1;
    while (sb_pool.size() != 0) sb_hidden.push_back(sb_pool.pop_front());
    reads = evict_reads;
    repeat (200) @(posedge clk);
    if (last_vic_take > last_host_take + Window + 1 || last_vic_need > last_host_take + Window + 1)
      fail($sformatf("victim asked for %0d and taken %0d cycles after the last take while idle",
                     last_vic_need - last_host_take, last_vic_take - last_host_take));

    // a fill whose table entry arrives long after the window, then waits on the empty pool
    stt_delay = 80;
    last_vic_take = -1;
    table_rsp = -1;
    first_demand_take = -1;
    fork
      fill_one(16, latency);
      begin
        while (!(fill_req_valid && fill_req_ready)) @(posedge clk);
        fill_start = cycle;
        while (!(stt_rsp_valid && int'(stt_rsp.granule) == 16)) begin
          @(posedge clk);
          if ((vic_need || (vic_valid && vic_ready)) && cycle > fill_start + Window + 1)
            fail($sformatf("victim asked for %0d cycles after the fill was accepted, window %0d",
                           cycle - fill_start, Window));
        end
        table_rsp = cycle;
        if (last_vic_take < 0) fail("no victim taken for the reserve within the window");
        if (evict_reads != reads) fail("a victim taken for the reserve was evicted");
        $display("reserve: last victim taken %0d cycles after the fill was accepted",
                 last_vic_take - fill_start);
        while (first_demand_take < 0 && cycle < table_rsp + 400) begin
          @(posedge clk);
          if (vic_valid && vic_ready) first_demand_take = cycle;
        end
        if (first_demand_take < 0) fail("fill waiting on an empty pool got no victim");
        else $display("reserve: waiting fill took a victim %0d cycles after its table entry",
                      first_demand_take - table_rsp);
        sb_hold = 1'b0;
        while (sb_hidden.size() != 0) sb_pool.push_back(sb_hidden.pop_front());
      end
    join
    stt_delay = 0;
    demand_auto = 1'b1;
    wait_quiet();
    flush_and_check(1'b0);
  endtask

  // Granules stored in DRAM are filled, and new ones inserted, while every tag is dirty and
  // DRAM writes take 400 cycles. Allocations then wait for dirty victims, and the unit must fall
  // quiet within 64 cycles of its last answer to the buffer, as the host port must after the last
  // response.
  task automatic round_quiet(string what, ref int faults);
    int answer;
    repeat (800) @(posedge clk);
    answer = last_answer;
    if (last_work > answer + 64) begin
      faults++;
      fail($sformatf("%s: work until %0d cycles after the last answer", what, last_work - answer));
    end
  endtask

  // Fills offered one after the other without waiting for the answers. The driver drops a
  // directed fill whose random entry is busy, so such a fill is offered again.
  task automatic fill_many(int grans[4], int count);
    int start_count;
    start_count = fills_done;
    for (int k = 0; k < count; k++) begin
      while (locked[grans[k]]) @(posedge clk);
      do begin
        dir_fill_entry = -2;
        dir_fill_g = grans[k];
        while (dir_fill_g >= 0) @(posedge clk);
      end while (dir_fill_entry < 0);
    end
    while (fills_done < start_count + count) @(posedge clk);
  endtask

  task automatic test_victim_idle();
    localparam int Rounds = 12;
    localparam int Stored = 24;
    int faults;
    int scatters;
    int next_fill;
    int next_insert;
    fast = 1'b1;
    demand_auto = 1'b0;
    for (int g = 0; g < Stored; g++) insert_one(g);
    wait_quiet();
    flush_and_check(1'b0);
    drop_all();
    for (int g = Stored; g < Stored + NumTags; g++) insert_one(g);
    wait_quiet();

    scatter_delay = 400;
    faults = 0;
    scatters = evictions;
    next_fill = 0;
    next_insert = Stored + NumTags;
    for (int round = 0; round < Rounds; round++) begin
      int count;
      int grans[4];
      for (int k = 0; k < 3; k++) begin
        insert_one(next_insert);
        next_insert = (next_insert + 1 < NumGranules) ? next_insert + 1 : Stored;
      end
      round_quiet($sformatf("round %0d inserts", round), faults);

      count = 2 + round % 3;
      for (int k = 0; k < count; k++) begin
        grans[k] = next_fill;
        next_fill = (next_fill + 1) % Stored;
      end
      fill_many(grans, count);
      round_quiet($sformatf("round %0d fills of %0d granules", round, count), faults);
    end
    scatters = evictions - scatters;
    $display("victim idle: %0d scatters in %0d rounds, %0d of %0d checks not quiet", scatters, Rounds, faults, 2 * Rounds);
    if (scatters < Rounds) fail($sformatf("only %0d dirty tags written in %0d rounds", scatters, Rounds));

    scatter_delay = 0;
    demand_auto = 1'b1;
    flush_and_check(1'b0);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tag_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    claims_held = 0;
    ins_g = -1;
    dir_fill_g = -1;
    dir_ins_g = -1;
    dir_fill_entry = 0;
    race_g = -1;
    stt_fail_g = -1;
    stt_fail_reads = 0;
    zero_err_g = -1;
    zero_errs_seen = 0;
    window_g = -1;
    fast = 1'b0;
    poison_rate = 0;
    demand_force = 1'b0;
    demand_auto = 1'b1;
    stt_delay = 0;
    sb_hold = 1'b0;
    last_host_take = 0;
    last_vic_take = -1;
    last_vic_need = -1;
    evict_reads = 0;
    scatter_delay = 0;
    last_answer = 0;
    last_work = 0;
    fill_enable = 1'b0;
    ins_enable = 1'b0;
    zero_enable = 1'b0;
    inject_gather_err = 1'b0;
    inject_scatter_err = 1'b0;
    rst_n = 1'b0;
    mnt_valid = 1'b0;
    mnt = '0;
    arb_req = '0;
    arb_ready = 1'b0;
    demand = 1'b0;
    regs = '0;
    regs.enable = 1'b1;
    regs.gen_period = 16'd64;
    regs.sba_low = jg_sb_ptr_t'(24);
    for (int i = 0; i < Cfg.SubBlocks; i++) begin
      sb_pool.push_back(jg_sb_ptr_t'(i));
      sb_is_free[i] = 1'b1;
      sba_mem[i] = '0;
    end
    for (int i = 0; i < NumSectors; i++) sec_pool.push_back(jg_sector_t'(FirstSector + i));
    for (int g = 0; g < NumGranules; g++) locked[g] = 1'b0;
    for (int e = 0; e < NumEntries; e++) entry_busy[e] = 1'b0;
    if (test_name == "tag_gen_period_max") regs.gen_period = 16'd0;
    if (test_name == "tag_random" || test_name == "tag_poison") poison_rate = 5;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "tag_arb_order": test_arb_order();
      "tag_stats": test_stats();
      "tag_zero_fill": test_zero_fill();
      "tag_zero_insert": test_zero_insert();
      "tag_zero_read_err": test_zero_read_err();
      "tag_reserve": test_reserve();
      "tag_victim_idle": test_victim_idle();
      "tag_chain": begin
        test_chain();
        flush_and_check(1'b0);
      end
      "tag_gather_err": begin
        inject_gather_err = 1'b1;
        run_random(600);
        inject_gather_err = 1'b0;
        flush_and_check(1'b0);
        read_back(1000);
        if (gather_errs == 0 || gather_errs_seen != gather_errs) begin
          fail($sformatf("%0d gather errors injected, %0d reported", gather_errs, gather_errs_seen
               ));
        end
      end
      "tag_scatter_err": begin
        // every attempt fails while injection is on, so the flush must give up and keep the data dirty
        inject_scatter_err = 1'b1;
        scatter_err_rate   = 40;
        run_random(600);
        scatter_err_rate = 100;
        mnt_step(UnitFlush, 0);
        if (!mnt_err) fail("flush with failing DRAM writes ended without an error");
        wait_quiet();
        check_sectors();
        inject_scatter_err = 1'b0;
        flush_and_check(1'b0);
        drop_all();
        read_back(1500);
        if (scatter_errs == 0 || scatter_errs_seen < scatter_errs) begin
          fail($sformatf("%0d write errors injected, %0d reported", scatter_errs, scatter_errs_seen
               ));
        end
      end
      default: begin
        run_random(1500);
        // demand alone must clean every dirty tag
        demand_force = 1'b1;
        wait_quiet();
        if (claims_held != 0) fail($sformatf("%0d claims still held under demand", claims_held));
        demand_force = 1'b0;
        flush_and_check(1'b0);
        drop_all();
        read_back(4000);
        flush_and_check(1'b0);
      end
    endcase

    $display("fills %0d inserts %0d zeros %0d hits %0d misses %0d scatters %0d poisoned %0d", fills_done,
             inserts_done, zeros_done, hits, misses, evictions, poisoned_fills);
    repeat (20) @(posedge clk);
    if (poison_errs_seen != poisoned_fills)
      fail($sformatf("%0d code 3 reports for %0d fills of poisoned granules", poison_errs_seen,
                     poisoned_fills));
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s %0d errors", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 400000;
    #(limit * 10);
    $display("FAIL %s watchdog after %0d cycles (fills %0d inserts %0d)", test_name, limit,
             fills_done, inserts_done);
    $fatal(1);
  end

endmodule
