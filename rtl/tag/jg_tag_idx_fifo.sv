module jg_tag_idx_fifo
  import jg_pkg::*;
#(
    parameter  int unsigned Depth  = 2048,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        push_valid_i,
    input  jg_tag_idx_t push_idx_i,
    output logic        pop_valid_o,
    input  logic        pop_ready_i,
    output jg_tag_idx_t pop_idx_o,
    output logic        full_o
);

  localparam int unsigned BufDepth = 4;
  localparam int unsigned BufPtrW = $clog2(BufDepth);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] stored_q;
  logic [1:0] inflight_q;
  logic [2:0] buf_count_q;
  logic [BufPtrW-1:0] buf_head_q;
  logic [BufPtrW-1:0] buf_tail_q;
  jg_tag_idx_t buf_q[BufDepth];
  logic fetch;
  logic pop;
  logic push;
  logic land;
  logic [1:0] fetch_d;
  jg_tag_idx_t ram_rdata;

  assign push = push_valid_i && !clear_i;
  assign pop = pop_valid_o && pop_ready_i;
  assign pop_valid_o = (buf_count_q != '0);
  assign pop_idx_o = buf_q[buf_head_q];
  assign full_o = (stored_q == CountW'(Depth));

  // keep the output buffer topped up, counting reads still in the RAM
  assign fetch = !clear_i && (stored_q != '0) && (buf_count_q + 3'(inflight_q) < 3'(BufDepth));

  jg_ram_1r1w #(
      .Depth(Depth),
      .Width(TagIdxW)
  ) u_ram (
      .clk_i(clk_i),
      .re_i(fetch),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .we_i(push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_idx_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_d <= '0;
    end else if (clear_i) begin
      fetch_d <= '0;
    end else begin
      fetch_d <= {fetch_d[0], fetch};
    end
  end

  assign land = fetch_d[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      stored_q    <= '0;
      inflight_q  <= '0;
      buf_count_q <= '0;
      buf_head_q  <= '0;
      buf_tail_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      stored_q    <= '0;
      inflight_q  <= '0;
      buf_count_q <= '0;
      buf_head_q  <= '0;
      buf_tail_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CountW'(push) - CountW'(fetch);
      inflight_q <= inflight_q + 2'(fetch) - 2'(land);
      buf_count_q <= buf_count_q + 3'(land) - 3'(pop);
      if (land) begin
        buf_tail_q <= buf_tail_q + 1'b1;
      end
      if (pop) begin
        buf_head_q <= buf_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (land) begin
      buf_q[buf_tail_q] <= ram_rdata;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> !full_o);

  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_count_q + 3'(inflight_q) <= 3'(BufDepth));
`endif

endmodule
