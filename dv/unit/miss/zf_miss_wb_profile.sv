// Write-back slot profile

module zf_miss_wb_profile
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Opens
    input logic                               open_apply,
    input logic                               open_accept,
    input logic                               in_table,
    input logic         [  WB_DATA_SLOTS-1:0] slot_valid_q,
    input logic         [WB_ADDR_ENTRIES-1:0] table_valid,
    input zf_wb_slot_t                        slot_pick,
    input logic                               slot_load,
    input logic                               wait_push,
    input zf_wb_entry_t                       entry_pick,

    // Slot state
    input logic [WB_DATA_SLOTS-1:0] slot_complete_q,
    input logic [WB_DATA_SLOTS-1:0] slot_picked_q,
    input logic [WB_DATA_SLOTS-1:0] slot_rel_pending_q,

    // Port D reads
    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic        read_pop,
    input zf_wb_slot_t read_pop_slot,
    input logic        read_last,
    input zf_wb_slot_t read_slot,
    input logic        rsp_take,
    input logic        rsp_last,
    input zf_wb_slot_t rsp_slot,

    // Events
    input logic        req_fire,
    input zf_wb_slot_t req_slot_q,
    input logic        data_pop,
    input zf_wb_slot_t data_slot,
    input logic        req_stage_free,
    input logic        wdata_valid,
    input logic        wdata_ready,
    input logic        req_valid,
    input logic        req_ready,
    input logic        wresp_valid,
    input logic        wresp_ready,
    input zf_xfer_id_t wresp_id
);

  localparam int unsigned PHASES = 4;

  // Phases of a slot, in the order they pass
  typedef enum int unsigned {
    PHASE_READ,
    PHASE_PICK,
    PHASE_REQUEST,
    PHASE_DATA
  } phase_e;

  string phase_name[PHASES] = '{"port D read  ", "wait for pick", "request      ", "W beats      "};

  longint unsigned cycle;
  longint unsigned opened_at[WB_DATA_SLOTS];
  longint unsigned entered_at[WB_DATA_SLOTS];
  phase_e phase_q[WB_DATA_SLOTS];
  logic [WB_DATA_SLOTS-1:0] sent_q;
  longint unsigned entry_at[WB_ADDR_ENTRIES];
  longint unsigned phase_sum[PHASES];
  longint unsigned refused_in_phase[PHASES];
  longint unsigned opens;
  longint unsigned refused_slot;
  longint unsigned refused_table;
  longint unsigned refused_block;
  longint unsigned waited;
  longint unsigned slot_lives;
  longint unsigned slot_life_sum;
  longint unsigned slot_life_max;
  longint unsigned entry_lives;
  longint unsigned entry_life_sum;
  longint unsigned pop_at[WB_DATA_SLOTS];
  longint unsigned last_cmd_at[WB_DATA_SLOTS];
  longint unsigned queue_sum;
  longint unsigned issue_sum;
  longint unsigned return_sum;
  longint unsigned reads_done;
  longint unsigned cmd_stall;
  longint unsigned cmd_fire;
  longint unsigned wdata_stall;
  longint unsigned req_stall;
  bit enabled;

  // Count always in a build that asks for it, otherwise on the plusarg
`ifdef ZF_MISS_PROFILE
  initial enabled = 1'b1;
`else
  initial enabled = $test$plusargs("miss_profile");
`endif

  function automatic phase_e phase_of(input int unsigned s);
    if (sent_q[s]) return PHASE_DATA;
    if (slot_picked_q[s]) return PHASE_REQUEST;
    if (slot_complete_q[s] && !slot_rel_pending_q[s]) return PHASE_PICK;
    return PHASE_READ;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle  <= 0;
      sent_q <= '0;
    end else if (enabled) begin
      cycle <= cycle + 1;

      if (open_apply) begin
        opens <= opens + 1;
        if (!open_accept) begin
          if (&slot_valid_q && !in_table && !(&table_valid)) refused_slot <= refused_slot + 1;
          else if (&table_valid) refused_table <= refused_table + 1;
          else if (in_table) refused_block <= refused_block + 1;
          if (&slot_valid_q) begin
            for (int unsigned s = 0; s < WB_DATA_SLOTS; s++) refused_in_phase[phase_of(s)] += 1;
          end
        end else begin
          entry_at[entry_pick] <= cycle;
        end
      end
      if (wait_push) waited <= waited + 1;
      if (slot_load) begin
        opened_at[slot_pick] <= cycle;
        entered_at[slot_pick] <= cycle;
        phase_q[slot_pick] <= PHASE_READ;
        sent_q[slot_pick] <= 1'b0;
      end

      if (req_fire) sent_q[req_slot_q] <= 1'b1;

      if (read_pop) begin
        pop_at[read_pop_slot] <= cycle;
        queue_sum <= queue_sum + (cycle - opened_at[read_pop_slot]);
      end
      if (read_last) begin
        last_cmd_at[read_slot] <= cycle;
        issue_sum <= issue_sum + (cycle - pop_at[read_slot]);
      end
      if (rsp_take && rsp_last) begin
        reads_done <= reads_done + 1;
        return_sum <= return_sum + (cycle - last_cmd_at[rsp_slot]);
      end
      if (cmd_valid && !cmd_ready) cmd_stall <= cmd_stall + 1;
      if (cmd_valid && cmd_ready) cmd_fire <= cmd_fire + 1;

      for (int unsigned s = 0; s < WB_DATA_SLOTS; s++) begin
        if (slot_valid_q[s] && phase_of(s) != phase_q[s]) begin
          phase_sum[phase_q[s]] += cycle - entered_at[s];
          entered_at[s] <= cycle;
          phase_q[s] <= phase_of(s);
        end
      end

      if (data_pop || req_stage_free) begin
        automatic zf_wb_slot_t slot = data_pop ? data_slot : req_slot_q;
        phase_sum[phase_q[slot]] += cycle - entered_at[slot];
        slot_lives <= slot_lives + 1;
        slot_life_sum <= slot_life_sum + (cycle - opened_at[slot]);
        if (cycle - opened_at[slot] > slot_life_max) slot_life_max <= cycle - opened_at[slot];
      end

      if (wresp_valid && wresp_ready) begin
        entry_lives <= entry_lives + 1;
        entry_life_sum <= entry_life_sum + (cycle - entry_at[zf_wb_entry_t'(wresp_id)]);
      end

      if (wdata_valid && !wdata_ready) wdata_stall <= wdata_stall + 1;
      if (req_valid && !req_ready) req_stall <= req_stall + 1;
    end
  end

  // Report the figures at the end of the run
  final begin
    if (enabled) begin
      $display(
          "wb profile: %0d opens, %0d waited for a slot, refused for slot %0d, table %0d, block in table %0d",
          opens, waited, refused_slot, refused_table, refused_block);
      $display("wb profile: slot lifetimes %0d, mean %0d, max %0d cycles", slot_lives,
               (slot_lives != 0) ? slot_life_sum / slot_lives : 0, slot_life_max);
      for (int unsigned p = 0; p < PHASES; p++) begin
        $display("wb profile:   phase %s mean %6.1f cycles, %4.1f slots at a refused open",
                 phase_name[p], (slot_lives != 0) ? real'(phase_sum[p]) / real'(slot_lives) : 0.0,
                 (refused_slot != 0) ? real'(refused_in_phase[p]) / real'(refused_slot) : 0.0);
      end
      $display(
          "wb profile: port D reads of %0d blocks: %5.1f cycles queued, %5.1f issuing, %5.1f to the last answer; %0d commands, %0d cycles waiting for ready",
          reads_done, (reads_done != 0) ? real'(queue_sum) / real'(reads_done) : 0.0,
          (reads_done != 0) ? real'(issue_sum) / real'(reads_done) : 0.0,
          (reads_done != 0) ? real'(return_sum) / real'(reads_done) : 0.0, cmd_fire, cmd_stall);
      $display("wb profile: table entry lifetimes %0d, mean %0d cycles", entry_lives,
               (entry_lives != 0) ? entry_life_sum / entry_lives : 0);
      $display("wb profile: cycles with W waiting %0d, request waiting %0d", wdata_stall,
               req_stall);
    end
  end

endmodule
