// Zofingen-LLC shared definitions

`ifndef ZF_NUM_SETS
`define ZF_NUM_SETS 1024
`endif

`ifndef ZF_VARIANT
`define ZF_VARIANT 0
`endif

// Proof size: ZF_PROOF_SIZE shrinks the tag store, the segment heap and the
// miss tables so that the slice invariant proofs decide
`ifdef ZF_PROOF_SIZE
`define ZF_SIZE(full, proof) (proof)
`else
`define ZF_SIZE(full, proof) (full)
`endif

// Every unit takes only part of the shared sizes
/* verilator lint_off UNUSEDPARAM */
package zf_pkg;

  // Build variant
  typedef enum logic {
    VARIANT_C = 1'b0,
    VARIANT_U = 1'b1
  } zf_variant_e;

  localparam int unsigned NUM_SETS = `ZF_NUM_SETS;
  localparam zf_variant_e VARIANT = zf_variant_e'(`ZF_VARIANT);

  // Block geometry
  localparam int unsigned BLOCK_BYTES = 128;
  localparam int unsigned SECTOR_BYTES = 64;
  localparam int unsigned SEG_BYTES = 32;
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BLOCK_WORDS = BLOCK_BYTES / WORD_BYTES;
  localparam int unsigned SEG_W = SEG_BYTES * 8;
  localparam int unsigned SEGS_PER_BLOCK = BLOCK_BYTES / SEG_BYTES;
  localparam int unsigned BLOCK_OFF_W = $clog2(BLOCK_BYTES);

  // Address split. The proof size narrows the tag, and the address follows.
  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned ADDR_W = `ZF_SIZE(48, 6 + SET_W + BLOCK_OFF_W);
  localparam int unsigned TAG_W = ADDR_W - BLOCK_OFF_W - SET_W;

  // Tag store. A primary and a chained tag ID have the same width, so the
  // primary ways and the chain slots keep the same count.
  localparam int unsigned WAYS = `ZF_SIZE(16, 4);
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned MAX_NODES_PER_SET = `ZF_SIZE(8, 2);
  localparam int unsigned SLOTS_PER_NODE = 2;
  localparam int unsigned CHAIN_SLOTS = MAX_NODES_PER_SET * SLOTS_PER_NODE;
  localparam int unsigned NUM_NODES = NUM_SETS * MAX_NODES_PER_SET;
  localparam int unsigned NODE_W = SET_W + $clog2(MAX_NODES_PER_SET);
  localparam int unsigned TAG_ID_W = 1 + SET_W + WAY_W;
  localparam int unsigned NUM_TAG_IDS = 2 ** TAG_ID_W;

  // Data array, with segments enough for every primary way raw
  localparam int unsigned DATA_BANKS = 16;
  localparam int unsigned BANK_W = $clog2(DATA_BANKS);
  localparam int unsigned SEGS_PER_SET = WAYS * BLOCK_BYTES / SEG_BYTES;
  localparam int unsigned NUM_SEGS = NUM_SETS * SEGS_PER_SET;
  localparam int unsigned BANK_ROWS = NUM_SEGS / DATA_BANKS;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned SEG_PTR_W = $clog2(NUM_SEGS);
  localparam int unsigned SIZE_W = 3;

  // Queues and tables
  localparam int unsigned MSHRS = `ZF_SIZE(32, 4);
  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam int unsigned MSHR_TARGETS = 4;
  localparam int unsigned WB_DATA_SLOTS = `ZF_SIZE(8, 2);
  localparam int unsigned WB_ADDR_ENTRIES = `ZF_SIZE(32, 4);
  localparam int unsigned REQ_ENTRIES = 64;
  localparam int unsigned REQ_W = $clog2(REQ_ENTRIES);
  localparam int unsigned RECOMP_QUEUE = 16;
  localparam int unsigned RECOMP_JOBS = 8;
  localparam int unsigned POOLS = 4;

  // AXI
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned UP_ID_W = 6;
  localparam int unsigned DOWN_ID_W = 6;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Codec word types
  typedef enum logic [1:0] {
    WORD_ZERO = 2'b00,
    WORD_REPEAT = 2'b01,
    WORD_BACKREF = 2'b10,
    WORD_LITERAL = 2'b11
  } zf_word_type_e;

  localparam int unsigned BACKREF_W = 5;
  localparam int unsigned IMAGE_SEGS = 3;
  localparam int unsigned IMAGE_WORDS = IMAGE_SEGS * SEG_W / WORD_W;
  localparam logic [SIZE_W-1:0] SIZE_RAW = 3'd4;

  // SECDED check width for a data width
  function automatic int unsigned secded_chk_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((2 ** r) < (data_w + r + 1)) r++;
    return r + 1;
  endfunction

  // Derived sizes

  // Block, sector and segment positions
  localparam int unsigned BLOCK_ADDR_W = ADDR_W - BLOCK_OFF_W;
  localparam int unsigned SECTOR_BIT = $clog2(SECTOR_BYTES);
  localparam int unsigned SECTOR_SEGS = SECTOR_BYTES / SEG_BYTES;
  localparam int unsigned SECTOR_SEG_W = $clog2(SECTOR_SEGS);
  localparam int unsigned SEG_IDX_W = $clog2(SEGS_PER_BLOCK);
  localparam int unsigned SEG_COUNT_W = $clog2(SEGS_PER_BLOCK + 1);

  // Set row and chain
  localparam int unsigned PARTIAL_TAG_W = `ZF_SIZE(8, TAG_W / 2);
  localparam int unsigned PARTIAL_FOLDS = (TAG_W + PARTIAL_TAG_W - 1) / PARTIAL_TAG_W;
  localparam int unsigned SLOT_W = $clog2(SLOTS_PER_NODE);
  localparam int unsigned CHAIN_LEN_W = $clog2(MAX_NODES_PER_SET + 1);
  localparam int unsigned VICTIM_PTR_W = $clog2(WAYS + CHAIN_SLOTS);

  // Set RAM and link RAM banks, selected by the low set-index bits
  localparam int unsigned TAG_BANKS = 4;
  localparam int unsigned TAG_BANK_W = $clog2(TAG_BANKS);
  localparam int unsigned SET_ROW_W = SET_W - TAG_BANK_W;
  localparam int unsigned LINK_ROW_W = NODE_W - TAG_BANK_W;

  // SECDED code words
  localparam int unsigned ECC_WORD_W = 64;
  localparam int unsigned ECC_WORDS_PER_SEG = SEG_W / ECC_WORD_W;
  localparam int unsigned DATA_CHK_W = secded_chk_w(ECC_WORD_W);
  localparam int unsigned SEG_PTR_CHK_W = secded_chk_w(SEG_PTR_W);

  // Replacement and recompression
  localparam int unsigned POOL_W = $clog2(POOLS);
  localparam int unsigned POOL_COUNT_W = TAG_ID_W + 1;
  localparam int unsigned PENDING_VICTIMS = 8;
  localparam int unsigned PENDING_W = $clog2(PENDING_VICTIMS);
  localparam int unsigned RECOMP_SLOT_W = $clog2(RECOMP_JOBS);

  // Miss engine tables
  localparam int unsigned TARGET_W = $clog2(MSHR_TARGETS);
  localparam int unsigned WB_SLOT_W = $clog2(WB_DATA_SLOTS);
  localparam int unsigned WB_ENTRY_W = $clog2(WB_ADDR_ENTRIES);
  localparam int unsigned XFER_ID_W = (MSHR_W > WB_ENTRY_W) ? MSHR_W : WB_ENTRY_W;

  // Data-array ports
  localparam int unsigned DATA_PORTS = 4;
  localparam int unsigned DATA_ID_W = 10;

  // Codec job interface
  localparam int unsigned CODEC_BEAT_W = 128;
  localparam int unsigned CODEC_JOB_W = 8;
  localparam int unsigned CODEC_IMAGE_W = IMAGE_SEGS * SEG_W;

  // Control
  localparam int unsigned ERR_KIND_W = 4;
  localparam int unsigned ERR_SOURCE_W = 4;
  localparam int unsigned ERR_DETAIL_W = 16;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNT_STEP_W = 3;
  localparam int unsigned FREE_SEGS_W = $clog2(NUM_SEGS + 1);

  // Scalar types

  typedef logic [ADDR_W-1:0] zf_addr_t;
  typedef logic [BLOCK_ADDR_W-1:0] zf_block_addr_t;
  typedef logic [BLOCK_OFF_W-1:0] zf_offset_t;
  typedef logic [SET_W-1:0] zf_set_t;
  typedef logic [TAG_W-1:0] zf_tag_t;
  typedef logic [WAY_W-1:0] zf_way_t;
  typedef logic [SLOT_W-1:0] zf_slot_t;
  typedef logic [PARTIAL_TAG_W-1:0] zf_partial_tag_t;
  typedef logic [SIZE_W-1:0] zf_size_t;
  typedef logic [SEG_IDX_W-1:0] zf_seg_idx_t;
  typedef logic [SEG_W-1:0] zf_seg_data_t;
  typedef logic [SEG_BYTES-1:0] zf_seg_mask_t;
  typedef logic [ECC_WORDS_PER_SEG-1:0] zf_ecc_flags_t;
  typedef logic [POOL_W-1:0] zf_pool_t;
  typedef logic [REQ_W-1:0] zf_req_idx_t;
  typedef logic [MSHR_W-1:0] zf_mshr_idx_t;
  typedef logic [WB_SLOT_W-1:0] zf_wb_slot_t;
  typedef logic [WB_ENTRY_W-1:0] zf_wb_entry_t;
  typedef logic [PENDING_W-1:0] zf_pending_idx_t;
  typedef logic [RECOMP_SLOT_W-1:0] zf_recomp_slot_t;
  typedef logic [XFER_ID_W-1:0] zf_xfer_id_t;
  typedef logic [DATA_ID_W-1:0] zf_data_id_t;
  typedef logic [CODEC_JOB_W-1:0] zf_codec_job_t;

  // Tag store records

  // Link node index, link bank in the low bits
  typedef struct packed {
    logic [LINK_ROW_W-1:0] row;
    logic [TAG_BANK_W-1:0] bank;
  } zf_node_t;

  // Tag ID forms
  typedef struct packed {
    logic    chained;
    zf_set_t set;
    zf_way_t way;
  } zf_primary_id_t;

  typedef struct packed {
    logic     chained;
    zf_node_t node;
    zf_slot_t slot;
  } zf_chained_id_t;

  typedef union packed {
    zf_primary_id_t primary;
    zf_chained_id_t chained;
  } zf_tag_id_t;

  // Tag entry, held in a set row or a link node, with the tag bits from bit 0
  typedef struct packed {
    logic     incompressible;
    zf_size_t size;
    logic     dirty;
    logic     valid;
    zf_tag_t  tag;
  } zf_tag_entry_t;

  localparam int unsigned TAG_ENTRY_W = $bits(zf_tag_entry_t);
  localparam int unsigned TAG_ENTRY_CHK_W = secded_chk_w(TAG_ENTRY_W);

  // Segment pointer, data bank in the low bits
  typedef struct packed {
    logic [BANK_ROW_W-1:0] row;
    logic [BANK_W-1:0]     bank;
  } zf_seg_ptr_t;

  typedef zf_seg_ptr_t [SEGS_PER_BLOCK-1:0] zf_seg_ptrs_t;

  // Set row contents after decoding. Chained slot 2k+s is slot s of the k-th
  // node counted from the chain head.
  typedef struct packed {
    zf_tag_entry_t [WAYS-1:0]          way;
    zf_node_t                          chain_head;
    zf_node_t                          chain_tail;
    logic [CHAIN_LEN_W-1:0]            chain_len;
    logic [CHAIN_SLOTS-1:0]            chain_valid;
    zf_partial_tag_t [CHAIN_SLOTS-1:0] chain_partial;
    logic [VICTIM_PTR_W-1:0]           victim_ptr;
  } zf_set_row_t;

  // Link node contents after decoding
  typedef struct packed {
    zf_tag_entry_t [SLOTS_PER_NODE-1:0] entry;
    zf_set_t                            set;
    zf_node_t                           next;
  } zf_link_node_t;

  // Requests, responses and errors

  // Maintenance operation, as coded in MAINT_CTRL.OP
  typedef enum logic [1:0] {
    MAINT_NONE = 2'd0,
    MAINT_CLEAN = 2'd1,
    MAINT_INVALIDATE = 2'd2,
    MAINT_CLEAN_INVALIDATE = 2'd3
  } zf_maint_op_e;

  // Request kind. Bit 2 marks maintenance, and bits 1:0 then hold the operation.
  typedef enum logic [2:0] {
    REQ_READ = 3'b000,
    REQ_WRITE = 3'b001,
    REQ_CLEAN = 3'b101,
    REQ_INVALIDATE = 3'b110,
    REQ_CLEAN_INVALIDATE = 3'b111
  } zf_req_kind_e;

  // AXI response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } zf_resp_e;

  // Error-log kinds
  typedef enum logic [ERR_KIND_W-1:0] {
    ERR_NONE = 4'd0,
    ERR_DATA_UNCORRECTABLE = 4'd1,
    ERR_TAG_UNCORRECTABLE = 4'd2,
    ERR_POINTER_UNCORRECTABLE = 4'd3,
    ERR_LINK_UNCORRECTABLE = 4'd4,
    ERR_FILL_DOWNSTREAM = 4'd5,
    ERR_WRITE_BACK_DOWNSTREAM = 4'd6,
    ERR_HEAP_EXHAUSTED = 4'd7,
    ERR_WRITE_BACK_DISCARDED = 4'd8,
    ERR_FREE_LIST_UNCORRECTABLE = 4'd9,
    ERR_REPL_LINK_UNCORRECTABLE = 4'd10,
    ERR_MDCACHE_UNCORRECTABLE = 4'd11,
    // Never logged: a unit whose own report queue was full sets OVERFLOW
    ERR_ENTRY_LOST = 4'd15
  } zf_err_kind_e;

  // Error-log source units, coded as in ERRLOG_INFO.SOURCE
  typedef enum logic [ERR_SOURCE_W-1:0] {
    UNIT_DATA_ARRAY = 4'd0,
    UNIT_UP_PORT = 4'd1,
    UNIT_TAG_PIPE = 4'd2,
    UNIT_ALLOC = 4'd3,
    UNIT_REPL = 4'd4,
    UNIT_RECOMP = 4'd5,
    UNIT_MISS = 4'd6,
    UNIT_MEM_STORE = 4'd7
  } zf_unit_e;

  // Counter indices, in register order from REG_COUNTER_BASE
  typedef enum logic [4:0] {
    CNT_READ_HITS = 5'd0,
    CNT_READ_MISSES = 5'd1,
    CNT_WRITE_HITS = 5'd2,
    CNT_WRITE_MISSES = 5'd3,
    CNT_COMPRESSED_READ_HITS = 5'd4,
    CNT_STORE_BACKS = 5'd5,
    CNT_GROWTH_INSTALLS = 5'd6,
    CNT_RECOMP_STARTED = 5'd7,
    CNT_RECOMP_COMMITTED = 5'd8,
    CNT_RECOMP_ABORTED = 5'd9,
    CNT_RECOMP_SKIPPED = 5'd10,
    CNT_RECOMP_DROPPED = 5'd11,
    CNT_EVICTIONS = 5'd12,
    CNT_WRITE_BACKS = 5'd13,
    CNT_TICK_BACKLOG = 5'd14,
    CNT_POOL0_OCCUPANCY = 5'd15,
    CNT_POOL1_OCCUPANCY = 5'd16,
    CNT_POOL2_OCCUPANCY = 5'd17,
    CNT_POOL3_OCCUPANCY = 5'd18,
    CNT_CORRECTED_ERRORS = 5'd19,
    CNT_UNCORRECTABLE_ERRORS = 5'd20,
    CNT_LEAKED_SEGMENTS = 5'd21,
    CNT_DROPPED_ORPHANS = 5'd22,
    CNT_HEAP_EXHAUSTION = 5'd23,
    CNT_MDCACHE_HITS = 5'd24,
    CNT_MDCACHE_MISSES = 5'd25
  } zf_counter_e;

  localparam int unsigned NUM_COUNTERS = 26;

  // Increment per counter and cycle. The pool occupancy entries stay zero
  // because occupancy is reported as a level in the unit status.
  typedef logic [NUM_COUNTERS-1:0][COUNT_STEP_W-1:0] zf_count_steps_t;

  // Register map

  typedef logic [APB_ADDR_W-1:0] zf_reg_addr_t;

  localparam zf_reg_addr_t REG_ID = 12'h000;
  localparam zf_reg_addr_t REG_CONFIG = 12'h004;
  localparam zf_reg_addr_t REG_CTRL = 12'h008;
  localparam zf_reg_addr_t REG_STATUS = 12'h00C;
  localparam zf_reg_addr_t REG_IRQ_STATUS = 12'h010;
  localparam zf_reg_addr_t REG_IRQ_ENABLE = 12'h014;
  localparam zf_reg_addr_t REG_MAINT_CTRL = 12'h020;
  localparam zf_reg_addr_t REG_MAINT_ADDR_LO = 12'h024;
  localparam zf_reg_addr_t REG_MAINT_ADDR_HI = 12'h028;
  localparam zf_reg_addr_t REG_SMT_BASE_LO = 12'h040;
  localparam zf_reg_addr_t REG_SMT_BASE_HI = 12'h044;
  localparam zf_reg_addr_t REG_SMT_SIZE_LO = 12'h048;
  localparam zf_reg_addr_t REG_SMT_SIZE_HI = 12'h04C;
  localparam zf_reg_addr_t REG_HEAP_BASE_LO = 12'h050;
  localparam zf_reg_addr_t REG_HEAP_BASE_HI = 12'h054;
  localparam zf_reg_addr_t REG_HEAP_LIMIT_LO = 12'h058;
  localparam zf_reg_addr_t REG_HEAP_LIMIT_HI = 12'h05C;
  localparam zf_reg_addr_t REG_STACK_BASE_LO = 12'h060;
  localparam zf_reg_addr_t REG_STACK_BASE_HI = 12'h064;
  localparam zf_reg_addr_t REG_ERRLOG_STATUS = 12'h080;
  localparam zf_reg_addr_t REG_ERRLOG_INFO = 12'h084;
  localparam zf_reg_addr_t REG_ERRLOG_ADDR_LO = 12'h088;
  localparam zf_reg_addr_t REG_ERRLOG_ADDR_HI = 12'h08C;
  localparam zf_reg_addr_t REG_ERRLOG_POP = 12'h090;
  localparam zf_reg_addr_t REG_COUNTER_BASE = 12'h100;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5A46_4C43;

  // Interrupt bits of IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_UNCORRECTABLE = 0;
  localparam int unsigned IRQ_DOWNSTREAM_ERROR = 1;
  localparam int unsigned IRQ_HEAP_EXHAUSTED = 2;
  localparam int unsigned IRQ_MAINT_DONE = 3;
  localparam int unsigned IRQ_ERRLOG_OVERFLOW = 4;
  localparam int unsigned IRQ_BITS = 5;

  // Upstream port and tag pipeline

  // Lookup issued from the request table
  typedef struct packed {
    zf_req_idx_t    req;
    zf_req_kind_e   kind;
    zf_block_addr_t block;
    logic           sector;
  } zf_lookup_t;

  // Write-buffer fetch, one 32-byte beat of the entry's sector
  typedef struct packed {
    zf_req_idx_t             req;
    logic [SECTOR_SEG_W-1:0] beat;
  } zf_wbuf_req_t;

  typedef struct packed {
    zf_req_idx_t             req;
    logic [SECTOR_SEG_W-1:0] beat;
    zf_seg_data_t            data;
    zf_seg_mask_t            strb;
  } zf_wbuf_data_t;

  // Read-buffer write, one 32-byte beat of the entry's sector. A raw hit beat
  // read with an uncorrectable word is marked damaged with its segment pointer,
  // so the upstream port logs it. Decompressed and fill beats are never marked.
  typedef struct packed {
    zf_req_idx_t             req;
    logic [SECTOR_SEG_W-1:0] beat;
    zf_seg_data_t            data;
    logic                    error;
    logic                    damaged;
    zf_seg_ptr_t             ptr;
  } zf_rbuf_beat_t;

  typedef enum logic [1:0] {
    OUTCOME_DONE   = 2'd0,
    OUTCOME_PARKED = 2'd1,
    OUTCOME_RETRY  = 2'd2
  } zf_outcome_e;

  // Retry reason, which is also the bit of its wake-up pulse
  typedef enum logic [1:0] {
    RETRY_NO_MSHR = 2'd0,
    RETRY_TARGETS_FULL = 2'd1,
    RETRY_WRITE_BACK = 2'd2,
    RETRY_REPLAY = 2'd3
  } zf_retry_e;

  localparam int unsigned RETRY_KINDS = 4;

  typedef logic [RETRY_KINDS-1:0] zf_wake_t;

  // End of a lookup's pipeline pass
  typedef struct packed {
    zf_req_idx_t  req;
    zf_outcome_e  outcome;
    zf_retry_e    retry;
    zf_resp_e     resp;
    zf_mshr_idx_t mshr;
  } zf_complete_t;

  // Answer for a request parked in an MSHR
  typedef struct packed {
    zf_req_idx_t req;
    zf_resp_e    resp;
  } zf_target_done_t;

  // Tag pipeline and miss engine

  typedef struct packed {zf_block_addr_t block;} zf_mshr_query_t;

  typedef struct packed {
    logic         hit;
    zf_mshr_idx_t mshr;
    logic         write_back_pending;
  } zf_mshr_match_t;

  typedef enum logic [2:0] {
    OPEN_MISS = 3'd0,
    OPEN_MERGE = 3'd1,
    OPEN_STORE_BACK = 3'd2,
    OPEN_GROWTH = 3'd3,
    OPEN_WRITE_BACK = 3'd4
  } zf_open_e;

  // MSHR open or merge, or a write-back slot for an eviction
  typedef struct packed {
    zf_open_e       kind;
    zf_mshr_idx_t   mshr;
    zf_block_addr_t block;
    zf_req_idx_t    req;
    zf_req_kind_e   req_kind;
    logic           sector;
    zf_tag_id_t     tag_id;
    zf_tag_entry_t  entry;
    zf_seg_ptrs_t   ptrs;
  } zf_mshr_open_t;

  typedef struct packed {
    logic         accepted;
    zf_retry_e    retry;
    zf_mshr_idx_t mshr;
    zf_wb_entry_t wb_entry;
  } zf_mshr_open_resp_t;

  // One segment of a block into an MSHR fill buffer
  typedef struct packed {
    zf_mshr_idx_t mshr;
    zf_seg_idx_t  seg;
    zf_seg_data_t data;
    logic         error;
  } zf_fill_beat_t;

  typedef enum logic [1:0] {
    INSTALL_FILL = 2'd0,
    INSTALL_STORE_BACK = 2'd1,
    INSTALL_GROWTH = 2'd2
  } zf_install_e;

  // Tag install. A store-back or growth installs only if tag_id still holds old_ptrs,
  // damaged pointers aside.
  typedef struct packed {
    zf_mshr_idx_t   mshr;
    zf_install_e    kind;
    zf_block_addr_t block;
    zf_tag_entry_t  entry;
    zf_seg_ptrs_t   ptrs;
    zf_tag_id_t     tag_id;
    zf_seg_ptrs_t   old_ptrs;
  } zf_install_t;

  typedef enum logic [1:0] {
    INSTALL_DONE   = 2'd0,
    INSTALL_REPLAY = 2'd1,
    INSTALL_STALE  = 2'd2
  } zf_install_result_e;

  typedef struct packed {
    zf_mshr_idx_t       mshr;
    zf_install_result_e result;
    zf_tag_id_t         tag_id;
  } zf_install_resp_t;

  // Allocator

  // Segment reservation. The allocator serves an array of clients (miss engine,
  // recompression controller, tag pipeline), and each client has at most one
  // reservation outstanding. A request with hold set waits, in arrival order
  // behind the other waiting holds, until enough segments are free and is then
  // granted. A request with hold clear never waits: the grant follows within a
  // few cycles, with granted 0 when the segments are not there at once.
  typedef struct packed {
    logic [SEG_COUNT_W-1:0] count;
    logic                   hold;
  } zf_reserve_t;

  // Grant, one per reservation. Pointers 0 to count-1 are valid when granted.
  typedef struct packed {
    logic                   granted;
    logic [SEG_COUNT_W-1:0] count;
    zf_seg_ptrs_t           ptrs;
  } zf_grant_t;

  // Segments returned through the release fence
  typedef struct packed {
    logic [SEGS_PER_BLOCK-1:0] mask;
    zf_seg_ptrs_t              ptrs;
  } zf_seg_free_t;

  typedef struct packed {logic [TAG_BANK_W-1:0] bank;} zf_node_req_t;

  typedef struct packed {zf_node_t node;} zf_node_grant_t;

  typedef struct packed {zf_node_t node;} zf_node_free_t;

  // Victim request below the low watermark, urgent while a reservation waits.
  // The request stays valid for the whole search, ready ends it with or
  // without a victim, and a victim comes on the victim channel of zf_repl_if.
  typedef struct packed {logic urgent;} zf_reclaim_t;

  // Replacement and recompression

  typedef enum logic [2:0] {
    REPL_REFERENCE = 3'd0,
    REPL_INSERT = 3'd1,
    REPL_REMOVE = 3'd2,
    REPL_REPLACE = 3'd3,
    REPL_TICK = 3'd4,
    REPL_VICTIM_REFUSED = 3'd5,
    REPL_VICTIM_DROPPED = 3'd6
  } zf_repl_op_e;

  typedef struct packed {
    zf_repl_op_e kind;
    zf_tag_id_t  tag_id;
    zf_tag_t     tag;
    zf_pool_t    pool;
  } zf_repl_op_t;

  // Global victim picked from a pool head
  typedef struct packed {
    zf_tag_id_t      tag_id;
    zf_tag_t         tag;
    zf_pool_t        pool;
    zf_pending_idx_t pending;
  } zf_victim_t;

  // Pending-victim table, visible to the tag pipeline at every cycle
  typedef struct packed {
    logic [PENDING_VICTIMS-1:0]       valid;
    zf_tag_id_t [PENDING_VICTIMS-1:0] tag_id;
  } zf_pending_t;

  // Block that changed pool, with the tag bits the engine stored at its insert
  typedef struct packed {
    zf_tag_id_t tag_id;
    zf_tag_t    tag;
    zf_pool_t   pool;
  } zf_offer_t;

  // Start with the tag bits of the offer, so a reused tag ID is skipped
  typedef struct packed {
    zf_recomp_slot_t slot;
    zf_tag_id_t      tag_id;
    zf_tag_t         tag;
  } zf_recomp_start_t;

  typedef enum logic [1:0] {
    START_ACCEPTED = 2'd0,
    START_SKIPPED  = 2'd1,
    START_DROPPED  = 2'd2
  } zf_start_status_e;

  // Start answer with the block the entry holds, so chained IDs get their set
  typedef struct packed {
    zf_recomp_slot_t  slot;
    zf_start_status_e status;
    zf_block_addr_t   block;
    zf_seg_ptrs_t     ptrs;
  } zf_recomp_started_t;

  // Recompression commit. A cancel closes a job that the controller gave up.
  typedef struct packed {
    zf_recomp_slot_t slot;
    zf_tag_id_t      tag_id;
    zf_tag_t         tag;
    logic            cancel;
    zf_size_t        size;
    zf_seg_ptrs_t    ptrs;
    zf_seg_ptrs_t    old_ptrs;
  } zf_recomp_commit_t;

  typedef enum logic [1:0] {
    COMMIT_DONE = 2'd0,
    COMMIT_ABORTED = 2'd1,
    COMMIT_CANCELLED = 2'd2
  } zf_commit_status_e;

  typedef struct packed {
    zf_recomp_slot_t   slot;
    zf_commit_status_e status;
  } zf_recomp_done_t;

  // Compressor input beat and result
  typedef struct packed {
    logic [CODEC_BEAT_W-1:0] data;
    zf_codec_job_t           job;
  } zf_comp_in_t;

  typedef struct packed {
    zf_size_t                 size;
    logic [CODEC_IMAGE_W-1:0] image;
    zf_codec_job_t            job;
  } zf_comp_out_t;

  // Data array

  typedef enum logic [1:0] {
    PORT_HIT = 2'd0,
    PORT_INSTALL = 2'd1,
    PORT_RECOMP = 2'd2,
    PORT_EVICT = 2'd3
  } zf_data_port_e;

  // Segment command. Poisoned words are written with an uncorrectable code.
  typedef struct packed {
    logic          write;
    zf_seg_ptr_t   ptr;
    zf_seg_mask_t  mask;
    zf_ecc_flags_t poison;
    zf_seg_data_t  data;
    zf_data_id_t   id;
  } zf_data_cmd_t;

  // One response per command, in command order
  typedef struct packed {
    logic          write;
    zf_seg_data_t  data;
    zf_ecc_flags_t corrected;
    zf_ecc_flags_t uncorrectable;
    zf_data_id_t   id;
  } zf_data_rsp_t;

  // Block transfers

  // Transfer request, followed by size data beats for a write
  typedef struct packed {
    logic           write;
    zf_block_addr_t block;
    zf_size_t       size;
    zf_xfer_id_t    id;
  } zf_xfer_req_t;

  typedef struct packed {
    zf_seg_data_t data;
    logic         last;
  } zf_xfer_wdata_t;

  // Read answer of size beats, or one beat of zero data for size 0
  typedef struct packed {
    zf_xfer_id_t  id;
    zf_size_t     size;
    zf_seg_idx_t  seg;
    zf_seg_data_t data;
    logic         last;
    zf_resp_e     resp;
  } zf_xfer_rdata_t;

  typedef struct packed {
    zf_xfer_id_t id;
    zf_resp_e    resp;
  } zf_xfer_wresp_t;

  // Control

  typedef struct packed {
    logic     enable;
    logic     comp_enable;
    zf_addr_t smt_base;
    zf_addr_t smt_size;
    zf_addr_t heap_base;
    zf_addr_t heap_limit;
    zf_addr_t stack_base;
  } zf_cfg_t;

  // Requests from control, with reinit as a one-cycle pulse. Defer holds new
  // recompression starts while port B has fills to write or the slice goes quiet.
  // Quiet holds the refill of the segment reserve once no request has been
  // offered or taken for 32 cycles. Hold answer keeps back an upstream answer
  // that would leave no request outstanding while work is left behind it.
  typedef struct packed {
    logic hold_answer;
    logic quiet;
    logic defer;
    logic pause;
    logic drain;
    logic reinit;
  } zf_ctrl_cmd_t;

  typedef logic [POOLS-1:0][POOL_COUNT_W-1:0] zf_pool_counts_t;

  typedef logic [FREE_SEGS_W-1:0] zf_seg_level_t;

  // Unit levels. A unit drives zero in the fields that are not its own. The
  // units that pause (replacement engine, recompression controller, allocator)
  // raise paused while pause is requested and their work in flight has ended.
  // The store keeps the older SMT clear handshake (init_done low during the
  // clear) and may also raise smt_cleared once the first clear has finished.
  // Work left is raised while a unit still has work that will enable a macro
  // without a further request and could not end within the idle window,
  // apart from the answers themselves and the write-backs already on their
  // way to memory.
  typedef struct packed {
    logic            init_done;
    logic            drained;
    logic            heap_wait;            // memory-side store
    logic            request_seen;         // upstream port
    logic            request_offered;      // upstream port, AR or AW valid
    logic            mshrs_empty;          // miss engine
    logic            fills_unwritten;      // miss engine, port B has fills to write
    logic            reservation_waiting;  // allocator, a hold request waits
    logic            paused;
    logic            work_left;            // miss engine and store, see below
    logic            smt_cleared;          // memory-side store
    zf_seg_level_t   free_segs;            // allocator, on the free lists
    zf_seg_level_t   fenced_segs;          // allocator, in the release fence
    zf_pool_counts_t pool_count;           // replacement engine
  } zf_unit_status_t;

  typedef struct packed {
    zf_err_kind_e            kind;
    zf_unit_e                source;
    logic [ERR_DETAIL_W-1:0] detail;
    zf_addr_t                addr;
  } zf_err_event_t;

  // Maintenance step: one block by address, or one set of a whole-slice walk
  typedef struct packed {
    zf_maint_op_e   op;
    logic           whole;
    zf_set_t        set;
    zf_block_addr_t block;
  } zf_maint_cmd_t;

  typedef struct packed {zf_resp_e resp;} zf_maint_done_t;

  // Helpers

  // Field extractors read only part of their argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic zf_block_addr_t addr_block(zf_addr_t addr);
    return addr[ADDR_W-1:BLOCK_OFF_W];
  endfunction

  function automatic zf_offset_t addr_offset(zf_addr_t addr);
    return addr[BLOCK_OFF_W-1:0];
  endfunction

  function automatic logic addr_sector(zf_addr_t addr);
    return addr[SECTOR_BIT];
  endfunction

  function automatic zf_set_t addr_set(zf_addr_t addr);
    return addr[BLOCK_OFF_W+:SET_W];
  endfunction

  function automatic zf_tag_t addr_tag(zf_addr_t addr);
    return addr[ADDR_W-1-:TAG_W];
  endfunction

  function automatic zf_set_t block_set(zf_block_addr_t block);
    return block[SET_W-1:0];
  endfunction

  function automatic zf_tag_t block_tag(zf_block_addr_t block);
    return block[BLOCK_ADDR_W-1-:TAG_W];
  endfunction

  function automatic zf_block_addr_t block_of(zf_tag_t tag, zf_set_t set);
    return {tag, set};
  endfunction

  function automatic zf_addr_t block_base(zf_block_addr_t block);
    return {block, {BLOCK_OFF_W{1'b0}}};
  endfunction

  // Fold the tag into a partial tag, PARTIAL_TAG_W bits at a time
  function automatic zf_partial_tag_t partial_tag(zf_tag_t tag);
    logic [PARTIAL_FOLDS*PARTIAL_TAG_W-1:0] padded;
    zf_partial_tag_t folded;
    padded = (PARTIAL_FOLDS * PARTIAL_TAG_W)'(tag);
    folded = '0;
    for (int unsigned i = 0; i < PARTIAL_FOLDS; i++) begin
      folded ^= padded[i*PARTIAL_TAG_W+:PARTIAL_TAG_W];
    end
    return folded;
  endfunction

  function automatic zf_tag_id_t tag_id_primary(zf_set_t set, zf_way_t way);
    zf_tag_id_t id;
    id.primary.chained = 1'b0;
    id.primary.set = set;
    id.primary.way = way;
    return id;
  endfunction

  function automatic zf_tag_id_t tag_id_chained(zf_node_t node, zf_slot_t slot);
    zf_tag_id_t id;
    id.chained.chained = 1'b1;
    id.chained.node = node;
    id.chained.slot = slot;
    return id;
  endfunction

  function automatic logic tag_id_is_chained(zf_tag_id_t id);
    return id.primary.chained;
  endfunction

  // Set RAM and link RAM bank of a set
  function automatic logic [TAG_BANK_W-1:0] set_bank(zf_set_t set);
    return set[TAG_BANK_W-1:0];
  endfunction

  function automatic logic [SET_ROW_W-1:0] set_row(zf_set_t set);
    return set[SET_W-1:TAG_BANK_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic zf_reg_addr_t counter_offset(zf_counter_e counter);
    return REG_COUNTER_BASE + zf_reg_addr_t'({counter, 2'b00});
  endfunction

endpackage

`undef ZF_SIZE
/* verilator lint_on UNUSEDPARAM */
