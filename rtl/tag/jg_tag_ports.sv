module jg_tag_ports
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter type fill_rsp_t = jg_fill_rsp_t,
    parameter type dcmp_job_t = jg_dcmp_job_t,
    parameter type stt_req_t  = jg_stt_req_t,
    parameter type xfer_req_t = jg_xfer_req_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // table requests
    input  logic       [    NumStt-1:0] stt_req_i,
    input  stt_req_t                    stt_data_i       [    NumStt],
    output logic       [    NumStt-1:0] stt_gnt_o,
    output logic                        stt_req_valid_o,
    input  logic                        stt_req_ready_i,
    output stt_req_t                    stt_req_o,
    // gathers and scatters
    input  logic       [ FillSlots-1:0] gather_req_i,
    input  xfer_req_t                   gather_data_i    [ FillSlots],
    output logic       [ FillSlots-1:0] gather_gnt_o,
    output logic                        gather_valid_o,
    input  logic                        gather_ready_i,
    output xfer_req_t                   gather_o,
    input  logic       [EvictSlots-1:0] scatter_req_i,
    input  xfer_req_t                   scatter_data_i   [EvictSlots],
    output logic       [EvictSlots-1:0] scatter_gnt_o,
    output logic                        scatter_valid_o,
    input  logic                        scatter_ready_i,
    output xfer_req_t                   scatter_o,
    // decode jobs and fill responses
    input  logic       [ FillSlots-1:0] job_req_i,
    input  dcmp_job_t                   job_data_i       [ FillSlots],
    output logic       [ FillSlots-1:0] job_gnt_o,
    output logic                        dcmp_job_valid_o,
    input  logic                        dcmp_job_ready_i,
    output dcmp_job_t                   dcmp_job_o,
    input  logic       [ FillSlots-1:0] frsp_req_i,
    input  fill_rsp_t                   frsp_data_i      [ FillSlots],
    output logic       [ FillSlots-1:0] frsp_gnt_o,
    output logic                        fill_rsp_valid_o,
    input  logic                        fill_rsp_ready_i,
    output fill_rsp_t                   fill_rsp_o,
    // sub-blocks and sectors
    input  logic       [  NumSbReq-1:0] sb_req_i,
    input  logic       [  NumSbReq-1:0] sb_more_i,
    output logic       [  NumSbReq-1:0] sb_gnt_o,
    input  logic                        sb_free_valid_i,
    output logic                        sb_free_ready_o,
    input  logic       [  NumSbRet-1:0] sb_ret_req_i,
    input  jg_sb_ptr_t                  sb_ret_data_i    [  NumSbRet],
    output logic       [  NumSbRet-1:0] sb_ret_gnt_o,
    output logic                        sb_ret_valid_o,
    input  logic                        sb_ret_ready_i,
    output jg_sb_ptr_t                  sb_ret_ptr_o,
    input  logic       [EvictSlots-1:0] sec_req_i,
    input  logic       [EvictSlots-1:0] sec_more_i,
    output logic       [EvictSlots-1:0] sec_gnt_o,
    input  logic                        sec_alloc_valid_i,
    output logic                        sec_alloc_ready_o,
    input  logic       [NumSecFree-1:0] sec_free_req_i,
    input  jg_sector_t                  sec_free_data_i  [NumSecFree],
    output logic       [NumSecFree-1:0] sec_free_gnt_o,
    output logic                        sec_free_valid_o,
    input  logic                        sec_free_ready_i,
    output jg_sector_t                  sec_free_o,
    // claims, errors and tag state updates
    input  logic       [  NumClaim-1:0] claim_req_i,
    output logic       [  NumClaim-1:0] claim_gnt_o,
    output logic                        claim_rel_o,
    input  logic       [    NumErr-1:0] err_req_i,
    input  jg_err_t                     err_data_i       [    NumErr],
    output logic       [    NumErr-1:0] err_gnt_o,
    output logic                        err_valid_o,
    output jg_err_t                     err_o,
    input  logic       [    NumUpd-1:0] upd_req_i,
    input  tag_upd_t                    upd_data_i       [    NumUpd],
    output logic       [    NumUpd-1:0] upd_gnt_o,
    output logic                        upd_valid_o,
    output tag_upd_t                    upd_o,
    // retry of waiting sequencers
    input  logic                        wait_res_i,
    input  logic                        entry_free_i,
    output logic                        kick_o
);

  localparam int unsigned KickPeriodW = 6;

  logic [KickPeriodW-1:0] kick_timer_q;

  logic claim_data[NumClaim];
  logic unused_claim_data;
  logic upd_pick_valid;
  tag_upd_t upd_pick;

  // shared ports, each sent from a register
  jg_tag_port #(
      .N(NumStt),
      .T(stt_req_t)
  ) u_stt_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (stt_req_i),
      .data_i (stt_data_i),
      .gnt_o  (stt_gnt_o),
      .valid_o(stt_req_valid_o),
      .ready_i(stt_req_ready_i),
      .data_o (stt_req_o)
  );

  jg_tag_port #(
      .N(FillSlots),
      .T(xfer_req_t)
  ) u_gather_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (gather_req_i),
      .data_i (gather_data_i),
      .gnt_o  (gather_gnt_o),
      .valid_o(gather_valid_o),
      .ready_i(gather_ready_i),
      .data_o (gather_o)
  );

  jg_tag_port #(
      .N(EvictSlots),
      .T(xfer_req_t)
  ) u_scatter_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (scatter_req_i),
      .data_i (scatter_data_i),
      .gnt_o  (scatter_gnt_o),
      .valid_o(scatter_valid_o),
      .ready_i(scatter_ready_i),
      .data_o (scatter_o)
  );

  jg_tag_port #(
      .N(FillSlots),
      .T(dcmp_job_t)
  ) u_job_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (job_req_i),
      .data_i (job_data_i),
      .gnt_o  (job_gnt_o),
      .valid_o(dcmp_job_valid_o),
      .ready_i(dcmp_job_ready_i),
      .data_o (dcmp_job_o)
  );

  jg_tag_port #(
      .N(FillSlots),
      .T(fill_rsp_t)
  ) u_frsp_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (frsp_req_i),
      .data_i (frsp_data_i),
      .gnt_o  (frsp_gnt_o),
      .valid_o(fill_rsp_valid_o),
      .ready_i(fill_rsp_ready_i),
      .data_o (fill_rsp_o)
  );

  jg_tag_port #(
      .N(NumSbRet),
      .T(jg_sb_ptr_t)
  ) u_sb_ret_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sb_ret_req_i),
      .data_i (sb_ret_data_i),
      .gnt_o  (sb_ret_gnt_o),
      .valid_o(sb_ret_valid_o),
      .ready_i(sb_ret_ready_i),
      .data_o (sb_ret_ptr_o)
  );

  jg_tag_port #(
      .N(NumSecFree),
      .T(jg_sector_t)
  ) u_sec_free_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (sec_free_req_i),
      .data_i (sec_free_data_i),
      .gnt_o  (sec_free_gnt_o),
      .valid_o(sec_free_valid_o),
      .ready_i(sec_free_ready_i),
      .data_o (sec_free_o)
  );

  jg_tag_port #(
      .N(NumErr),
      .T(jg_err_t)
  ) u_err_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (err_req_i),
      .data_i (err_data_i),
      .gnt_o  (err_gnt_o),
      .valid_o(err_valid_o),
      .ready_i(1'b1),
      .data_o (err_o)
  );

  jg_tag_port #(
      .N(NumClaim),
      .T(logic)
  ) u_claim_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (claim_req_i),
      .data_i (claim_data),
      .gnt_o  (claim_gnt_o),
      .valid_o(claim_rel_o),
      .ready_i(1'b1),
      .data_o (unused_claim_data)
  );
  assign claim_data = '{default: 1'b0};

  // state updates stay inside the unit
  jg_tag_port #(
      .N(NumUpd),
      .T(tag_upd_t),
      .Registered(1'b0)
  ) u_upd_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (upd_req_i),
      .data_i (upd_data_i),
      .gnt_o  (upd_gnt_o),
      .valid_o(upd_pick_valid),
      .ready_i(1'b1),
      .data_o (upd_pick)
  );

  // state updates reach the tag flops a cycle after the grant, which keeps the arbiter off the
  // 2,048-way decode of the flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_o <= 1'b0;
    end else begin
      upd_valid_o <= upd_pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    upd_o <= upd_pick;
  end

  // offered sub-blocks and sectors go to a requester picked a cycle ahead, so ready is a flop
  jg_tag_take #(
      .N(NumSbReq)
  ) u_sb_take (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(sb_req_i),
      .more_i(sb_more_i),
      .offer_valid_i(sb_free_valid_i),
      .ready_o(sb_free_ready_o),
      .gnt_o(sb_gnt_o)
  );

  jg_tag_take #(
      .N(EvictSlots)
  ) u_sec_take (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(sec_req_i),
      .more_i(sec_more_i),
      .offer_valid_i(sec_alloc_valid_i),
      .ready_o(sec_alloc_ready_o),
      .gnt_o(sec_gnt_o)
  );

  // waiting sequencers retry when a tag or entry is freed, and at a slow period otherwise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kick_o       <= 1'b0;
      kick_timer_q <= '0;
    end else begin
      if (wait_res_i) begin
        kick_timer_q <= kick_timer_q + 1'b1;
      end
      kick_o <= entry_free_i || (upd_valid_o && upd_o.busy_clr) || (kick_timer_q == '1);
    end
  end

endmodule
