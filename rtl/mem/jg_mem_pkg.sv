package jg_mem_pkg;
  import jg_pkg::*;

  // one AXI ID per class, so each class is answered in order
  typedef enum logic [1:0] {
    ClsStt     = 2'd0,
    ClsLst     = 2'd1,
    ClsGather  = 2'd2,
    ClsScatter = 2'd3
  } class_e;

  typedef struct packed {
    logic [DramIdW-1:0]   id;
    logic [DramAddrW-1:0] addr;
    logic [1:0]           beats_m1;
  } addr_beat_t;

endpackage
