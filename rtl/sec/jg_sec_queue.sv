module jg_sec_queue #(
    parameter type T = logic,
    parameter int unsigned Depth = 64,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_i,
    input  T                  push_data_i,
    input  logic              pop_i,
    output T                  head_o,
    output logic [CountW-1:0] count_o
);

  T                  mem_q   [Depth];
  logic [  PtrW-1:0] head_q;
  logic [  PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign head_o  = mem_q[head_q];
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= next_ptr(tail_q);
      end
      if (pop_i) begin
        head_q <= next_ptr(head_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && !flush_i) begin
      mem_q[tail_q] <= push_data_i;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i && !flush_i |-> (count_q != CountW'(Depth)) || pop_i);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && !flush_i |-> count_q != '0);
`endif

endmodule
