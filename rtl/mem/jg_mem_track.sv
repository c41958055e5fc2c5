module jg_mem_track
  import jg_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned NumMatch = 1,
    parameter type info_t = logic,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      push_i,
    input  jg_sector_t                push_sector_i,
    input  info_t                     push_info_i,
    input  logic                      pop_i,
    output logic                      full_o,
    output jg_sector_t                head_sector_o,
    output info_t                     head_info_o,
    input  jg_sector_t                match_sector_i[NumMatch],
    output logic       [NumMatch-1:0] match_o
);

  logic       [ Depth-1:0] valid_q;
  jg_sector_t              sector_q[Depth];
  info_t                   info_q  [Depth];
  logic       [  PtrW-1:0] head_q;
  logic       [  PtrW-1:0] tail_q;
  logic       [CountW-1:0] count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign full_o        = (count_q == CountW'(Depth));
  assign head_sector_o = sector_q[head_q];
  assign head_info_o   = info_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= next_ptr(head_q);
      end
      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= next_ptr(tail_q);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      sector_q[tail_q] <= push_sector_i;
      info_q[tail_q]   <= push_info_i;
    end
  end

  // in-flight sector compare, all entries in parallel
  always_comb begin
    for (int m = 0; m < NumMatch; m++) begin
      match_o[m] = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        match_o[m] |= valid_q[e] && (sector_q[e] == match_sector_i[m]);
      end
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || pop_i);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> count_q != '0);
`endif

endmodule
