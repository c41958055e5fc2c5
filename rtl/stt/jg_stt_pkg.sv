package jg_stt_pkg;
  import jg_pkg::*;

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
    out_kind_e            kind;
    logic [SttReqIdW-1:0] id;
    jg_granule_t          granule;
    logic                 err;
  } out_t;

endpackage
