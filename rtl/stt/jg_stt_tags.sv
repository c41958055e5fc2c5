module jg_stt_tags
  import jg_pkg::*;
  import jg_stt_pkg::*;
#(
    parameter type op_t = logic,
    parameter type row_t = logic,
    parameter int unsigned Sets = 512,
    localparam int unsigned SetW = $clog2(Sets)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            s0_valid_i,
    input  op_t             s0_op_i,
    output logic            s1_valid_o,
    output logic            s2_valid_o,
    output logic            s3_valid_o,
    output op_t             s3_op_o,
    output logic            write_ahead_o,
    // tag row of the stage 3 op, and the stage 3 write
    output row_t            s3_row_o,
    input  logic            tag_we_i,
    input  logic [SetW-1:0] tag_waddr_i,
    input  row_t            tag_wdata_i,
    output logic            fwd1_used_o,
    output logic            fwd2_used_o
);

  typedef logic [SetW-1:0] set_t;

  logic s1_valid_q;
  op_t  s1_op_q;
  logic s2_valid_q;
  op_t  s2_op_q;
  logic s3_valid_q;
  op_t  s3_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_op_q <= s0_op_i;
    s2_op_q <= s1_op_q;
    s3_op_q <= s2_op_q;
  end

  // one bypass line write at a time in stages 1 to 3, so the line write count holds
  assign write_ahead_o = (s1_valid_q && s1_op_q.replay && (s1_op_q.kind == OpWrite)) ||
                         (s2_valid_q && s2_op_q.replay && (s2_op_q.kind == OpWrite)) ||
                         (s3_valid_q && s3_op_q.replay && (s3_op_q.kind == OpWrite));

  // tag array, read in stage 1 and written in stage 3
  row_t tag_rdata;
  logic fwd1_valid_q;
  set_t fwd1_set_q;
  row_t fwd1_row_q;
  logic fwd2_valid_q;
  row_t fwd2_row_q;

  jg_ram_1r1w #(
      .Depth(Sets),
      .Width($bits(row_t))
  ) u_tags (
      .clk_i(clk_i),
      .re_i(s1_valid_q && !((s1_op_q.kind == OpDrop) && s1_op_q.failed)),
      .raddr_i(s1_op_q.granule[SetW+1:2]),
      .rdata_o(tag_rdata),
      .we_i(tag_we_i),
      .waddr_i(tag_waddr_i),
      .wdata_i(tag_wdata_i)
  );

  // the row read misses the two writes ahead of it, whose set compares are made in stage 2
  logic fwd1_same_q;
  logic fwd2_same_q;
  set_t s2_set;
  set_t s3_set;

  assign s2_set = s2_op_q.granule[SetW+1:2];
  assign s3_set = s3_op_q.granule[SetW+1:2];

  always_ff @(posedge clk_i) begin
    fwd1_same_q <= (s2_set == s3_set);
    fwd2_same_q <= (s2_set == fwd1_set_q);
  end

  // The row of the op entering stage 3 is forwarded from one register chosen a cycle ahead,
  // so the stage 3 decisions do not wait on the write compares. An op in stage 3 of the same set
  // passes on its own row, which already holds every write ahead of it and its own.
  logic fwd_valid_q;
  row_t fwd_row_q;
  logic s3_same;
  logic fwd1_ahead;

  assign s3_same    = s3_valid_q && (s2_set == s3_set);
  assign fwd1_ahead = fwd1_valid_q && (s2_set == fwd1_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= s3_same || fwd1_ahead;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_row_q <= s3_same ? tag_wdata_i : fwd1_row_q;
  end

  assign s3_row_o = fwd_valid_q ? fwd_row_q : tag_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd1_valid_q <= 1'b0;
      fwd2_valid_q <= 1'b0;
    end else begin
      fwd1_valid_q <= tag_we_i;
      fwd2_valid_q <= fwd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd1_set_q <= tag_waddr_i;
    fwd1_row_q <= tag_wdata_i;
    fwd2_row_q <= fwd1_row_q;
  end

  assign s1_valid_o  = s1_valid_q;
  assign s2_valid_o  = s2_valid_q;
  assign s3_valid_o  = s3_valid_q;
  assign s3_op_o     = s3_op_q;
  assign fwd1_used_o = fwd1_valid_q && fwd1_same_q;
  assign fwd2_used_o = fwd2_valid_q && fwd2_same_q;

`ifndef SYNTHESIS
  // the row as the two writes ahead of it leave it, for the check of the forwarded row
  row_t s3_row_writes;

  always_comb begin
    s3_row_writes = tag_rdata;
    if (fwd2_valid_q && fwd2_same_q) begin
      s3_row_writes = fwd2_row_q;
    end
    if (fwd1_valid_q && fwd1_same_q) begin
      s3_row_writes = fwd1_row_q;
    end
  end

  a_tag_write_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_we_i |-> s3_valid_q && (tag_waddr_i == s3_set));
  a_forwarded_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && !((s3_op_q.kind == OpDrop) && s3_op_q.failed) |-> s3_row_o == s3_row_writes);
`endif

endmodule
