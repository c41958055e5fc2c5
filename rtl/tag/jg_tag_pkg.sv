package jg_tag_pkg;

  import jg_pkg::*;

  // requester numbering on the lookup pipeline
  localparam int unsigned FillSlots = 8;
  localparam int unsigned EvictSlots = 2;
  localparam int unsigned ReqIns = FillSlots;
  localparam int unsigned ReqMnt = FillSlots + 1;
  localparam int unsigned ReqEvict = FillSlots + 2;
  localparam int unsigned NumReq = FillSlots + 3;
  localparam int unsigned ReqW = $clog2(NumReq);

  // requesters on the shared ports
  localparam int unsigned NumStt = FillSlots + EvictSlots + 1;
  localparam int unsigned NumSbReq = FillSlots + 1;
  localparam int unsigned NumSbRet = FillSlots + 2;
  localparam int unsigned NumSecFree = EvictSlots + 1;
  localparam int unsigned NumUpd = FillSlots + 1 + EvictSlots;
  localparam int unsigned NumClaim = EvictSlots + 2;
  localparam int unsigned NumErr = FillSlots + EvictSlots + 2;

  // table read ids
  localparam int unsigned SttIdEvict = FillSlots;
  localparam int unsigned SttIdMnt = 15;

  typedef enum logic [2:0] {
    OpFill   = 3'd0,
    OpAlloc  = 3'd1,
    OpInsert = 3'd2,
    OpZero   = 3'd3,
    OpDrop   = 3'd4,
    OpEvict  = 3'd5
  } op_kind_e;

  // where a pass of the lookup pipeline reads
  typedef enum logic [1:0] {
    PhNone   = 2'd0,
    PhDirect = 2'd1,
    PhHome   = 2'd2,
    PhChain  = 2'd3
  } phase_e;

  typedef struct packed {
    op_kind_e    kind;
    jg_granule_t granule;
    jg_tag_idx_t target;
    logic        victim;
  } tag_op_t;

  typedef enum logic [2:0] {
    RspHit     = 3'd0,
    RspMiss    = 3'd1,
    RspWait    = 3'd2,
    RspWaitRes = 3'd3,
    RspAlloc   = 3'd4,
    RspDropped = 3'd5,
    RspSkip    = 3'd6,
    RspStarted = 3'd7
  } rsp_code_e;

  typedef struct packed {
    rsp_code_e   code;
    jg_tag_idx_t idx;
    logic        dirty;
  } tag_result_t;

  typedef struct packed {
    logic [ReqW-1:0] req;
    tag_result_t     result;
  } tag_rsp_t;

  // one state change for a tag owned by a sequencer
  typedef struct packed {
    jg_tag_idx_t idx;
    logic        busy_clr;
    logic        dirty_set;
    logic        dirty_clr;
  } tag_upd_t;

  // one flag per eviction slot
  typedef logic [EvictSlots-1:0] ev_slots_t;

  // eviction handed from the pipeline to a slot
  typedef struct packed {
    jg_tag_idx_t idx;
    jg_granule_t granule;
    logic        victim;
    logic        for_alloc;
  } ev_start_t;

  typedef struct packed {
    logic        we;
    jg_tag_idx_t idx;
    jg_tag_pay_t data;
  } pay_req_t;

  // xor fold of the granule number onto the set index
  function automatic jg_tag_idx_t set_of(jg_granule_t granule, int unsigned set_w);
    jg_tag_idx_t folded;
    folded = '0;
    for (int bit_pos = 0; bit_pos < GranuleW; bit_pos++) begin
      folded[bit_pos%set_w] ^= granule[bit_pos];
    end
    return folded;
  endfunction

  function automatic logic [BeatCountW-1:0] beats_for(jg_fmt_e fmt, jg_len_t length);
    logic [LenW:0] rounded;
    rounded = {1'b0, length} + (LenW + 1)'(LineBytes - 1);
    case (fmt)
      FmtLz4:  return BeatCountW'(rounded >> $clog2(LineBytes));
      FmtRaw:  return BeatCountW'(LinesPerGranule);
      default: return '0;
    endcase
  endfunction

  function automatic jg_err_t host_err(jg_err_code_e code, jg_granule_t granule);
    jg_err_t err;
    err.code = code;
    err.addr = {granule, 10'b0};
    return err;
  endfunction

endpackage
