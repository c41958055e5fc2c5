module jg_sec_drive
  import jg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned RegionSize = 4;
  localparam int unsigned ErrorGap = 40;

  logic              alloc_ready;
  logic              free_valid;
  logic        [1:0] free_index;
  logic              claim_valid;
  logic              claim_hold;
  logic              claim_rel_gbuf;
  logic              claim_rel_tag;
  logic              mnt_valid;
  jg_mnt_req_t       mnt;
  logic        [2:0] wm_crit;
  logic              mreq_ready;
  logic              mw_ready;
  logic              mr_valid;
  logic              mr_err;
  logic              mb_valid;
  logic              mb_err;
  logic        [1:0] junk_valid;
  logic        [3:0] junk_index;

  jg_sec_harness u_harness (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_ready_i(alloc_ready),
      .free_valid_i(free_valid),
      .free_index_i(free_index),
      .claim_valid_i(claim_valid),
      .claim_hold_i(claim_hold),
      .claim_rel_gbuf_i(claim_rel_gbuf),
      .claim_rel_tag_i(claim_rel_tag),
      .mnt_valid_i(mnt_valid),
      .mnt_i(mnt),
      .wm_crit_i(wm_crit),
      .mreq_ready_i(mreq_ready),
      .mw_ready_i(mw_ready),
      .mr_valid_i(mr_valid),
      .mr_err_i(mr_err),
      .mb_valid_i(mb_valid),
      .mb_err_i(mb_err),
      .junk_valid_i(junk_valid),
      .junk_index_i(junk_index)
  );

  // random traffic under the harness rules, which hold here as assertions
  logic free_wait;
  logic claim_wait;
  logic mnt_wait;
  logic formatted;
  logic in_format;
  logic read_beat;
  logic write_beat;
  int   clean_reads;
  int   clean_writes;
  int   pick;

  assign formatted = u_harness.u_props.formatted_q;
  assign in_format = u_harness.u_props.format_q;

  initial begin
    wm_crit = 3'($urandom_range(0, 1));
    {alloc_ready, free_valid, claim_valid, claim_hold, claim_rel_gbuf, claim_rel_tag} = '0;
    {mnt_valid, mreq_ready, mw_ready, mr_valid, mr_err, mb_valid, mb_err} = '0;
    junk_valid = '0;
    junk_index = '0;
    free_index = '0;
    mnt = '0;
    clean_reads = 0;
    clean_writes = 0;
    forever begin
      @(negedge clk_i);
      free_wait  = free_valid && !u_harness.free_ready;
      claim_wait = claim_valid && !u_harness.claim_ready;
      mnt_wait   = mnt_valid && !u_harness.mnt_ready;
      read_beat  = u_harness.mr_valid && u_harness.mr_ready;
      write_beat = mb_valid;
      @(posedge clk_i);
      #1;

      // list beats since the last failed one
      if (read_beat) begin
        clean_reads = mr_err ? 0 : clean_reads + 1;
      end
      if (write_beat) begin
        clean_writes = mb_err ? 0 : clean_writes + 1;
      end

      // maintenance holds every client, and a waiting request stays
      if (mnt_wait) begin
        free_valid  = 1'b0;
        claim_valid = 1'b0;
      end else begin
        mnt_valid = 1'b0;
        if (!free_wait && !claim_wait && !in_format && (!formatted || ($urandom_range(
                0, 60
            ) == 0))) begin
          mnt_valid   = 1'b1;
          mnt.op      = (!formatted || ($urandom_range(0, 4) == 0)) ? UnitDrop : UnitSpill;
          free_valid  = 1'b0;
          claim_valid = 1'b0;
        end
      end

      // returns of held sectors only
      if (!mnt_valid && !free_wait) begin
        free_valid = 1'b0;
        if (formatted && !in_format && ($urandom_range(0, 3) == 0)) begin
          pick = $urandom_range(0, RegionSize - 1);
          for (int k = 0; k < RegionSize; k++) begin
            if (u_harness.u_props.held_q[(pick+k)%RegionSize] && !free_valid) begin
              free_valid = 1'b1;
              free_index = 2'((pick + k) % RegionSize);
            end
          end
        end
      end

      // claims that do not fit are asked for too, and a waiting claim is sometimes withdrawn
      if (!mnt_valid && !claim_wait) begin
        claim_valid = !in_format && (u_harness.u_props.claim_fits || ($urandom_range(0, 1) == 0)) &&
            ($urandom_range(0, 15) == 0);
      end else if (claim_wait && ($urandom_range(0, 7) == 0)) begin
        claim_valid = 1'b0;
      end
      alloc_ready = !mnt_valid && !in_format && !claim_valid && ($urandom_range(0, 2) == 0);
      claim_rel_gbuf = !mnt_valid && !in_format && (u_harness.u_props.claims_q > 0) &&
          ($urandom_range(0, 15) == 0);
      claim_rel_tag = !mnt_valid && !in_format &&
          (u_harness.u_props.claims_q > int'(claim_rel_gbuf)) && ($urandom_range(0, 15) == 0);
      claim_hold = ($urandom_range(0, 15) == 0);

      // the DRAM model's answers, each within the stall bound
      mreq_ready = (u_harness.mreq_stall_q != '0) || 1'($urandom_range(0, 1));
      mw_ready = (u_harness.mw_stall_q != '0) || 1'($urandom_range(0, 1));
      mb_valid = (u_harness.b_owed_q != '0);
      mr_valid = (u_harness.rd_wait_q != '0) || 1'($urandom_range(0, 1));

      // rare list errors with junk in the failed reads and refused lines. A run makes only about
      // a hundred list reads and as many writes, so a beat also fails after ErrorGap clean ones
      mr_err = (clean_reads >= ErrorGap) || ($urandom_range(0, 150) == 0);
      mb_err = (clean_writes >= ErrorGap) || ($urandom_range(0, 150) == 0);
      junk_valid = 2'($urandom);
      junk_index = 4'($urandom);
    end
  end

endmodule
