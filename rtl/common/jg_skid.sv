module jg_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  logic skid_valid_q;
  logic in_ready_q;
  T     out_data_q;
  T     skid_data_q;

  // Ready is held low while rst_ni is low, and rises with its release so that a transfer in the
  // first cycle after reset is taken. Both sides are in reset while it is low, and the release is
  // synchronous to clk_i, so the gate is timed as an ordinary input path.
  assign in_ready_o  = in_ready_q && rst_ni;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else begin
      if (!out_valid_q || out_ready_i) begin
        out_valid_q  <= in_valid_i || skid_valid_q;
        skid_valid_q <= 1'b0;
        in_ready_q   <= 1'b1;
      end else if (in_valid_i && in_ready_o) begin
        skid_valid_q <= 1'b1;
        in_ready_q   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_valid_q || out_ready_i) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end else if (in_valid_i && in_ready_o) begin
      skid_data_q <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  a_ready_flop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_q == !skid_valid_q);
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
