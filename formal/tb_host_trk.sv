module tb;
  import jg_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Outstanding = 2;
  localparam int unsigned LineW = 2;
  localparam int unsigned BufferBound = 4;
  localparam int unsigned Lines = 2 ** LineW;
  localparam int unsigned SlotIdxW = $clog2(Outstanding);

  logic                clk;
  logic                rst_n;
  logic                awvalid;
  logic [   LineW-1:0] aw_line;
  logic                bready;
  logic                arvalid;
  logic                ar_id;
  logic [   LineW-1:0] ar_line;
  logic                rready;
  logic                rd_req_ready;
  logic                rd_rsp_valid;
  logic [SlotIdxW-1:0] rd_rsp_slot;
  logic                wr_req_ready;
  logic                wr_rsp_valid;
  logic [SlotIdxW-1:0] wr_rsp_slot;

  jg_host_trk_harness #(
      .Outstanding(Outstanding),
      .LineW(LineW),
      .BufferBound(BufferBound)
  ) u_harness (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_awvalid_i(awvalid),
      .aw_line_i(aw_line),
      .s_bready_i(bready),
      .s_arvalid_i(arvalid),
      .ar_id_i(ar_id),
      .ar_line_i(ar_line),
      .s_rready_i(rready),
      .rd_req_ready_i(rd_req_ready),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_slot_i(rd_rsp_slot),
      .wr_req_ready_i(wr_req_ready),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_slot_i(wr_rsp_slot)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reads outstanding per line, so a new read picks a free line
  bit          read_out[Lines];
  int unsigned reads;
  int unsigned writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_out = '{default: 0};
    end else begin
      if (u_harness.s_rvalid && rready && u_harness.s_rlast) begin
        read_out[u_harness.s_rdata[LineW-1:0]] = 1'b0;
        reads++;
      end
      if (arvalid && u_harness.s_arready) read_out[ar_line] = 1'b1;
      if (u_harness.s_bvalid && bready) writes++;
    end
  end

  function automatic int oldest(logic [Outstanding-1:0] pend, int unsigned age[Outstanding]);
    int best = -1;
    for (int i = 0; i < Outstanding; i++) begin
      if (pend[i] && ((best < 0) || (age[i] > age[best]))) best = i;
    end
    return best;
  endfunction

  // drive on the falling edge
  always @(negedge clk) begin
    int                      slot;
    int unsigned             age  [Outstanding];
    logic        [LineW-1:0] line;
    if (!rst_n) begin
      awvalid      <= 1'b0;
      arvalid      <= 1'b0;
      rready       <= 1'b0;
      bready       <= 1'b0;
      rd_req_ready <= 1'b0;
      wr_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      wr_rsp_valid <= 1'b0;
    end else begin
      if (!arvalid || !u_harness.ar_wait_q) begin
        line = LineW'($urandom_range(0, Lines - 1));
        arvalid <= !read_out[line] && ($urandom_range(0, 2) == 0);
        ar_line <= line;
        ar_id   <= 1'($urandom_range(0, 1));
      end
      if (!awvalid || !u_harness.aw_wait_q) begin
        awvalid <= ($urandom_range(0, 2) == 0);
        aw_line <= LineW'($urandom_range(0, Lines - 1));
      end
      rready       <= u_harness.r_stall_q || ($urandom_range(0, 3) != 0);
      bready       <= u_harness.b_stall_q || ($urandom_range(0, 3) != 0);
      rd_req_ready <= u_harness.rd_stall_q || ($urandom_range(0, 3) != 0);
      wr_req_ready <= u_harness.wr_stall_q || ($urandom_range(0, 3) != 0);

      for (int i = 0; i < Outstanding; i++) age[i] = u_harness.rd_age_q[i];
      slot = oldest(u_harness.rd_pend_q, age);
      rd_rsp_valid <= (slot >= 0) && ((age[slot] + 1 >= BufferBound) || ($urandom_range(
          0, 1
      ) == 0));
      rd_rsp_slot <= SlotIdxW'((slot < 0) ? 0 : slot);
      for (int i = 0; i < Outstanding; i++) age[i] = u_harness.wr_age_q[i];
      slot = oldest(u_harness.wr_pend_q, age);
      wr_rsp_valid <= (slot >= 0) && ((age[slot] + 1 >= BufferBound) || ($urandom_range(
          0, 1
      ) == 0));
      wr_rsp_slot <= SlotIdxW'((slot < 0) ? 0 : slot);
    end
  end

  // the reset is given an edge, because a random start state may already hold it low
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    if ((reads < Cycles / 20) || (writes < Cycles / 20)) begin
      $display("FAIL tb_host_trk only %0d reads and %0d writes", reads, writes);
      $fatal(1, "too little traffic");
    end
    $display("tb_host_trk: %0d reads, %0d writes", reads, writes);
    $display("PASS tb_host_trk");
    $finish;
  end

endmodule
