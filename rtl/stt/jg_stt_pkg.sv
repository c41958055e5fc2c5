package jg_stt_pkg;
  import jg_pkg::*;

  // refused-line slots beside the spare line
  localparam int unsigned SttSlots = 2;

  typedef enum logic [3:0] {
    OpRead,
    OpWrite,
    OpInstall,
    OpFlush,
    OpDrop,
    OpZero,
    OpBresp,
    OpRefill
  } op_kind_e;

  typedef struct packed {
    logic                 write;
    logic [SttReqIdW-1:0] id;
    logic [1:0]           idx;
    jg_stt_entry_t        entry;
  } park_t;

  typedef enum logic [1:0] {
    OutNone,
    OutRsp,
    OutLine,
    OutZero
  } out_kind_e;

  typedef struct packed {
    out_kind_e                   kind;
    logic [SttReqIdW-1:0]        id;
    jg_granule_t                 granule;
    logic                        err;
    logic [3:0]                  poison;
    logic                        bypass;
    logic                        spare;
    logic                        refused;
    logic [$clog2(SttSlots)-1:0] slot;
    jg_stt_entry_t               entry;
  } out_t;

  // line write waiting for its B response, with the entries it cleaned
  typedef struct packed {
    logic [GranuleW-3:0] line;
    logic [3:0]          mask;
    logic                slot;
  } wline_t;

  // B response on its way to the tag row of its line
  typedef struct packed {
    logic [GranuleW-3:0] line;
    logic [3:0]          mask;
    logic                slot;
    logic                err;
  } bresp_t;

endpackage
