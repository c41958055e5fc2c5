module jg_gbuf_enc
  import jg_pkg::*;
#(
    parameter type enc_rd_t = jg_gbuf_rd_req_t,
    parameter type enc_rsp_t = jg_gbuf_rd_rsp_t,
    localparam int unsigned LineAddrW = GbufIdxW + LineIdxW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     enc_rd_valid_i,
    output logic                     enc_rd_ready_o,
    input  enc_rd_t                  enc_rd_i,
    output logic                     enc_rsp_valid_o,
    output enc_rsp_t                 enc_rsp_o,
    // data RAM port
    output logic                     ram_req_o,
    output logic     [LineAddrW-1:0] ram_addr_o,
    input  logic                     ram_gnt_i,
    input  jg_data_t                 ram_rdata_i,
    output logic                     busy_o
);

  logic                    ei_skid_valid_q;
  logic                    ei_ready_q;
  enc_rd_t                 ei_skid_q;
  logic                    ei_advance;
  logic                    ei_valid_q;
  enc_rd_t                 ei_q;
  logic                    ep1_valid_q;
  logic    [CmpEngIdW-1:0] ep1_eng_q;
  logic                    ep2_valid_q;
  logic    [CmpEngIdW-1:0] ep2_eng_q;

  assign ram_req_o = ei_valid_q;
  assign ram_addr_o = {ei_q.entry, ei_q.line};
  assign busy_o = ei_valid_q || ei_skid_valid_q || ep1_valid_q || ep2_valid_q || enc_rsp_valid_o;

  // encoder reads, answered in order three cycles after the grant from a response register
  assign enc_rd_ready_o = ei_ready_q;
  assign ei_advance = !ei_valid_q || ram_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ei_valid_q      <= 1'b0;
      ei_skid_valid_q <= 1'b0;
      ei_ready_q      <= 1'b1;
      ep1_valid_q     <= 1'b0;
      ep2_valid_q     <= 1'b0;
      enc_rsp_valid_o <= 1'b0;
    end else begin
      if (ei_advance) begin
        ei_valid_q      <= ei_skid_valid_q || enc_rd_valid_i;
        ei_skid_valid_q <= 1'b0;
        ei_ready_q      <= 1'b1;
      end else if (enc_rd_valid_i && enc_rd_ready_o) begin
        ei_skid_valid_q <= 1'b1;
        ei_ready_q <= 1'b0;
      end
      ep1_valid_q     <= ei_valid_q && ram_gnt_i;
      ep2_valid_q     <= ep1_valid_q;
      enc_rsp_valid_o <= ep2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ei_advance) begin
      ei_q <= ei_skid_valid_q ? ei_skid_q : enc_rd_i;
    end else if (enc_rd_valid_i && enc_rd_ready_o) begin
      ei_skid_q <= enc_rd_i;
    end
    ep1_eng_q <= ei_q.eng;
    ep2_eng_q <= ep1_eng_q;
    if (ep2_valid_q) begin
      enc_rsp_o.eng  <= ep2_eng_q;
      enc_rsp_o.data <= ram_rdata_i;
    end
  end

endmodule
