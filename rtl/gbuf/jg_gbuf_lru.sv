module jg_gbuf_lru #(
    parameter int unsigned Entries = 32,
    parameter int unsigned Queries = 2,
    localparam int unsigned IdxW = $clog2(Entries)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            touch_a_i,
    input  logic [   IdxW-1:0]              touch_a_idx_i,
    input  logic                            touch_b_i,
    input  logic [   IdxW-1:0]              touch_b_idx_i,
    input  logic [Queries-1:0][Entries-1:0] set_i,
    output logic [Queries-1:0][Entries-1:0] oldest_o
);

  // older_q[i][j] is set when entry i was used less recently than entry j
  logic [Entries-1:0][Entries-1:0] older_q;
  logic                            touch_a_q;
  logic [   IdxW-1:0]              touch_a_idx_q;
  logic                            touch_b_q;
  logic [   IdxW-1:0]              touch_b_idx_q;
  logic [Entries-1:0][Entries-1:0] older_a;
  logic [Entries-1:0][Entries-1:0] older_d;

  function automatic logic [Entries-1:0][Entries-1:0] touch(logic [Entries-1:0][Entries-1:0] older,
                                                            logic [IdxW-1:0] idx);
    logic [Entries-1:0][Entries-1:0] result;
    result = older;
    for (int j = 0; j < Entries; j++) begin
      if (j != int'(idx)) begin
        result[idx][j] = 1'b0;
        result[j][idx] = 1'b1;
      end
    end
    return result;
  endfunction

  // touches are applied a cycle late to keep the lookup out of the matrix update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_a_q     <= 1'b0;
      touch_a_idx_q <= '0;
      touch_b_q     <= 1'b0;
      touch_b_idx_q <= '0;
    end else begin
      touch_a_q     <= touch_a_i;
      touch_a_idx_q <= touch_a_idx_i;
      touch_b_q     <= touch_b_i;
      touch_b_idx_q <= touch_b_idx_i;
    end
  end

  always_comb begin
    older_a = touch_a_q ? touch(older_q, touch_a_idx_q) : older_q;
    older_d = touch_b_q ? touch(older_a, touch_b_idx_q) : older_a;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        for (int j = 0; j < Entries; j++) begin
          older_q[i][j] <= (i < j);
        end
      end
    end else begin
      older_q <= older_d;
    end
  end

  always_comb begin
    for (int q = 0; q < Queries; q++) begin
      for (int i = 0; i < Entries; i++) begin
        oldest_o[q][i] = set_i[q][i];
        for (int j = 0; j < Entries; j++) begin
          if (j != i && set_i[q][j] && !older_q[i][j]) begin
            oldest_o[q][i] = 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar q = 0; q < Queries; q++) begin : g_assert
    a_oldest_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        oldest_o[q]
    ) && ((set_i[q] != '0) == (oldest_o[q] != '0)));
  end
`endif

endmodule
