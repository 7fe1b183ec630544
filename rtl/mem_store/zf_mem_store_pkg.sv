// Memory-side store definitions

package zf_mem_store_pkg;
  import zf_pkg::*;

  // SMT lines and entries
  localparam int unsigned SMT_ENTRY_W = 64;
  localparam int unsigned ENTRIES_PER_LINE = SEG_W / SMT_ENTRY_W;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES_PER_LINE);
  localparam int unsigned LINE_NUM_W = BLOCK_ADDR_W - ENTRY_IDX_W;
  localparam int unsigned RUN_W = 40;
  localparam int unsigned CAP_W = 3;
  localparam logic [CAP_W-1:0] CAP_GROWTH = 3'd4;

  // Metadata cache geometry
  localparam int unsigned MD_SETS = 32;
  localparam int unsigned MD_WAYS = 4;
  localparam int unsigned MD_SET_W = $clog2(MD_SETS);
  localparam int unsigned MD_WAY_W = $clog2(MD_WAYS);
  localparam int unsigned MD_TAG_W = LINE_NUM_W - MD_SET_W;
  localparam int unsigned MD_LINES = MD_SETS * MD_WAYS;
  localparam int unsigned MD_LINE_ADDR_W = MD_SET_W + MD_WAY_W;
  localparam int unsigned MD_ENTRY_CHK_W = secded_chk_w(SMT_ENTRY_W);
  localparam int unsigned MD_ENTRY_CODE_W = SMT_ENTRY_W + MD_ENTRY_CHK_W;

  // Line misses in flight, at most one per metadata set, and SMT line writes
  // waiting for their response
  localparam int unsigned MD_MISSES = 16;
  localparam int unsigned MISS_W = $clog2(MD_MISSES);
  localparam int unsigned LINE_WRITES = 16;

  // Stream prefetch: lines fetched ahead of the newest line of a stream,
  // the largest step and the span behind it that still count as the stream,
  // and miss entries left to demand misses
  localparam int unsigned PREFETCH_DISTANCE = 6;
  localparam int unsigned PREFETCH_STEP = 8;
  localparam int unsigned PREFETCH_SPAN = 48;
  localparam int unsigned PREFETCH_SPARE = 2;

  // Free-run stacks, capacities 1 to 3
  localparam int unsigned STACKS = 3;
  localparam int unsigned STACK_CACHE = 8;
  localparam int unsigned STACK_COUNT_W = $clog2(STACK_CACHE + 1);
  localparam int unsigned STACK_BEAT_ENTRIES = 4;
  localparam int unsigned STACK_REFILL_BELOW = 2;
  localparam int unsigned STACK_DEPTH_W = 40;
  localparam int unsigned STACK_SPILLS = 4;
  localparam int unsigned SPILL_W = $clog2(STACK_SPILLS);

  // Heap pages of 4 KiB, counted in segments
  localparam int unsigned PAGE_SEGS = 128;
  localparam int unsigned PAGE_SEG_W = $clog2(PAGE_SEGS);

  // Data transfers tracked for address order: 32 fills and 8 write-backs
  localparam int unsigned TRACK_SLOTS = MSHRS + WB_DATA_SLOTS;
  localparam int unsigned TRACK_W = $clog2(TRACK_SLOTS);
  localparam int unsigned WRITE_IDS = 32;
  localparam int unsigned WRITE_ID_W = $clog2(WRITE_IDS);

  // Operation queue, write data slots and the allocation queue. The store
  // keeps twice the miss engine's write data slots, because a write-back
  // holds its slot through a line miss.
  localparam int unsigned OP_SLOTS = 32;
  localparam int unsigned OP_W = $clog2(OP_SLOTS);
  localparam int unsigned DATA_SLOTS = 2 * WB_DATA_SLOTS;
  localparam int unsigned DATA_SLOT_W = $clog2(DATA_SLOTS);
  localparam int unsigned HEAP_QUEUE = DATA_SLOTS;
  localparam int unsigned HEAP_QUEUE_W = $clog2(HEAP_QUEUE);
  localparam int unsigned LINE_QUEUE = 4;
  localparam int unsigned ANSWER_QUEUE = 4;

  // Downstream IDs: bit 5 set for metadata, then the traffic kind. A stack
  // refill reads with ID_STACK, and each spill in flight writes with its own
  // ID from ID_STACK up. SMT line writes reuse the clear IDs, which are free
  // once the clear has its last response and before any request is taken.
  localparam logic [DOWN_ID_W-1:0] ID_STACK = 6'b10_0000;
  localparam logic [DOWN_ID_W-1:0] ID_LINE_READ = 6'b11_0000;
  localparam logic [DOWN_ID_W-1:0] ID_CLEAR_BASE = 6'b11_0000;
  localparam logic [DOWN_ID_W-1:0] ID_LINE_WRITE = ID_CLEAR_BASE;
  localparam int unsigned CLEAR_IDS = 16;
  localparam int unsigned CLEAR_ID_W = $clog2(CLEAR_IDS);

  // AXI attributes
  localparam logic [2:0] AXI_SIZE_32 = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'h3;

  typedef logic [LINE_NUM_W-1:0] zf_line_num_t;
  typedef logic [RUN_W-1:0] zf_run_t;
  typedef logic [CAP_W-1:0] zf_cap_t;
  typedef logic [MD_SET_W-1:0] zf_md_set_t;
  typedef logic [MD_WAY_W-1:0] zf_md_way_t;
  typedef logic [MD_TAG_W-1:0] zf_md_tag_t;

  // SMT entry as stored in DRAM
  typedef struct packed {
    logic [15:0] reserved_high;
    zf_run_t     base;
    logic [1:0]  reserved_low;
    zf_cap_t     capacity;
    zf_size_t    size;
  } zf_smt_entry_t;

  typedef zf_smt_entry_t [ENTRIES_PER_LINE-1:0] zf_smt_line_t;

  // Place of a line in the metadata cache
  typedef struct packed {
    zf_md_set_t set;
    zf_md_way_t way;
  } zf_md_loc_t;

  // Downstream burst; tracked bursts are block reads and writes
  typedef struct packed {
    logic [DOWN_ID_W-1:0] id;
    zf_addr_t             addr;
    logic [SEG_IDX_W-1:0] len;
    logic                 track;
  } zf_down_cmd_t;

  // One-beat metadata burst
  function automatic zf_down_cmd_t meta_cmd(logic [DOWN_ID_W-1:0] id, zf_addr_t addr);
    return '{id: id, addr: addr, len: '0, track: 1'b0};
  endfunction

  // Metadata-cache tags; valid and dirty bits are flops
  localparam int unsigned MD_TAG_CODE_W = MD_TAG_W + secded_chk_w(MD_TAG_W);

  typedef zf_md_tag_t [MD_WAYS-1:0] zf_md_row_t;

  typedef logic [DATA_SLOT_W-1:0] zf_data_slot_t;
  typedef logic [MISS_W-1:0] zf_miss_idx_t;

  // Progress of an op through the lookup
  typedef enum logic [2:0] {
    OP_WAIT,
    OP_LOOK,
    OP_PARK,
    OP_PAST,
    OP_DONE
  } zf_op_state_e;

  // Op in the pipeline: an operation queue position, the allocation queue
  // head passing again, or a prefetch lookup without an op
  typedef struct packed {
    logic          prefetch;
    logic          replay;
    logic [OP_W:0] pos;
  } zf_op_ref_t;

  // Write-back entering the allocation queue. A replayed head that finds
  // its run too small takes the same capacity and old-run fields again.
  typedef struct packed {
    zf_xfer_req_t  req;
    zf_data_slot_t slot;
    logic          need_run;
    zf_cap_t       cap;
    zf_cap_t       old_cap;
    zf_run_t       old_base;
  } zf_heap_push_t;

  // Allocation queue head passing through the pipeline again
  typedef struct packed {
    zf_xfer_req_t  req;
    zf_data_slot_t slot;
    logic          have_run;
    zf_run_t       run;
    zf_cap_t       cap;
  } zf_heap_head_t;

  // Local answers on the block-transfer interface
  typedef enum logic [1:0] {
    ANSWER_ZERO,
    ANSWER_ERROR,
    ANSWER_FORWARD,
    ANSWER_WRITE
  } zf_answer_e;

  typedef struct packed {
    zf_answer_e    kind;
    zf_xfer_id_t   id;
    zf_resp_e      resp;
    zf_size_t      size;
    zf_data_slot_t slot;
  } zf_answer_t;

  // Metadata responses: SMT line and stack beats, clear and line writes
  typedef struct packed {
    logic                 r_valid;
    logic [DOWN_ID_W-1:0] r_id;
    zf_seg_data_t         r_data;
    logic                 r_error;
    logic                 r_decerr;
    logic                 b_valid;
    logic [DOWN_ID_W-1:0] b_id;
    logic                 b_error;
    logic                 b_decerr;
  } zf_meta_rsp_t;

  // Traffic classes of a failed downstream transfer
  localparam logic [1:0] TRAFFIC_BLOCK = 2'd0;
  localparam logic [1:0] TRAFFIC_LINE = 2'd1;
  localparam logic [1:0] TRAFFIC_STACK = 2'd2;
  localparam logic [1:0] TRAFFIC_CLEAR = 2'd3;

  // Log detail of a failed transfer: the response, SLVERR or DECERR, and the class
  function automatic logic [ERR_DETAIL_W-1:0] down_detail(logic decerr, logic [1:0] traffic);
    return ERR_DETAIL_W'({traffic, 1'b1, decerr});
  endfunction

  // Error log event of the pipeline
  typedef struct packed {
    logic                    valid;
    zf_err_kind_e            kind;
    zf_addr_t                addr;
    logic [ERR_DETAIL_W-1:0] detail;
  } zf_store_event_t;

  // Metadata cache counter steps
  typedef struct packed {
    logic hit;
    logic miss;
    logic corrected;
    logic [2:0] uncorrectable;
  } zf_md_count_t;

  // Damaged entries of a dropped line are marked invalid before it is written
  // back, and the others keep their values
  localparam int unsigned POISON_BIT = SMT_ENTRY_W - 1;

  function automatic zf_smt_line_t poisoned(zf_smt_line_t line,
                                            logic [ENTRIES_PER_LINE-1:0] damaged);
    zf_smt_line_t marked;
    marked = line;
    for (int unsigned entry = 0; entry < ENTRIES_PER_LINE; entry++) begin
      if (damaged[entry]) marked[entry][POISON_BIT] = 1'b1;
    end
    return marked;
  endfunction

  // An entry a fill refuses: reserved bits, size or capacity above 4, size
  // above capacity, or a run base without a run
  function automatic logic smt_invalid(zf_smt_entry_t entry);
    return entry.reserved_high != '0 || entry.reserved_low != '0 || entry.size > SIZE_RAW
        || entry.capacity > CAP_GROWTH || CAP_W'(entry.size) > entry.capacity
        || (entry.capacity == '0 && entry.base != '0);
  endfunction

endpackage
