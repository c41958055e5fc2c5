module jg_tag_release
  import jg_pkg::*;
  import jg_tag_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        drop_valid_i,
    input  jg_tag_idx_t drop_idx_i,
    output logic        ready_o,
    // payload of the dropped entry
    output logic        pay_valid_o,
    input  logic        pay_ready_i,
    output pay_req_t    pay_o,
    input  logic        pay_rvalid_i,
    input  jg_tag_pay_t pay_rdata_i,
    // sub-blocks back to the pool, then the entry back to the free list
    output logic        sb_ret_valid_o,
    input  logic        sb_ret_ready_i,
    output jg_sb_ptr_t  sb_ret_ptr_o,
    output logic        entry_free_valid_o,
    output jg_tag_idx_t entry_free_idx_o,
    output logic        busy_o
);

  localparam int unsigned QueueDepth = 4;

  typedef enum logic [1:0] {
    StIdle,
    StPayRead,
    StPayRsp,
    StReturn
  } state_e;

  state_e state_q;
  logic queue_valid;
  jg_tag_idx_t queue_idx;
  logic queue_pop;
  logic queue_room;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  jg_tag_idx_t idx_q;
  logic [3:0] sb_left_q;
  logic [SbPerGranule-1:0][SbPtrW-1:0] ptr_q;

  jg_fifo #(
      .T(jg_tag_idx_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(drop_valid_i),
      .push_ready_o(queue_room),
      .push_data_i(drop_idx_i),
      .pop_valid_o(queue_valid),
      .pop_ready_i(queue_pop),
      .pop_data_o(queue_idx),
      .count_o(queue_count)
  );

  assign ready_o = queue_room;

  logic unused_bits;
  assign unused_bits = ^{pay_rdata_i.dirty, pay_rdata_i.poison, queue_count};
  assign busy_o = queue_valid || (state_q != StIdle);

  assign queue_pop = (state_q == StIdle) && queue_valid && !clear_i;

  assign pay_valid_o = (state_q == StPayRead);
  assign pay_o = '{we: 1'b0, idx: idx_q, data: '0};

  assign sb_ret_valid_o = (state_q == StReturn) && (sb_left_q != '0);
  assign sb_ret_ptr_o = ptr_q[sb_left_q[2:0]-1'b1];

  assign entry_free_valid_o = (state_q == StReturn) && (sb_left_q == '0);
  assign entry_free_idx_o = idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      sb_left_q <= '0;
    end else if (clear_i) begin
      state_q <= StIdle;
    end else begin
      case (state_q)
        StIdle: begin
          if (queue_valid) begin
            state_q <= StPayRead;
          end
        end
        StPayRead: begin
          if (pay_ready_i) begin
            state_q <= StPayRsp;
          end
        end
        StPayRsp: begin
          if (pay_rvalid_i) begin
            sb_left_q <= subblocks_for(pay_rdata_i.fmt, pay_rdata_i.length);
            state_q   <= StReturn;
          end
        end
        StReturn: begin
          if (sb_left_q == '0) begin
            state_q <= StIdle;
          end else if (sb_ret_ready_i) begin
            sb_left_q <= sb_left_q - 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      idx_q <= queue_idx;
    end
    if (state_q == StPayRsp && pay_rvalid_i) begin
      ptr_q <= pay_rdata_i.body;
    end
  end

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_valid_i |-> queue_room);
`endif

endmodule
