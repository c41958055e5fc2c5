module jg_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  T                  push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output T                  pop_data_o,
    output logic [CountW-1:0] count_o
);

  T                  mem_q       [Depth];
  T                  head_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] rd_ptr_next;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic              room_q;
  logic              filled_q;
  logic              push;
  logic              pop;

  // Flags and the head entry come straight from registers. Ready is also held low while rst_ni is
  // low, and rises with its release so that a push in the first cycle after reset is taken.
  assign push_ready_o = room_q && rst_ni;
  assign pop_valid_o  = filled_q;
  assign pop_data_o   = head_q;
  assign count_o      = count_q;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  assign rd_ptr_next = pop ? next_ptr(rd_ptr_q) : rd_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      room_q   <= 1'b1;
      filled_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      rd_ptr_q <= rd_ptr_next;
      count_q  <= count_next;
      room_q   <= (count_next != CountW'(Depth));
      filled_q <= (count_next != '0);
    end
  end

  // storage is data only, so it is not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // the head is the entry at the next read pointer, or the pushed entry when that is the only one
  always_ff @(posedge clk_i) begin
    if (push && (count_q == '0 || (pop && count_q == CountW'(1)))) begin
      head_q <= push_data_i;
    end else if (pop) begin
      head_q <= mem_q[rd_ptr_next];
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_head_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> pop_data_o == mem_q[rd_ptr_q]);
  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ));
`endif

endmodule
