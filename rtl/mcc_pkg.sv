// ============================================================================
// mcc_pkg.sv : shared types, formats and constants
// ============================================================================

package mcc_pkg;

  // Layout constants serve software and the testbench as well, so not every
  // one is read by the RTL
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Host side
  // ==========================================================================

  localparam int HOST_ADDR_W   = 40;
  localparam int HOST_DATA_W   = 512;
  localparam int HOST_STRB_W   = HOST_DATA_W / 8;
  localparam int HOST_ID_W     = 8;
  localparam int LINE_ADDR_W   = HOST_ADDR_W - 6;   // host addr[39:6]
  localparam int SEG_W         = HOST_ADDR_W - 11;  // host addr[39:11]
  localparam int LINE_IDX_W    = 5;                 // host addr[10:6]
  localparam int LINES_PER_SEG = 32;

  localparam int LITE_ADDR_W   = 12;
  localparam int LITE_DATA_W   = 32;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ==========================================================================
  // Line encodings
  // ==========================================================================

  typedef enum logic [2:0] {
    ENC_ZERO   = 3'd0,
    ENC_REP8   = 3'd1,
    ENC_B8D1   = 3'd2,
    ENC_B8D2   = 3'd3,
    ENC_B8D4   = 3'd4,
    ENC_B4D1   = 3'd5,
    ENC_B4D2   = 3'd6,
    ENC_RAW    = 3'd7
  } enc_e;

  localparam int GRAN_W     = 4;  // 0 to 8 granules
  localparam int GRANULES   = 8;  // per 64-byte burst

  function automatic logic [GRAN_W-1:0] enc_granules(input enc_e code);
    case (code)
      ENC_ZERO: enc_granules = 4'd0;
      ENC_REP8: enc_granules = 4'd1;
      ENC_B8D1: enc_granules = 4'd2;
      ENC_B8D2: enc_granules = 4'd3;
      ENC_B8D4: enc_granules = 4'd5;
      ENC_B4D1: enc_granules = 4'd3;
      ENC_B4D2: enc_granules = 4'd5;
      default:  enc_granules = 4'd8;
    endcase
  endfunction

  // ==========================================================================
  // Descriptor layout (one 64-byte burst per segment)
  // ==========================================================================

  localparam int DESC_W        = 512;
  localparam int CHUNK_W       = 28;
  localparam int CHUNKS_PER_SEG = 4;
  localparam int OFFSET_W      = 8;   // granule offset: [7:6] chunk, [5:3] burst, [2:0] granule
  localparam int TAIL_W        = 9;
  localparam int SBURST_W      = 5;   // burst within a segment: offset[7:3]

  localparam int DESC_CODE_LSB   = 0;    // 32 x 3 bits
  localparam int DESC_OFFSET_LSB = 96;   // 32 x 8 bits
  localparam int DESC_CHUNK_LSB  = 352;  // 4 x 28 bits
  localparam int DESC_TAIL_LSB   = 464;  // 9 bits
  localparam int DESC_POISON_LSB = 473;  // 32 bits, one per line
  localparam int DESC_SPARE_LSB  = 505;  // 7 bits, zero

  typedef struct packed {
    logic [DESC_W-DESC_SPARE_LSB-1:0]       spare;
    logic [LINES_PER_SEG-1:0]               poison;
    logic [TAIL_W-1:0]                      tail;
    logic [CHUNKS_PER_SEG-1:0][CHUNK_W-1:0] chunk;
    logic [LINES_PER_SEG-1:0][OFFSET_W-1:0] offset;
    logic [LINES_PER_SEG-1:0][2:0]          code;
  } desc_t;

  // ==========================================================================
  // DRAM side
  // ==========================================================================

  localparam int DRAM_ADDR_W   = 37;
  localparam int BURST_ADDR_W  = DRAM_ADDR_W - 6;   // 64-byte burst number
  localparam int DS_DATA_W     = 512;
  localparam int DS_USER_W     = 128;
  localparam int DS_ID_W       = 8;

  // DRAM address map fields
  localparam int MAP_SUBCH_BIT  = 6;
  localparam int MAP_COL_LSB    = 7;
  localparam int MAP_COL_W      = 7;
  localparam int MAP_BANK_LSB   = 14;
  localparam int MAP_BANK_W     = 5;
  localparam int MAP_RANK_BIT   = 19;
  localparam int MAP_ROW_LSB    = 20;
  localparam int MAP_ROW_W      = 17;

  localparam int SUBCHANNELS    = 2;
  localparam int RANKS          = 2;
  localparam int BANKS_PER_RANK = 32;
  localparam int BANKS          = SUBCHANNELS * RANKS * BANKS_PER_RANK;
  localparam int BANK_IDX_W     = 7;  // {subchannel, rank, bank}

  typedef struct packed {
    logic [MAP_ROW_W-1:0]  row;
    logic                  rank;
    logic [MAP_BANK_W-1:0] bank;
    logic [MAP_COL_W-1:0]  col;
    logic                  subch;
  } dram_loc_t;

  function automatic dram_loc_t dram_decode(input logic [DRAM_ADDR_W-1:0] addr);
    dram_decode.subch = addr[MAP_SUBCH_BIT];
    dram_decode.col   = addr[MAP_COL_LSB +: MAP_COL_W];
    dram_decode.bank  = addr[MAP_BANK_LSB +: MAP_BANK_W];
    dram_decode.rank  = addr[MAP_RANK_BIT];
    dram_decode.row   = addr[MAP_ROW_LSB +: MAP_ROW_W];
  endfunction

  // ==========================================================================
  // Chipkill ECC
  // ==========================================================================

  localparam int CODEWORDS     = 8;   // one per granule
  localparam int DATA_DEVICES  = 8;
  localparam int ECC_DEVICES   = 2;
  localparam int DEVICES       = DATA_DEVICES + ECC_DEVICES;
  localparam int DEV_IDX_W     = 4;
  localparam int ALL_DEVICES   = SUBCHANNELS * RANKS * DEVICES;  // 40
  localparam int ALL_DEV_W     = 6;

  localparam logic [8:0] GF_POLY   = 9'h11D;  // x^8 + x^4 + x^3 + x^2 + 1
  localparam logic [7:0] POISON_E  = 8'h5A;   // XORed into both check symbols

  // Global device number used by counters and registers
  function automatic logic [ALL_DEV_W-1:0] dev_global(input logic subch,
                                                      input logic rank,
                                                      input logic [DEV_IDX_W-1:0] dev);
    dev_global = ALL_DEV_W'(subch) * ALL_DEV_W'(20) + ALL_DEV_W'(rank) * ALL_DEV_W'(10)
               + ALL_DEV_W'(dev);
  endfunction

  // ==========================================================================
  // Build parameters
  // ==========================================================================

  localparam int RESERVED_SLOTS = 4;

  // Reserved slot indices above the host slots
  localparam int RSV_SCRUB    = 0;
  localparam int RSV_RECOMP   = 1;
  localparam int RSV_DEALLOC  = 2;
  localparam int RSV_SPARE    = 3;

  // The deallocate keeps this many operations unretired, and the descriptor
  // lists hold one element for each of them beside the one of every slot
  localparam int DEALLOC_OPEN = 2;

  localparam int AGE_W        = 10;   // cycle-count age stamps
  localparam int AGE_CLAMP    = 768;  // longest wait a stored stamp shows
  localparam int MSHRS        = 32;
  localparam int MSHR_W       = 5;
  localparam int PF_ENTRIES   = 16;
  localparam int DESC_WAYS    = 8;

  // ==========================================================================
  // Tokens between units
  // ==========================================================================

  // Host port to tracker pool: one line of a host burst
  typedef struct packed {
    logic                   write;
    logic                   partial;     // write with some strobes clear
    logic [HOST_ID_W-1:0]   id;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [6:0]             wtag;        // write response table entry
    logic                   last;        // last line of its burst
    logic [8:0]             beats;       // host beats carried by this line
    logic [1:0]             err;         // DECERR or SLVERR answered without access
  } host_req_t;

  // Descriptor pipeline operations
  typedef enum logic [3:0] {
    OP_READ        = 4'd0,   // host read of one line
    OP_WRITE       = 4'd1,   // full-line write (code and size in slot state)
    OP_PREAD       = 4'd2,   // first pass of a partial write: read old line
    OP_PWRITE      = 4'd3,   // second pass of a partial write: place merged line
    OP_SCRUB_FIX   = 4'd4,   // scrub rewrite of a correctable burst
    OP_DEALLOC     = 4'd5,   // zero one segment and free its chunks
    OP_RECOMP_LOCK = 4'd6,   // lock a segment for recompaction
    OP_RECOMP_DONE = 4'd7,   // install repacked descriptor and unlock
    OP_DESC_FIX    = 4'd8,   // correctable descriptor found by scrub
    OP_POISON_MARK = 4'd9    // mark lines written poisoned by the burst writer
  } pipe_op_e;

  localparam int SLOT_W = 8;  // host slots and reserved slots

  // Tracker pool (or background engine) to descriptor pipeline
  typedef struct packed {
    pipe_op_e               op;
    logic [SLOT_W-1:0]      slot;
    logic [SEG_W-1:0]       seg;
    logic [LINE_IDX_W-1:0]  line;
    logic [2:0]             code;        // new code for writes
    logic [GRAN_W-1:0]      size;        // new size in granules for writes
    logic [AGE_W-1:0]       age;
    logic                   retry;       // parked write sent again after an unpark
  } pipe_req_t;

  // Descriptor pipeline result for one slot, towards the burst check
  typedef enum logic [2:0] {
    BOP_READ       = 3'd0,   // read one line from a burst
    BOP_WRITE      = 3'd1,   // write one placed line into a burst
    BOP_DONE_ZERO  = 3'd2,   // read of a zero line or zero write: no DRAM access
    BOP_ERROR      = 3'd3,   // bad descriptor (size 0) or marked line: SLVERR, no access
    BOP_PARK       = 3'd4,   // growing write parked on an empty stack
    BOP_SCRUB      = 3'd5    // rewrite a whole burst under ownership
  } bop_e;

  typedef struct packed {
    bop_e                   kind;
    logic [SLOT_W-1:0]      slot;
    logic [BURST_ADDR_W-1:0] burst;      // physical burst number
    logic [2:0]             gran;        // first granule of the line
    logic [2:0]             code;
    logic [GRAN_W-1:0]      size;
    logic [SEG_W-1:0]       seg;         // owning segment
    logic [SBURST_W-1:0]    sburst;      // burst within the segment, offset[7:3]
    logic [AGE_W-1:0]       age;
  } burst_op_t;

  // Masks that the descriptor pipeline computes after placement
  typedef enum logic [1:0] {
    MASK_NONE  = 2'd0,   // no masks
    MASK_BURST = 2'd1,   // lines of one burst but the line in flight
    MASK_WHOLE = 2'd2,   // every line of one burst
    MASK_OWN   = 2'd3    // the line's own granules, poisoned
  } mask_mode_e;

  // Granule masks of a result, one cycle after its handshake
  typedef struct packed {
    logic [GRANULES-1:0]    live;        // live granules of other lines
    logic [GRANULES-1:0]    poison;      // granules of poisoned lines
  } bop_mask_t;

  // Growing line of a write recompaction candidate, which the repack places last
  typedef struct packed {
    logic                   valid;
    logic [LINE_IDX_W-1:0]  line;
    logic [GRAN_W-1:0]      size;        // new size in granules
  } grow_t;

  // Write group from the burst check to the burst writer
  localparam int GROUP_MAX = 8;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [2:0]             gran;
    logic [GRAN_W-1:0]      size;
  } group_member_t;

  typedef struct packed {
    logic [BURST_ADDR_W-1:0]               burst;
    logic [3:0]                            count;     // members, 0 for a scrub rewrite
    logic [GROUP_MAX-1:0][$bits(group_member_t)-1:0] member;
    logic [GRANULES-1:0]                   live;      // granules of lines outside the group
    logic [GRANULES-1:0]                   poison;    // granules to keep poisoned
    logic                                  need_read; // live granules outside the group
    logic [SEG_W-1:0]                      seg;       // owning segment
    logic [SBURST_W-1:0]                   sburst;    // burst within the segment
    logic [AGE_W-1:0]                      age;
  } group_t;

  // Granted line read from the burst check to the downstream read queue
  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [BURST_ADDR_W-1:0] burst;
    logic [GRANULES-1:0]     ignore;      // poisoned granules, outside the device check
    logic [GRANULES-1:0]     hole;        // granules outside live lines
    logic [AGE_W-1:0]        age;
  } line_read_t;

  // ==========================================================================
  // Downstream requests and responses
  // ==========================================================================

  typedef enum logic [2:0] {
    TAG_LINE    = 3'd0,   // host line read or partial-write old line
    TAG_RMW     = 3'd1,   // burst writer read and write
    TAG_DESC    = 3'd2,   // descriptor fill and write-back
    TAG_STACK   = 3'd3,   // free stack refill, spill and init
    TAG_RECOMP  = 3'd4,   // recompaction read and write
    TAG_SCRUB   = 3'd5,   // patrol scrub read
    TAG_PF      = 3'd6    // descriptor prefetch fill
  } tag_kind_e;

  localparam int TAG_IDX_W = 8;

  typedef struct packed {
    tag_kind_e              kind;
    logic [TAG_IDX_W-1:0]   index;
  } ds_tag_t;

  typedef struct packed {
    logic                    write;
    logic [BURST_ADDR_W-1:0] burst;
    ds_tag_t                 tag;
    logic                    background;
    logic [AGE_W-1:0]        age;
    logic [GRANULES-1:0]     ignore;      // reads: codewords left out of the device check
    logic [GRANULES-1:0]     hole;        // reads: codewords outside live lines
    logic [GRANULES-1:0]     poison;      // writes: codewords to poison
  } ds_req_t;

  // Masks of a downstream request, on a port of their own: the line-read
  // requester forms a new read's masks in its offer's first cycle, after its
  // request register
  typedef struct packed {
    logic [GRANULES-1:0]     ignore;
    logic [GRANULES-1:0]     hole;
    logic [GRANULES-1:0]     poison;
  } ds_mask_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ds_mask_t mask_of(input ds_req_t req);
    ds_mask_t mask;
    mask.ignore = req.ignore;
    mask.hole   = req.hole;
    mask.poison = req.poison;
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Class of a downstream request, decoded where the arbiter stores the
  // request, so that its choice starts from flops
  typedef struct packed {
    logic                    background;
    logic                    recomp;      // TAG_RECOMP
    logic                    rmw;         // TAG_RMW
    logic                    prefetch;    // TAG_PF
    logic                    scrub;       // TAG_SCRUB
  } ds_class_t;

  function automatic ds_class_t ds_class(input tag_kind_e kind, input logic background);
    ds_class_t cls;
    cls.background = background;
    cls.recomp     = (kind == TAG_RECOMP);
    cls.rmw        = (kind == TAG_RMW);
    cls.prefetch   = (kind == TAG_PF);
    cls.scrub      = (kind == TAG_SCRUB);
    return cls;
  endfunction

  // Decoded response, broadcast to every requester and never back-pressured
  typedef struct packed {
    ds_tag_t                 tag;
    logic                    write;          // B response
    logic                    bus_error;      // SLVERR or DECERR downstream
    logic [BURST_ADDR_W-1:0] burst;
    logic [GRANULES-1:0]     uncorr;         // uncorrectable codewords
    logic                    uncorr_checked; // one of them inside the device check
    logic [GRANULES-1:0]     poisoned;       // poison syndrome seen
    logic                    corrected;      // one device corrected
    logic [DEV_IDX_W-1:0]    device;         // corrected device
  } ds_rsp_t;

  // ==========================================================================
  // Events, errors and configuration
  // ==========================================================================

  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_CORRECTED     = 4'd1,
    ERR_UNCORRECTABLE = 4'd2,
    ERR_POISON_READ   = 4'd3,
    ERR_BAD_DESC      = 4'd4,
    ERR_DS_RESP       = 4'd5,
    ERR_DECODE        = 4'd6,
    ERR_NOT_INIT      = 4'd7,
    ERR_STACK_EMPTY   = 4'd8,
    ERR_DEV_FAILED    = 4'd9,
    ERR_SCRUB_UNCORR  = 4'd10
  } err_type_e;

  typedef struct packed {
    err_type_e              kind;
    logic [HOST_ADDR_W-1:0] host_addr;
    logic [DRAM_ADDR_W-1:0] dram_addr;
    logic [ALL_DEV_W-1:0]   device;
    logic [15:0]            syndrome;    // {S0, S1} of the first failing codeword
  } err_rec_t;

  // Statistics event pulses
  typedef struct packed {
    logic read_line;
    logic write_line;
    logic desc_hit;
    logic desc_miss;
    logic pf_issued;
    logic pf_useful;
    logic correction;
    logic uncorrectable;
    logic rh_request;
    logic bg_slot;
  } stat_ev_t;

  // Interrupt sources
  localparam int IRQ_INIT_DONE    = 0;
  localparam int IRQ_FLUSH_DONE   = 1;
  localparam int IRQ_DEALLOC_DONE = 2;
  localparam int IRQ_STACK_EMPTY  = 3;
  localparam int IRQ_CORRECTED    = 4;
  localparam int IRQ_UNCORR       = 5;
  localparam int IRQ_DEV_FAILED   = 6;
  localparam int IRQ_LOG_OVERFLOW = 7;
  localparam int IRQ_SOURCES      = 8;

  // Configuration and commands from the register file
  typedef struct packed {
    logic                     enable;
    logic                     scrub_en;
    logic                     recomp_en;
    logic [SEG_W-1:0]         capacity;        // segments
    logic [BURST_ADDR_W-1:0]  desc_base;       // burst number
    logic [BURST_ADDR_W-1:0]  stack_base;      // burst number
    logic [CHUNK_W-1:0]       chunk_first;
    logic [CHUNK_W-1:0]       chunk_last;      // inclusive
    logic [SEG_W-1:0]         dealloc_first;
    logic [SEG_W-1:0]         dealloc_count;
    logic [23:0]              scrub_interval;  // cycles between scrub reads
    logic [7:0]               recomp_threshold;// holes in granules
    logic [15:0]              rh_threshold;
    logic [31:0]              rh_clear_interval;
    logic [7:0]               trc;
    logic [15:0]              corr_limit;
  } cfg_t;

  typedef struct packed {
    logic init;      // one-cycle command pulses
    logic flush;
    logic dealloc;
  } cmd_t;

  // Status seen by software
  typedef struct packed {
    logic                    init_done;
    logic                    init_busy;
    logic                    flush_busy;
    logic                    dealloc_busy;
    logic                    recomp_busy;
    logic                    stack_empty;
    logic                    idle;
    logic [7:0]              parked;
    logic [6:0]              stack_depth;     // on-chip pointers
    logic [CHUNK_W-1:0]      free_chunks;     // on chip and in DRAM
    logic [ALL_DEVICES-1:0]  failed;
  } status_t;

  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Age stamps
  // ==========================================================================

  // Next value of a stored stamp. A stamp that has waited AGE_CLAMP cycles
  // follows the cycle count, so it never wraps and still ranks ahead of
  // every younger stamp; the downstream port orders longer waits itself.
  function automatic logic [AGE_W-1:0] age_keep(input logic [AGE_W-1:0] now,
                                                input logic [AGE_W-1:0] age);
    logic [AGE_W-1:0] waited;
    waited = now - age;
    return (waited >= AGE_W'(AGE_CLAMP)) ? now - AGE_W'(AGE_CLAMP - 1) : age;
  endfunction

endpackage
