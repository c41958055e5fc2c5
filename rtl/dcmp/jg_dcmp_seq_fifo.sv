module jg_dcmp_seq_fifo #(
    parameter int unsigned Depth = 16,
    parameter int unsigned PushW = 4,
    parameter int unsigned PopW = 5,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PopCntW = $clog2(PopW + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic              [  PushW-1:0] push_i,
    input  jg_dcmp_pkg::seq_t [  PushW-1:0] push_data_i,
    input  logic              [PopCntW-1:0] pop_count_i,
    output logic              [   PopW-1:0] head_valid_o,
    output jg_dcmp_pkg::seq_t [   PopW-1:0] head_data_o,
    output logic              [ CountW-1:0] free_o
);

  localparam int unsigned PtrW = $clog2(Depth);

  // A ring with head and tail pointers, so neither the pushes nor the late pop count move data.
  // The pointers carry a wrap bit and the count is their difference, so the pop count only
  // feeds one add. Each head entry has its own copy of its index, to split the read select's
  // load.
  jg_dcmp_pkg::seq_t [Depth-1:0] mem_q;
  logic [CountW-1:0] rd_ptr_q;
  logic [CountW-1:0] wr_ptr_q;
  logic [CountW-1:0] count;
  logic [CountW-1:0] push_count;
  logic [CountW-1:0] rd_next;
  logic [PtrW-1:0] head_idx_q[PopW];
  logic [PopW-1:0] head_valid_q;
  logic [PopW-1:0] head_valid_d;
  logic [CountW-1:0] kept_base;

  // pushes are a prefix of the slots
  always_comb begin
    push_count = '0;
    for (int i = 0; i < PushW; i++) begin
      if (push_i[i]) begin
        push_count = CountW'(i + 1);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PopW; i++) begin
      head_valid_o[i] = head_valid_q[i];
      head_data_o[i]  = mem_q[head_idx_q[i]];
    end
  end

  assign count   = wr_ptr_q - rd_ptr_q;
  assign rd_next = clear_i ? '0 : rd_ptr_q + CountW'(pop_count_i);

  // the head flags are registered, formed for every pop count and picked by it at the end
  assign kept_base = count + push_count;

  always_comb begin
    for (int i = 0; i < PopW; i++) begin
      head_valid_d[i] = 1'b0;
      for (int p = 0; p <= PopW; p++) begin
        if (pop_count_i == PopCntW'(p)) begin
          head_valid_d[i] = kept_base > CountW'(i + p);
        end
      end
    end
  end
  assign free_o  = CountW'(Depth) - count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      head_valid_q <= '0;
      for (int i = 0; i < PopW; i++) begin
        head_idx_q[i] <= PtrW'(i);
      end
    end else begin
      head_valid_q <= clear_i ? '0 : head_valid_d;
      rd_ptr_q <= rd_next;
      wr_ptr_q <= clear_i ? '0 : wr_ptr_q + push_count;
      for (int i = 0; i < PopW; i++) begin
        head_idx_q[i] <= clear_i ? PtrW'(i) : head_idx_q[i] + PtrW'(pop_count_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PushW; i++) begin
      if (push_i[i]) begin
        mem_q[wr_ptr_q[PtrW-1:0]+PtrW'(i)] <= push_data_i[i];
      end
    end
  end

`ifndef SYNTHESIS
  a_push_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((push_i + 1'b1) & push_i) == '0);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |-> push_count <= free_o);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |-> CountW'(pop_count_i) <= count);
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= CountW'(Depth));
  a_power_of_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) Depth == (1 << PtrW));
  for (genvar i = 0; i < PopW; i++) begin : g_head
    a_head_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_q[i] == (count > CountW'(i)));
    a_head_idx :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_idx_q[i] == rd_ptr_q[PtrW-1:0] + PtrW'(i));
  end
`endif

endmodule
