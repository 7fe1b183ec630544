// Free-list error reports

module zf_alloc_errlog
  import zf_pkg::*;
#(
    parameter  int unsigned LISTS  = DATA_BANKS + TAG_BANKS,
    localparam int unsigned LIST_W = $clog2(LISTS),
    localparam int unsigned SUM_W  = $clog2(LISTS + 1)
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

  logic            [ LISTS-1:0] pending_q;
  logic            [ LISTS-1:0] first;
  logic            [LIST_W-1:0] first_list;
  logic                         load;
  logic                         valid_q;
  zf_err_event_t                event_q;
  logic                         event_clk;
  logic            [ SUM_W-1:0] corrected_sum;
  logic            [ SUM_W-1:0] dropped_sum;
  logic            [ SUM_W-1:0] leaked_sum;
  zf_count_steps_t              count_q;

  // Report the lowest list with a dropped entry
  assign first = pending_q & (~pending_q + LISTS'(1));
  assign load  = pending_q != '0 && (!valid_q || errlog_ready);

  always_comb begin
    first_list = '0;
    for (int unsigned list = 0; list < LISTS; list++) begin
      if (first[list]) first_list = LIST_W'(list);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      valid_q   <= 1'b0;
    end else begin
      pending_q <= (pending_q & ~(load ? first : '0)) | dropped;
      if (load) valid_q <= 1'b1;
      else if (errlog_ready) valid_q <= 1'b0;
    end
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

  function automatic logic [COUNT_STEP_W-1:0] saturate(logic [SUM_W-1:0] sum);
    return (sum > SUM_W'(STEP_MAX)) ? STEP_MAX : COUNT_STEP_W'(sum);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= '0;
      count_q[CNT_CORRECTED_ERRORS] <= saturate(corrected_sum);
      count_q[CNT_UNCORRECTABLE_ERRORS] <= saturate(dropped_sum);
      count_q[CNT_LEAKED_SEGMENTS] <= saturate(leaked_sum);
    end
  end

  assign count = count_q;

endmodule
