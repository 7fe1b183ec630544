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

  logic             [         UNITS-1:0] in_valid_q;
  logic             [  ERRLOG_DEPTH-1:0] ahead_q     [       UNITS];
  logic             [          UNIT_W:0] offered_q;
  logic             [      IRQ_BITS-1:0] in_cause_q;
  zf_errlog_entry_t                      in_entry_q  [       UNITS];
  zf_errlog_entry_t                      entry_q     [ERRLOG_DEPTH];
  logic             [ERRLOG_COUNT_W-1:0] count_q;
  logic             [    ERRLOG_DEPTH:0] count_hot_q;
  logic             [ERRLOG_COUNT_W-1:0] base;
  logic             [    ERRLOG_DEPTH:0] base_hot;
  logic             [ERRLOG_COUNT_W-1:0] room;
  logic             [ERRLOG_COUNT_W-1:0] count_next;
  logic             [  ERRLOG_DEPTH-1:0] write_en;
  zf_errlog_entry_t                      write_entry [ERRLOG_DEPTH];
  logic                                  overflow_q;
  logic                                  lost_q;
  logic                                  pop_ok;
  logic                                  drop;
  logic             [          UNIT_W:0] offered;
  logic             [          UNIT_W:0] pushed;
  zf_errlog_entry_t                      head;
  logic                                  in_clk;
  logic                                  entry_clk;

  // Take every offered event in the cycle it is offered, so the log keeps the
  // order in which the units report
  assign ready = '1;

  // Register with the events the place of each among those of its cycle, as
  // one bit, the number offered and their interrupt causes. The causes are
  // decoded here from the valid events, so that no compare reads an entry
  // register that was never loaded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= '0;
      offered_q  <= '0;
      in_cause_q <= '0;
      lost_q     <= 1'b0;
      for (int unsigned u = 0; u < UNITS; u++) ahead_q[u] <= '0;
    end else begin
      logic [UNIT_W:0] ahead;
      logic [IRQ_BITS-1:0] in_cause;
      logic [UNITS-1:0] logged;
      logic lost;
      ahead = '0;
      in_cause = '0;
      lost = 1'b0;
      for (int unsigned u = 0; u < UNITS; u++) begin
        logged[u] = valid[u] && events[u].kind != ERR_ENTRY_LOST;
        lost |= valid[u] && events[u].kind == ERR_ENTRY_LOST;
        ahead_q[u] <= ERRLOG_DEPTH'(1) << ahead;
        ahead = ahead + (UNIT_W + 1)'(logged[u]);
        if (logged[u]) begin
          if (events[u].kind inside {ERR_DATA_UNCORRECTABLE, ERR_TAG_UNCORRECTABLE,
              ERR_POINTER_UNCORRECTABLE, ERR_LINK_UNCORRECTABLE, ERR_WRITE_BACK_DISCARDED,
              ERR_FREE_LIST_UNCORRECTABLE, ERR_REPL_LINK_UNCORRECTABLE,
              ERR_MDCACHE_UNCORRECTABLE}) begin
            in_cause[IRQ_UNCORRECTABLE] = 1'b1;
          end
          if (events[u].kind inside {ERR_FILL_DOWNSTREAM, ERR_WRITE_BACK_DOWNSTREAM}) begin
            in_cause[IRQ_DOWNSTREAM_ERROR] = 1'b1;
          end
          if (events[u].kind == ERR_HEAP_EXHAUSTED) in_cause[IRQ_HEAP_EXHAUSTED] = 1'b1;
        end
      end
      in_valid_q <= logged;
      offered_q  <= ahead;
      in_cause_q <= in_cause;
      lost_q     <= lost;
    end
  end

  // Gate the offered events, which load only with an event
  zf_clock_gate u_in_gate (
      .clk_i        (clk),
      .enable_i     (valid != '0),
      .test_enable_i(1'b0),
      .clk_o        (in_clk)
  );

  always_ff @(posedge in_clk) begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (valid[u]) begin
        in_entry_q[u].kind   <= events[u].kind;
        in_entry_q[u].source <= events[u].source;
        in_entry_q[u].detail <= events[u].detail;
        in_entry_q[u].addr   <= events[u].addr;
      end
    end
  end

  // Place the events of one cycle in unit order behind the tail. The tail
  // and each event's place are kept one-hot, so an entry finds its event
  // with an AND-OR, and events past the last entry select none.
  assign pop_ok   = pop && !count_hot_q[0];
  assign base     = count_q - ERRLOG_COUNT_W'(pop_ok);
  assign base_hot = pop_ok ? count_hot_q >> 1 : count_hot_q;
  assign room     = ERRLOG_COUNT_W'(ERRLOG_DEPTH) - base;

  always_comb begin
    write_en = '0;
    for (int unsigned i = 0; i < ERRLOG_DEPTH; i++) begin
      write_entry[i] = '0;
      for (int unsigned u = 0; u < UNITS; u++) begin
        logic lands;
        lands = 1'b0;
        for (int unsigned k = 0; k <= i; k++) lands |= base_hot[k] && ahead_q[u][i-k];
        if (in_valid_q[u] && lands) begin
          write_en[i] = 1'b1;
          write_entry[i] |= in_entry_q[u];
        end
      end
    end
  end

  // Count what lands and what is dropped
  assign offered = offered_q;
  assign pushed = (ERRLOG_COUNT_W'(offered_q) > room) ? (UNIT_W + 1)'(room) : offered_q;
  assign drop = offered != pushed;
  assign count_next = base + ERRLOG_COUNT_W'(pushed);

  // Gate the entries, which move only on a push, a pop or the reset
  zf_clock_gate u_entry_gate (
      .clk_i        (clk),
      .enable_i     (!rst_n || write_en != '0 || pop_ok),
      .test_enable_i(1'b0),
      .clk_o        (entry_clk)
  );

  // Shift toward the head on a pop
  always_ff @(posedge entry_clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < ERRLOG_DEPTH; i++) entry_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < ERRLOG_DEPTH; i++) begin
        if (write_en[i]) entry_q[i] <= write_entry[i];
        else if (pop_ok) entry_q[i] <= (i + 1 < ERRLOG_DEPTH) ? entry_q[i+1] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      count_hot_q <= (ERRLOG_DEPTH + 1)'(1);
      overflow_q  <= 1'b0;
    end else begin
      count_q     <= count_next;
      count_hot_q <= (ERRLOG_DEPTH + 1)'(1) << count_next;
      if (drop || lost_q) overflow_q <= 1'b1;
      else if (pop_ok && count_next == '0) overflow_q <= 1'b0;
    end
  end

  // Interrupt causes of the pushed and dropped entries
  always_comb begin
    cause = in_cause_q;
    cause[IRQ_ERRLOG_OVERFLOW] = drop || lost_q;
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
