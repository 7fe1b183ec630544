// Memory-side store error events

module zf_mem_store_events
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  zf_store_event_t front,
    input  logic            front_lost,
    input  zf_store_event_t lookup,
    input  zf_store_event_t line,
    input  zf_store_event_t line_write,
    input  logic            heap_valid,
    input  zf_addr_t        heap_addr,
    input  zf_cap_t         heap_cap,
    input  logic            read_fail,
    input  zf_addr_t        read_fail_addr,
    input  logic            read_fail_decerr,
    input  logic            write_fail,
    input  zf_addr_t        write_fail_addr,
    input  logic            write_fail_decerr,
    input  logic            clear_error,
    input  zf_addr_t        clear_addr,
    input  logic            clear_decerr,
    input  logic            spill_error,
    input  zf_addr_t        spill_addr,
    input  logic            spill_decerr,
    input  logic            refill_error,
    input  zf_addr_t        refill_addr,
    input  logic            refill_decerr,
    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog
);

  localparam int unsigned SOURCES = 10;
  localparam int unsigned SRC_FRONT = 0;
  localparam int unsigned SRC_LOOKUP = 1;
  localparam int unsigned SRC_LINE = 2;
  localparam int unsigned SRC_HEAP = 3;
  localparam int unsigned SRC_READ = 4;
  localparam int unsigned SRC_WRITE = 5;
  localparam int unsigned SRC_CLEAR = 6;
  localparam int unsigned SRC_SPILL = 7;
  localparam int unsigned SRC_REFILL = 8;
  localparam int unsigned SRC_LINE_WRITE = 9;

  logic          [SOURCES-1:0] source_valid;
  zf_err_event_t               source_event   [SOURCES];
  logic          [SOURCES-1:0] pending_q;
  logic          [SOURCES-1:0] behind_q;
  zf_err_event_t               pending_event_q[SOURCES];
  zf_err_event_t               behind_event_q [SOURCES];
  logic          [SOURCES-1:0] pop;
  logic          [SOURCES-1:0] refused;
  logic                        lost_q;
  logic          [  SOURCES:0] pick;
  logic          [  SOURCES:0] shown_q;
  zf_err_event_t               lost_event;

  function automatic zf_err_event_t make_event(zf_err_kind_e kind, zf_addr_t addr,
                                               logic [ERR_DETAIL_W-1:0] detail);
    zf_err_event_t event_out;
    event_out.kind   = kind;
    event_out.source = UNIT_MEM_STORE;
    event_out.detail = detail;
    event_out.addr   = addr;
    return event_out;
  endfunction

  always_comb begin
    source_valid[SRC_FRONT] = front.valid;
    source_event[SRC_FRONT] = make_event(front.kind, front.addr, front.detail);
    source_valid[SRC_LOOKUP] = lookup.valid;
    source_event[SRC_LOOKUP] = make_event(lookup.kind, lookup.addr, lookup.detail);
    source_valid[SRC_LINE] = line.valid;
    source_event[SRC_LINE] = make_event(line.kind, line.addr, line.detail);
    source_valid[SRC_HEAP] = heap_valid;
    source_event[SRC_HEAP] = make_event(ERR_HEAP_EXHAUSTED, heap_addr, ERR_DETAIL_W'(heap_cap));
    source_valid[SRC_READ] = read_fail;
    source_event[SRC_READ] = make_event(ERR_FILL_DOWNSTREAM, read_fail_addr,
                                        down_detail(read_fail_decerr, TRAFFIC_BLOCK));
    source_valid[SRC_WRITE] = write_fail;
    source_event[SRC_WRITE] = make_event(ERR_WRITE_BACK_DOWNSTREAM, write_fail_addr,
                                         down_detail(write_fail_decerr, TRAFFIC_BLOCK));
    source_valid[SRC_CLEAR] = clear_error;
    source_event[SRC_CLEAR] =
        make_event(ERR_WRITE_BACK_DOWNSTREAM, clear_addr, down_detail(clear_decerr, TRAFFIC_CLEAR));
    source_valid[SRC_SPILL] = spill_error;
    source_event[SRC_SPILL] =
        make_event(ERR_WRITE_BACK_DOWNSTREAM, spill_addr, down_detail(spill_decerr, TRAFFIC_STACK));
    source_valid[SRC_REFILL] = refill_error;
    source_event[SRC_REFILL] =
        make_event(ERR_FILL_DOWNSTREAM, refill_addr, down_detail(refill_decerr, TRAFFIC_STACK));
    source_valid[SRC_LINE_WRITE] = line_write.valid;
    source_event[SRC_LINE_WRITE] = make_event(line_write.kind, line_write.addr, line_write.detail);
  end

  // Build the lost report
  always_comb begin
    lost_event = '0;
    lost_event.kind = ERR_ENTRY_LOST;
    lost_event.source = UNIT_MEM_STORE;
  end

  // Pick a lost report first, then the lowest pending source. The report
  // shown is kept until it is taken, so that a waiting payload never changes.
  always_comb begin
    pick = '0;
    if (shown_q != '0) pick = shown_q;
    else if (lost_q) pick[SOURCES] = 1'b1;
    else pick[SOURCES-1:0] = pending_q & (~pending_q + SOURCES'(1));
  end

  always_comb begin
    errlog_valid = pick != '0;
    errlog = pick[SOURCES] ? lost_event : '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (pick[source]) errlog = errlog | pending_event_q[source];
      pop[source] = pick[source] && errlog_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) shown_q <= '0;
    else shown_q <= errlog_ready ? '0 : pick;
  end

  // Hold two reports a source, and drop a third with a lost report
  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      refused[source] = source_valid[source] && behind_q[source] && !pop[source];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      behind_q <= '0;
      lost_q <= 1'b0;
    end else begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (pop[source]) begin
          pending_q[source] <= behind_q[source] || source_valid[source];
          behind_q[source] <= behind_q[source] && source_valid[source];
        end else if (source_valid[source]) begin
          pending_q[source] <= 1'b1;
          behind_q[source] <= pending_q[source];
        end
      end
      if (refused != '0 || front_lost) lost_q <= 1'b1;
      else if (pick[SOURCES] && errlog_ready) lost_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (pop[source] && behind_q[source]) pending_event_q[source] <= behind_event_q[source];
      if (source_valid[source]) begin
        if (pending_q[source] == pop[source] && !(pop[source] && behind_q[source])) begin
          pending_event_q[source] <= source_event[source];
        end else if (!refused[source]) begin
          behind_event_q[source] <= source_event[source];
        end
      end
    end
  end

endmodule
