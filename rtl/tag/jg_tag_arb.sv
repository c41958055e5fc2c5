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

  logic [N-1:0] rr_gnt;
  logic [IdxW-1:0] rr_idx;
  logic lock_q;
  logic [IdxW-1:0] lock_idx_q;
  logic fire;
  logic [2**IdxW-1:0] req_pad;

  jg_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .advance_i(fire),
      .gnt_o(rr_gnt),
      .gnt_idx_o(rr_idx)
  );

  // hold the winner while the port stalls, so the offered payload stays put
  assign idx_o = lock_q ? lock_idx_q : rr_idx;
  assign valid_o = lock_q ? req_pad[lock_idx_q] : (req_i != '0);
  assign fire = valid_o && ready_i;
  assign req_pad = (2 ** IdxW)'(req_i);

  always_comb begin
    gnt_o = '0;
    if (lock_q) begin
      gnt_o[lock_idx_q] = ready_i;
    end else begin
      gnt_o = ready_i ? rr_gnt : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      lock_idx_q <= '0;
    end else begin
      lock_q     <= valid_o && !ready_i;
      lock_idx_q <= idx_o;
    end
  end

`ifndef SYNTHESIS
  a_locked_requester_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> req_pad[lock_idx_q]);

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
`endif

endmodule
