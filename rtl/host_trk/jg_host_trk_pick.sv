module jg_host_trk_pick #(
    parameter int unsigned N = 64,
    parameter int unsigned GroupSize = 16,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned Size = (N < GroupSize) ? N : GroupSize,
    localparam int unsigned Groups = (N + Size - 1) / Size
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [     N-1:0] req_next_i,
    input  logic              advance_i,
    output logic              valid_o,
    output logic [     N-1:0] gnt_o,
    output logic [  IdxW-1:0] idx_o,
    output logic [     N-1:0] cand_o,
    output logic [Groups-1:0] group_o
);

  localparam int unsigned PosW = (Size > 1) ? $clog2(Size) : 1;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned PadN = Groups * Size;

  typedef logic [Size-1:0] row_t;
  typedef logic [Groups-1:0] col_t;

  function automatic row_t first_of(row_t req);
    row_t pick;
    pick = '0;
    for (int i = Size - 1; i >= 0; i--) begin
      if (req[i]) begin
        pick    = '0;
        pick[i] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic row_t first_after(row_t req, row_t mask);
    row_t masked;
    masked = req & mask;
    return (masked != '0) ? first_of(masked) : first_of(req);
  endfunction

  function automatic col_t first_group(col_t req);
    col_t pick;
    pick = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (req[g]) begin
        pick    = '0;
        pick[g] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [PosW-1:0] pos_of(row_t onehot);
    logic [PosW-1:0] pos;
    pos = '0;
    for (int i = 0; i < Size; i++) begin
      if (onehot[i]) begin
        pos = pos | PosW'(i);
      end
    end
    return pos;
  endfunction

  // Each group keeps its round-robin choice for the next cycle in flops, made from the requests
  // that will stand then, so the pick in the cycle of use is only among the groups.
  logic [PadN-1:0] req_pad;
  logic [PadN-1:0] gnt_pad;
  logic [PadN-1:0] cand_pad;
  row_t            cand_q       [Groups];
  row_t            mask_q       [Groups];
  row_t            mask_d       [Groups];
  row_t            cand_d       [Groups];
  col_t            any_q;
  col_t            any_d;
  col_t            group_mask_q;
  col_t            group_masked;
  col_t            group_gnt;
  logic [GroupW-1:0] group_idx;

  assign req_pad = PadN'(req_next_i);

  // among the groups
  assign group_masked = any_q & group_mask_q;
  assign group_gnt = (group_masked != '0) ? first_group(group_masked) : first_group(any_q);

  always_comb begin
    group_idx = '0;
    for (int g = 0; g < Groups; g++) begin
      if (group_gnt[g]) begin
        group_idx = group_idx | GroupW'(g);
      end
    end
  end

  // The choice after a grant and the choice without one are both made, and the grant only
  // selects between them, because it settles late in the cycle.
  for (genvar g = 0; g < Groups; g++) begin : g_group
    row_t req;
    row_t above;
    row_t after_grant;
    row_t after_hold;
    logic take;

    assign req = req_pad[g*Size+:Size];
    for (genvar i = 0; i < Size; i++) begin : g_above
      assign above[i] = (cand_q[g] & ((row_t'(1) << i) - row_t'(1))) != '0;
    end

    assign after_grant = first_after(req, above);
    assign after_hold = first_after(req, mask_q[g]);
    assign take = advance_i && group_gnt[g];

    assign mask_d[g] = take ? above : mask_q[g];
    assign cand_d[g] = take ? after_grant : after_hold;
    assign any_d[g] = req != '0;

    assign gnt_pad[g*Size+:Size] = group_gnt[g] ? cand_q[g] : '0;
    assign cand_pad[g*Size+:Size] = cand_q[g];
  end

  assign gnt_o   = gnt_pad[N-1:0];
  assign cand_o  = cand_pad[N-1:0];
  assign group_o = group_gnt;

  assign valid_o = any_q != '0;
  assign idx_o   = IdxW'(group_idx * Size) | IdxW'(pos_of(cand_q[group_idx]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_q        <= '0;
      group_mask_q <= '0;
      for (int g = 0; g < Groups; g++) begin
        cand_q[g] <= '0;
        mask_q[g] <= '0;
      end
    end else begin
      any_q <= any_d;
      if (advance_i && valid_o) begin
        for (int g = 0; g < Groups; g++) begin
          group_mask_q[g] <= g > int'(group_idx);
        end
      end
      for (int g = 0; g < Groups; g++) begin
        cand_q[g] <= cand_d[g];
        mask_q[g] <= mask_d[g];
      end
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (gnt_o != '0));
  a_grant_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> gnt_o[idx_o]);
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~$past(req_next_i)) == '0);
  a_group_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(group_o) && (valid_o == (group_o != '0)));
`endif

endmodule
