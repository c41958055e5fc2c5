module jg_gbuf_flags
  import jg_pkg::*;
(
    input  jg_data_t            data_i,
    input  jg_line_idx_t        line_i,
    output logic                uniform_o,
    output logic         [ 7:0] value_o,
    output logic         [39:0] tail_o
);

  // the last five bytes of the granule are the tail of a trivial granule
  localparam int unsigned TailBytes = 5;
  localparam int unsigned HeadBytes = LineBytes - TailBytes;

  logic head_equal;
  logic tail_equal;

  assign value_o = data_i[7:0];
  assign tail_o  = data_i[DataW-1-:8*TailBytes];

  always_comb begin
    head_equal = 1'b1;
    for (int i = 1; i < HeadBytes; i++) begin
      if (data_i[8*i+:8] != value_o) begin
        head_equal = 1'b0;
      end
    end
    tail_equal = 1'b1;
    for (int i = HeadBytes; i < LineBytes; i++) begin
      if (data_i[8*i+:8] != value_o) begin
        tail_equal = 1'b0;
      end
    end
  end

  assign uniform_o = head_equal && (tail_equal || (line_i == jg_line_idx_t'(LinesPerGranule - 1)));

endmodule
