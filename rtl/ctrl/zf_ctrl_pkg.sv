// Control unit definitions

package zf_ctrl_pkg;
  import zf_pkg::*;

  // Units with a control interface, in port order
  localparam int unsigned UNITS = 8;
  localparam int unsigned UNIT_W = $clog2(UNITS);
  localparam int unsigned CU_UP_PORT = 0;
  localparam int unsigned CU_TAG_PIPE = 1;
  localparam int unsigned CU_ALLOC = 2;
  localparam int unsigned CU_REPL = 3;
  localparam int unsigned CU_RECOMP = 4;
  localparam int unsigned CU_MISS = 5;
  localparam int unsigned CU_STORE = 6;
  localparam int unsigned CU_DATA = 7;

  // APB word decode
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned REG_WORD_W = APB_ADDR_W - 2;
  localparam int unsigned REG_SUB_W = 5;

  // Layout registers, indexed from SMT_BASE_LO in words
  localparam int unsigned LAYOUT_REGS = 10;
  localparam int unsigned LAYOUT_SMT_BASE = 0;
  localparam int unsigned LAYOUT_SMT_SIZE = 2;
  localparam int unsigned LAYOUT_HEAP_BASE = 4;
  localparam int unsigned LAYOUT_HEAP_LIMIT = 6;
  localparam int unsigned LAYOUT_STACK_BASE = 8;

  // Layout fields: 4 KiB granules, and 64 KiB for SMT_SIZE
  localparam int unsigned PAGE_BIT = 12;
  localparam int unsigned SMT_SIZE_BIT = 16;
  localparam int unsigned HI_BIT = 32;
  localparam int unsigned HI_W = ADDR_W - HI_BIT;
  localparam int unsigned PAGE_W = ADDR_W - PAGE_BIT;
  localparam int unsigned PAGE_LO_W = HI_BIT - PAGE_BIT;
  localparam int unsigned SMT_SIZE_W = ADDR_W - SMT_SIZE_BIT;
  localparam int unsigned SMT_SIZE_LO_W = HI_BIT - SMT_SIZE_BIT;

  // Register fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_COMP_ENABLE = 1;
  localparam int unsigned CTRL_COUNTER_CLEAR = 8;
  localparam int unsigned MAINT_WHOLE = 4;
  localparam int unsigned MAINT_START = 31;
  localparam int unsigned ERRLOG_OVERFLOW_BIT = 8;
  localparam int unsigned ERRLOG_POP_BIT = 0;

  // CONFIG fields
  localparam int unsigned CONFIG_SETS_BIT = 4;
  localparam int unsigned CONFIG_MSHRS_BIT = 8;
  localparam int unsigned CONFIG_REQ_BIT = 16;
  localparam int unsigned SETS_LOG2_BIAS = 6;

  // Error log
  localparam int unsigned ERRLOG_DEPTH = 8;
  localparam int unsigned ERRLOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);

  // Counters
  localparam int unsigned STEP_SUM_W = COUNT_STEP_W + UNIT_W;
  localparam int unsigned FIRST_POOL_COUNTER = 15;

  // Sequencing
  localparam int unsigned QUIET_CYCLES = 16;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned UNOFFERED_CYCLES = 32;
  localparam int unsigned UNOFFERED_W = $clog2(UNOFFERED_CYCLES + 1);
  localparam int unsigned SMT_CLEAR_DELAY = 256;
  localparam int unsigned AGE_W = $clog2(SMT_CLEAR_DELAY + 1);
  localparam int unsigned DRAIN_HOLD = 8;
  localparam int unsigned REINIT_GUARD = 4;
  localparam int unsigned HOLD_W = $clog2(DRAIN_HOLD + 1);

  // Register selected by an APB address
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CONFIG,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_MAINT_CTRL,
    SEL_MAINT_ADDR_LO,
    SEL_MAINT_ADDR_HI,
    SEL_LAYOUT,
    SEL_ERRLOG_STATUS,
    SEL_ERRLOG_INFO,
    SEL_ERRLOG_ADDR_LO,
    SEL_ERRLOG_ADDR_HI,
    SEL_ERRLOG_POP,
    SEL_COUNTER
  } zf_reg_sel_e;

  // Decoded APB transfer, held from the decode cycle to completion
  typedef struct packed {
    zf_reg_sel_e           sel;
    logic [REG_SUB_W-1:0]  sub;
    logic                  read_only;
    logic                  write;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_STRB_W-1:0] strb;
  } zf_reg_req_t;

  // Error log entry in register order
  typedef struct packed {
    logic [ERR_DETAIL_W-1:0] detail;
    logic [ERR_SOURCE_W-1:0] source;
    logic [ERR_KIND_W-1:0]   kind;
    zf_addr_t                addr;
  } zf_errlog_entry_t;

  // Write the bytes whose strobe is set
  function automatic logic [APB_DATA_W-1:0] byte_merge(logic [APB_DATA_W-1:0] old_value,
                                                       logic [APB_DATA_W-1:0] new_value,
                                                       logic [APB_STRB_W-1:0] strb);
    logic [APB_DATA_W-1:0] merged;
    for (int unsigned i = 0; i < APB_STRB_W; i++) begin
      merged[8*i+:8] = strb[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    end
    return merged;
  endfunction

endpackage
