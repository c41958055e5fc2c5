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

  // the spare line as stage 3 sees it, and its next state
  typedef struct packed {
    logic                valid;
    logic                hit;
    logic                in_set;
    logic [GranuleW-3:0] line;
    jg_stt_entry_t       entry;
    logic [3:0]          dirty;
    logic [3:0]          lost;
    logic [3:0]          unknown;
    logic                writing;
    logic [1:0]          fails;
    logic                writable;
    logic                incomplete;
    logic                free;
    logic                retry;
    logic                waits;
  } spare_t;

  typedef struct packed {
    logic       take;
    logic       write;
    logic [3:0] fill_mask;
    logic       valid;
    logic [3:0] dirty;
    logic [3:0] lost;
    logic       writing;
    logic [1:0] fails;
  } spare_next_t;

  // the slots as stage 3 sees them for its line and set, and the actions on them
  typedef struct packed {
    logic                        held;
    logic                        held_poison;
    jg_stt_entry_t               held_entry;
    logic                        room;
    logic [$clog2(SttSlots)-1:0] match_slot;
    logic [3:0]                  line_held;
    logic [3:0]                  line_poison;
    logic                        line_incomplete;
    logic                        flush_found;
    logic [$clog2(SttSlots)-1:0] flush_slot;
    logic [GranuleW-3:0]         flush_line;
    logic [3:0]                  flush_mask;
    logic [3:0]                  flush_poison;
    logic                        flush_more;
    logic                        refill_found;
    logic [$clog2(SttSlots)-1:0] refill_slot;
    logic [GranuleW-3:0]         refill_line;
    logic                        refill_more;
    logic                        give_up;
  } slot_t;

  typedef struct packed {
    logic       keep;
    logic       keep_write;
    logic       keep_poison;
    logic       complete;
    logic       clear;
    logic [3:0] clear_mask;
    logic       flush_write;
    logic       bresp;
  } slot_act_t;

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
