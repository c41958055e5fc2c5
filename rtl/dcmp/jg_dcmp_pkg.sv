package jg_dcmp_pkg;

  localparam int unsigned PosW = 12;
  localparam int unsigned WinBytes = 128;
  localparam int unsigned WordBytes = 16;
  localparam int unsigned WordsPerGranule = 64;
  localparam int unsigned WordIdxW = 6;
  localparam int unsigned ParseSlots = 5;
  localparam int unsigned CopySeqs = 5;
  localparam int unsigned SeqDepth = 128;
  localparam int unsigned ExtBytes = 4;

  // copies of the scan window's line and bank select, one for every 4 bytes of the window
  localparam int unsigned WinCopies = 32;

  // end-of-block rules for a 1 KB granule
  localparam int unsigned OutBytes = 1024;
  localparam int unsigned MatchStartMax = OutBytes - 12;
  localparam int unsigned MatchEndMax = OutBytes - 5;

  // Literals then a match, either of them possibly empty, with absolute input and output
  // positions. The difference of the literal input and output positions is kept as well, modulo
  // 2,048, so the copy stage finds a literal's input byte with one add.
  typedef struct packed {
    logic [10:0] lit_end;
    logic [10:0] lit_delta;
    logic [10:0] match_start;
    logic [10:0] out_end;
    logic [9:0]  offset;
    logic        last;
  } seq_t;

  // parser windows and sequence decode
  localparam logic [PosW-1:0] SplitRel = PosW'(WinBytes - 6);
  localparam int unsigned PreW = 8;

  typedef struct packed {
    logic       found;
    logic [1:0] count;
    logic [9:0] sum;
  } ext_t;

  function automatic logic [7:0] byte_at(input logic [WinBytes-1:0][7:0] win,
                                         input logic [PosW-1:0] idx);
    return (idx < PosW'(WinBytes)) ? win[idx[6:0]] : 8'h00;
  endfunction

  // Extension bytes end at the first one below 255. With no end among the four bytes the count
  // still covers all four, so a parse that waits for the bytes it needs also waits for the fourth.
  function automatic ext_t ext_decode(input logic [ExtBytes-1:0][7:0] ext);
    ext_t x;
    x = '0;
    x.count = 2'(ExtBytes - 1);
    for (int i = ExtBytes - 1; i >= 0; i--) begin
      if (ext[i] != 8'hff) begin
        x.found = 1'b1;
        x.count = 2'(i);
      end
    end
    case (x.count)
      2'd0: x.sum = 10'(ext[0]);
      2'd1: x.sum = 10'd255 + 10'(ext[1]);
      2'd2: x.sum = 10'd510 + 10'(ext[2]);
      default: x.sum = 10'd765 + 10'(ext[3]);
    endcase
    return x;
  endfunction

endpackage
