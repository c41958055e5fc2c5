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

  // entries shift towards the head, so the copy front reads its sequences straight from flops
  jg_dcmp_pkg::seq_t [Depth-1:0] mem_q;
  logic [Depth-1:0] full_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] push_count;
  logic [CountW-1:0] kept;

  // pushes are a prefix of the slots
  always_comb begin
    push_count = '0;
    for (int i = 0; i < PushW; i++) begin
      if (push_i[i]) begin
        push_count = CountW'(i + 1);
      end
    end
  end

  assign kept = count_q - CountW'(pop_count_i);

  always_comb begin
    for (int i = 0; i < PopW; i++) begin
      head_valid_o[i] = full_q[i];
      head_data_o[i]  = mem_q[i];
    end
  end

  assign free_o = CountW'(Depth) - count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q  <= '0;
    end else if (clear_i) begin
      count_q <= '0;
      full_q  <= '0;
    end else begin
      count_q <= kept + push_count;
      for (int k = 0; k < Depth; k++) begin
        full_q[k] <= CountW'(k) < kept + push_count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Depth; k++) begin
      for (int p = 0; p <= PopW; p++) begin
        if (pop_count_i == PopCntW'(p) && k + p < Depth) begin
          mem_q[k] <= mem_q[k+p];
        end
      end
      // every slot is written past the kept entries, pushed or not, to keep the parser's checks
      // off the data path; only the count follows the pushes
      for (int i = 0; i < PushW; i++) begin
        if (CountW'(k) == kept + CountW'(i)) begin
          mem_q[k] <= push_data_i[i];
        end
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
    !clear_i |-> CountW'(pop_count_i) <= count_q);
  a_full_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    full_q == Depth'(((Depth + 1)'(1) << count_q) - (Depth + 1)'(1)));
`endif

endmodule
