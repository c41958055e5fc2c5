module jg_sec_harness
  import jg_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              alloc_ready_i,
    input logic              free_valid_i,
    input jg_sector_t        free_sector_i,
    input logic              claim_valid_i,
    input logic              claim_hold_i,
    input logic              claim_rel_gbuf_i,
    input logic              claim_rel_tag_i,
    input logic              mnt_valid_i,
    input jg_mnt_req_t       mnt_i,
    input logic        [2:0] wm_crit_i
);

  // the return buffer is deeper than the region, so it never spills
  localparam int unsigned DataFirst = 5;
  localparam int unsigned RegionSize = 6;
  localparam jg_cfg_t Cfg = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: 64,
      WrOutstanding: 32,
      TagSets: 8,
      TagWays: 4,
      ChainMax: 4,
      SttSets: 8,
      SttWays: 4,
      SttMissMax: 8,
      SubBlocks: 256,
      NumDcmp: 1,
      NumCmp: 1,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 2,
      SecRetDepth: 8
  };

  jg_regs_t               regs;
  logic                   alloc_valid;
  jg_sector_t             alloc_sector;
  logic                   free_ready;
  logic                   claim_ready;
  logic                   demand;
  logic                   mreq_valid;
  jg_mreq_t               mreq;
  logic                   mw_valid;
  jg_mwdata_t             mw;
  logic                   mr_ready;
  logic                   mnt_ready;
  logic                   mnt_done;
  logic       [SectorW:0] free_count;
  logic       [SectorW:0] claimed;
  logic       [SectorW:0] available;
  logic       [     31:0] free_head;
  jg_sector_t             bump;
  logic                   low;
  logic                   crit;
  logic                   busy;
  logic                   err_valid;
  jg_err_t                err;
  logic                   started_q = 1'b0;
  logic       [      2:0] wm_crit_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    wm_crit_q <= wm_crit_i;
  end

  m_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  m_wm_stable :
  assume property (@(posedge clk_i) !started_q || (wm_crit_i == wm_crit_q));
  m_spill_out_of_scope :
  assume property (@(posedge clk_i) !mnt_valid_i || (mnt_i.op == UnitDrop));

  always_comb begin
    regs            = '0;
    regs.data_first = jg_sector_t'(DataFirst);
    regs.data_last  = jg_sector_t'(DataFirst + RegionSize - 1);
    regs.wm_low     = jg_sector_t'(3);
    regs.wm_crit    = jg_sector_t'(wm_crit_i);
  end

  jg_sec #(
      .Cfg(Cfg)
  ) u_sec (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready_i),
      .alloc_sector_o(alloc_sector),
      .free_valid_i(free_valid_i),
      .free_ready_o(free_ready),
      .free_sector_i(free_sector_i),
      .claim_valid_i(claim_valid_i),
      .claim_ready_o(claim_ready),
      .claim_hold_i(claim_hold_i),
      .claim_rel_gbuf_i(claim_rel_gbuf_i),
      .claim_rel_tag_i(claim_rel_tag_i),
      .demand_o(demand),
      .mreq_valid_o(mreq_valid),
      .mreq_ready_i(1'b0),
      .mreq_o(mreq),
      .mw_valid_o(mw_valid),
      .mw_ready_i(1'b0),
      .mw_o(mw),
      .mr_valid_i(1'b0),
      .mr_ready_o(mr_ready),
      .mr_i('0),
      .mb_valid_i(1'b0),
      .mb_err_i(1'b0),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done),
      .free_count_o(free_count),
      .claimed_o(claimed),
      .available_o(available),
      .free_head_o(free_head),
      .bump_o(bump),
      .low_o(low),
      .crit_o(crit),
      .busy_o(busy),
      .err_valid_o(err_valid),
      .err_o(err)
  );

  // the list engine stays idle at this size, so no DRAM model is needed
  a_no_list_traffic :
  assert property (@(posedge clk_i) !rst_ni || (!mreq_valid && !mw_valid));

`ifdef COVER
  // reachability: a returned sector offered again, and a claim granted after a format
  logic returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= 1'b0;
    end else if (free_valid_i && free_ready) begin
      returned_q <= 1'b1;
    end
  end

  c_reoffer :
  cover property (@(posedge clk_i) rst_ni && returned_q && alloc_valid && alloc_ready_i &&
    (bump == jg_sector_t'(DataFirst + RegionSize)));
  c_claim :
  cover property (@(posedge clk_i) rst_ni && (free_count != '0) && claim_valid_i && claim_ready);

`endif

  jg_sec_props #(
      .Cfg(Cfg),
      .RegionMax(8)
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready_i),
      .alloc_sector_o(alloc_sector),
      .free_valid_i(free_valid_i),
      .free_ready_o(free_ready),
      .free_sector_i(free_sector_i),
      .claim_valid_i(claim_valid_i),
      .claim_ready_o(claim_ready),
      .claim_rel_gbuf_i(claim_rel_gbuf_i),
      .claim_rel_tag_i(claim_rel_tag_i),
      .mreq_valid_o(mreq_valid),
      .mb_valid_i(1'b0),
      .mb_err_i(1'b0),
      .mnt_valid_i(mnt_valid_i),
      .mnt_ready_o(mnt_ready),
      .mnt_i(mnt_i),
      .mnt_done_o(mnt_done),
      .free_count_o(free_count),
      .claimed_o(claimed),
      .err_valid_o(err_valid)
  );

endmodule
