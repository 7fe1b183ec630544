// Control, maintenance and layout registers

module zf_ctrl_regs
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  zf_reg_sel_e                     sel,
    input  logic           [ REG_SUB_W-1:0] sub,
    input  logic           [APB_DATA_W-1:0] wdata,
    input  logic           [APB_STRB_W-1:0] strb,
    input  logic                            commit,
    input  logic                            refused,
    input  logic                            init_done,
    input  logic                            ready,
    input  logic                            maint_busy,
    input  logic                            heap_wait,
    input  logic                            background_paused,
    input  logic           [  IRQ_BITS-1:0] irq_status,
    output logic           [APB_DATA_W-1:0] rdata,
    output logic                            refuse,
    output logic                            enable,
    output logic                            enable_next,
    output logic                            comp_enable,
    output logic           [  IRQ_BITS-1:0] irq_enable,
    output logic           [  IRQ_BITS-1:0] irq_clear,
    output logic                            counter_clear,
    output logic                            errlog_pop,
    output zf_maint_op_e                    maint_op,
    output zf_block_addr_t                  maint_block,
    output logic                            maint_start,
    output logic                            maint_start_whole,
    output zf_addr_t                        smt_base,
    output zf_addr_t                        smt_size,
    output zf_addr_t                        heap_base,
    output zf_addr_t                        heap_limit,
    output zf_addr_t                        stack_base
);

  localparam int unsigned MAINT_LO_BIT = BLOCK_OFF_W;
  localparam int unsigned MAINT_LO_W = HI_BIT - BLOCK_OFF_W;
  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = APB_DATA_W'(
      (32'(REQ_ENTRIES / 4) << CONFIG_REQ_BIT)
      | (32'(MSHRS) << CONFIG_MSHRS_BIT)
      | (32'(SET_W - SETS_LOG2_BIAS) << CONFIG_SETS_BIT)
      | 32'(VARIANT));

  logic                            enable_q;
  logic                            comp_enable_q;
  logic           [  IRQ_BITS-1:0] irq_enable_q;
  zf_maint_op_e                    maint_op_q;
  logic                            maint_whole_q;
  zf_block_addr_t                  maint_block_q;
  logic           [APB_DATA_W-1:0] ctrl_value;
  logic           [APB_DATA_W-1:0] maint_value;
  logic           [APB_DATA_W-1:0] maint_lo_value;
  logic           [APB_DATA_W-1:0] maint_hi_value;
  logic           [APB_DATA_W-1:0] layout_value;
  logic           [APB_DATA_W-1:0] merged;
  logic                            write_ctrl;
  logic                            write_maint;
  logic                            start_bit;
  zf_maint_op_e                    start_op;
  logic                            layout_refuse;

  // Current values of the written registers
  assign ctrl_value = APB_DATA_W'({comp_enable_q, enable_q});
  always_comb begin
    maint_value = '0;
    maint_value[1:0] = maint_op_q;
    maint_value[MAINT_WHOLE] = maint_whole_q;
    maint_value[MAINT_START] = maint_busy;
  end

  assign maint_lo_value = {maint_block_q[MAINT_LO_W-1:0], MAINT_LO_BIT'(0)};
  assign maint_hi_value = APB_DATA_W'(maint_block_q[BLOCK_ADDR_W-1:MAINT_LO_W]);

  // Read data
  always_comb begin
    unique case (sel)
      SEL_ID: rdata = ID_VALUE;
      SEL_CONFIG: rdata = CONFIG_VALUE;
      SEL_CTRL: rdata = ctrl_value;
      SEL_STATUS: rdata = APB_DATA_W'({background_paused, heap_wait, maint_busy, ready, init_done});
      SEL_IRQ_STATUS: rdata = APB_DATA_W'(irq_status);
      SEL_IRQ_ENABLE: rdata = APB_DATA_W'(irq_enable_q);
      SEL_MAINT_CTRL: rdata = maint_value;
      SEL_MAINT_ADDR_LO: rdata = maint_lo_value;
      SEL_MAINT_ADDR_HI: rdata = maint_hi_value;
      SEL_LAYOUT: rdata = layout_value;
      default: rdata = '0;
    endcase
  end

  // Refusals in the present state
  assign start_bit = strb[MAINT_START/8] && wdata[MAINT_START];
  assign start_op  = zf_maint_op_e'(strb[0] ? wdata[1:0] : maint_op_q);

  always_comb begin
    unique case (sel)
      SEL_MAINT_CTRL: refuse = maint_busy || (start_bit && (start_op == MAINT_NONE || !init_done));
      SEL_MAINT_ADDR_LO, SEL_MAINT_ADDR_HI: refuse = maint_busy;
      SEL_LAYOUT: refuse = layout_refuse;
      default: refuse = 1'b0;
    endcase
  end

  // Control and maintenance writes
  assign merged = byte_merge(rdata, wdata, strb);
  assign write_ctrl = commit && sel == SEL_CTRL;
  assign write_maint = commit && sel == SEL_MAINT_CTRL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      comp_enable_q <= 1'b1;
      irq_enable_q <= '0;
      maint_op_q <= MAINT_NONE;
      maint_whole_q <= 1'b0;
      maint_block_q <= '0;
    end else begin
      if (write_ctrl) begin
        enable_q <= merged[CTRL_ENABLE];
        comp_enable_q <= merged[CTRL_COMP_ENABLE];
      end
      if (commit && sel == SEL_IRQ_ENABLE) irq_enable_q <= merged[IRQ_BITS-1:0];
      if (write_maint) begin
        maint_op_q <= zf_maint_op_e'(merged[1:0]);
        maint_whole_q <= merged[MAINT_WHOLE];
      end
      if (commit && sel == SEL_MAINT_ADDR_LO) begin
        maint_block_q[MAINT_LO_W-1:0] <= merged[HI_BIT-1:MAINT_LO_BIT];
      end
      if (commit && sel == SEL_MAINT_ADDR_HI) begin
        maint_block_q[BLOCK_ADDR_W-1:MAINT_LO_W] <= merged[HI_W-1:0];
      end
    end
  end

  // Trigger and clear bits
  assign enable_next = write_ctrl ? merged[CTRL_ENABLE] : enable_q;
  assign counter_clear = write_ctrl && strb[CTRL_COUNTER_CLEAR/8] && wdata[CTRL_COUNTER_CLEAR];
  assign irq_clear = (commit && sel == SEL_IRQ_STATUS && strb[0]) ? wdata[IRQ_BITS-1:0] : '0;
  assign errlog_pop = commit && sel == SEL_ERRLOG_POP && strb[0] && wdata[ERRLOG_POP_BIT];
  assign maint_start = write_maint && start_bit;
  assign maint_start_whole = merged[MAINT_WHOLE];

  assign enable = enable_q;
  assign comp_enable = comp_enable_q;
  assign irq_enable = irq_enable_q;
  assign maint_op = maint_op_q;
  assign maint_block = maint_block_q;

  // Layout registers, variant U only
  if (VARIANT == VARIANT_U) begin : g_layout
    logic [    PAGE_W-1:0] smt_base_q;
    logic [SMT_SIZE_W-1:0] smt_size_q;
    logic [    PAGE_W-1:0] heap_base_q;
    logic [    PAGE_W-1:0] heap_limit_q;
    logic [    PAGE_W-1:0] stack_base_q;
    logic [ PAGE_LO_W-1:0] held_lo_q;
    logic [    PAGE_W-1:0] limit_next;
    logic                  write_layout;
    logic                  limit_lo;
    logic                  limit_hi;

    assign limit_lo = sub == REG_SUB_W'(LAYOUT_HEAP_LIMIT);
    assign limit_hi = sub == REG_SUB_W'(LAYOUT_HEAP_LIMIT + 1);
    assign write_layout = commit && sel == SEL_LAYOUT;

    // Read the pair halves in place
    always_comb begin
      unique case (sub)
        REG_SUB_W'(LAYOUT_SMT_BASE): layout_value = {smt_base_q[PAGE_LO_W-1:0], PAGE_BIT'(0)};
        REG_SUB_W'(LAYOUT_SMT_BASE + 1): layout_value = APB_DATA_W'(smt_base_q[PAGE_W-1:PAGE_LO_W]);
        REG_SUB_W'(LAYOUT_SMT_SIZE):
        layout_value = {smt_size_q[SMT_SIZE_LO_W-1:0], SMT_SIZE_BIT'(0)};
        REG_SUB_W'(LAYOUT_SMT_SIZE + 1):
        layout_value = APB_DATA_W'(smt_size_q[SMT_SIZE_W-1:SMT_SIZE_LO_W]);
        REG_SUB_W'(LAYOUT_HEAP_BASE): layout_value = {heap_base_q[PAGE_LO_W-1:0], PAGE_BIT'(0)};
        REG_SUB_W'(LAYOUT_HEAP_BASE + 1):
        layout_value = APB_DATA_W'(heap_base_q[PAGE_W-1:PAGE_LO_W]);
        REG_SUB_W'(LAYOUT_HEAP_LIMIT): layout_value = {heap_limit_q[PAGE_LO_W-1:0], PAGE_BIT'(0)};
        REG_SUB_W'(LAYOUT_HEAP_LIMIT + 1):
        layout_value = APB_DATA_W'(heap_limit_q[PAGE_W-1:PAGE_LO_W]);
        REG_SUB_W'(LAYOUT_STACK_BASE): layout_value = {stack_base_q[PAGE_LO_W-1:0], PAGE_BIT'(0)};
        REG_SUB_W'(LAYOUT_STACK_BASE + 1):
        layout_value = APB_DATA_W'(stack_base_q[PAGE_W-1:PAGE_LO_W]);
        default: layout_value = '0;
      endcase
    end

    // Pair the limit halves: the low half waits for the high half
    assign limit_next = {merged[HI_W-1:0], held_lo_q};

    // Refuse layout writes while enabled, except raising the limit
    always_comb begin
      if (!enable_q || limit_lo) layout_refuse = 1'b0;
      else if (limit_hi) layout_refuse = limit_next < heap_limit_q;
      else layout_refuse = 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        smt_base_q <= '0;
        smt_size_q <= '0;
        heap_base_q <= '0;
        heap_limit_q <= '0;
        stack_base_q <= '0;
        held_lo_q <= '0;
      end else if (write_layout) begin
        unique case (sub)
          REG_SUB_W'(LAYOUT_SMT_BASE): smt_base_q[PAGE_LO_W-1:0] <= merged[HI_BIT-1:PAGE_BIT];
          REG_SUB_W'(LAYOUT_SMT_BASE + 1): smt_base_q[PAGE_W-1:PAGE_LO_W] <= merged[HI_W-1:0];
          REG_SUB_W'(LAYOUT_SMT_SIZE):
          smt_size_q[SMT_SIZE_LO_W-1:0] <= merged[HI_BIT-1:SMT_SIZE_BIT];
          REG_SUB_W'(LAYOUT_SMT_SIZE + 1):
          smt_size_q[SMT_SIZE_W-1:SMT_SIZE_LO_W] <= merged[HI_W-1:0];
          REG_SUB_W'(LAYOUT_HEAP_BASE): heap_base_q[PAGE_LO_W-1:0] <= merged[HI_BIT-1:PAGE_BIT];
          REG_SUB_W'(LAYOUT_HEAP_BASE + 1): heap_base_q[PAGE_W-1:PAGE_LO_W] <= merged[HI_W-1:0];
          REG_SUB_W'(LAYOUT_HEAP_LIMIT): begin
            held_lo_q <= byte_merge({held_lo_q, PAGE_BIT'(0)}, wdata, strb) [HI_BIT-1:PAGE_BIT];
          end
          REG_SUB_W'(LAYOUT_HEAP_LIMIT + 1): heap_limit_q <= limit_next;
          REG_SUB_W'(LAYOUT_STACK_BASE): stack_base_q[PAGE_LO_W-1:0] <= merged[HI_BIT-1:PAGE_BIT];
          REG_SUB_W'(LAYOUT_STACK_BASE + 1): stack_base_q[PAGE_W-1:PAGE_LO_W] <= merged[HI_W-1:0];
          default: ;
        endcase
      end else if (refused && sel == SEL_LAYOUT && limit_hi) begin
        // Drop the held low half with the refused high half
        held_lo_q <= heap_limit_q[PAGE_LO_W-1:0];
      end
    end

    assign smt_base   = {smt_base_q, PAGE_BIT'(0)};
    assign smt_size   = {smt_size_q, SMT_SIZE_BIT'(0)};
    assign heap_base  = {heap_base_q, PAGE_BIT'(0)};
    assign heap_limit = {heap_limit_q, PAGE_BIT'(0)};
    assign stack_base = {stack_base_q, PAGE_BIT'(0)};
  end else begin : g_no_layout
    logic unused;
    assign unused = ^{sub, refused};
    assign layout_value = '0;
    assign layout_refuse = 1'b0;
    assign smt_base = '0;
    assign smt_size = '0;
    assign heap_base = '0;
    assign heap_limit = '0;
    assign stack_base = '0;
  end

endmodule
