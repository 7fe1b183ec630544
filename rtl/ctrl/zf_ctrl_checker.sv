// Control unit checks

module zf_ctrl_checker
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic             [    APB_ADDR_W-1:0] paddr,
    input logic             [    APB_DATA_W-1:0] pwdata,
    input logic             [    APB_STRB_W-1:0] pstrb,
    input logic                                  pready,
    input logic             [    APB_DATA_W-1:0] prdata,
    input logic                                  pslverr,
    input logic                                  irq,
    input logic             [      IRQ_BITS-1:0] irq_status,
    input logic             [      IRQ_BITS-1:0] irq_enable,
    input logic                                  ready,
    input logic                                  maint_busy,
    input logic                                  maint_whole,
    input logic             [ERRLOG_COUNT_W-1:0] fifo_count,
    input logic                                  fifo_overflow,
    input logic             [          UNIT_W:0] fifo_push,
    input logic                                  fifo_pop,
    input logic                                  fifo_drop,
    input logic                                  fifo_lost,
    input logic             [          UNIT_W:0] fifo_offer,
    input logic                                  fifo_pop_request,
    input zf_errlog_entry_t                      fifo_head
);

  localparam int unsigned MAX_WAIT = 3;

  logic [2:0] wait_q;

  // Outputs low in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq)
  else $error("%m: pready, pslverr or irq high in reset");

  // Master side: setup then access, stable while waiting
  setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("%m: setup phase not followed by access phase");

  access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ))
  else $error("%m: transfer changed while waiting");

  // Slave side: answers only in the access phase, errors only with ready
  ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("%m: pready outside an access phase");

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("%m: pslverr without pready");

  answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !$isunknown({prdata, pslverr}))
  else $error("%m: read data or error unknown");

  // Wait states within the bound
  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) wait_q <= '0;
    else if (wait_q != '1) wait_q <= wait_q + 1'b1;
  end

  wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= 3'(MAX_WAIT))
  else $error("%m: more than %0d wait states", MAX_WAIT);

  // Interrupt line follows the enabled causes one cycle later
  irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_status & irq_enable)))
  else $error("%m: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  // Acceptance closed while a whole-slice operation runs
  whole_closes :
  assert property (@(posedge clk) disable iff (!rst_n) maint_whole |-> !ready && maint_busy)
  else $error("%m: READY or MAINT_BUSY wrong during a whole-slice operation");

  // Error log FIFO
  fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= ERRLOG_COUNT_W'(ERRLOG_DEPTH))
  else $error("%m: error log holds more than %0d entries", ERRLOG_DEPTH);

  fifo_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fifo_count == $past(
      fifo_count
  ) + $past(
      ERRLOG_COUNT_W'(fifo_push)
  ) - $past(
      ERRLOG_COUNT_W'(fifo_pop)
  ))
  else $error("%m: error log count does not follow pushes and pops");

  fifo_offer_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_offer != '0 |-> fifo_push == fifo_offer || fifo_drop)
  else $error("%m: offered entries neither pushed nor dropped");

  fifo_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_drop |-> 32'(fifo_count) + 32'(fifo_push) - 32'(fifo_pop) == ERRLOG_DEPTH)
  else $error("%m: entry dropped with room in the log");

  fifo_drop_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_drop |=> fifo_overflow && irq_status[IRQ_ERRLOG_OVERFLOW])
  else $error("%m: dropped entry did not set the overflow flags");

  fifo_lost_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_lost |=> fifo_overflow && irq_status[IRQ_ERRLOG_OVERFLOW])
  else $error("%m: lost report did not set the overflow flags");

  fifo_empty_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop_request && fifo_count == '0 |-> !fifo_pop)
  else $error("%m: pop of an empty log");

  fifo_empty_head :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count == '0 |-> fifo_head == '0)
  else $error("%m: empty log shows a head entry");

  fifo_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count != '0 && !fifo_pop |=> $stable(
      fifo_head
  ))
  else $error("%m: head entry changed without a pop");

  fifo_overflow_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fifo_overflow
  ) |-> fifo_count == '0 && $past(
      fifo_pop
  ))
  else $error("%m: overflow cleared other than by emptying the log");

  // Coverage
  wait_seen :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  error_seen :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  fifo_full_seen :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_drop);

endmodule
