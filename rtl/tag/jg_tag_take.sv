module jg_tag_take #(
    parameter  int unsigned N    = 2,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic [N-1:0] more_i,
    input  logic         offer_valid_i,
    output logic         ready_o,
    output logic [N-1:0] gnt_o
);

  logic [N-1:0] pick;
  logic [IdxW-1:0] pick_idx;
  logic ready_q;
  logic [IdxW-1:0] winner_q;
  logic take;
  logic hold;
  logic keep;
  logic [N-1:0] others;
  logic ready_next;

  // the winner is picked a cycle ahead. After a take it is kept only if it needs more, because
  // it may stop asking, and the others keep asking until they are served.
  assign take = ready_q && offer_valid_i;
  assign hold = ready_q && !offer_valid_i;
  assign keep = take && more_i[winner_q];

  always_comb begin
    others = req_i;
    if (take) begin
      others[winner_q] = 1'b0;
    end
  end

  jg_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(others),
      .advance_i(!hold && !keep),
      .gnt_o(pick),
      .gnt_idx_o(pick_idx)
  );

  assign ready_o = ready_q;
  assign ready_next = hold || keep || (others != '0);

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
      ready_q <= ready_next;
      if (!hold && !keep) begin
        winner_q <= pick_idx;
      end
    end
  end

  logic unused_pick;
  assign unused_pick = ^pick;

`ifndef SYNTHESIS
  a_winner_asks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> req_i[winner_q]);

  a_more_asks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (more_i & ~req_i) == '0);
`endif

endmodule
