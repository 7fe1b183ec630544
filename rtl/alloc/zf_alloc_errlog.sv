// Free-list error reports

module zf_alloc_errlog
  import zf_pkg::*;
#(
    parameter  int unsigned LISTS  = DATA_BANKS + TAG_BANKS,
    localparam int unsigned LIST_W = $clog2(LISTS),
    localparam int unsigned SUM_W  = $clog2(LISTS + 1),
    localparam int unsigned OWED_W = SUM_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [LISTS-1:0] corrected,
    input logic [LISTS-1:0] dropped,

    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog,
    output zf_count_steps_t count
);

  localparam logic [COUNT_STEP_W-1:0] STEP_MAX = '1;
  // Reports a list can hold while lower lists go first. Beyond 15 waiting
  // reports a list's further reports are lost.
  localparam int unsigned WAITING_W = 4;

  logic            [ LISTS-1:0] pending;
  logic            [WAITING_W-1:0] waiting_q[LISTS];
  logic            [ LISTS-1:0] first;
  logic            [LIST_W-1:0] first_list;
  logic                         load;
  logic                         valid_q;
  zf_err_event_t                event_q;
  logic                         event_clk;
  logic            [ SUM_W-1:0] corrected_sum;
  logic            [ SUM_W-1:0] dropped_sum;
  logic            [ SUM_W-1:0] leaked_sum;
  logic            [OWED_W-1:0] corrected_owed_q;
  logic            [OWED_W-1:0] dropped_owed_q;
  logic            [OWED_W-1:0] leaked_owed_q;
  logic            [OWED_W-1:0] corrected_total;
  logic            [OWED_W-1:0] dropped_total;
  logic            [OWED_W-1:0] leaked_total;
  zf_count_steps_t              count_q;

  // Report the lowest list with a dropped entry
  assign first = pending & (~pending + LISTS'(1));
  assign load  = pending != '0 && (!valid_q || errlog_ready);

  always_comb begin
    first_list = '0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      if (first[list]) first_list = LIST_W'(list);
    end
  end

  // Keep a count of the reports of each list, so that a list that drops
  // again before its report leaves makes a second one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      for (int unsigned list = 0; list < LISTS; list++) waiting_q[list] <= '0;
    end else begin
      if (load) valid_q <= 1'b1;
      else if (errlog_ready) valid_q <= 1'b0;
      for (int unsigned list = 0; list < LISTS; list++) begin
        logic [WAITING_W:0] waiting;
        waiting = (WAITING_W + 1)'(waiting_q[list]) + (WAITING_W + 1)'(dropped[list]) -
            (WAITING_W + 1)'(load && first[list]);
        waiting_q[list] <= waiting > (WAITING_W + 1)'({WAITING_W{1'b1}}) ? '1 :
            WAITING_W'(waiting);
      end
    end
  end

  always_comb begin
    for (int unsigned list = 0; list < LISTS; list++) pending[list] = waiting_q[list] != '0;
  end

  // Gate the error report, which loads only for a new report
  zf_clock_gate u_event_gate (
      .clk_i        (clk),
      .enable_i     (load),
      .test_enable_i(1'b0),
      .clk_o        (event_clk)
  );

  always_ff @(posedge event_clk) begin
    if (load) begin
      event_q.kind   <= ERR_FREE_LIST_UNCORRECTABLE;
      event_q.source <= UNIT_ALLOC;
      event_q.detail <= ERR_DETAIL_W'(first_list);
      event_q.addr   <= '0;
    end
  end

  assign errlog_valid = valid_q;
  assign errlog = event_q;

  // Count corrected, uncorrectable and leaked entries
  always_comb begin
    corrected_sum = '0;
    dropped_sum   = '0;
    leaked_sum    = '0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      corrected_sum = corrected_sum + SUM_W'(corrected[list]);
      dropped_sum   = dropped_sum + SUM_W'(dropped[list]);
      if (list < DATA_BANKS) leaked_sum = leaked_sum + SUM_W'(dropped[list]);
    end
  end

  // Pass on at most one counter step per cycle and carry the rest, because
  // more lists can find errors in one cycle than a step holds
  function automatic logic [COUNT_STEP_W-1:0] step_of(logic [OWED_W-1:0] total);
    return (total > OWED_W'(STEP_MAX)) ? STEP_MAX : COUNT_STEP_W'(total);
  endfunction

  assign corrected_total = corrected_owed_q + OWED_W'(corrected_sum);
  assign dropped_total = dropped_owed_q + OWED_W'(dropped_sum);
  assign leaked_total = leaked_owed_q + OWED_W'(leaked_sum);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      corrected_owed_q <= '0;
      dropped_owed_q <= '0;
      leaked_owed_q <= '0;
    end else begin
      count_q <= '0;
      count_q[CNT_CORRECTED_ERRORS] <= step_of(corrected_total);
      count_q[CNT_UNCORRECTABLE_ERRORS] <= step_of(dropped_total);
      count_q[CNT_LEAKED_SEGMENTS] <= step_of(leaked_total);
      corrected_owed_q <= corrected_total - OWED_W'(step_of(corrected_total));
      dropped_owed_q <= dropped_total - OWED_W'(step_of(dropped_total));
      leaked_owed_q <= leaked_total - OWED_W'(step_of(leaked_total));
    end
  end

  assign count = count_q;

endmodule
