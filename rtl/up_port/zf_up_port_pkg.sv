// Upstream port definitions

package zf_up_port_pkg;
  import zf_pkg::*;

  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BUF_ADDR_W = REQ_W + SECTOR_SEG_W;
  localparam int unsigned WBUF_W = SEG_W + SEG_BYTES;
  localparam int unsigned UP_IDS = 2 ** UP_ID_W;

  // Cycles an AR and AW pair waits for a second free entry
  localparam int unsigned PAIR_WAIT = 16;
  localparam int unsigned PAIR_WAIT_W = $clog2(PAIR_WAIT + 1);

  // Ways in which the two free-entry picks of a cycle can be taken: none, A, B, both
  localparam int unsigned TAKE_W = 2;
  localparam int unsigned TAKE_CASES = 2 ** TAKE_W;

  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [2:0] SIZE_32_BYTES = 3'd5;

  // Entry progress through the tag pipeline
  typedef enum logic [1:0] {
    ST_WAIT   = 2'd0,
    ST_PIPE   = 2'd1,
    ST_PARKED = 2'd2,
    ST_DONE   = 2'd3
  } zf_up_stage_e;

  // New request-table entry
  typedef struct packed {
    zf_req_kind_e         kind;
    zf_block_addr_t       block;
    logic                 sector;
    logic                 critical;
    logic [UP_ID_W-1:0]   id;
    logic [AXI_LEN_W-1:0] len;
    logic                 unsupported;
    logic                 whole;
  } zf_up_insert_t;

  // W beats still owed by an accepted write
  typedef struct packed {
    zf_req_idx_t          entry;
    logic                 unsupported;
    logic [AXI_LEN_W-1:0] len;
    logic                 critical;
  } zf_up_wjob_t;

  // Only the maintenance bit of the kind is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_maint(zf_req_kind_e kind);
    return kind[2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
