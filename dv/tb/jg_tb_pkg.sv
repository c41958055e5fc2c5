package jg_tb_pkg;

`include "jg_lz4_dpi.svh"

  typedef bit [8191:0] granule_t;
  typedef bit [511:0] line_t;

  // register offsets
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegCmd = 12'h00C;
  localparam bit [11:0] RegRangeBase = 12'h010;
  localparam bit [11:0] RegRangeCount = 12'h014;
  localparam bit [11:0] RegSttBase = 12'h018;
  localparam bit [11:0] RegDataFirst = 12'h01C;
  localparam bit [11:0] RegDataLast = 12'h020;
  localparam bit [11:0] RegWmLow = 12'h024;
  localparam bit [11:0] RegWmCrit = 12'h028;
  localparam bit [11:0] RegGenPeriod = 12'h02C;
  localparam bit [11:0] RegSbaLow = 12'h030;
  localparam bit [11:0] RegIrqStatus = 12'h040;
  localparam bit [11:0] RegIrqEnable = 12'h044;
  localparam bit [11:0] RegErrStatus = 12'h048;
  localparam bit [11:0] RegErrAddrLo = 12'h04C;
  localparam bit [11:0] RegErrAddrHi = 12'h050;
  localparam bit [11:0] RegFreeCount = 12'h060;
  localparam bit [11:0] RegClaimed = 12'h064;
  localparam bit [11:0] RegAvailable = 12'h068;
  localparam bit [11:0] RegDirtyEntries = 12'h06C;
  localparam bit [11:0] RegClkStatus = 12'h070;
  localparam bit [11:0] RegFreeHead = 12'h074;
  localparam bit [11:0] RegBump = 12'h078;
  localparam bit [11:0] RegStatHostReads = 12'h080;
  localparam bit [11:0] RegStatHostWrites = 12'h084;
  localparam bit [11:0] RegStatGbufHits = 12'h088;
  localparam bit [11:0] RegStatTagHits = 12'h08C;
  localparam bit [11:0] RegStatTagMisses = 12'h090;
  localparam bit [11:0] RegStatSttMisses = 12'h094;
  localparam bit [11:0] RegStatDramRdBeats = 12'h098;
  localparam bit [11:0] RegStatDramWrBeats = 12'h09C;
  localparam bit [11:0] RegStatWritebacks = 12'h0A0;
  localparam bit [11:0] RegStatEvictions = 12'h0A4;
  localparam bit [11:0] RegStatClear = 12'h0FC;

  // chip enables of the RAM macro models, checked by the bound monitors
  bit power_quiet = 1'b0;
  int unsigned macro_models = 0;
  longint unsigned macro_enable_cycles = 0;
  int unsigned power_faults = 0;
  string power_fault_msg = "";

  localparam bit [2:0] OpFlush = 3'd1;
  localparam bit [2:0] OpInvalidate = 3'd2;
  localparam bit [2:0] OpZero = 3'd3;
  localparam bit [2:0] OpFormat = 3'd4;

  localparam bit [1:0] RespOkay = 2'd0;
  localparam bit [1:0] RespSlverr = 2'd2;
  localparam bit [1:0] RespDecerr = 2'd3;

  // granule data classes
  typedef enum int {
    KindZero,
    KindTrivial,
    KindSmallInt,
    KindPointer,
    KindText,
    KindFloat,
    KindRandom,
    KindRuns,
    KindSparse
  } kind_e;

  // random numbers and granule contents, the same in every simulator
  class jg_tb_rand;
    bit [63:0] state;

    function new(int unsigned seed = 1);
      state = {32'h853c_49e6, seed} ^ 64'h2545_f491_4f6c_dd1d;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction

    function bit chance(int pct);
      return (next() % 100) < pct;
    endfunction

    // granule contents by class
    function granule_t granule(kind_e kind);
      granule_t value;
      string words[16] = '{"the ", "memory ", "granule ", "of ", "and ", "sector ", "compressed ",
                           "cache ", "read ", "write ", "to ", "in ", "block ", "data ", "host ", "line "};
      int pos;
      value = '0;
      case (kind)
        KindZero: value = '0;
        KindTrivial: begin
          bit [7:0] fill;
          fill = 8'(range(1, 255));
          for (int i = 0; i < 1024; i++) value[8*i+:8] = fill;
          for (int i = 1019; i < 1024; i++) value[8*i+:8] = 8'(next());
        end
        KindSmallInt: for (int i = 0; i < 256; i++) value[32*i+:32] = 32'(next() % 64);
        KindPointer: begin
          bit [63:0] base;
          base = {32'h0000_7f3a, next() & 32'hffff_f000};
          for (int i = 0; i < 128; i++) value[64*i+:64] = base + 64'(8 * (next() % 512));
        end
        KindText: begin
          pos = 0;
          while (pos < 1024) begin
            string word;
            word = words[next()%16];
            for (int c = 0; c < word.len() && pos < 1024; c++) begin
              value[8*pos+:8] = word[c];
              pos++;
            end
          end
        end
        KindFloat: begin
          for (int i = 0; i < 128; i++) value[64*i+:64] = {12'h3ff, 20'(next() % 16), 32'(next())};
        end
        KindRuns: begin
          pos = 0;
          while (pos < 1024) begin
            bit [7:0] fill;
            int run;
            fill = 8'(next());
            run = range(3, 80);
            for (int c = 0; c < run && pos < 1024; c++) begin
              value[8*pos+:8] = fill;
              pos++;
            end
          end
        end
        KindSparse: value = sparse();
        default: for (int i = 0; i < 256; i++) value[32*i+:32] = next();
      endcase
      return value;
    endfunction

    function granule_t mixed();
      int pick;
      pick = next() % 10;
      if (pick == 0) return granule(KindZero);
      if (pick == 1) return granule(KindTrivial);
      if (pick == 2) return granule(KindSmallInt);
      if (pick == 3) return granule(KindPointer);
      if (pick <= 5) return granule(KindText);
      if (pick == 6) return granule(KindFloat);
      return granule(KindRandom);
    endfunction

    function bit [63:0] strb();
      int pick;
      pick = next() % 4;
      if (pick == 0) return '1;
      if (pick == 1) return {next(), next()};
      if (pick == 2) return 64'hffff_ffff << (next() % 33);
      return 64'h1 << (next() % 64);
    endfunction

    function line_t line(int style);
      line_t value;
      value = '0;
      case (style)
        0: value = '0;
        1: for (int i = 0; i < 16; i++) value[32*i+:32] = 32'(next() % 32);
        2: begin
          bit [63:0] word;
          word = {next(), next()};
          for (int i = 0; i < 8; i++) value[64*i+:64] = word;
        end
        default: value = {16{next()}};
      endcase
      return value;
    endfunction

    // a granule of mostly zeros, small enough for one sector
    function granule_t sparse();
      granule_t value;
      value = '0;
      for (int i = 0; i < 8; i++) value[8*(next()%1024)+:8] = 8'(range(1, 255));
      return value;
    endfunction
  endclass

  class wr_rec;
    int unsigned idx;
    bit [7:0] id;
    bit [36:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    line_t data;
    bit [63:0] strb;
    bit applied;
    bit [1:0] exp_resp;
    bit resp_any;
    longint aw_cycle;
  endclass

  class rd_rec;
    int unsigned idx;
    bit [7:0] id;
    bit [36:0] addr;
    bit [2:0] size;
    int beats;
    int beats_seen;
    bit [1:0] exp_resp;
    bit zero_ok;
    bit resp_any;
    bit unchecked;
    line_t snap;
    longint ar_cycle;
    longint first_cycle;
  endclass

endpackage
