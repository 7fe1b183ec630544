// Tag pipeline definitions

package zf_tag_pipe_pkg;
  import zf_pkg::*;

  // Coded widths
  localparam int unsigned ENTRY_CODE_W = TAG_ENTRY_W + TAG_ENTRY_CHK_W;
  localparam int unsigned POS_W = VICTIM_PTR_W;
  localparam int unsigned POSITIONS = WAYS + CHAIN_SLOTS;

  // Row header: head, length, victim pointer, chain valid bits and partial tags
  typedef struct packed {
    zf_node_t                          head;
    logic [CHAIN_LEN_W-1:0]            len;
    logic [VICTIM_PTR_W-1:0]           victim;
    logic [CHAIN_SLOTS-1:0]            chain_valid;
    zf_partial_tag_t [CHAIN_SLOTS-1:0] partial;
  } zf_tp_header_t;

  localparam int unsigned HEADER_W = $bits(zf_tp_header_t);
  localparam int unsigned HEADER_CODE_W = HEADER_W + secded_chk_w(HEADER_W);

  typedef struct packed {
    zf_tag_entry_t [WAYS-1:0] way;
    zf_tp_header_t            header;
  } zf_tp_row_t;

  localparam int unsigned ROW_CODE_W = WAYS * ENTRY_CODE_W + HEADER_CODE_W;

  // Link node fields under the link code
  typedef struct packed {
    zf_set_t  set;
    zf_node_t next;
  } zf_tp_link_t;

  localparam int unsigned LINK_W = $bits(zf_tp_link_t);
  localparam int unsigned LINK_CODE_W = LINK_W + secded_chk_w(LINK_W);
  localparam int unsigned NODE_CODE_W = SLOTS_PER_NODE * ENTRY_CODE_W + LINK_CODE_W;

  localparam int unsigned PTR_CODE_W = SEG_PTR_W + SEG_PTR_CHK_W;
  localparam int unsigned PTR_WORD_W = SEGS_PER_BLOCK * PTR_CODE_W;

  localparam int unsigned SETS_PER_BANK = NUM_SETS / TAG_BANKS;
  localparam int unsigned NODES_PER_BANK = NUM_NODES / TAG_BANKS;

  // Hit data jobs with data commands outstanding
  localparam int unsigned HIT_SLOTS = 4;
  localparam int unsigned HIT_SLOT_W = $clog2(HIT_SLOTS);

  // Output queues
  localparam int unsigned OUT_DEPTH = 8;

  // Operation kinds
  typedef enum logic [2:0] {
    OPK_LOOKUP  = 3'd0,
    OPK_INSTALL = 3'd1,
    OPK_EVICT   = 3'd2,
    OPK_START   = 3'd3,
    OPK_COMMIT  = 3'd4,
    OPK_DROP    = 3'd5
  } zf_tp_kind_e;

  // Operation record carried down the pipeline
  typedef struct packed {
    zf_tp_kind_e               kind;
    zf_set_t                   set;
    zf_tag_t                   tag;
    // lookup
    zf_req_idx_t               req;
    zf_req_kind_e              req_kind;
    logic                      sector;
    logic                      critical;
    logic                      whole;
    // install
    zf_mshr_idx_t              mshr;
    zf_install_e               install_kind;
    logic                      dirty;
    zf_seg_ptrs_t              ptrs;
    zf_seg_ptrs_t              old_ptrs;
    // commands by tag ID
    zf_tag_id_t                tag_id;
    zf_recomp_slot_t           slot;
    zf_size_t                  size;
    logic                      cancel;
    logic                      data_error;
    // pointers read at issue
    zf_seg_ptrs_t              id_ptrs;
    logic [SEGS_PER_BLOCK-1:0] id_ptr_bad;
    // chained entry read with the node's set, kept for an orphan's release
    zf_tag_entry_t             id_entry;
    logic                      id_entry_ok;
    // The replacement engine has had this lookup's tick on an earlier pass
    logic                      tick_sent;
    // MSHR answer kept by the walker, or due while the walked lookup is in the search stage
    logic                      query_late;
    logic                      query_hit;
    zf_mshr_idx_t              query_mshr;
    logic                      query_wb;
    // walked, or second pass after a park
    logic                      walk_all;
    logic                      walked;
    logic                      second;
    logic                      wb_ok;
    logic [POS_W-1:0]          victim_pos;
    zf_tag_id_t                victim_id;
    zf_seg_ptrs_t              victim_ptrs;
    logic [SEGS_PER_BLOCK-1:0] victim_ptr_bad;
  } zf_tp_op_t;

  // Search-stage results, registered for the write stage
  typedef struct packed {
    logic                   hit_found;
    logic [POS_W-1:0]       hit_pos;
    logic                   hit_busy;
    logic                   id_found;
    logic [POS_W-1:0]       id_pos;
    logic                   orphan;
    logic                   op_busy;
    logic                   op_pending;
    logic                   invalid_found;
    logic [WAY_W-1:0]       invalid_way;
    logic                   empty_found;
    logic [POS_W-1:0]       empty_pos;
    logic                   dirty_found;
    logic [POS_W-1:0]       dirty_pos;
    logic                   dirty_busy;
    logic                   more_partial;
    logic                   victim_found;
    logic                   victim_unknown;
    logic [POS_W-1:0]       victim_pos;
    logic                   second_busy;
    logic                   node_error;
    logic [CHAIN_LEN_W-1:0] cut_len;
    logic [CHAIN_LEN_W-2:0] bad_node;
    logic                   bad_slot;
    logic                   bad_entry;
    logic [WAY_W-1:0]       bad_way;
    logic                   claim;
    logic [POS_W-1:0]       claim_pos;
  } zf_tp_found_t;

  // Walked nodes of one side slot
  typedef struct packed {
    logic [CHAIN_LEN_W-1:0]                           count;
    zf_node_t [MAX_NODES_PER_SET-1:0]                 node;
    zf_link_node_t [MAX_NODES_PER_SET-1:0]            data;
    logic [MAX_NODES_PER_SET-1:0][SLOTS_PER_NODE-1:0] entry_single;
    logic [MAX_NODES_PER_SET-1:0][SLOTS_PER_NODE-1:0] entry_double;
    logic [MAX_NODES_PER_SET-1:0]                     link_single;
    logic [MAX_NODES_PER_SET-1:0]                     link_double;
  } zf_tp_walk_t;

  // Open contexts, answered in order by the miss engine
  typedef enum logic [1:0] {
    CTX_LOOKUP = 2'd0,
    CTX_STORE_BACK = 2'd1,
    CTX_GROWTH = 2'd2,
    CTX_SIDE = 2'd3
  } zf_tp_ctx_e;


  // Hit data job
  typedef enum logic [1:0] {
    JOB_RAW_READ = 2'd0,
    JOB_RAW_WRITE = 2'd1,
    JOB_COMP_READ = 2'd2,
    JOB_GROWTH = 2'd3
  } zf_tp_job_e;

  typedef struct packed {
    zf_tp_job_e            kind;
    zf_req_idx_t           req;
    logic [HIT_SLOT_W-1:0] hit_slot;
    zf_size_t              size;
    logic                  sector;
    logic                  critical;
    zf_seg_ptrs_t          ptrs;
    zf_mshr_idx_t          mshr;
    zf_tag_id_t            tag_id;
    zf_block_addr_t        block;
  } zf_tp_job_t;

  typedef struct packed {
    zf_tp_ctx_e            kind;
    logic                  merge;
    logic                  write;
    logic [TAG_BANK_W-1:0] bank;
    zf_tag_id_t            tag_id;
    zf_tp_job_t            job;
  } zf_tp_ctx_t;

  // Port A response routes
  typedef enum logic [1:0] {
    ROUTE_RBUF   = 2'd0,
    ROUTE_WACK   = 2'd1,
    ROUTE_DECOMP = 2'd2,
    ROUTE_DROP   = 2'd3
  } zf_tp_route_e;

  // Decompressor jobs of the data unit in flight, and the width of their sequence numbers
  localparam int unsigned DECOMP_JOBS = 4;
  localparam int unsigned DECOMP_SEQ_W = $clog2(DECOMP_JOBS);

  typedef struct packed {
    zf_tp_route_e            route;
    zf_req_idx_t             req;
    logic                    beat;
    logic                    last;
    logic [HIT_SLOT_W-1:0]   hit_slot;
    zf_seg_ptr_t             ptr;
    logic [DECOMP_SEQ_W-1:0] seq;
  } zf_tp_track_t;

  // Decompressor tag: request, growth MSHR and where the beats go. A compressed read hit learns
  // at its first beat whether it also feeds a store-back MSHR.
  typedef struct packed {
    zf_req_idx_t  req;
    logic         to_rbuf;
    logic         to_fill;
    logic         answer;
    zf_mshr_idx_t mshr;
  } zf_tp_dtag_t;

  // Miss engine's answer to a store-back open
  typedef struct packed {
    logic         accepted;
    zf_mshr_idx_t mshr;
  } zf_tp_answer_t;

  localparam int unsigned DTAG_W = $bits(zf_tp_dtag_t);

  // Queued error report, logged once for every damaged pointer it holds
  typedef struct packed {
    zf_err_event_t             report;
    logic [SEGS_PER_BLOCK-1:0] bad;
  } zf_tp_err_t;

  // Helpers read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  // Row and node edits of one pass
  typedef struct packed {
    zf_tp_row_t    row;
    logic          node_write;
    zf_node_t      node_index;
    zf_link_node_t node_data;
    logic          node_free;
    zf_node_t      node_free_index;
  } zf_tp_edit_t;

  // Recompression jobs in flight on a tag ID
  function automatic logic [RECOMP_JOBS-1:0] recomp_match(
      logic [RECOMP_JOBS-1:0] active, zf_tag_id_t [RECOMP_JOBS-1:0] ids, zf_tag_id_t id);
    for (int index = 0; index < RECOMP_JOBS; index++) begin
      recomp_match[index] = active[index] && ids[index] == id;
    end
  endfunction

  // Write one entry at a position into the row or its node
  function automatic zf_tp_edit_t put_entry(zf_tp_edit_t e_in, zf_tp_walk_t walk, zf_set_t set,
                                            logic [POS_W-1:0] pos, zf_tag_entry_t entry);
    zf_tp_edit_t e;
    logic [WAY_W-1:0] chain_pos;
    e = e_in;
    chain_pos = WAY_W'(pos - POS_W'(WAYS));
    if (pos < POS_W'(WAYS)) begin
      e.row.way[pos[WAY_W-1:0]] = entry;
    end else begin
      e.row.header.chain_valid[chain_pos[WAY_W-1:0]] = entry.valid;
      e.row.header.partial[chain_pos[WAY_W-1:0]] = entry.valid ? partial_tag(entry.tag) : '0;
      e.node_write = 1'b1;
      e.node_index = walk.node[chain_pos[WAY_W-1:1]];
      e.node_data = walk.data[chain_pos[WAY_W-1:1]];
      e.node_data.set = set;
      e.node_data.entry[chain_pos[0]] = entry;
    end
    return e;
  endfunction

  // Invalidate a position and unlink its node when both slots are empty
  function automatic zf_tp_edit_t remove_entry(zf_tp_edit_t e_in, zf_tp_walk_t walk, zf_set_t set,
                                               logic [POS_W-1:0] pos);
    zf_tp_edit_t e;
    logic [CHAIN_LEN_W-2:0] k;
    e = put_entry(e_in, walk, set, pos, '0);
    k = (CHAIN_LEN_W - 1)'((pos - POS_W'(WAYS)) >> 1);
    if (pos >= POS_W'(WAYS) && !e.row.header.chain_valid[{k, 1'b0}] &&
        !e.row.header.chain_valid[{k, 1'b1}]) begin
      e.node_free = 1'b1;
      e.node_free_index = walk.node[k];
      e.node_write = 1'b0;
      if (k == '0) begin
        e.row.header.head = walk.data[k].next;
      end else begin
        e.node_write = 1'b1;
        e.node_index = walk.node[k-1'b1];
        e.node_data = walk.data[k-1'b1];
        e.node_data.set = set;
        e.node_data.next = walk.data[k].next;
      end
      for (int unsigned p = 0; p < CHAIN_SLOTS; p++) begin
        if (p >= 2 * 32'(k)) begin
          e.row.header.chain_valid[p] = (p + 2 < CHAIN_SLOTS) ? e.row.header.chain_valid[p+2] : 1'b0;
          e.row.header.partial[p] = (p + 2 < CHAIN_SLOTS) ? e.row.header.partial[p+2] : '0;
        end
      end
      e.row.header.len = e.row.header.len - 1'b1;
    end
    return e;
  endfunction

  function automatic logic [SEG_COUNT_W-1:0] used_ptrs(zf_size_t size);
    return (size > SIZE_RAW) ? SEG_COUNT_W'(SEGS_PER_BLOCK) : SEG_COUNT_W'(size);
  endfunction

  function automatic logic [SEGS_PER_BLOCK-1:0] ptr_mask(zf_size_t size);
    logic [SEGS_PER_BLOCK-1:0] mask;
    for (int unsigned i = 0; i < SEGS_PER_BLOCK; i++) mask[i] = zf_size_t'(i) < size;
    return mask;
  endfunction

  // Chained slots of the nodes on a chain of the given length
  function automatic logic [CHAIN_SLOTS-1:0] chain_slot_mask(logic [CHAIN_LEN_W-1:0] len);
    logic [CHAIN_SLOTS-1:0] mask;
    for (int unsigned p = 0; p < CHAIN_SLOTS; p++) mask[p] = p < 2 * 32'(len);
    return mask;
  endfunction

  function automatic logic [TAG_BANK_W-1:0] node_bank(zf_node_t node);
    return node.bank;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
