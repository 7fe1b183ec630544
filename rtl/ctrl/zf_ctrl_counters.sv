// Event counters and pool occupancy

module zf_ctrl_counters
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // The pool occupancy entries of the steps carry no events
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_count_steps_t                  steps     [UNITS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             clear,
    input  zf_pool_counts_t                  pool_count,
    input  zf_reg_sel_e                      sel,
    input  logic            [ REG_SUB_W-1:0] sub,
    output logic            [APB_DATA_W-1:0] rdata
);

  localparam int unsigned SLOTS = 2 ** REG_SUB_W;

  logic [APB_DATA_W-1:0] value[SLOTS];

  for (genvar c = 0; c < SLOTS; c++) begin : g_counter
    if (c >= NUM_COUNTERS) begin : g_none
      assign value[c] = '0;
    end else if (c >= FIRST_POOL_COUNTER && c < FIRST_POOL_COUNTER + POOLS) begin : g_pool
      assign value[c] = APB_DATA_W'(pool_count[c-FIRST_POOL_COUNTER]);
    end else begin : g_event
      logic [STEP_SUM_W-1:0] sum_d;
      logic [STEP_SUM_W-1:0] sum_q;
      logic [ COUNTER_W-1:0] count_q;
      logic                  count_clk;

      // Add the steps of every unit, then the counter
      always_comb begin
        sum_d = '0;
        for (int unsigned u = 0; u < UNITS; u++) sum_d += STEP_SUM_W'(steps[u][c]);
      end

      // Gate the counter and its sum, which change only with a step, a clear or the reset
      zf_clock_gate u_count_gate (
          .clk_i        (clk),
          .enable_i     (!rst_n || clear || sum_d != '0 || sum_q != '0),
          .test_enable_i(1'b0),
          .clk_o        (count_clk)
      );

      // Clearing drops the steps of the cycle before, so nothing older survives
      always_ff @(posedge count_clk) begin
        if (!rst_n) begin
          sum_q   <= '0;
          count_q <= '0;
        end else begin
          sum_q   <= sum_d;
          count_q <= clear ? '0 : count_q + COUNTER_W'(sum_q);
        end
      end

      assign value[c] = count_q;
    end
  end

  // Read data
  assign rdata = sel == SEL_COUNTER ? value[sub] : '0;

endmodule
