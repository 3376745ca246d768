// Shared configuration, formats and unit interface types of the frame store.
package pdl_pkg;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned MaxWidth;        // luma samples
    int unsigned MaxHeight;       // luma lines
    int unsigned MaxBitDepth;     // 8 or 10
    int unsigned NumCtx;          // write contexts
    int unsigned NumPorts;        // read ports
    int unsigned NumBanks;
    int unsigned BankWords;       // 128-bit words per bank
    int unsigned NumLookupBanks;  // cache lookups per clock
    int unsigned SetsPerBank;     // cache sets per lookup bank
    int unsigned NumWays;
    int unsigned MshrsPerBank;
    int unsigned RobDepth;        // reorder buffer entries per port
    int unsigned AwCacheWords;    // address-word cache entries
    int unsigned RdQueueDepth;    // bsch read queue per bank
    int unsigned PackOutDepth;    // packer output queue, words
  } pdl_cfg_t;

  localparam pdl_cfg_t CfgSmall = '{
      MaxWidth: 1920,
      MaxHeight: 1088,
      MaxBitDepth: 8,
      NumCtx: 4,
      NumPorts: 4,
      NumBanks: 28,
      BankWords: 32768,
      NumLookupBanks: 2,
      SetsPerBank: 384,
      NumWays: 4,
      MshrsPerBank: 8,
      RobDepth: 32,
      AwCacheWords: 128,
      RdQueueDepth: 8,
      PackOutDepth: 8
  };

  localparam pdl_cfg_t CfgLarge = '{
      MaxWidth: 3840,
      MaxHeight: 2176,
      MaxBitDepth: 10,
      NumCtx: 8,
      NumPorts: 8,
      NumBanks: 32,
      BankWords: 262144,
      NumLookupBanks: 4,
      SetsPerBank: 416,
      NumWays: 4,
      MshrsPerBank: 8,
      RobDepth: 32,
      AwCacheWords: 128,
      RdQueueDepth: 8,
      PackOutDepth: 8
  };

  // Layout build: the small build's units at the smallest sizes they take.
  // Cache data, tags and reorder buffers still exceed 4,096 bits, so they
  // stay on macros. Two contexts, two ports, 17 banks, 8 MSHRs, 16 address
  // words and a read queue of 2 are the least the unit widths allow.
  localparam pdl_cfg_t CfgLayout = '{
      MaxWidth: 256,
      MaxHeight: 128,
      MaxBitDepth: 8,
      NumCtx: 2,
      NumPorts: 2,
      NumBanks: 17,
      BankWords: 32768,
      NumLookupBanks: 1,
      SetsPerBank: 160,
      NumWays: 4,
      MshrsPerBank: 8,
      RobDepth: 32,
      AwCacheWords: 16,
      RdQueueDepth: 2,
      PackOutDepth: 4
  };

  // FIXED FORMAT CONSTANTS
  localparam int unsigned NumSlots = 16;
  localparam int unsigned ChainLen = 8;
  localparam int unsigned WordBits = 128;
  localparam int unsigned PageWords = 256;
  localparam int unsigned PageBits = PageWords * WordBits;  // 32,768
  localparam int unsigned GroupBlocks = 24;
  localparam int unsigned BlockSamples = 16;
  localparam int unsigned MaxBlockBits = 170;  // 10 + 16 * 10

  // WIDTHS (largest build, shared by both)
  localparam int unsigned SlotW = 4;
  localparam int unsigned CtxW = 3;
  localparam int unsigned PortW = 3;
  localparam int unsigned BankW = 5;
  localparam int unsigned ChainW = 3;
  localparam int unsigned PageW = 10;
  localparam int unsigned WordAddrW = 18;
  localparam int unsigned BitAddrW = 32;
  localparam int unsigned SampleW = 10;
  localparam int unsigned BlkXW = 10;  // 4x4 block column within its plane
  localparam int unsigned BlkYW = 10;  // 4x4 block row within its plane
  localparam int unsigned RowW = 8;  // CTU row
  localparam int unsigned MaxRows = 136;
  localparam int unsigned PelW = 13;  // picture width or height in luma samples
  localparam int unsigned RW = 4;
  localparam int unsigned BlkSizeW = 8;
  localparam int unsigned TableWordW = 16;
  localparam int unsigned ReadTagW = 8;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // BANK SCHEDULER WRITE PATH
  localparam int unsigned WriteStageDepth = 4;  // write staging, words
  localparam int unsigned WritePoolDepth = 16;  // write pool for all banks, words

  // Every word in the packer output queue, the staging queue and the write pool can be
  // for the bank being filled, so the packer can run that far ahead of it.
  function automatic int unsigned run_ahead_words(pdl_cfg_t cfg);
    return cfg.PackOutDepth + WriteStageDepth + WritePoolDepth;
  endfunction

  function automatic int unsigned bank_pages(pdl_cfg_t cfg);
    return cfg.BankWords / PageWords;
  endfunction

  function automatic int unsigned bank_addr_bits(pdl_cfg_t cfg);
    return $clog2(cfg.BankWords);
  endfunction

  // Bit offset within a bank: 22 bits small, 25 bits large
  function automatic int unsigned bank_offset_bits(pdl_cfg_t cfg);
    return $clog2(cfg.BankWords) + $clog2(WordBits);
  endfunction

  // PLANES
  typedef enum logic [1:0] {
    PlaneY  = 2'd0,
    PlaneCb = 2'd1,
    PlaneCr = 2'd2
  } pdl_plane_e;

  // CTU SIZE CODES
  typedef enum logic [1:0] {
    Ctu16 = 2'd0,
    Ctu32 = 2'd1,
    Ctu64 = 2'd2
  } pdl_ctu_e;

  // SLOT STATES
  typedef enum logic [1:0] {
    SlotFree      = 2'd0,
    SlotAllocated = 2'd1,
    SlotReleasing = 2'd2
  } pdl_slot_e;

  // TOP-LEVEL PORT TYPES

  // Write beat: a 4x4 block, or a commit closing the context's CTU row
  typedef struct packed {
    logic                                 commit;
    logic [CtxW-1:0]                      ctx;
    logic [SlotW-1:0]                     slot;
    pdl_plane_e                           plane;
    logic [BlkXW-1:0]                     x;        // block column, ignored for a commit
    logic [BlkYW-1:0]                     y;        // block row, or CTU row for a commit
    logic [BlockSamples-1:0][SampleW-1:0] samples;  // raster order, sample 0 in bits [9:0]
  } pdl_wr_beat_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    pdl_plane_e       plane;
    logic [BlkXW-1:0] x;
    logic [BlkYW-1:0] y;
  } pdl_rd_req_t;

  typedef struct packed {
    logic                                 err;
    logic [BlockSamples-1:0][SampleW-1:0] samples;
  } pdl_rd_rsp_t;

  // One access per clock to one bank
  typedef struct packed {
    logic                 en;
    logic                 we;
    logic [WordAddrW-1:0] addr;
    logic [WordBits-1:0]  wdata;
  } pdl_bank_req_t;

  // SEQUENCE GEOMETRY (derived once from the sequence registers)
  typedef struct packed {
    pdl_ctu_e              ctu_size;
    logic                  bd10;            // 10-bit samples
    logic [PelW-1:0]       width;           // luma samples
    logic [PelW-1:0]       height;
    logic [7:0]            width_ctus;
    logic [RowW-1:0]       height_ctus;     // CTU rows
    logic [4:0]            groups_per_ctu;  // 1, 4 or 16
    logic [9:0]            row_words;       // width_ctus * groups_per_ctu + 1
    logic [TableWordW-1:0] table_words;     // height_ctus * row_words
    logic [7:0]            table_pages;     // table_words / 256, rounded up
    logic                  err;             // geometry beyond the build
  } pdl_geom_t;

  // WRITE PATH INTERNAL TYPES

  // Compressed block from pdl_cmp, or a commit passing through
  typedef struct packed {
    logic                    commit;
    logic [CtxW-1:0]         ctx;
    logic [SlotW-1:0]        slot;
    pdl_plane_e              plane;
    logic [BlkXW-1:0]        x;
    logic [BlkYW-1:0]        y;
    logic [RW-1:0]           r;
    logic [BlkSizeW-1:0]     size;    // BD + 16 R bits
    logic [MaxBlockBits-1:0] bits;    // M then deltas, first bit in bit 0
  } pdl_cblk_t;

  // Page take from pdl_pack to pdl_pwr
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0]  ctx;
  } pdl_take_req_t;

  typedef struct packed {
    logic              cancel;  // slot left ALLOCATED while the take waited
    logic [ChainW-1:0] chain;   // index in the slot's chain
    logic [BankW-1:0]  bank;    // physical bank
    logic [PageW-1:0]  page;    // page within the bank
  } pdl_take_rsp_t;

  // Word write from pdl_pack to pdl_bsch
  typedef struct packed {
    logic [BankW-1:0]     bank;
    logic [WordAddrW-1:0] addr;
    logic [CtxW-1:0]      ctx;
    logic [WordBits-1:0]  data;
  } pdl_bwr_t;

  // READ PATH INTERNAL TYPES

  // Word read into pdl_bsch, answered on the same lane with its tag
  typedef struct packed {
    logic [BankW-1:0]     bank;
    logic [WordAddrW-1:0] addr;
    logic [ReadTagW-1:0]  tag;
  } pdl_brd_req_t;

  typedef struct packed {
    logic [ReadTagW-1:0] tag;
    logic [WordBits-1:0] data;
  } pdl_brd_rsp_t;

  // REGISTER MAP (byte offsets)
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegSeqCfg = 12'h008;
  localparam logic [ApbAddrW-1:0] RegPicSize = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegWakeLatency = 12'h010;
  localparam logic [ApbAddrW-1:0] RegFillRate = 12'h014;
  localparam logic [ApbAddrW-1:0] RegWakeThreshold = 12'h018;
  localparam logic [ApbAddrW-1:0] RegGeometry = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegAlloc = 12'h020;
  localparam logic [ApbAddrW-1:0] RegRelease = 12'h024;
  localparam logic [ApbAddrW-1:0] RegSlotState = 12'h028;
  localparam logic [ApbAddrW-1:0] RegReleased = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h034;
  localparam logic [ApbAddrW-1:0] RegErrInfo = 12'h038;
  localparam logic [ApbAddrW-1:0] RegErrPos = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegCntWrBeats = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCntRdReqs = 12'h044;
  localparam logic [ApbAddrW-1:0] RegCntHits = 12'h048;
  localparam logic [ApbAddrW-1:0] RegCntMisses = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegCntTableReads = 12'h050;
  localparam logic [ApbAddrW-1:0] RegCntDataReads = 12'h054;
  localparam logic [ApbAddrW-1:0] RegCntWordWrites = 12'h058;
  localparam logic [ApbAddrW-1:0] RegCntLateWakes = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegCntHeldCycles = 12'h060;
  localparam logic [ApbAddrW-1:0] RegCntBankOnLo = 12'h064;
  localparam logic [ApbAddrW-1:0] RegCntBankOnHi = 12'h068;
  localparam logic [ApbAddrW-1:0] RegCntCtrl = 12'h06C;
  localparam logic [ApbAddrW-1:0] RegSlotBase = 12'h100;  // 16 bytes per slot
  localparam logic [ApbAddrW-1:0] RegSlotInfo = 12'h0;  // offsets within a slot's block
  localparam logic [ApbAddrW-1:0] RegSlotChainLo = 12'h4;
  localparam logic [ApbAddrW-1:0] RegSlotChainHi = 12'h8;
  localparam logic [ApbAddrW-1:0] RegSlotNextPage = 12'hC;

  // Interrupt and error bits, also the first-error code minus one
  typedef enum logic [2:0] {
    IrqReleased   = 3'd0,
    IrqWrSlotErr  = 3'd1,
    IrqWrOrderErr = 3'd2,
    IrqCfgErr     = 3'd3,
    IrqPoolEmpty  = 3'd4,
    IrqLateWake   = 3'd5,
    IrqRdErr      = 3'd6
  } pdl_irq_e;

  localparam int unsigned NumIrq = 7;

  // Miss from a pdl_rc lookup bank to its pdl_loc lane
  localparam int unsigned MshrIdW = 3;

  typedef struct packed {
    logic [SlotW-1:0]   slot;
    pdl_plane_e         plane;
    logic [BlkXW-1:0]   x;
    logic [BlkYW-1:0]   y;
    logic [MshrIdW-1:0] id;
  } pdl_miss_t;

  // Block location from a pdl_loc lane to its pdl_dcmp lane
  typedef struct packed {
    logic [MshrIdW-1:0] id;
    logic               bd10;
    logic [RW-1:0]      r;
    logic [6:0]         first_bit;  // block start within its first word
    logic [1:0]         words;      // words read for the block, 1 to 3
  } pdl_dcmp_desc_t;

  // Decompressed line from a pdl_dcmp lane back to its lookup bank
  typedef struct packed {
    logic [MshrIdW-1:0]                   id;
    logic [BlockSamples-1:0][SampleW-1:0] samples;
  } pdl_fill_t;

  // First error recorded in the register block
  typedef struct packed {
    pdl_irq_e         code;
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0]  source;  // context or read port
    pdl_plane_e       plane;
    logic [BlkXW-1:0] x;
    logic [BlkYW-1:0] y;
  } pdl_err_t;

endpackage
