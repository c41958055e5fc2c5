module jg_tag_free
  import jg_pkg::*;
#(
    parameter  int unsigned NumTags = 2048,
    localparam int unsigned IdxW    = $clog2(NumTags)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_start_i,
    input  logic                      clear_end_i,
    input  logic                      clearing_i,
    input  logic        [NumTags-1:0] used_i,
    input  logic                      pend_used_i,
    input  jg_tag_idx_t               pend_idx_i,
    // head of the list, taken by an allocation
    output logic                      head_valid_o,
    output jg_tag_idx_t               head_o,
    input  logic                      take_i,
    // entries coming back
    input  logic                      entry_free_valid_i,
    input  jg_tag_idx_t               entry_free_idx_i,
    output logic                      full_o
);

  logic [IdxW:0] bump_q;
  logic [NumTags-1:0] listed_q;
  logic fifo_pop_valid;
  jg_tag_idx_t fifo_pop_idx;
  logic fifo_pop;
  logic fifo_push;
  logic entry_listed;
  logic bump_left;

  // head register, so an allocation sees a flop and not the list behind it
  logic head_valid_q;
  jg_tag_idx_t head_q;
  logic head_used;
  logic discard;
  logic load;

  // an allocation of the cycle before is not in the used flags yet
  assign head_used = used_i[head_q[IdxW-1:0]] || (pend_used_i && (pend_idx_i == head_q));
  assign head_valid_o = head_valid_q && !head_used;
  assign head_o = head_q;

  // recycled entries first, then entries never handed out
  assign discard = head_valid_q && head_used && !clearing_i;
  assign load = !clearing_i && (!head_valid_q || take_i || discard);
  assign bump_left = (bump_q < (IdxW + 1)'(NumTags));
  assign fifo_pop = load && fifo_pop_valid;

  assign entry_listed = listed_q[entry_free_idx_i[IdxW-1:0]] ||
      ((IdxW + 1)'(entry_free_idx_i[IdxW-1:0]) >= bump_q);
  assign fifo_push = entry_free_valid_i && !entry_listed;

  jg_tag_idx_fifo #(
      .Depth(NumTags)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_start_i),
      .push_valid_i(fifo_push),
      .push_idx_i(entry_free_idx_i),
      .pop_valid_o(fifo_pop_valid),
      .pop_ready_i(fifo_pop),
      .pop_idx_o(fifo_pop_idx),
      .full_o(full_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      bump_q       <= '0;
      listed_q     <= '0;
    end else if (clear_end_i) begin
      head_valid_q <= 1'b0;
      bump_q       <= '0;
      listed_q     <= '0;
    end else if (!clearing_i) begin
      if (load) begin
        head_valid_q <= fifo_pop_valid || bump_left;
        if (fifo_pop_valid) begin
          head_q <= fifo_pop_idx;
          listed_q[fifo_pop_idx[IdxW-1:0]] <= 1'b0;
        end else if (bump_left) begin
          head_q <= TagIdxW'(bump_q);
          bump_q <= bump_q + 1'b1;
        end
      end
      if (fifo_push) begin
        listed_q[entry_free_idx_i[IdxW-1:0]] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> head_valid_o);

  a_free_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> !full_o);
`endif

endmodule
