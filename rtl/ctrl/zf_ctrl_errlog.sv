// Error log FIFO and its interrupt causes

module zf_ctrl_errlog
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic          [     UNITS-1:0] valid,
    input  zf_err_event_t                  events[UNITS],
    output logic          [     UNITS-1:0] ready,
    input  logic                           pop,
    input  zf_reg_sel_e                    sel,
    output logic          [APB_DATA_W-1:0] rdata,
    output logic          [  IRQ_BITS-1:0] cause
);

  logic             [         UNITS-1:0] turn_q;
  logic                                  take;
  zf_err_event_t                         taken;
  logic                                  in_valid_q;
  zf_errlog_entry_t                      in_entry_q;
  zf_errlog_entry_t                      entry_q    [ERRLOG_DEPTH];
  logic             [ERRLOG_COUNT_W-1:0] count_q;
  logic             [ERRLOG_COUNT_W-1:0] count_next;
  logic             [ERRLOG_COUNT_W-1:0] tail;
  logic                                  overflow_q;
  logic                                  pop_ok;
  logic                                  push_ok;
  logic                                  drop;
  zf_errlog_entry_t                      head;
  logic             [    ERR_KIND_W-1:0] kind;

  // Offer ready to one unit per cycle in turn
  always_ff @(posedge clk) begin
    if (!rst_n) turn_q <= UNITS'(1);
    else turn_q <= {turn_q[UNITS-2:0], turn_q[UNITS-1]};
  end

  assign ready = turn_q;
  assign take  = |(valid & turn_q);

  always_comb begin
    taken = '0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (turn_q[u]) taken = events[u];
    end
  end

  // Register the taken event in log order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_entry_q <= '0;
    end else begin
      in_valid_q <= take;
      if (take) begin
        in_entry_q.kind   <= taken.kind;
        in_entry_q.source <= taken.source;
        in_entry_q.detail <= taken.detail;
        in_entry_q.addr   <= taken.addr;
      end
    end
  end

  // Push at the tail, pop by shifting toward the head
  assign pop_ok = pop && count_q != '0;
  assign push_ok = in_valid_q && (count_q != ERRLOG_COUNT_W'(ERRLOG_DEPTH) || pop_ok);
  assign drop = in_valid_q && !push_ok;
  assign tail = count_q - ERRLOG_COUNT_W'(pop_ok);
  assign count_next = tail + ERRLOG_COUNT_W'(push_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < ERRLOG_DEPTH; i++) entry_q[i] <= '0;
      count_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < ERRLOG_DEPTH; i++) begin
        if (push_ok && tail == ERRLOG_COUNT_W'(i)) entry_q[i] <= in_entry_q;
        else if (pop_ok) entry_q[i] <= (i + 1 < ERRLOG_DEPTH) ? entry_q[i+1] : '0;
      end
      count_q <= count_next;
      if (drop) overflow_q <= 1'b1;
      else if (pop_ok && count_next == '0) overflow_q <= 1'b0;
    end
  end

  // Interrupt causes of the pushed or dropped entry
  assign kind = in_entry_q.kind;

  always_comb begin
    cause = '0;
    if (in_valid_q) begin
      cause[IRQ_UNCORRECTABLE] = kind inside {ERR_DATA_UNCORRECTABLE, ERR_TAG_UNCORRECTABLE,
          ERR_POINTER_UNCORRECTABLE, ERR_LINK_UNCORRECTABLE, ERR_WRITE_BACK_DISCARDED,
          ERR_FREE_LIST_UNCORRECTABLE, ERR_REPL_LINK_UNCORRECTABLE, ERR_MDCACHE_UNCORRECTABLE};
      cause[IRQ_DOWNSTREAM_ERROR] = kind inside {ERR_FILL_DOWNSTREAM, ERR_WRITE_BACK_DOWNSTREAM};
      cause[IRQ_HEAP_EXHAUSTED] = kind == ERR_HEAP_EXHAUSTED;
    end
    cause[IRQ_ERRLOG_OVERFLOW] = drop;
  end

  // Read data of the head entry
  assign head = entry_q[0];

  always_comb begin
    unique case (sel)
      SEL_ERRLOG_STATUS:
      rdata = APB_DATA_W'({overflow_q, (ERRLOG_OVERFLOW_BIT - ERRLOG_COUNT_W)'(0), count_q});
      SEL_ERRLOG_INFO: rdata = APB_DATA_W'({head.detail, head.source, head.kind});
      SEL_ERRLOG_ADDR_LO: rdata = head.addr[HI_BIT-1:0];
      SEL_ERRLOG_ADDR_HI: rdata = APB_DATA_W'(head.addr[ADDR_W-1:HI_BIT]);
      default: rdata = '0;
    endcase
  end

endmodule
