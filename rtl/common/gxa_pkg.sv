// Shared parameters, field layouts, codes and transfer types of the engine.
package gxa_pkg;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  // A reduced build overrides these through the GXA_REDUCED define, so every
  // unit elaborates from the same package in both builds. GXA_REDUCED_SMALL
  // halves the tile once more for the layout of the tile buffer, whose
  // reduced build keeps its tiles in flops.
`ifdef GXA_REDUCED_SMALL
  localparam int unsigned QueryLanes = 2;
  localparam int unsigned DimLanes = 32;
  localparam int unsigned TileTokens = 4;
  localparam int unsigned MaxQueries = 4;
  localparam int unsigned MaxHeads = 2;
  localparam int unsigned MaxNeighbors = 4;
  localparam int unsigned MaxChunkLen = 16;
  localparam int unsigned PortIds = 8;
  localparam int unsigned PortSlots = 8;
`elsif GXA_REDUCED
  localparam int unsigned QueryLanes = 2;  // queries of one group
  localparam int unsigned DimLanes = 32;  // dimensions of the score array
  localparam int unsigned TileTokens = 8;  // tokens of one tile
  localparam int unsigned MaxQueries = 4;
  localparam int unsigned MaxHeads = 2;
  localparam int unsigned MaxNeighbors = 4;
  localparam int unsigned MaxChunkLen = 16;
  localparam int unsigned PortIds = 8;  // AXI IDs a read port
  localparam int unsigned PortSlots = 8;  // reorder slots a read port
`else
  localparam int unsigned QueryLanes = 8;
  localparam int unsigned DimLanes = 128;
  localparam int unsigned TileTokens = 64;
  localparam int unsigned MaxQueries = 64;
  localparam int unsigned MaxHeads = 16;
  localparam int unsigned MaxNeighbors = 32;
  localparam int unsigned MaxChunkLen = 256;
  localparam int unsigned PortIds = 64;
  localparam int unsigned PortSlots = 64;
`endif

  localparam int unsigned MaxGroups = MaxQueries / QueryLanes;
  localparam int unsigned StateRows = MaxQueries;  // rows of query, softmax and accumulator state
  localparam int unsigned MaxGroupSize = 16;  // query heads that share a key/value head
  localparam int unsigned SlotBeats = 4;  // beats a reorder slot, longest burst
  localparam int unsigned PortBeats = PortSlots * SlotBeats;
  localparam int unsigned JobSlots = 4;  // descriptors alive at once
  localparam int unsigned SumTreeStages = 10;  // largest latency of a sum tree

  localparam int unsigned QueryLaneW = $clog2(QueryLanes);
  localparam int unsigned DimLaneW = $clog2(DimLanes);
  localparam int unsigned TokenW = $clog2(TileTokens);
  localparam int unsigned TokenCountW = $clog2(TileTokens + 1);
  localparam int unsigned GroupW = (MaxGroups > 1) ? $clog2(MaxGroups) : 1;
  localparam int unsigned HeadW = $clog2(MaxHeads);
  localparam int unsigned NeighborW = $clog2(MaxNeighbors);
  localparam int unsigned PortIdW = $clog2(PortIds);
  localparam int unsigned PortSlotW = $clog2(PortSlots);
  localparam int unsigned JobSlotW = $clog2(JobSlots);
  // tiles of one head: MaxNeighbors x MaxChunkLen tokens
  localparam int unsigned MaxTiles = (MaxNeighbors * MaxChunkLen) / TileTokens;
  localparam int unsigned TileW = $clog2(MaxTiles);

  // ---------------------------------------------------------------------------
  // BUS WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;  // top-level ID width, full build
  localparam int unsigned AxiRuserW = 1;  // bit 0 is poison
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned BeatBytes = AxiDataW / 8;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  localparam logic [1:0] BurstIncr = 2'b01;

  // ---------------------------------------------------------------------------
  // NUMBER FORMATS
  // ---------------------------------------------------------------------------
  typedef logic [15:0] bf16_t;
  typedef logic [31:0] fp32_t;

  localparam fp32_t Fp32QuietNan = 32'h7fc0_0000;
  localparam fp32_t Fp32NegInf = 32'hff80_0000;
  localparam fp32_t Fp32One = 32'h3f80_0000;
  localparam bf16_t Bf16QuietNan = 16'h7fc0;

  typedef enum logic [2:0] {
    KvBf16   = 3'd0,
    KvFp8E4m3 = 3'd1,
    KvFp8E5m2 = 3'd2,
    KvInt8   = 3'd3
  } kv_fmt_e;

  typedef enum logic {
    OutBf16 = 1'b0,
    OutFp32 = 1'b1
  } out_fmt_e;

  typedef enum logic [1:0] {
    ModeAttention = 2'd0,
    ModePoolSum   = 2'd1,
    ModePoolMean  = 2'd2,
    ModePoolMax   = 2'd3
  } mode_e;

  // ---------------------------------------------------------------------------
  // DESCRIPTOR
  // ---------------------------------------------------------------------------
  // 128 bytes, little endian, two beats. Byte offsets of each field.
  localparam int unsigned DescBytes = 128;
  localparam int unsigned DescOffQueryBase = 'h00;  // 64 bits
  localparam int unsigned DescOffNbrBase = 'h08;  // 64 bits
  localparam int unsigned DescOffTableBase = 'h10;  // 64 bits
  localparam int unsigned DescOffOutBase = 'h18;  // 64 bits
  localparam int unsigned DescOffOutSize = 'h20;  // 64 bits, bytes
  localparam int unsigned DescOffChunkStride = 'h28;  // 32 bits, bytes
  localparam int unsigned DescOffHeadStride = 'h2c;  // 32 bits, bytes
  localparam int unsigned DescOffRowStride = 'h30;  // 32 bits, bytes
  localparam int unsigned DescOffValueOffset = 'h34;  // 32 bits, bytes
  localparam int unsigned DescOffKscaleOffset = 'h38;  // 32 bits, bytes
  localparam int unsigned DescOffVscaleOffset = 'h3c;  // 32 bits, bytes
  localparam int unsigned DescOffScoreScale = 'h40;  // FP32
  localparam int unsigned DescOffTableBound = 'h44;  // 32 bits, chunks
  localparam int unsigned DescOffTag = 'h48;  // 32 bits, copied to the record
  localparam int unsigned DescOffShape = 'h4c;  // see shape word below
  localparam int unsigned DescOffFormat = 'h50;  // see format word below
  // bytes 0x54 to 0x7f are reserved and must be zero

  // shape word: query count [7:0], head count [15:8], head dimension [23:16],
  // neighbor count [31:24]
  // format word: chunk length [8:0], group size minus one [15:12], key/value
  // format [18:16], output format [20], mode [25:24], bias enable [28], NaN
  // policy [29]; other bits reserved
  localparam logic [31:0] DescFormatUsedBits = 32'h3317_f1ff;
  localparam int unsigned DescFormatGroupLsb = 12;

  typedef struct packed {
    logic [63:0] query_base;
    logic [63:0] nbr_base;
    logic [63:0] table_base;
    logic [63:0] out_base;
    logic [63:0] out_size;
    logic [31:0] chunk_stride;
    logic [31:0] head_stride;
    logic [31:0] row_stride;
    logic [31:0] value_offset;
    logic [31:0] kscale_offset;
    logic [31:0] vscale_offset;
    fp32_t       score_scale;
    logic [31:0] table_bound;
    logic [31:0] tag;
    logic [7:0]  query_count;  // 1 to 64
    logic [7:0]  head_count;  // 1 to 16
    logic [7:0]  head_dim;  // 32, 64, 96 or 128
    logic [7:0]  nbr_count;  // 1 to 32
    logic [8:0]  chunk_len;  // 1 to 256
    kv_fmt_e     kv_fmt;
    out_fmt_e    out_fmt;
    mode_e       mode;
    logic        bias_en;
    logic        nan_propagate;  // 1: pass non-finite key/value rows on
    logic [3:0]  group_size_m1;  // query heads a key/value head, minus one
    // Pass shape, set by the descriptor check and not read from memory. A pass
    // is pass_heads whole query heads of one key/value head.
    logic [4:0]  pass_heads;
    logic [7:0]  pass_rows;  // pass_heads x query count
    logic [4:0]  pass_count;  // passes of the job, head count / pass_heads
    logic [4:0]  group_passes;  // passes of one key/value head, group size / pass_heads
  } desc_t;

  // ---------------------------------------------------------------------------
  // NEIGHBOR LIST
  // ---------------------------------------------------------------------------
  // 8 bytes an entry: chunk index [31:0], FP32 bias [63:32]
  localparam int unsigned NbrEntryBytes = 8;
  localparam int unsigned NbrPerBeat = BeatBytes / NbrEntryBytes;

  // ---------------------------------------------------------------------------
  // STATUS AND DETAIL CODES
  // ---------------------------------------------------------------------------
  // Listed in priority order, highest first, where more than one applies.
  typedef enum logic [7:0] {
    StatusOk             = 8'h00,
    StatusNoContext      = 8'h01,
    StatusNonfiniteResult = 8'h02,
    StatusNonfiniteInput = 8'h03,
    StatusWriteError     = 8'h04,
    StatusQueryReadError = 8'h05,
    StatusTimeout        = 8'h06,
    StatusAborted        = 8'h07,
    StatusDescInvalid    = 8'h08,
    StatusDescReadError  = 8'h09
  } status_e;

  // detail of DESC_INVALID: the first failing check, in this order
  typedef enum logic [7:0] {
    DetailNone          = 8'h00,
    DetailReserved      = 8'h01,
    DetailQueryCount    = 8'h02,
    DetailHeadCount     = 8'h03,
    DetailHeadDim       = 8'h04,
    DetailNbrCount      = 8'h05,
    DetailChunkLen      = 8'h06,
    DetailKvFormat      = 8'h07,
    DetailScoreScale    = 8'h08,
    DetailQueryAlign    = 8'h09,
    DetailNbrAlign      = 8'h0a,
    DetailTableAlign    = 8'h0b,
    DetailScaleAlign    = 8'h0c,
    DetailOutAlign      = 8'h0d,
    DetailOutSize       = 8'h0e,
    DetailGroupSize     = 8'h0f,
    DetailGroupPooled   = 8'h10
  } desc_detail_e;

  // detail of DESC_READ_ERROR and QUERY_READ_ERROR
  localparam logic [7:0] DetailReadSlverr = 8'h01;
  localparam logic [7:0] DetailReadDecerr = 8'h02;
  localparam logic [7:0] DetailReadPoison = 8'h03;
  localparam logic [7:0] DetailReadTimeout = 8'h04;
  // detail of TIMEOUT: the read port whose burst timed out (0 or 1)
  // detail of WRITE_ERROR: the first error BRESP

  // ---------------------------------------------------------------------------
  // COMPLETION RECORD
  // ---------------------------------------------------------------------------
  // 64 bytes, one beat. Word 0: status [7:0], detail [15:8], phase [16].
  // Word 1: job sequence number. Word 2: tag. Word 3: ring index [15:0],
  // no-context head mask [31:16]. Word 4: masked neighbors [15:0].
  // Word 5: masked rows. Words 6 to 15 are zero.
  localparam int unsigned RecordBytes = 64;

  typedef struct packed {
    logic [31:0] seq;
    logic [15:0] ring_index;
    logic [31:0] tag;
    status_e     status;
    logic [7:0]  detail;
    logic [15:0] no_context_mask;
    logic [15:0] masked_neighbors;
    logic [31:0] masked_rows;
  } job_result_t;

  function automatic logic [AxiDataW-1:0] record_beat(job_result_t result, logic phase);
    logic [AxiDataW-1:0] beat;
    beat = '0;
    beat[7:0] = result.status;
    beat[15:8] = result.detail;
    beat[16] = phase;
    beat[63:32] = result.seq;
    beat[95:64] = result.tag;
    beat[111:96] = result.ring_index;
    beat[127:112] = result.no_context_mask;
    beat[143:128] = result.masked_neighbors;
    beat[191:160] = result.masked_rows;
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam logic [AxilAddrW-1:0] RegId = 12'h000;  // RO
  localparam logic [AxilAddrW-1:0] RegVersion = 12'h004;  // RO
  localparam logic [AxilAddrW-1:0] RegCtrl = 12'h008;  // RW: [0] enable
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h00c;  // RO
  localparam logic [AxilAddrW-1:0] RegJobBaseLo = 12'h010;
  localparam logic [AxilAddrW-1:0] RegJobBaseHi = 12'h014;
  localparam logic [AxilAddrW-1:0] RegJobSize = 12'h018;  // log2 entries
  localparam logic [AxilAddrW-1:0] RegJobHead = 12'h01c;  // RO
  localparam logic [AxilAddrW-1:0] RegJobTail = 12'h020;  // RW doorbell
  localparam logic [AxilAddrW-1:0] RegCplBaseLo = 12'h030;
  localparam logic [AxilAddrW-1:0] RegCplBaseHi = 12'h034;
  localparam logic [AxilAddrW-1:0] RegCplSize = 12'h038;  // log2 entries
  localparam logic [AxilAddrW-1:0] RegCplHead = 12'h03c;  // RW doorbell
  localparam logic [AxilAddrW-1:0] RegCplTail = 12'h040;  // RO
  localparam logic [AxilAddrW-1:0] RegTimeout = 12'h050;  // RW, cycles
  localparam logic [AxilAddrW-1:0] RegAbort = 12'h054;  // WO, sequence number
  localparam logic [AxilAddrW-1:0] RegCurSeq = 12'h058;  // RO
  localparam logic [AxilAddrW-1:0] RegNextSeq = 12'h05c;  // RO
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h060;  // W1C
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h064;  // RW
  localparam logic [AxilAddrW-1:0] RegCntJobs = 12'h070;  // RO
  localparam logic [AxilAddrW-1:0] RegCntErrors = 12'h074;  // RO
  localparam logic [AxilAddrW-1:0] RegCntStrayBeats = 12'h078;  // RO
  localparam logic [AxilAddrW-1:0] RegCntDroppedWrites = 12'h07c;  // RO

  localparam logic [31:0] IdValue = 32'h4758_4131;  // "GXA1"
  localparam logic [31:0] VersionValue = 32'h0001_0001;
  localparam logic [31:0] TimeoutReset = 32'h0010_0000;
  localparam int unsigned RingSizeMinLog2 = 1;
  localparam int unsigned RingSizeMaxLog2 = 16;

  // STATUS register bits
  localparam int unsigned StatusBitBusy = 0;  // a job is running or queued
  localparam int unsigned StatusBitAbortHit = 1;  // the last abort named a live job
  localparam int unsigned StatusBitCplFull = 2;  // a record waits for ring room

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IrqBitCompletion = 0;  // a record was written
  localparam int unsigned IrqBitError = 1;  // a record with status other than OK

  // ---------------------------------------------------------------------------
  // READ REQUESTS AND BEATS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ClientDesc   = 3'd0,
    ClientNbr    = 3'd1,
    ClientQuery  = 3'd2,
    ClientKscale = 3'd3,
    ClientVscale = 3'd4,
    ClientKey    = 3'd5,
    ClientValue  = 3'd6
  } rd_client_e;

  // Travels with a burst through the read port. The info field belongs to the
  // client: for key and value rows it holds the tile buffer, first token row,
  // neighbor slot and so on (see the gather).
  localparam int unsigned RdInfoW = 24;
  // key and value rows: tile buffer [23], first token row of the burst
  // [22:17], neighbor slot [16:12], scale entry [11:10], chunk row of the
  // first row [7:0]
  localparam int unsigned InfoRowBuf = 23;
  localparam int unsigned InfoRowToken = 17;  // 6 bits
  localparam int unsigned InfoRowNbr = 12;  // 5 bits
  localparam int unsigned InfoRowScale = 10;  // 2 bits
  localparam int unsigned InfoRowChunkRow = 0;  // 8 bits
  // INT8 scale vectors: scale entry [23:22], neighbor slot [21:17], head
  // [16:13], beat of the vector that the burst starts at [12:9]
  localparam int unsigned InfoScaleEntry = 22;  // 2 bits
  localparam int unsigned InfoScaleNbr = 17;  // 5 bits
  localparam int unsigned InfoScaleHead = 13;  // 4 bits
  localparam int unsigned InfoScaleBeat = 9;  // 4 bits
  localparam int unsigned ScaleEntries = 4;  // scale vectors a port holds
  typedef struct packed {
    logic [JobSlotW-1:0] slot;
    rd_client_e          client;
    logic [RdInfoW-1:0]  info;
  } rd_tag_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [1:0]          len;  // beats minus one
    rd_tag_t             tag;
  } rd_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    rd_tag_t             tag;
    logic [1:0]          beat;  // index of the beat in its burst
    logic                last;
    logic [1:0]          resp;
    logic                poison;
  } rd_beat_t;

  // ---------------------------------------------------------------------------
  // COMPUTE TICKETS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JobSlotW-1:0]   slot;
    logic [HeadW-1:0]      head;
    logic [TileW-1:0]      tile;
    logic [GroupW-1:0]     group;
    logic [TokenCountW-1:0] tokens;  // valid tokens of the tile, 0 to 64
    logic                  first_tile;
    logic                  last_tile;
    logic                  last_head;
    logic                  last_group;  // last group of the tile, releases rows
    logic                  drain_only;  // no tokens, drains the previous phase
    logic                  tile_buf;  // which of the two tile buffers
  } ticket_t;


  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // bytes of one key or value row, before rounding to the footprint
  function automatic logic [8:0] row_bytes(kv_fmt_e fmt, logic [7:0] head_dim);
    return (fmt == KvBf16) ? {head_dim, 1'b0} : {1'b0, head_dim};
  endfunction

  // row size rounded up to 64, 128 or 256 bytes
  function automatic logic [8:0] row_footprint(kv_fmt_e fmt, logic [7:0] head_dim);
    logic [8:0] bytes;
    bytes = row_bytes(fmt, head_dim);
    if (bytes <= 9'd64) return 9'd64;
    else if (bytes <= 9'd128) return 9'd128;
    else return 9'd256;
  endfunction

  // beats that one row occupies on the bus
  function automatic logic [2:0] row_beats(kv_fmt_e fmt, logic [7:0] head_dim);
    logic [8:0] bytes;
    bytes = row_bytes(fmt, head_dim);
    return 3'((bytes + 9'd63) >> 6);
  endfunction

  // GROUPS AND PASSES
  // Bit d-1 of entry g-1 is set when d divides g. Built once at elaboration.
  typedef logic [MaxGroupSize-1:0][MaxGroupSize-1:0] divisor_table_t;

  function automatic divisor_table_t build_divisor_table();
    divisor_table_t table_bits;
    table_bits = '0;
    for (int unsigned g = 1; g <= MaxGroupSize; g++) begin
      for (int unsigned d = 1; d <= g; d++) begin
        if (g % d == 0) table_bits[g-1][d-1] = 1'b1;
      end
    end
    return table_bits;
  endfunction

  localparam divisor_table_t GroupDivisors = build_divisor_table();

  // largest divisor of the group size whose query rows fit the rows of state
  function automatic logic [4:0] pass_heads_of(logic [3:0] group_size_m1, logic [7:0] query_count);
    logic [4:0] heads;
    heads = 5'd1;
    for (int unsigned d = 2; d <= MaxGroupSize; d++) begin
      if (GroupDivisors[group_size_m1][d-1] && 12'(d) * 12'(query_count) <= 12'(StateRows)) begin
        heads = 5'(d);
      end
    end
    return heads;
  endfunction

  // dividend / divisor for a divisor that divides it, both 1 to 16, from a
  // compare against the sixteen multiples
  function automatic logic [4:0] exact_quotient(logic [4:0] dividend, logic [4:0] divisor);
    logic [4:0] quotient;
    quotient = 5'd0;
    for (int unsigned q = 1; q <= MaxGroupSize; q++) begin
      if (10'(q) * 10'(divisor) == 10'(dividend)) quotient = 5'(q);
    end
    return quotient;
  endfunction

  // the descriptor with the pass shape of a given pass_heads filled in
  function automatic desc_t fill_pass_shape(desc_t d, logic [4:0] pass_heads);
    d.pass_heads = pass_heads;
    d.pass_rows = 8'(pass_heads * d.query_count);
    d.pass_count = exact_quotient(d.head_count[4:0], pass_heads);
    d.group_passes = exact_quotient(5'(d.group_size_m1) + 5'd1, pass_heads);
    return d;
  endfunction

  function automatic desc_t with_pass_shape(desc_t d);
    return fill_pass_shape(d, pass_heads_of(d.group_size_m1, d.query_count));
  endfunction

  function automatic logic fp32_is_finite(fp32_t value);
    return value[30:23] != 8'hff;
  endfunction

  function automatic logic bf16_is_finite(bf16_t value);
    return value[14:7] != 8'hff;
  endfunction

endpackage
