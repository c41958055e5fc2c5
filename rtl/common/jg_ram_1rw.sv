module jg_ram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned NumKinds = 5;
  localparam int unsigned TileAddrW = 11;
  localparam int unsigned TileDataW = 256;

  typedef int unsigned kind_table_t[NumKinds];
  localparam kind_table_t KindDepth = '{256, 64, 256, 2048, 128};
  localparam kind_table_t KindWidth = '{256, 256, 32, 39, 64};

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // the macro kind with the fewest total bits, then the fewest macros
  function automatic int unsigned pick_kind();
    int unsigned best = 0;
    longint unsigned best_bits = 64'hffff_ffff_ffff_ffff;
    int unsigned best_count = 0;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      int unsigned count = ceil_div(Depth, KindDepth[k]) * ceil_div(Width, KindWidth[k]);
      longint unsigned bits = longint'(count) * KindDepth[k] * KindWidth[k];
      if (bits < best_bits || (bits == best_bits && count < best_count)) begin
        best = k;
        best_bits = bits;
        best_count = count;
      end
    end
    return best;
  endfunction

  logic read_d1;

  always_ff @(posedge clk_i) begin
    read_d1 <= req_i && !we_i;
  end

  if (Depth * Width <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] mem_q  [Depth];
    logic [Width-1:0] read_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          read_q <= mem_q[addr_i];
        end
      end
      if (read_d1) begin
        rdata_o <= read_q;
      end
    end

  end else begin : g_macros
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned TileDepth = KindDepth[Kind];
    localparam int unsigned TileWidth = KindWidth[Kind];
    localparam int unsigned Rows = ceil_div(Depth, TileDepth);
    localparam int unsigned Cols = ceil_div(Width, TileWidth);
    localparam int unsigned RowAddrW = $clog2(TileDepth);
    localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * TileWidth;
    localparam int unsigned RowSlots = 2 ** RowSelW;

    logic [   PadW-1:0] wdata_pad;
    logic [ RowSelW-1:0] row_sel;
    logic [ RowSelW-1:0] row_sel_d1;
    logic [   PadW-1:0] row_rdata[RowSlots];
    logic [TileAddrW-1:0] tile_addr;

    assign wdata_pad = PadW'(wdata_i);
    assign tile_addr = TileAddrW'(addr_i[RowAddrW-1:0]);
    if (Rows > 1) begin : g_row_sel
      assign row_sel = RowSelW'(addr_i >> RowAddrW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic ce;
      assign ce = req_i && (row_sel == RowSelW'(row));
      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [TileDataW-1:0] tile_rdata;
        jg_ram_tile #(
            .Kind(Kind)
        ) u_tile (
            .clk_i(clk_i),
            .ce_i(ce),
            .we_i(we_i),
            .addr_i(tile_addr),
            .wdata_i(TileDataW'(wdata_pad[col*TileWidth+:TileWidth])),
            .rdata_o(tile_rdata)
        );
        assign row_rdata[row][col*TileWidth+:TileWidth] = tile_rdata[TileWidth-1:0];
      end
    end

    // the row select can name a slot past the last row, which reads as zero
    for (genvar slot = Rows; slot < RowSlots; slot++) begin : g_pad_row
      assign row_rdata[slot] = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_sel_d1 <= row_sel;
      end
      if (read_d1) begin
        rdata_o <= row_rdata[row_sel_d1][Width-1:0];
      end
    end
  end

endmodule
