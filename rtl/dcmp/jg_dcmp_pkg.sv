package jg_dcmp_pkg;

  localparam int unsigned PosW = 12;
  localparam int unsigned WinBytes = 128;
  localparam int unsigned WordBytes = 16;
  localparam int unsigned WordsPerGranule = 64;
  localparam int unsigned WordIdxW = 6;
  localparam int unsigned ParseSlots = 5;
  localparam int unsigned CopySeqs = 5;
  localparam int unsigned SeqDepth = 32;
  localparam int unsigned ExtBytes = 4;

  // copies of the scan window's line and bank select, one for every 16 bytes of the window
  localparam int unsigned WinCopies = 8;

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

endpackage
