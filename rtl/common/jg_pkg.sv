package jg_pkg;

  // architectural widths
  localparam int unsigned HostAddrW = 37;
  localparam int unsigned DramAddrW = 36;
  localparam int unsigned HostIdW = 8;
  localparam int unsigned DramIdW = 6;
  localparam int unsigned DataW = 512;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned GranuleW = 27;
  localparam int unsigned LineIdxW = 4;
  localparam int unsigned SectorW = 28;
  localparam int unsigned SbPtrW = 13;
  localparam int unsigned TagIdxW = 11;
  localparam int unsigned GbufIdxW = 5;
  localparam int unsigned RdSlotW = 6;
  localparam int unsigned WrSlotW = 5;
  localparam int unsigned LenW = 11;
  localparam int unsigned GranuleBytes = 1024;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LinesPerGranule = GranuleBytes / LineBytes;
  localparam int unsigned SectorBytes = 256;
  localparam int unsigned SubBlockBytes = 128;
  localparam int unsigned SbPerGranule = GranuleBytes / SubBlockBytes;
  localparam int unsigned SectorsPerGranule = GranuleBytes / SectorBytes;
  localparam int unsigned MaxLz4Stored = 768;
  localparam int unsigned ClaimSectors = 4;
  localparam int unsigned CmpEngIdW = 2;
  localparam int unsigned DcmpEngIdW = 2;
  localparam int unsigned ObufWordW = 4;
  localparam int unsigned StatCountW = 32;
  localparam int unsigned MaxDramChannels = 2;

  // configuration
  typedef struct packed {
    int unsigned GbufEntries;
    int unsigned GbufBanks;
    int unsigned DirtyMax;
    int unsigned RdOutstanding;
    int unsigned WrOutstanding;
    int unsigned TagSets;
    int unsigned TagWays;
    int unsigned ChainMax;
    int unsigned SttSets;
    int unsigned SttWays;
    int unsigned SttMissMax;
    int unsigned SubBlocks;
    int unsigned NumDcmp;
    int unsigned NumCmp;
    int unsigned DramRdMax;
    int unsigned DramWrMax;
    int unsigned VictimPool;
    int unsigned ScanWidth;
    int unsigned SecPoolDepth;
    int unsigned SecRetDepth;
    int unsigned DramChannels;
  } jg_cfg_t;

  localparam jg_cfg_t JgCfgFull = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: 64,
      WrOutstanding: 32,
      TagSets: 512,
      TagWays: 4,
      ChainMax: 4,
      SttSets: 512,
      SttWays: 4,
      SttMissMax: 8,
      SubBlocks: 8192,
      NumDcmp: 4,
      NumCmp: 2,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 64,
      SecRetDepth: 64,
      DramChannels: 2
  };

  // layout build: same microarchitecture, smaller sub-block array and tag store
  localparam jg_cfg_t JgCfgLayout = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: 64,
      WrOutstanding: 32,
      TagSets: 64,
      TagWays: 4,
      ChainMax: 4,
      SttSets: 64,
      SttWays: 4,
      SttMissMax: 8,
      SubBlocks: 1024,
      NumDcmp: 4,
      NumCmp: 2,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 64,
      SecRetDepth: 64,
      DramChannels: 2
  };

  // pressure build for tests: few tags and sub-blocks, so evictions are frequent
  localparam jg_cfg_t JgCfgSmall = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: 64,
      WrOutstanding: 32,
      TagSets: 8,
      TagWays: 4,
      ChainMax: 4,
      SttSets: 8,
      SttWays: 4,
      SttMissMax: 8,
      SubBlocks: 256,
      NumDcmp: 1,
      NumCmp: 1,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 64,
      SecRetDepth: 64,
      DramChannels: 2
  };

  // one DRAM channel at full size, kept for the bandwidth comparison with two
  localparam jg_cfg_t JgCfgFullOneChannel = '{
      GbufEntries: 32,
      GbufBanks: 4,
      DirtyMax: 24,
      RdOutstanding: 64,
      WrOutstanding: 32,
      TagSets: 512,
      TagWays: 4,
      ChainMax: 4,
      SttSets: 512,
      SttWays: 4,
      SttMissMax: 8,
      SubBlocks: 8192,
      NumDcmp: 4,
      NumCmp: 2,
      DramRdMax: 32,
      DramWrMax: 16,
      VictimPool: 16,
      ScanWidth: 16,
      SecPoolDepth: 64,
      SecRetDepth: 64,
      DramChannels: 1
  };

  // address width at a DRAM channel port: the channel bit is dropped
  function automatic int unsigned dram_chan_addr_w(jg_cfg_t cfg);
    return DramAddrW - $clog2(cfg.DramChannels);
  endfunction

  // stored formats
  typedef enum logic [1:0] {
    FmtZero    = 2'd0,
    FmtTrivial = 2'd1,
    FmtLz4     = 2'd2,
    FmtRaw     = 2'd3
  } jg_fmt_e;

  typedef logic [GranuleW-1:0] jg_granule_t;
  typedef logic [SectorW-1:0] jg_sector_t;
  typedef logic [SbPtrW-1:0] jg_sb_ptr_t;
  typedef logic [TagIdxW-1:0] jg_tag_idx_t;
  typedef logic [GbufIdxW-1:0] jg_gbuf_idx_t;
  typedef logic [LineIdxW-1:0] jg_line_idx_t;
  typedef logic [LenW-1:0] jg_len_t;
  typedef logic [DataW-1:0] jg_data_t;
  typedef logic [StrbW-1:0] jg_strb_t;

  typedef struct packed {
    logic [1:0]   rsvd;
    logic         poison;
    jg_fmt_e      fmt;
    jg_len_t      length;
    logic [111:0] body;
  } jg_stt_entry_t;

  // trivial granule: bytes 0 to 1018 equal fill, bytes 1019 to 1023 the tail
  typedef struct packed {
    logic [39:0] tail;
    logic [7:0]  fill;
  } jg_triv_t;

  typedef struct packed {
    logic       valid;
    logic [2:0] rsvd;
    jg_sector_t sector;
  } jg_list_word_t;

  // tag store
  typedef struct packed {
    logic        valid;
    jg_granule_t granule;
    logic        next_valid;
    jg_tag_idx_t next;
  } jg_tag_match_t;

  typedef struct packed {
    jg_fmt_e                        fmt;
    jg_len_t                        length;
    logic                           dirty;
    logic                           poison;
    logic [SbPerGranule*SbPtrW-1:0] body;
  } jg_tag_pay_t;

  // host tracker and granule buffer
  typedef struct packed {
    logic [RdSlotW-1:0] slot;
    jg_granule_t        granule;
    jg_line_idx_t       line;
  } jg_rd_req_t;

  typedef struct packed {
    logic [RdSlotW-1:0] slot;
    logic               err;
    jg_data_t           data;
  } jg_rd_rsp_t;

  typedef struct packed {
    logic [WrSlotW-1:0] slot;
    jg_granule_t        granule;
    jg_line_idx_t       line;
    jg_strb_t           strb;
    jg_data_t           data;
  } jg_wr_req_t;

  typedef struct packed {
    logic [WrSlotW-1:0] slot;
    logic               err;
  } jg_wr_rsp_t;

  // buffer fills
  typedef struct packed {
    jg_gbuf_idx_t entry;
    jg_granule_t  granule;
  } jg_fill_req_t;

  typedef enum logic [1:0] {
    FillZero    = 2'd0,
    FillTrivial = 2'd1,
    FillDecoded = 2'd2,
    FillError   = 2'd3
  } jg_fill_kind_e;

  typedef struct packed {
    jg_gbuf_idx_t  entry;
    jg_fill_kind_e kind;
    jg_triv_t      triv;
  } jg_fill_rsp_t;

  typedef struct packed {
    jg_gbuf_idx_t entry;
    jg_line_idx_t line;
    jg_data_t     data;
  } jg_line_wr_t;

  // decoder jobs
  typedef struct packed {
    jg_gbuf_idx_t                        entry;
    jg_tag_idx_t                         tag;
    jg_fmt_e                             fmt;
    jg_len_t                             length;
    logic [SbPerGranule-1:0][SbPtrW-1:0] ptr;
  } jg_dcmp_job_t;

  typedef struct packed {
    jg_gbuf_idx_t entry;
    jg_tag_idx_t  tag;
    logic         err;
  } jg_dcmp_done_t;

  // write-back and insert
  typedef enum logic [1:0] {
    WbCompress = 2'd0,
    WbZero     = 2'd1,
    WbTrivial  = 2'd2
  } jg_wb_kind_e;

  typedef struct packed {
    jg_gbuf_idx_t entry;
    jg_granule_t  granule;
    jg_wb_kind_e  kind;
    jg_triv_t     triv;
    logic         poison;
    logic         claim;
  } jg_wb_job_t;

  typedef struct packed {
    jg_gbuf_idx_t         entry;
    jg_line_idx_t         line;
    logic [CmpEngIdW-1:0] eng;
  } jg_gbuf_rd_req_t;

  typedef struct packed {
    logic [CmpEngIdW-1:0] eng;
    jg_data_t             data;
  } jg_gbuf_rd_rsp_t;

  typedef struct packed {
    jg_gbuf_idx_t         entry;
    jg_granule_t          granule;
    jg_fmt_e              fmt;
    jg_len_t              length;
    jg_triv_t             triv;
    logic                 poison;
    logic                 claim;
    logic [CmpEngIdW-1:0] eng;
  } jg_ins_req_t;

  typedef struct packed {
    logic [CmpEngIdW-1:0] eng;
    logic [ObufWordW-1:0] word;
  } jg_obuf_rd_req_t;

  typedef struct packed {
    jg_gbuf_idx_t entry;
    jg_granule_t  granule;
  } jg_ins_done_t;

  // sub-block array ports, 64 B per access, half selects the upper 64 B of a sub-block
  typedef struct packed {
    jg_sb_ptr_t ptr;
    logic       half;
  } jg_sba_addr_t;

  typedef struct packed {
    jg_sba_addr_t addr;
    jg_data_t     data;
  } jg_sba_wr_t;

  // translation table client
  typedef enum logic [1:0] {
    SttRead  = 2'd0,
    SttWrite = 2'd1
  } jg_stt_op_e;

  localparam int unsigned SttReqIdW = 4;

  typedef struct packed {
    jg_stt_op_e           op;
    logic [SttReqIdW-1:0] id;
    jg_granule_t          granule;
    jg_stt_entry_t        entry;
  } jg_stt_req_t;

  typedef struct packed {
    logic [SttReqIdW-1:0] id;
    jg_granule_t          granule;
    jg_stt_entry_t        entry;
    logic                 err;
  } jg_stt_rsp_t;

  // gather and scatter between sectors and sub-blocks
  localparam int unsigned BeatCountW = 5;

  typedef struct packed {
    jg_tag_idx_t                               tag;
    logic [BeatCountW-1:0]                     beats;
    logic [SectorsPerGranule-1:0][SectorW-1:0] sector;
    logic [SbPerGranule-1:0][SbPtrW-1:0]       ptr;
  } jg_xfer_req_t;

  typedef struct packed {
    jg_tag_idx_t tag;
    logic        err;
  } jg_xfer_rsp_t;

  // generic DRAM client: STT lines and list sectors
  typedef struct packed {
    logic                 we;
    logic [DramAddrW-1:0] addr;
    logic [1:0]           beats_m1;
  } jg_mreq_t;

  typedef struct packed {
    jg_data_t data;
    logic     last;
  } jg_mwdata_t;

  typedef struct packed {
    jg_data_t data;
    logic     last;
    logic     err;
  } jg_mrdata_t;

  // replacement events from the tag pipeline
  typedef struct packed {
    logic        alloc;
    logic        hit;
    logic        drop;
    logic        busy_set;
    logic        busy_clr;
    logic        dirty_set;
    logic        dirty_clr;
    jg_tag_idx_t idx;
  } jg_gen_evt_t;

  // maintenance
  typedef enum logic [2:0] {
    MntNone       = 3'd0,
    MntFlush      = 3'd1,
    MntInvalidate = 3'd2,
    MntZero       = 3'd3,
    MntFormat     = 3'd4
  } jg_mnt_cmd_e;

  typedef enum logic [1:0] {
    UnitFlush = 2'd0,
    UnitDrop  = 2'd1,
    UnitZero  = 2'd2,
    UnitSpill = 2'd3
  } jg_unit_op_e;

  typedef struct packed {
    jg_unit_op_e op;
    jg_granule_t granule;
  } jg_mnt_req_t;

  // registers seen by the units
  typedef struct packed {
    logic        enable;
    logic        cg_force;
    logic [4:0]  stt_base;
    jg_sector_t  data_first;
    jg_sector_t  data_last;
    jg_sector_t  wm_low;
    jg_sector_t  wm_crit;
    logic [15:0] gen_period;
    jg_sb_ptr_t  sba_low;
  } jg_regs_t;

  // error events
  typedef enum logic [3:0] {
    ErrNone       = 4'd0,
    ErrGather     = 4'd1,
    ErrMalformed  = 4'd2,
    ErrPoisonRead = 4'd3,
    ErrDramWrite  = 4'd4,
    ErrSttRead    = 4'd5,
    ErrListRead   = 4'd6,
    ErrZeroRead   = 4'd7,
    ErrFlushRetry = 4'd8,
    ErrSttLost    = 4'd9
  } jg_err_code_e;

  typedef struct packed {
    jg_err_code_e       code;
    logic [DramAddrW:0] addr;
  } jg_err_t;

  // statistics pulses
  typedef struct packed {
    logic host_rd;
    logic host_wr;
    logic gbuf_hit;
    logic tag_hit;
    logic tag_miss;
    logic stt_miss;
    logic [MaxDramChannels-1:0] dram_rd_beat;
    logic [MaxDramChannels-1:0] dram_wr_beat;
    logic writeback;
    logic eviction;
  } jg_stat_evt_t;

  // trivial block helpers
  function automatic logic [111:0] triv_to_block(jg_triv_t t);
    logic [  7:0] blk  [14];
    logic [111:0] body;
    blk[0] = 8'h1f;
    blk[1] = t.fill;
    blk[2] = 8'h01;
    blk[3] = 8'h00;
    blk[4] = 8'hff;
    blk[5] = 8'hff;
    blk[6] = 8'hff;
    blk[7] = 8'hea;
    blk[8] = 8'h50;
    for (int i = 0; i < 5; i++) begin
      blk[9+i] = t.tail[8*i+:8];
    end
    for (int i = 0; i < 14; i++) begin
      body[8*i+:8] = blk[i];
    end
    return body;
  endfunction

  function automatic jg_triv_t block_to_triv(logic [111:0] body);
    jg_triv_t t;
    t.fill = body[15:8];
    t.tail = body[111:72];
    return t;
  endfunction

  function automatic logic block_is_triv(logic [111:0] body);
    return (body[7:0] == 8'h1f) && (body[63:16] == 48'hea_ff_ff_ff_00_01) && (body[71:64] == 8'h50);
  endfunction

  function automatic logic [2:0] sectors_for(jg_fmt_e fmt, jg_len_t length);
    logic [LenW:0] rounded;
    rounded = {1'b0, length} + (LenW + 1)'(SectorBytes - 1);
    case (fmt)
      FmtLz4:  return rounded[LenW-1:8];
      FmtRaw:  return 3'(SectorsPerGranule);
      default: return 3'd0;
    endcase
  endfunction

  function automatic logic [3:0] subblocks_for(jg_fmt_e fmt, jg_len_t length);
    logic [LenW:0] rounded;
    rounded = {1'b0, length} + (LenW + 1)'(SubBlockBytes - 1);
    case (fmt)
      FmtLz4:  return rounded[LenW-1:7];
      FmtRaw:  return 4'(SbPerGranule);
      default: return 4'd0;
    endcase
  endfunction

endpackage
