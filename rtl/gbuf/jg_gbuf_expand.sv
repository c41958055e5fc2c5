module jg_gbuf_expand
  import jg_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    localparam int unsigned Entries = Cfg.GbufEntries
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  jg_gbuf_idx_t               entry_i,
    input  jg_triv_t                   triv_i,
    output logic                       busy_o,
    output jg_gbuf_idx_t               entry_o,
    output logic         [Entries-1:0] use_o,
    output logic                       line_valid_o,
    input  logic                       line_ready_i,
    output jg_line_idx_t               line_o,
    output logic                       last_o,
    output jg_data_t                   data_o
);

  localparam int unsigned TailBytes = 5;

  logic                       busy_q;
  jg_gbuf_idx_t               entry_q;
  logic         [Entries-1:0] use_q;
  jg_triv_t                   triv_q;
  jg_line_idx_t               line_q;

  assign busy_o       = busy_q;
  assign entry_o      = entry_q;
  assign use_o        = use_q;
  assign line_valid_o = busy_q;
  assign line_o       = line_q;
  assign last_o       = (line_q == jg_line_idx_t'(LinesPerGranule - 1));

  always_comb begin
    data_o = {LineBytes{triv_q.fill}};
    if (last_o) begin
      data_o[DataW-1-:8*TailBytes] = triv_q.tail;
    end
  end

  // the entry in use is also kept one-hot, apart from the busy flop, which has a large load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      use_q  <= '0;
      line_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      use_q  <= Entries'(1) << entry_i;
      line_q <= '0;
    end else if (busy_q && line_ready_i) begin
      busy_q <= !last_o;
      if (last_o) begin
        use_q <= '0;
      end
      line_q <= line_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entry_q <= entry_i;
      triv_q  <= triv_i;
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  a_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    use_q == (busy_q ? (Entries'(1) << entry_q) : '0));
`endif

endmodule
