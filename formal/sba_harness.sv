module jg_sba_pool_harness
  import jg_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       free_ready_i,
    input logic       ret_valid_i,
    input jg_sb_ptr_t ret_ptr_i,
    input logic       pool_reset_i
);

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
      SubBlocks: `JG_FORMAL_SUB_BLOCKS,
      NumDcmp: 1,
      NumCmp: 1,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 64,
      SecRetDepth: 64,
      DramChannels: 2
  };

  logic                  free_valid;
  jg_sb_ptr_t            free_ptr;
  logic                  ret_ready;
  logic       [SbPtrW:0] free_count;
  logic                  busy;
  logic                  started_q = 1'b0;

  // the run starts in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  m_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  jg_sba_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_valid_o(free_valid),
      .free_ready_i(free_ready_i),
      .free_ptr_o(free_ptr),
      .ret_valid_i(ret_valid_i),
      .ret_ready_o(ret_ready),
      .ret_ptr_i(ret_ptr_i),
      .free_count_o(free_count),
      .pool_reset_i(pool_reset_i),
      .busy_o(busy)
  );

`ifdef COVER
  // reachability: the pool drained, and a returned pointer offered again
  logic returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= 1'b0;
    end else if (ret_valid_i && ret_ready) begin
      returned_q <= 1'b1;
    end
  end

  c_drained :
  cover property (@(posedge clk_i) rst_ni && (free_count == '0));
  c_reoffer :
  cover property (@(posedge clk_i) rst_ni && returned_q && (free_count == '0) && ret_valid_i &&
    ret_ready);
  c_reset_full :
  cover property (@(posedge clk_i) rst_ni && pool_reset_i && (free_count == '0));

`endif

  jg_sba_pool_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_valid_o(free_valid),
      .free_ready_i(free_ready_i),
      .free_ptr_o(free_ptr),
      .ret_valid_i(ret_valid_i),
      .ret_ready_o(ret_ready),
      .ret_ptr_i(ret_ptr_i),
      .free_count_o(free_count),
      .pool_reset_i(pool_reset_i),
      .busy_o(busy)
  );

endmodule
