package jg_cmp_pkg;

  // granule geometry seen by an encoder
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordW = 8 * WordBytes;
  localparam int unsigned GranuleWords = jg_pkg::GranuleBytes / WordBytes;
  localparam int unsigned WordsPerLine = jg_pkg::LineBytes / WordBytes;
  localparam int unsigned ChunkW = $clog2(GranuleWords);
  localparam int unsigned PosW = $clog2(jg_pkg::GranuleBytes) + 1;
  localparam int unsigned OffW = $clog2(jg_pkg::GranuleBytes);
  localparam int unsigned LineCountW = $clog2(jg_pkg::LinesPerGranule) + 1;
  localparam int unsigned LastChunk = GranuleWords - 1;

  // two input buffers and two output buffers per engine
  localparam int unsigned Slots = 2;

  // lz4 end-of-block rules
  localparam int unsigned MinMatch = 4;
  localparam int unsigned LastLiterals = 5;
  localparam int unsigned MatchStartMax = jg_pkg::GranuleBytes - 12;
  localparam int unsigned MatchEndMax = jg_pkg::GranuleBytes - LastLiterals;

  // hash table: single-read banks, each entry keeps its position and the next eight bytes
  localparam int unsigned HashBanks = 16;
  localparam int unsigned HashRows = 64;
  localparam int unsigned BankW = $clog2(HashBanks);
  localparam int unsigned RowW = $clog2(HashRows);
  localparam int unsigned HashW = BankW + RowW;
  localparam int unsigned KeyBytes = 8;
  localparam int unsigned EntryW = OffW + 8 * KeyBytes;

  // chunks between issue and the info fifo: window, hash, bank, two read stages and the result
  localparam int unsigned HashStages = 6;
  localparam int unsigned InflightW = $clog2(HashStages + 1);

  // cycles from the issue of a granule's last chunk to its insert, at the least
  localparam int unsigned HoldCycles = 48;

  // output packing
  // a chunk closes at most three sequences, and a record holds those of several chunks
  localparam int unsigned LitPerCycle = 16;
  localparam int unsigned ExtMax = 4;
  localparam int unsigned PieceBytes = 57;
  localparam int unsigned StageBytes = jg_pkg::LineBytes + PieceBytes;
  localparam int unsigned ChunkSeqs = 3;
  localparam int unsigned SeqPerRec = 4;
  localparam int unsigned RecCountW = $clog2(SeqPerRec + 1);

  typedef logic [Slots-1:0][GranuleWords-1:0][WordW-1:0] inbuf_t;

  typedef struct packed {
    logic            valid;
    logic [3:0]      len;
    logic [OffW-1:0] off;
  } cand_t;

  typedef struct packed {
    logic                  slot;
    logic                  restart;
    logic [ChunkW-1:0]     chunk;
    cand_t [WordBytes-1:0] cand;
  } chunk_info_t;

  // the greedy walk through one chunk from one start byte, taken from the candidates alone
  typedef struct packed {
    logic            valid;
    logic [2:0]      pos;
    logic [3:0]      len;
    logic [OffW-1:0] off;
  } step_t;

  typedef struct packed {
    step_t [1:0]       step;
    logic              long_match;
    logic [2:0]        long_pos;
    logic [OffW-1:0]   long_off;
    logic [OffW-1:0]   back_pos;
    logic [3:0]        lit_end;
    logic [2:0]        cursor;
  } walk_t;

  typedef struct packed {
    logic                      slot;
    logic                      restart;
    logic [ChunkW-1:0]         chunk;
    logic [WordBytes-1:0]      at_end;
    logic [WordBytes-1:0][7:0] here;
    walk_t [WordBytes-1:0]     walk;
  } chunk_walk_t;

  typedef struct packed {
    logic            valid;
    logic            has_match;
    logic [PosW-1:0] lit_start;
    logic [PosW-1:0] lit_len;
    logic [OffW-1:0] off;
    logic [PosW-1:0] match_len;
  } seq_t;

  typedef struct packed {
    logic                 slot;
    logic                 raw;
    logic                 last;
    seq_t [SeqPerRec-1:0] seq;
  } rec_t;

  // number of extra length bytes after a 4-bit field of 15, for values up to 1034
  function automatic logic [2:0] ext_count(logic [PosW-1:0] value);
    if (value < PosW'(15)) return 3'd0;
    else if (value < PosW'(270)) return 3'd1;
    else if (value < PosW'(525)) return 3'd2;
    else if (value < PosW'(780)) return 3'd3;
    else return 3'd4;
  endfunction

  // bytes one sequence adds to the block
  function automatic logic [PosW+1:0] seq_bytes(logic has_match, logic [PosW-1:0] lit_len,
                                                logic [PosW-1:0] match_len);
    logic [PosW+1:0] total;
    total = (PosW + 2)'(1) + (PosW + 2)'(ext_count(lit_len)) + (PosW + 2)'(lit_len);
    if (has_match) begin
      total = total + (PosW + 2)'(2) + (PosW + 2)'(ext_count(match_len - PosW'(MinMatch)));
    end
    return total;
  endfunction

  // the extra length bytes themselves, 255 for every full step and then the remainder, with the
  // steps counted by parallel compares
  function automatic logic [ExtMax-1:0][7:0] ext_bytes(logic [PosW-1:0] value);
    logic [ExtMax-1:0][7:0] bytes;
    logic [PosW-1:0] rest;
    logic [7:0] tail;
    int unsigned steps;
    rest  = value - PosW'(15);
    steps = 0;
    for (int i = 1; i < ExtMax; i++) begin
      if (rest >= PosW'(255 * i)) begin
        steps = i;
      end
    end
    tail = rest[7:0];
    for (int i = 1; i < ExtMax; i++) begin
      if (steps == i) begin
        tail = 8'(rest - PosW'(255 * i));
      end
    end
    bytes = '0;
    for (int i = 0; i < ExtMax; i++) begin
      if (i < steps) begin
        bytes[i] = 8'hff;
      end else if (i == steps) begin
        bytes[i] = tail;
      end
    end
    return bytes;
  endfunction

endpackage
