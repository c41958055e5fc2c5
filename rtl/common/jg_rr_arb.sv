module jg_rr_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  // mask of requesters below the last winner, so the search starts past it
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick;

  assign masked_req = req_i & mask_q;

  always_comb begin
    pick      = '0;
    gnt_idx_o = '0;
    if (masked_req != '0) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (masked_req[i]) begin
          pick      = '0;
          pick[i]   = 1'b1;
          gnt_idx_o = IdxW'(i);
        end
      end
    end else begin
      for (int i = N - 1; i >= 0; i--) begin
        if (req_i[i]) begin
          pick      = '0;
          pick[i]   = 1'b1;
          gnt_idx_o = IdxW'(i);
        end
      end
    end
  end

  assign gnt_o = pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && (req_i != '0)) begin
      for (int i = 0; i < N; i++) begin
        mask_q[i] <= (i > int'(gnt_idx_o));
      end
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
`endif

endmodule
