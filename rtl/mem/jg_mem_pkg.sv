package jg_mem_pkg;
  import jg_pkg::*;

  // one AXI ID per class, so each class is answered in order on each channel
  typedef enum logic [1:0] {
    ClsStt     = 2'd0,
    ClsLst     = 2'd1,
    ClsGather  = 2'd2,
    ClsScatter = 2'd3
  } class_e;

  // bursts keep the global address up to the channel port
  typedef struct packed {
    logic [DramIdW-1:0]   id;
    logic [DramAddrW-1:0] addr;
    logic [1:0]           beats_m1;
  } addr_beat_t;

  // slot of a table or list burst in its client's reorder buffers
  localparam int unsigned ClSlotW = 4;
  typedef logic [ClSlotW-1:0] cl_slot_t;

  typedef struct packed {
    cl_slot_t   slot;
    logic [1:0] offset;
  } cl_wr_info_t;

  // address bits of the channel hash within a sector number: a[8], a[13], a[18], a[23], a[28]
  // and a[33] are sector bits 0, 5, 10, 15, 20 and 25
  localparam jg_sector_t ChanHashMask = SectorW'(28'h210_8421);

  // channel of a sector, always 0 with one channel
  function automatic logic sector_chan(int unsigned chans, jg_sector_t s);
    return (chans > 1) && (^(s & ChanHashMask));
  endfunction

  // channel-local address {a[35:9], a[7:0]}, or the address unchanged with one channel
  function automatic logic [DramAddrW-1:0] chan_local_addr(int unsigned chans,
                                                           logic [DramAddrW-1:0] a);
    if (chans == 1) begin
      return a;
    end
    return {1'b0, a[DramAddrW-1:9], a[7:0]};
  endfunction

endpackage
