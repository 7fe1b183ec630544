// Segment free lists and pick

module zf_alloc_segs
  import zf_pkg::*;
#(
    parameter  int unsigned STAGE_DEPTH = 8,
    localparam int unsigned COUNT_W     = $clog2(BANK_ROWS + 1),
    localparam int unsigned TOTAL_W     = $clog2(NUM_SEGS + 1),
    localparam int unsigned STAGE_W     = $clog2(STAGE_DEPTH + 1),
    localparam int unsigned STAGE_PTR_W = $clog2(STAGE_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Staged pointers, oldest first
    output logic         [    STAGE_W-1:0] stage_count,
    output zf_seg_ptrs_t                   stage_head,
    input  logic         [SEG_COUNT_W-1:0] stage_take,

    // Returns from the fence, one per cycle
    input  logic        return_valid,
    output logic        return_ready,
    input  zf_seg_ptr_t return_ptr,

    output logic [   TOTAL_W-1:0] free_total,
    output logic [DATA_BANKS-1:0] bank_corrected,
    output logic [DATA_BANKS-1:0] bank_dropped
);

  localparam int unsigned GROUPS = DATA_BANKS / 4;
  localparam int unsigned GROUP_W = $clog2(4 * BANK_ROWS + 1);

  if (STAGE_DEPTH != 2 ** STAGE_PTR_W || STAGE_DEPTH < SEGS_PER_BLOCK) begin : g_depth_check
    $error("STAGE_DEPTH must be a power of two of at least %0d", SEGS_PER_BLOCK);
  end

  // Bank stacks
  logic        [ DATA_BANKS-1:0]                 avail;
  logic        [ DATA_BANKS-1:0][BANK_ROW_W-1:0] top;
  logic        [ DATA_BANKS-1:0]                 pop;
  logic        [ DATA_BANKS-1:0]                 push;
  logic        [ DATA_BANKS-1:0][   COUNT_W-1:0] bank_free;
  logic        [ DATA_BANKS-1:0][   COUNT_W-1:0] used_q;
  logic        [ DATA_BANKS-1:0][   COUNT_W-1:0] used_up;
  logic        [ DATA_BANKS-1:0][   COUNT_W-1:0] used_down;

  // Pick
  logic        [ DATA_BANKS-1:0]                 has_free;
  logic        [ DATA_BANKS-1:0]                 opened;
  logic        [ DATA_BANKS-1:0]                 preferred;
  logic        [ DATA_BANKS-1:0]                 after_rr;
  logic        [ DATA_BANKS-1:0]                 candidates;
  logic        [ DATA_BANKS-1:0]                 closed;
  logic        [ DATA_BANKS-1:0]                 first_closed;
  logic        [ DATA_BANKS-1:0]                 pick;
  logic        [     BANK_W-1:0]                 pick_bank;
  logic        [     BANK_W-1:0]                 rr_q;
  logic                                          pick_valid;
  zf_seg_ptr_t                                   pick_ptr;

  // Staging ring
  zf_seg_ptr_t                                   stage_q       [STAGE_DEPTH];
  logic                                          stage_clk;
  logic        [STAGE_PTR_W-1:0]                 stage_head_q;
  logic        [STAGE_PTR_W-1:0]                 stage_tail_q;
  logic        [    STAGE_W-1:0]                 stage_count_q;

  // Free sum
  logic        [     GROUPS-1:0][   GROUP_W-1:0] group_sum_q;
  logic        [    STAGE_W-1:0]                 stage_count_d;
  logic        [    TOTAL_W-1:0]                 free_total_q;

  assign return_ready = 1'b1;

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    assign push[bank] = return_valid && return_ptr.bank == BANK_W'(bank);

    zf_alloc_stack #(
        .ROWS(BANK_ROWS)
    ) u_stack (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .avail     (avail[bank]),
        .top       (top[bank]),
        .pop       (pop[bank]),
        .push      (push[bank]),
        .push_row  (return_ptr.row),
        .free_count(bank_free[bank]),
        .corrected (bank_corrected[bank]),
        .dropped   (bank_dropped[bank])
    );

    assign has_free[bank] = bank_free[bank] != '0;
    assign opened[bank]   = used_q[bank] != '0;
  end

  // Prefer open banks round-robin, else open the lowest closed bank
  assign preferred = has_free & opened;
  assign closed = has_free & ~opened;
  assign first_closed = closed & (~closed + DATA_BANKS'(1));

  always_comb begin
    after_rr = '0;
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      after_rr[bank] = BANK_W'(bank) >= rr_q;
    end
  end

  always_comb begin
    logic [DATA_BANKS-1:0] ready_open;
    logic [DATA_BANKS-1:0] ready_after;
    ready_open  = preferred & avail;
    ready_after = ready_open & after_rr;
    if (preferred != '0) begin
      candidates = (ready_after != '0) ? ready_after : ready_open;
    end else begin
      candidates = first_closed & avail;
    end
  end

  assign pick_valid = candidates != '0 && stage_count_q != STAGE_W'(STAGE_DEPTH);
  assign pick = pick_valid ? candidates & (~candidates + DATA_BANKS'(1)) : '0;
  assign pop = pick;

  always_comb begin
    pick_bank = '0;
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      if (pick[bank]) pick_bank = BANK_W'(bank);
    end
  end

  assign pick_ptr.bank = pick_bank;
  assign pick_ptr.row  = top[pick_bank];

  // Count the rows out of each list. The steps are summed from the register
  // alone, and the late pop and push only select one.
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_used
    assign used_up[bank]   = used_q[bank] + COUNT_W'(1);
    assign used_down[bank] = used_q[bank] - COUNT_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      used_q <= '0;
      rr_q   <= '0;
    end else begin
      for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
        if (pop[bank] && !push[bank]) used_q[bank] <= used_up[bank];
        else if (push[bank] && !pop[bank]) used_q[bank] <= used_down[bank];
      end
      if (pick_valid) rr_q <= pick_bank + BANK_W'(1);
    end
  end

  // Stage picked pointers
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_head_q  <= '0;
      stage_tail_q  <= '0;
      stage_count_q <= '0;
    end else begin
      if (pick_valid) stage_tail_q <= stage_tail_q + STAGE_PTR_W'(1);
      stage_head_q  <= stage_head_q + STAGE_PTR_W'(stage_take);
      stage_count_q <= stage_count_q + STAGE_W'(pick_valid) - STAGE_W'(stage_take);
    end
  end

  // Gate the staged pointers, which load only with a pick
  zf_clock_gate u_stage_gate (
      .clk_i        (clk),
      .enable_i     (pick_valid),
      .test_enable_i(1'b0),
      .clk_o        (stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    if (pick_valid) stage_q[stage_tail_q] <= pick_ptr;
  end

  always_comb begin
    for (int unsigned index = 0; index < SEGS_PER_BLOCK; index++) begin
      stage_head[index] = stage_q[stage_head_q+STAGE_PTR_W'(index)];
    end
  end

  assign stage_count = stage_count_q;

  // Add up the free rows in two registered steps. Start the sums full, as the
  // stacks are, so that no reclaim request is raised before they catch up.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_sum_q   <= {GROUPS{GROUP_W'(4 * BANK_ROWS)}};
      stage_count_d <= '0;
      free_total_q  <= TOTAL_W'(NUM_SEGS);
    end else begin
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_sum_q[group] <= GROUP_W'(bank_free[4*group]) + GROUP_W'(bank_free[4*group+1])
            + GROUP_W'(bank_free[4*group+2]) + GROUP_W'(bank_free[4*group+3]);
      end
      stage_count_d <= stage_count_q;
      free_total_q <= TOTAL_W'(group_sum_q[0]) + TOTAL_W'(group_sum_q[1])
          + TOTAL_W'(group_sum_q[2]) + TOTAL_W'(group_sum_q[3]) + TOTAL_W'(stage_count_d);
    end
  end

  assign free_total = free_total_q;

endmodule
