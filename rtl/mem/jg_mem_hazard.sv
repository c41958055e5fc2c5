module jg_mem_hazard
  import jg_pkg::*;
  import jg_mem_pkg::*;
#(
    parameter int unsigned SttRdTrack = 8,
    parameter int unsigned LstRdTrack = 2,
    parameter int unsigned GatherTrack = 16,
    parameter int unsigned SttWrTrack = 8,
    parameter int unsigned LstWrTrack = 2,
    parameter int unsigned ScatterTrack = 8,
    parameter int unsigned GatherJobW = 2,
    parameter int unsigned ScatterJobW = 1,
    localparam int unsigned NumRdCls = 3,
    localparam int unsigned NumWrCls = 3
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // bursts issued and completed
    input  jg_sector_t                    rd_sector_i          [NumRdCls],
    input  logic        [   NumRdCls-1:0] rd_push_i,
    input  logic        [   NumRdCls-1:0] rd_pop_i,
    input  jg_sector_t                    wr_sector_i          [NumWrCls],
    input  logic        [   NumWrCls-1:0] wr_push_i,
    input  logic        [   NumWrCls-1:0] wr_pop_i,
    input  logic        [ GatherJobW-1:0] gather_job_i,
    input  logic        [            3:0] gather_first_i,
    input  cl_slot_t                      stt_rd_info_i,
    input  cl_slot_t                      lst_rd_info_i,
    input  cl_wr_info_t                   stt_wr_info_i,
    input  cl_wr_info_t                   lst_wr_info_i,
    input  logic        [ScatterJobW-1:0] scatter_job_i,
    // room and hazards of every candidate
    output logic                          rd_full_o            [NumRdCls],
    output logic                          wr_full_o            [NumWrCls],
    output logic        [   NumRdCls-1:0] rd_hazard_o,
    output logic        [   NumWrCls-1:0] wr_hazard_o,
    // oldest burst of some classes
    output logic        [ GatherJobW-1:0] gather_head_job_o,
    output logic        [            3:0] gather_head_first_o,
    output cl_slot_t                      stt_rd_head_info_o,
    output cl_slot_t                      lst_rd_head_info_o,
    output jg_sector_t                    stt_wr_head_sector_o,
    output cl_wr_info_t                   stt_wr_head_info_o,
    output jg_sector_t                    lst_wr_head_sector_o,
    output cl_wr_info_t                   lst_wr_head_info_o,
    output jg_sector_t                    scatter_head_sector_o,
    output logic        [ScatterJobW-1:0] scatter_head_job_o
);

  typedef struct packed {
    logic [GatherJobW-1:0] job;
    logic [3:0]            first;
  } gather_info_t;

  // compared against every candidate of the other direction
  logic         [NumWrCls-1:0] rd_match_wr          [NumWrCls];
  logic         [NumRdCls-1:0] wr_match_rd          [NumRdCls];
  gather_info_t                gather_head_info;
  jg_sector_t                  unused_rd_head_sector[NumRdCls];

  jg_mem_track #(
      .Depth(SttRdTrack),
      .NumMatch(NumWrCls),
      .info_t(cl_slot_t)
  ) u_stt_rd_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rd_push_i[0]),
      .push_sector_i(rd_sector_i[0]),
      .push_info_i(stt_rd_info_i),
      .pop_i(rd_pop_i[0]),
      .full_o(rd_full_o[0]),
      .head_sector_o(unused_rd_head_sector[0]),
      .head_info_o(stt_rd_head_info_o),
      .match_sector_i(wr_sector_i),
      .match_o(wr_match_rd[0])
  );

  jg_mem_track #(
      .Depth(LstRdTrack),
      .NumMatch(NumWrCls),
      .info_t(cl_slot_t)
  ) u_lst_rd_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rd_push_i[1]),
      .push_sector_i(rd_sector_i[1]),
      .push_info_i(lst_rd_info_i),
      .pop_i(rd_pop_i[1]),
      .full_o(rd_full_o[1]),
      .head_sector_o(unused_rd_head_sector[1]),
      .head_info_o(lst_rd_head_info_o),
      .match_sector_i(wr_sector_i),
      .match_o(wr_match_rd[1])
  );

  jg_mem_track #(
      .Depth(GatherTrack),
      .NumMatch(NumWrCls),
      .info_t(gather_info_t)
  ) u_gather_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rd_push_i[2]),
      .push_sector_i(rd_sector_i[2]),
      .push_info_i('{job: gather_job_i, first: gather_first_i}),
      .pop_i(rd_pop_i[2]),
      .full_o(rd_full_o[2]),
      .head_sector_o(unused_rd_head_sector[2]),
      .head_info_o(gather_head_info),
      .match_sector_i(wr_sector_i),
      .match_o(wr_match_rd[2])
  );

  jg_mem_track #(
      .Depth(SttWrTrack),
      .NumMatch(NumRdCls),
      .info_t(cl_wr_info_t)
  ) u_stt_wr_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wr_push_i[0]),
      .push_sector_i(wr_sector_i[0]),
      .push_info_i(stt_wr_info_i),
      .pop_i(wr_pop_i[0]),
      .full_o(wr_full_o[0]),
      .head_sector_o(stt_wr_head_sector_o),
      .head_info_o(stt_wr_head_info_o),
      .match_sector_i(rd_sector_i),
      .match_o(rd_match_wr[0])
  );

  jg_mem_track #(
      .Depth(LstWrTrack),
      .NumMatch(NumRdCls),
      .info_t(cl_wr_info_t)
  ) u_lst_wr_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wr_push_i[1]),
      .push_sector_i(wr_sector_i[1]),
      .push_info_i(lst_wr_info_i),
      .pop_i(wr_pop_i[1]),
      .full_o(wr_full_o[1]),
      .head_sector_o(lst_wr_head_sector_o),
      .head_info_o(lst_wr_head_info_o),
      .match_sector_i(rd_sector_i),
      .match_o(rd_match_wr[1])
  );

  jg_mem_track #(
      .Depth(ScatterTrack),
      .NumMatch(NumRdCls),
      .info_t(logic [ScatterJobW-1:0])
  ) u_scatter_track (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wr_push_i[2]),
      .push_sector_i(wr_sector_i[2]),
      .push_info_i(scatter_job_i),
      .pop_i(wr_pop_i[2]),
      .full_o(wr_full_o[2]),
      .head_sector_o(scatter_head_sector_o),
      .head_info_o(scatter_head_job_o),
      .match_sector_i(rd_sector_i),
      .match_o(rd_match_wr[2])
  );

  always_comb begin
    for (int c = 0; c < NumRdCls; c++) begin
      rd_hazard_o[c] = 1'b0;
      for (int w = 0; w < NumWrCls; w++) begin
        rd_hazard_o[c] |= rd_match_wr[w][c];
      end
    end
    for (int c = 0; c < NumWrCls; c++) begin
      wr_hazard_o[c] = 1'b0;
      for (int r = 0; r < NumRdCls; r++) begin
        wr_hazard_o[c] |= wr_match_rd[r][c];
      end
    end
  end


  assign gather_head_job_o   = gather_head_info.job;
  assign gather_head_first_o = gather_head_info.first;

  logic unused_bits;
  assign unused_bits = ^{unused_rd_head_sector[0], unused_rd_head_sector[1], unused_rd_head_sector[2]};

endmodule
