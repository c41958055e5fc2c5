module jg_tag_take #(
    parameter  int unsigned N    = 2,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         offer_valid_i,
    output logic         ready_o,
    output logic [N-1:0] gnt_o
);

  logic [N-1:0] pick;
  logic [IdxW-1:0] pick_idx;
  logic ready_q;
  logic [IdxW-1:0] winner_q;
  logic take;
  logic ready_next;

  jg_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_i),
      .advance_i(ready_next),
      .gnt_o(pick),
      .gnt_idx_o(pick_idx)
  );

  // the winner is picked a cycle ahead, and a requester only stops asking once it is served, so
  // ready is not raised again in the cycle after a take
  assign take = ready_q && offer_valid_i;
  assign ready_o = ready_q;

  assign ready_next = (req_i != '0) && !take;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      gnt_o[i] = take && (winner_q == IdxW'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      winner_q <= '0;
    end else begin
      ready_q  <= ready_next;
      winner_q <= pick_idx;
    end
  end

  logic unused_pick;
  assign unused_pick = ^pick;

`ifndef SYNTHESIS
  a_winner_asks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> req_i[winner_q]);
`endif

endmodule
