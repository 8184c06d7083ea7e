// Shared widths, encodings and records of Stralsund-CNI.
package scn_pkg;

  // SIZE
  // Sets per tile come from the build: 512 is the full 512 KiB, 128 the reduced layout size.
`ifdef SCN_SETS
  localparam int unsigned Sets = `SCN_SETS;
`else
  localparam int unsigned Sets = 512;
`endif

  localparam int unsigned NumWays = 16;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned NumRequesters = 4;
  localparam int unsigned NumSpmRequesters = 3;  // no refill and write-back requester
  localparam int unsigned NumRegions = 64;
  localparam int unsigned NumDomains = 16;
  localparam int unsigned NumXferSlots = 64;
  localparam int unsigned NumMshrs = 16;
  localparam int unsigned NumWbLines = 8;
  localparam int unsigned NumCounterSlots = 64;
  localparam int unsigned NumTiles = 128;
  localparam int unsigned NocBufferFlits = 8;
  localparam int unsigned BankFifoDepth = 6;
  localparam int unsigned BankQueueDepth = 2;

  // ADDRESS MAP
  localparam int unsigned PaddrW = 40;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned RowBytes = 32;
  localparam int unsigned RowW = RowBytes * 8;
  localparam int unsigned RowsPerLine = LineBytes / RowBytes;
  localparam int unsigned WordW = 64;
  localparam int unsigned WordsPerRow = RowW / WordW;
  localparam int unsigned LineOffsetW = $clog2(LineBytes);
  localparam int unsigned RowOffsetW = $clog2(RowBytes);
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned BankSetW = SetW - BankW;
  localparam int unsigned SetsPerBank = Sets / NumBanks;
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned SetLsb = LineOffsetW;
  localparam int unsigned BankLsb = LineOffsetW;
  localparam int unsigned TagLsb = LineOffsetW + SetW;
  localparam int unsigned TagW = PaddrW - 1 - TagLsb;
  localparam int unsigned TileW = $clog2(NumTiles);
  localparam int unsigned DomainW = $clog2(NumDomains);
  localparam int unsigned RegionIdxW = $clog2(NumRegions);
  localparam int unsigned XferSlotW = $clog2(NumXferSlots);
  localparam int unsigned CounterSlotW = $clog2(NumCounterSlots);
  localparam int unsigned WayBytes = Sets * LineBytes;

  localparam int unsigned TileBit = PaddrW - 1;  // 1 selects a tile window
  localparam int unsigned TileLsb = 32;
  localparam int unsigned AliasBit = 31;  // control alias inside the own window
  localparam int unsigned RegionMinLog2 = 10;
  localparam int unsigned RegionMaxSpmLog2 = $clog2(WayBytes);
  localparam int unsigned SizeLog2W = 6;

  // DATA RAM, one half per row of a line
  localparam int unsigned EccWordW = 8;
  localparam int unsigned RowEccW = WordsPerRow * EccWordW;
  localparam int unsigned RowCodeW = RowW + RowEccW;
  localparam int unsigned HalfRows = SetsPerBank * NumWays;
  localparam int unsigned HalfAddrW = $clog2(HalfRows);

  // TAG RAM
  localparam int unsigned StateW = 3;
  localparam int unsigned TagEccW = 7;
  localparam int unsigned TagPayloadW = StateW + TagW;
  localparam int unsigned TagEntryW = TagPayloadW + TagEccW;
  localparam int unsigned TagSetW = NumWays * TagEntryW;

  // BUS WIDTHS
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned CoreIdW = 3;
  localparam int unsigned MemIdW = 5;
  localparam int unsigned NumDmaBursts = 16;  // memory IDs 16 to 31, on both channels
  localparam int unsigned DmaTagW = $clog2(NumDmaBursts);
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiUserW = 1 + DomainW;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned FlitW = 256;
  localparam int unsigned ReqTagW = 8;
  localparam int unsigned IncarnationW = 8;
  localparam int unsigned PacketLenW = 9;
  localparam int unsigned MaxPacketBytes = 256;
  localparam int unsigned MaxPacketFlits = MaxPacketBytes / (FlitW / 8);
  localparam int unsigned CoreTagW = 8;

  // LINE STATES
  // Bit 2 marks a locked line; compare and replacement skip those.
  typedef enum logic [StateW-1:0] {
    StInvalid    = 3'd0,
    StClean      = 3'd1,
    StDirty      = 3'd2,
    StEvicting   = 3'd3,
    StScratchpad = 3'd4,
    StCommand    = 3'd5,
    StCounter    = 3'd6,
    StQueue      = 3'd7
  } line_state_e;

  function automatic logic state_locked(line_state_e state);
    return state inside {StScratchpad, StCommand, StCounter, StQueue};
  endfunction

  // Counter metadata inside the freed tag bits
  typedef struct packed {
    logic [TagW-CounterSlotW-2:0] unused;
    logic                         sticky_error;
    logic [CounterSlotW-1:0]      slot;
  } counter_meta_t;

  // Queue metadata inside the freed tag bits
  localparam int unsigned QueueHeadW = 9;
  localparam int unsigned QueueCountW = 11;
  localparam int unsigned QueueSizeCodeW = 3;
  localparam int unsigned QueueSizeCodeMax = 6;  // largest body whose index fits the head field

  typedef struct packed {
    logic [TagW-QueueHeadW-QueueCountW-QueueSizeCodeW-1:0] unused;
    logic [QueueSizeCodeW-1:0]                             size_code;
    logic signed [QueueCountW-1:0]                         count;
    logic [QueueHeadW-1:0]                                 head;
  } queue_meta_t;

  // Queue body entry of a parked read
  typedef struct packed {
    logic [WordW-PaddrW-IncarnationW-DomainW-1:0] unused;
    logic [DomainW-1:0]                           domain;
    logic [IncarnationW-1:0]                      incarnation;
    logic [PaddrW-1:0]                            addr;
  } queue_entry_t;

  localparam int unsigned QueueFollowDepth = 2;  // follow-on entries per bank

  // Follow-on work of a queue op: a body write, or a row read that ends in a delivery
  typedef struct packed {
    logic [SetW-1:0]    line_set;    // descriptor line, with way
    logic               deliver;
    logic               from_entry;  // read word is a parked read; value is the item
    logic               failure;     // delivery of the failure value
    logic [PaddrW-1:0]  addr;        // word written or read
    logic [WayW-1:0]    way;
    logic [DomainW-1:0] owner;
    logic [WordW-1:0]   value;
  } queue_follow_t;

  // What NI-in passes with a queue write, in the unused word 3 of its row
  typedef struct packed {
    logic [WordW-TileW-IncarnationW-3:0] unused;
    logic [TileW-1:0]                    source_tile;
    logic                                core;
    logic                                ack_used;
    logic [IncarnationW-1:0]             incarnation;
  } queue_side_t;

  localparam int unsigned CommandArgs = 4;

  typedef struct packed {
    line_state_e     state;
    logic [TagW-1:0] tag;    // tag, or metadata of a locked line
  } tag_payload_t;

  // Word positions inside an event line, row 0
  localparam int unsigned CmdSizeWord = 0;
  localparam int unsigned CmdSourceWord = 1;
  localparam int unsigned CmdDestWord = 2;
  localparam int unsigned CmdAckWord = 3;
  localparam int unsigned CounterValueWord = 0;
  localparam int unsigned CounterSetWord = 1;
  localparam int unsigned CounterNotifyWord = 2;
  localparam int unsigned CounterStatusWord = 3;
  localparam int unsigned QueueEnqueueWord = 0;
  localparam int unsigned QueueDequeueWord = 1;
  localparam int unsigned QueueFailureWord = 2;
  localparam int unsigned QueueStatusWord = 3;
  localparam int unsigned QueueSideSlot = 3;  // NI-in passes a queue write's queue_side_t here

  // NI-in return tags: bit 7 marks the reply class, which bit 5 splits into replies and queue
  // follow-on ops; in the request class bit 3 marks a write that holds a follow-on entry
  localparam int unsigned NiInReplyTagBit = ReqTagW - 1;
  localparam int unsigned NiInFollowTagBit = 5;
  localparam int unsigned NiInQueueTagBit = 3;

  // NI-in bank port: slots a reply op may lose to request-class and follow-on ops in a row
  localparam int unsigned NiInReplyWaitMax = 10;
  localparam int unsigned NiInReplyWaitW = $clog2(NiInReplyWaitMax + 1);

  // REGION TABLE
  typedef enum logic [1:0] {
    KindCacheable    = 2'd0,
    KindScratchpad   = 2'd1,
    KindNoncacheable = 2'd2,
    KindReserved     = 2'd3
  } region_kind_e;

  typedef struct packed {
    logic read;
    logic write;
  } perm_t;

  localparam int unsigned RegionBaseW = PaddrW - RegionMinLog2;

  typedef struct packed {
    logic                   valid;
    region_kind_e           kind;
    logic [SizeLog2W-1:0]   size_log2;
    logic [RegionBaseW-1:0] base;         // address bits 39:10
    logic [WayW-1:0]        way;
    logic [DomainW-1:0]     owner;
    perm_t                  local_perm;
    perm_t                  remote_perm;
  } region_t;

  typedef struct packed {
    logic                  hit;
    logic [RegionIdxW-1:0] index;
    region_t               region;
  } region_hit_t;

  // CROSSBAR REQUESTERS
  typedef enum logic [1:0] {
    ReqCore  = 2'd0,
    ReqNiIn  = 2'd1,
    ReqNiOut = 2'd2,
    ReqMiss  = 2'd3
  } requester_e;

  // BANK OPS
  typedef enum logic [2:0] {
    BopRead      = 3'd0,
    BopWrite     = 3'd1,  // byte strobes; event lines apply their rule
    BopAckAdd    = 3'd2,  // add word 0 of data to a counter value
    BopCtrlRead  = 3'd3,
    BopCtrlWrite = 3'd4,
    BopFill      = 3'd5,
    BopEvictRead = 3'd6,
    BopMaint     = 3'd7
  } bank_op_e;

  typedef struct packed {
    logic [TileW-1:0]      tile;      // source tile of a network-input op, for its error reports
    logic [DomainW-1:0]    domain;    // core: the access's domain, for the error log
    logic [RowOffsetW-1:0] offset;    // core: the beat address in its row, for the error log
    logic                  uncached;  // non-cacheable DRAM beat, served by the miss unit
    bank_op_e              op;
    logic                  cached;    // compare tags, else use the region's way
    logic [WayW-1:0]       way;
    logic [TagW-1:0]       tag;
    logic [BankSetW-1:0]   bank_set;
    logic                  row;
    logic [DomainW-1:0]    owner;
    logic [RowBytes-1:0]   strb;
    logic [RowW-1:0]       data;
    logic [ReqTagW-1:0]    rtag;
  } bank_req_t;

  // Maintenance code of a BopMaint op, in data[2:0]; the op names its line by set and way
  typedef enum logic [2:0] {
    MaintLock            = 3'd0,  // becomes SCRATCHPAD with zeroed rows
    MaintUnlock          = 3'd1,  // locked line becomes INVALID, counter slot freed
    MaintClean           = 3'd2,
    MaintInvalidate      = 3'd3,
    MaintCleanInvalidate = 3'd4
  } maint_op_e;

  typedef enum logic [1:0] {
    BrspOkay  = 2'd0,
    BrspError = 2'd1,  // protection fault, wrong line state or refused state change
    BrspEcc   = 2'd2,  // uncorrectable data
    BrspMiss  = 2'd3
  } bank_resp_e;

  typedef struct packed {
    logic [WordsPerRow-1:0] poison;     // words that made a read answer BrspEcc
    requester_e             requester;
    logic [ReqTagW-1:0]     rtag;
    bank_resp_e             resp;
    logic [RowW-1:0]        data;
  } bank_rsp_t;

  // Slot rule inputs: which data RAM halves an op reads in D1 and writes in D3
  function automatic logic bop_reads_d1(bank_op_e op);
    return op inside {BopRead, BopWrite, BopAckAdd, BopEvictRead};
  endfunction

  function automatic logic bop_writes_d3(bank_op_e op);
    return op inside {BopWrite, BopAckAdd, BopCtrlWrite, BopFill, BopMaint};
  endfunction

  // Control alias stores and evictions can touch both rows of a line.
  function automatic logic bop_both_rows(bank_op_e op);
    return op inside {BopCtrlWrite, BopMaint};
  endfunction

  // MISS UNIT
  // Each bank owns two MSHRs and one write-back line, so the eight tag pipes never claim the same one.
  localparam int unsigned MshrsPerBank = NumMshrs / NumBanks;
  localparam int unsigned MshrSelW = $clog2(MshrsPerBank);
  localparam int unsigned MshrW = $clog2(NumMshrs);
  localparam int unsigned PlruW = NumWays - 1;

  // MSHR as the tag pipe of its bank sees it
  typedef struct packed {
    logic                valid;
    logic                open;      // merges and waiting loads still join
    logic                uncached;
    logic                write;     // non-cacheable store
    logic                loads;     // a load waits, so younger stores are nacked
    logic [TagW-1:0]     tag;
    logic [BankSetW-1:0] bank_set;
    logic [WayW-1:0]     way;       // victim way reserved for the refill
  } mshr_view_t;

  // Claim of a core op at T2: a new MSHR, a merge into one, or a load waiting on one
  typedef struct packed {
    logic                maint;       // a clean took the write-back line, no MSHR
    logic                drop;        // that clean ends INVALID
    logic                alloc;
    logic                uncached;
    logic                write;
    logic [MshrSelW-1:0] mshr;
    logic [WayW-1:0]     victim_way;
    tag_payload_t        victim;      // victim entry before the claim
    logic [TagW-1:0]     tag;
    logic [BankSetW-1:0] bank_set;
    logic                row;
    logic [RowBytes-1:0] strb;
    logic [RowW-1:0]     data;
    logic [ReqTagW-1:0]  rtag;
  } miss_claim_t;

  // Fill flags ride in the owner field of a BopFill
  localparam int unsigned FillDirtyBit = 0;
  localparam int unsigned FillDropBit = 1;  // failed refill: the way becomes INVALID
  localparam int unsigned FillStateBit = 2;  // end of a clean: state only, no data

  // DATA PIPE (tag pipe to data bank)
  typedef enum logic [2:0] {
    DopNone    = 3'd0,  // response only
    DopRead    = 3'd1,
    DopMerge   = 3'd2,  // read-modify-write by byte strobes
    DopWrite   = 3'd3,  // full row, no read
    DopAdd     = 3'd4,  // counter value add and zero-crossing test
    DopCommand = 3'd5,  // merge and capture the command row
    DopZero    = 3'd6,  // zero both rows
    DopMeta    = 3'd7   // answer with tag state and metadata
  } data_op_e;

  typedef struct packed {
    data_op_e                op;
    requester_e              requester;
    logic [ReqTagW-1:0]      rtag;
    bank_resp_e              resp;
    logic [HalfAddrW-1:0]    half_addr;  // {bank set, way}
    logic                    row;
    logic [RowBytes-1:0]     strb;
    logic [RowW-1:0]         data;
    logic [CounterSlotW-1:0] slot;
    logic [DomainW-1:0]      owner;
    logic [DomainW-1:0]      domain;     // the access's domain, for the error log
    logic [TileW-1:0]        tile;
  } data_op_t;

  // EVENT UNIT
  typedef struct packed {
    logic [DomainW-1:0] owner;
    logic [WordW-1:0]   ack;
    logic [WordW-1:0]   dest;
    logic [WordW-1:0]   source;
    logic [WordW-1:0]   size;
  } command_t;

  typedef struct packed {
    logic [CounterSlotW-1:0] slot;
    logic [PaddrW-1:0]       line_addr;
  } notify_t;

  // NETWORK
  typedef enum logic [2:0] {
    OpWrite = 3'd0,
    OpRead  = 3'd1,
    OpAck   = 3'd2,
    OpRdata = 3'd3
  } noc_op_e;

  typedef enum logic {
    ClassRequest = 1'b0,
    ClassReply   = 1'b1
  } noc_class_e;

  localparam int unsigned NumClasses = 2;

  typedef struct packed {
    logic failure;
    logic error;
    logic core;     // reply completes a core remote op
  } noc_flags_t;

  localparam int unsigned HdrUsedW = 2 * TileW + 3 + PacketLenW + DomainW + 3 * PaddrW
      + CoreTagW + IncarnationW + 3;

  typedef struct packed {
    logic [FlitW-HdrUsedW-1:0] pad;
    noc_flags_t                flags;
    logic [IncarnationW-1:0]   incarnation;
    logic [CoreTagW-1:0]       core_tag;
    logic [PaddrW-1:0]         return_addr;
    logic [PaddrW-1:0]         ack_addr;
    logic [PaddrW-1:0]         target;
    logic [DomainW-1:0]        domain;
    logic [PacketLenW-1:0]     length;       // bytes minus one
    noc_op_e                   opcode;
    logic [TileW-1:0]          source_tile;
    logic [TileW-1:0]          dest_tile;
  } noc_header_t;

  typedef struct packed {
    noc_class_e       cls;
    logic             head;
    logic             tail;
    logic             poison;
    logic [FlitW-1:0] data;
  } flit_t;

  // DRAM READ JOBS OF NI-OUT
  typedef struct packed {
    logic [XferSlotW-1:0]    slot;
    logic [PaddrW-1:0]       source;
    logic [PaddrW-1:0]       dest;
    logic [31:0]             size;
    logic [DomainW-1:0]      owner;
    logic [PaddrW-1:0]       ack;
    logic [IncarnationW-1:0] stamp;
  } dma_job_t;

  // CORE REMOTE OPS
  typedef struct packed {
    logic                write;
    logic [PaddrW-1:0]   addr;
    logic [DomainW-1:0]  domain;
    logic [RowBytes-1:0] strb;
    logic [RowW-1:0]     data;
    logic [CoreTagW-1:0] tag;
  } remote_req_t;

  typedef struct packed {
    logic                error;
    logic [CoreTagW-1:0] tag;
    logic [RowW-1:0]     data;
  } remote_rsp_t;

  // ERRORS
  typedef enum logic [3:0] {
    ErrEccCorrected   = 4'd0,
    ErrEccUncorrected = 4'd1,
    ErrLocalAccess    = 4'd2,
    ErrRemoteAccess   = 4'd3,
    ErrReplyDropped   = 4'd4,
    ErrStaleReply     = 4'd5,
    ErrPoison         = 4'd6,
    ErrMalformed      = 4'd7,
    ErrTimeout        = 4'd8,
    ErrSlotsExhausted = 4'd9,
    ErrFireOverflow   = 4'd10,
    ErrCommandRefused = 4'd11
  } err_class_e;

  localparam int unsigned NumErrClasses = 12;
  localparam int unsigned ErrSourceW = 1 + 2 + TileW + DomainW;

  typedef struct packed {
    err_class_e            cls;
    logic [PaddrW-1:0]     addr;
    logic [ErrSourceW-1:0] source;  // {scrub, requester, tile, domain}
  } err_report_t;

  // Reports of the patrol scrubber carry the scrub bit alone
  localparam int unsigned ErrScrubBit = ErrSourceW - 1;
  localparam logic [ErrSourceW-1:0] ScrubSource = 2 ** ErrScrubBit;

  function automatic logic [ErrSourceW-1:0] report_source(
      requester_e requester, logic [TileW-1:0] tile, logic [DomainW-1:0] domain);
    return {1'b0, requester, tile, domain};
  endfunction

  // Reporters into the error log
  localparam int unsigned ErrCore = 0;
  localparam int unsigned ErrTagBase = 1;
  localparam int unsigned ErrDataBase = ErrTagBase + NumBanks;
  localparam int unsigned ErrEvent = ErrDataBase + NumBanks;
  localparam int unsigned ErrNiIn = ErrEvent + 1;
  localparam int unsigned ErrNiOut = ErrNiIn + 1;
  localparam int unsigned ErrMissRead = ErrNiOut + 1;
  localparam int unsigned ErrMissWrite = ErrMissRead + 1;
  localparam int unsigned NumErrReporters = ErrMissWrite + 1;

  // PATROL SCRUBBER
  localparam int unsigned ScrubIntervalW = 16;
  localparam logic [ScrubIntervalW-1:0] ScrubIntervalReset = 16'd256;

  // CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    logic [IncarnationW-1:0] incarnation;
    logic [31:0]             remote_timeout;
    logic [TileW-1:0]        memory_tile;
  } csr_config_t;

  // REGISTER MAP (byte offsets)
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegTile = 12'h004;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegArtIndex = 12'h010;
  localparam logic [ApbAddrW-1:0] RegArtBaseLo = 12'h014;
  localparam logic [ApbAddrW-1:0] RegArtBaseHi = 12'h018;
  localparam logic [ApbAddrW-1:0] RegArtControl = 12'h01c;
  localparam logic [ApbAddrW-1:0] RegArtCommit = 12'h020;
  localparam logic [ApbAddrW-1:0] RegArtActiveLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegArtActiveHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegArtActiveCtl = 12'h02c;
  localparam logic [ApbAddrW-1:0] RegReconfControl = 12'h040;
  localparam logic [ApbAddrW-1:0] RegReconfStatus = 12'h044;
  localparam logic [ApbAddrW-1:0] RegMaintControl = 12'h050;
  localparam logic [ApbAddrW-1:0] RegMaintAddrLo = 12'h054;
  localparam logic [ApbAddrW-1:0] RegMaintAddrHi = 12'h058;
  localparam logic [ApbAddrW-1:0] RegMaintStatus = 12'h05c;
  localparam logic [ApbAddrW-1:0] RegScrubControl = 12'h060;
  localparam logic [ApbAddrW-1:0] RegScrubProgress = 12'h064;
  localparam logic [ApbAddrW-1:0] RegScrubCorrected = 12'h068;
  localparam logic [ApbAddrW-1:0] RegScrubUncorrected = 12'h06c;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h080;
  localparam logic [ApbAddrW-1:0] RegErrIrqEnable = 12'h084;
  localparam logic [ApbAddrW-1:0] RegErrFirstClass = 12'h088;
  localparam logic [ApbAddrW-1:0] RegIncarnation = 12'h0c0;
  localparam logic [ApbAddrW-1:0] RegIncTableIndex = 12'h0c4;
  localparam logic [ApbAddrW-1:0] RegIncTableData = 12'h0c8;
  localparam logic [ApbAddrW-1:0] RegRemoteTimeout = 12'h0cc;
  localparam logic [ApbAddrW-1:0] RegMemoryTile = 12'h0d0;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h0e0;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h0e4;
  // Per class c: count at ErrClassBase + 16c, address low, address high, source
  localparam logic [ApbAddrW-1:0] RegErrClassBase = 12'h100;
  localparam int unsigned ErrClassStride = 16;

  localparam logic [31:0] IdValue = 32'h5c_4e_01_00;

endpackage
