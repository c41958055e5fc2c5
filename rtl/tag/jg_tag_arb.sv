module jg_tag_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            ready_i,
    output logic            valid_o,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [IdxW-1:0] rr_idx;
  logic lock_q;
  logic [IdxW-1:0] lock_idx_q;
  logic fire;
  logic [2**IdxW-1:0] req_pad;

  // search from the requester after the last one served
  assign masked_req = req_i & mask_q;

  always_comb begin
    rr_idx = '0;
    if (masked_req != '0) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (masked_req[i]) begin
          rr_idx = IdxW'(i);
        end
      end
    end else begin
      for (int i = N - 1; i >= 0; i--) begin
        if (req_i[i]) begin
          rr_idx = IdxW'(i);
        end
      end
    end
  end

  // hold the winner while the port stalls, so the offered payload stays put
  assign idx_o = lock_q ? lock_idx_q : rr_idx;
  assign valid_o = lock_q ? req_pad[lock_idx_q] : (req_i != '0);
  assign fire = valid_o && ready_i;
  assign req_pad = (2 ** IdxW)'(req_i);

  for (genvar i = 0; i < N; i++) begin : g_gnt
    assign gnt_o[i] = fire && (idx_o == IdxW'(i));
  end

  // priority moves past the requester that was served, held or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q     <= '0;
      lock_q     <= 1'b0;
      lock_idx_q <= '0;
    end else begin
      if (fire) begin
        for (int i = 0; i < N; i++) begin
          mask_q[i] <= (i > int'(idx_o));
        end
      end
      lock_q     <= valid_o && !ready_i;
      lock_idx_q <= idx_o;
    end
  end

`ifndef SYNTHESIS
  a_locked_requester_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> req_pad[lock_idx_q]);

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
`endif

endmodule
