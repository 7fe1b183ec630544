// Request sequencer: metadata lookup, run choice and block transfers

module zf_mem_store_seq
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                enabled,
    input  zf_addr_t                            smt_base,
    input  zf_addr_t                            heap_base,
    input  zf_addr_t                            heap_limit,
    // Block requests
    input  logic                                req_valid,
    output logic                                req_ready,
    input  zf_xfer_req_t                        req,
    input  logic                                wdata_valid,
    output logic                                wdata_ready,
    // Beats are counted from the size, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_xfer_wdata_t                      wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Metadata write-back of the whole cache
    input  logic                                flush_valid,
    output logic                                flush_ready,
    output logic                                flush_done,
    input  logic                                flush_done_ready,
    output logic                                flush_error,
    // Metadata cache
    output logic                                md_lookup,
    output zf_line_num_t                        md_lookup_line,
    input  logic                                md_result_valid,
    input  logic                                md_result_hit,
    input  zf_md_way_t                          md_result_way,
    input  zf_md_way_t                          md_result_victim,
    input  zf_md_row_t                          md_result_row,
    input  logic                                md_result_corrected,
    input  logic                                md_result_damaged,
    output logic                                md_data_read,
    output zf_md_set_t                          md_data_set,
    output zf_md_way_t                          md_data_way,
    input  logic                                md_data_valid,
    input  zf_smt_line_t                        md_data_line,
    input  logic                                md_data_corrected,
    input  logic                                md_data_damaged,
    output logic                                md_write,
    output logic                                md_write_data,
    output zf_md_set_t                          md_write_set,
    output zf_md_way_t                          md_write_way,
    output zf_md_row_t                          md_write_row,
    output zf_smt_line_t                        md_write_line,
    output logic                                md_touch,
    output zf_md_set_t                          md_touch_set,
    output zf_md_way_t                          md_touch_way,
    // Run allocator
    output logic                                run_valid,
    input  logic                                run_ready,
    output logic                                run_take,
    output zf_cap_t                             run_capacity,
    output zf_run_t                             run_base,
    input  logic                                run_done,
    input  logic                                run_ok,
    input  zf_run_t                             run_result,
    // Downstream commands
    output logic                                rd_valid,
    input  logic                                rd_ready,
    output logic           [     DOWN_ID_W-1:0] rd_id,
    output zf_addr_t                            rd_addr,
    output logic           [     SEG_IDX_W-1:0] rd_len,
    output logic                                rd_track,
    output logic                                wr_valid,
    input  logic                                wr_ready,
    output logic           [     DOWN_ID_W-1:0] wr_id,
    output zf_addr_t                            wr_addr,
    output logic           [     SEG_IDX_W-1:0] wr_len,
    output zf_seg_data_t   [SEGS_PER_BLOCK-1:0] wr_data,
    output logic                                wr_track,
    output zf_run_t                             check_base,
    output zf_run_t                             check_end,
    output logic                                check_write,
    output zf_block_addr_t                      track_block,
    input  logic                                hazard,
    input  logic                                meta_r_valid,
    input  logic           [     DOWN_ID_W-1:0] meta_r_id,
    input  zf_seg_data_t                        meta_r_data,
    input  logic                                meta_r_error,
    input  logic                                meta_b_valid,
    input  logic           [     DOWN_ID_W-1:0] meta_b_id,
    input  logic                                meta_b_error,
    // Local answers
    output logic                                local_r_valid,
    input  logic                                local_r_ready,
    output zf_xfer_rdata_t                      local_r,
    output logic                                local_b_valid,
    input  logic                                local_b_ready,
    output zf_xfer_wresp_t                      local_b,
    // Events
    output logic                                event_valid,
    output zf_err_kind_e                        event_kind,
    output zf_addr_t                            event_addr,
    output logic                                count_hit,
    output logic                                count_miss,
    output logic                                count_exhausted,
    output logic                                count_corrected,
    output logic                                count_uncorrectable,
    output logic                                heap_wait,
    output logic                                idle
);

  typedef enum logic [4:0] {
    S_IDLE,
    S_WDATA,
    S_ROUTE,
    S_LOOKUP,
    S_TAG_WAIT,
    S_LINE_WAIT,
    S_VICTIM_WAIT,
    S_LW_ADDR,
    S_LW_ISSUE,
    S_LW_WAIT,
    S_FILL_ADDR,
    S_FILL_ISSUE,
    S_FILL_WAIT,
    S_DROP,
    S_DECIDE,
    S_TAKE,
    S_RELEASE,
    S_RUN_ADDR,
    S_CHECK,
    S_ISSUE,
    S_UPDATE,
    S_ANSWER,
    S_WRESP,
    S_DONE,
    S_STALL,
    S_FLUSH_SET,
    S_FLUSH_TAG,
    S_FLUSH_WAY,
    S_FLUSH_DATA,
    S_FLUSH_CLEAN,
    S_FLUSH_DONE
  } seq_state_e;

  typedef enum logic [1:0] {
    ANSWER_ZERO,
    ANSWER_ERROR,
    ANSWER_FORWARD
  } answer_e;

  localparam int unsigned POISON_BIT = SMT_ENTRY_W - 1;

  seq_state_e                        state_q;
  seq_state_e                        lw_return_q;

  // Current request and the write-back waiting for heap space
  zf_xfer_req_t                      cur_q;
  zf_seg_data_t [SEGS_PER_BLOCK-1:0] cur_data_q;
  logic                              cur_pending_q;
  logic                              wait_valid_q;
  zf_xfer_req_t                      wait_q;
  zf_seg_data_t [SEGS_PER_BLOCK-1:0] wait_data_q;
  zf_addr_t                          wait_limit_q;
  logic                              on_wait_q;
  zf_xfer_req_t                      act;
  zf_seg_data_t [SEGS_PER_BLOCK-1:0] act_data;
  logic                              retry_due;

  assign act = on_wait_q ? wait_q : cur_q;
  assign act_data = on_wait_q ? wait_data_q : cur_data_q;
  assign retry_due = wait_valid_q && heap_limit != wait_limit_q;

  zf_line_num_t                   act_line;
  zf_md_set_t                     act_set;
  logic         [ENTRY_IDX_W-1:0] act_slot;

  assign act_line = act.block[BLOCK_ADDR_W-1:ENTRY_IDX_W];
  assign act_set  = act_line[MD_SET_W-1:0];
  assign act_slot = act.block[ENTRY_IDX_W-1:0];

  // Lookup state
  zf_md_row_t                    row_q;
  zf_md_way_t                    way_q;
  zf_smt_line_t                  line_q;
  zf_smt_entry_t                 entry_q;
  zf_smt_entry_t                 new_entry_q;
  logic                          victim_written_q;

  // Line write-back to DRAM
  zf_line_num_t                  lw_line_q;
  zf_smt_line_t                  lw_data_q;
  logic                          lw_async_q;
  zf_addr_t                      addr_q;
  logic                          meta_r_pending_q;
  logic                          meta_b_pending_q;
  zf_smt_line_t                  fill_line_q;
  logic                          fill_error_q;
  logic                          lw_error_q;

  // Run of the transfer
  zf_run_t                       xfer_base_q;
  zf_run_t                       xfer_end_q;
  logic          [SEG_IDX_W-1:0] xfer_len_q;

  // Local answer
  answer_e                       answer_q;
  logic          [SEG_IDX_W-1:0] answer_beat_q;
  zf_resp_e                      wresp_q;

  // Whole-cache write-back walk
  zf_md_set_t                    flush_set_q;
  zf_md_way_t                    flush_way_q;
  logic                          flush_error_q;

  logic                          meta_r_line;
  logic                          meta_b_line;
  logic                          md_result_hit_q;
  logic                          update_due_q;
  logic                          clean_due_q;
  logic                          run_busy_q;
  zf_line_num_t                  lw_line_next;

  assign meta_r_line = meta_r_valid && meta_r_id == ID_SMT_LINE;
  assign meta_b_line = meta_b_valid && meta_b_id == ID_SMT_LINE;

  // Entry fields as a write sees them: an invalid entry has no run
  zf_smt_entry_t entry_now;
  logic          entry_bad;
  zf_cap_t       cap_now;

  assign entry_now = line_q[act_slot];
  assign entry_bad = smt_invalid(entry_q);
  assign cap_now   = entry_bad ? '0 : entry_q.capacity;

  // Poisoned copy of a damaged line
  function automatic zf_smt_line_t poisoned(zf_smt_line_t line);
    zf_smt_line_t marked;
    marked = line;
    for (int unsigned entry = 0; entry < ENTRIES_PER_LINE; entry++) begin
      marked[entry][POISON_BIT] = 1'b1;
    end
    return marked;
  endfunction

  // Metadata responses of line reads and writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_r_pending_q <= 1'b0;
      meta_b_pending_q <= 1'b0;
    end else begin
      if (state_q == S_FILL_ISSUE && rd_ready) meta_r_pending_q <= 1'b1;
      else if (meta_r_line) meta_r_pending_q <= 1'b0;
      if (state_q == S_LW_ISSUE && wr_ready) meta_b_pending_q <= 1'b1;
      else if (meta_b_line) meta_b_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_FILL_ISSUE) fill_error_q <= 1'b0;
    else if (meta_r_line) begin
      fill_line_q  <= meta_r_data;
      fill_error_q <= meta_r_error;
    end
    if (state_q == S_LW_ISSUE) lw_error_q <= 1'b0;
    else if (meta_b_line && meta_b_error) lw_error_q <= 1'b1;
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      cur_pending_q <= 1'b0;
      wait_valid_q <= 1'b0;
      on_wait_q <= 1'b0;
      flush_error_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (flush_valid) begin
            flush_set_q <= '0;
            flush_error_q <= 1'b0;
            state_q <= S_FLUSH_SET;
          end else if (retry_due && enabled) begin
            on_wait_q <= 1'b1;
            state_q   <= S_LOOKUP;
          end else if (req_valid && enabled) begin
            cur_q <= req;
            cur_pending_q <= 1'b1;
            answer_beat_q <= '0;
            state_q <= (req.write && req.size != '0) ? S_WDATA : S_ROUTE;
          end
        end
        S_WDATA: begin
          if (wdata_valid) begin
            cur_data_q[answer_beat_q] <= wdata.data;
            answer_beat_q <= answer_beat_q + 1'b1;
            if (SIZE_W'(answer_beat_q) + 1'b1 == cur_q.size) state_q <= S_ROUTE;
          end
        end
        S_ROUTE: begin
          answer_beat_q <= '0;
          if (wait_valid_q && wait_q.block == cur_q.block) begin
            // A fill of a waiting block takes the waiting data
            answer_q <= ANSWER_FORWARD;
            state_q  <= cur_q.write ? S_STALL : S_ANSWER;
          end else begin
            state_q <= S_LOOKUP;
          end
        end
        S_LOOKUP: state_q <= S_TAG_WAIT;
        S_TAG_WAIT: begin
          if (md_result_valid) begin
            row_q <= md_result_row;
            way_q <= md_result_hit ? md_result_way : md_result_victim;
            victim_written_q <= 1'b0;
            if (md_result_hit) state_q <= S_LINE_WAIT;
            else if (md_result_row[md_result_victim].valid && md_result_row[md_result_victim].dirty)
              state_q <= S_VICTIM_WAIT;
            else state_q <= S_FILL_ADDR;
          end
        end
        S_LINE_WAIT: begin
          if (md_data_valid) begin
            line_q <= md_data_line;
            if (md_data_damaged) begin
              // Drop the line, writing a dirty one back poisoned, and look up again
              row_q[way_q].valid <= 1'b0;
              lw_line_q <= act_line;
              lw_data_q <= poisoned(md_data_line);
              lw_async_q <= 1'b0;
              lw_return_q <= S_DROP;
              state_q <= row_q[way_q].dirty ? S_LW_ADDR : S_DROP;
            end else begin
              state_q <= S_DECIDE;
            end
          end
        end
        S_VICTIM_WAIT: begin
          if (md_data_valid) begin
            lw_line_q <= {row_q[way_q].tag, act_set};
            lw_data_q <= md_data_damaged ? poisoned(md_data_line) : md_data_line;
            lw_async_q <= 1'b1;
            lw_return_q <= S_FILL_ADDR;
            victim_written_q <= 1'b1;
            state_q <= S_LW_ADDR;
          end
        end
        S_LW_ADDR: begin
          addr_q  <= smt_base + ADDR_W'({lw_line_q, 5'b0});
          state_q <= S_LW_ISSUE;
        end
        S_LW_ISSUE: begin
          if (wr_ready) state_q <= lw_async_q ? lw_return_q : S_LW_WAIT;
        end
        S_LW_WAIT: if (!meta_b_pending_q) state_q <= lw_return_q;
        S_FILL_ADDR: begin
          addr_q  <= smt_base + ADDR_W'({act_line, 5'b0});
          state_q <= S_FILL_ISSUE;
        end
        S_FILL_ISSUE: if (rd_ready) state_q <= S_FILL_WAIT;
        S_FILL_WAIT: begin
          if (!meta_r_pending_q && !meta_b_pending_q) begin
            if (fill_error_q) begin
              // The line stays out; a written victim stays, clean
              row_q[way_q].dirty <= 1'b0;
              answer_q <= ANSWER_ERROR;
              wresp_q <= RESP_SLVERR;
              state_q <= victim_written_q ? S_DROP : (act.write ? S_WRESP : S_ANSWER);
            end else begin
              row_q[way_q] <= '{tag: act_line[LINE_NUM_W-1:MD_SET_W], valid: 1'b1, dirty: 1'b0};
              line_q <= fill_line_q;
              state_q <= S_DECIDE;
            end
          end
        end
        S_DROP: begin
          // Row write of a dropped or cleaned way
          if (fill_error_q && victim_written_q) begin
            victim_written_q <= 1'b0;
            state_q <= act.write ? S_WRESP : S_ANSWER;
          end else begin
            state_q <= S_LOOKUP;
          end
        end
        S_DECIDE: begin
          entry_q <= entry_now;
          new_entry_q <= entry_now;
          state_q <= S_TAKE;
        end
        S_TAKE: begin
          // Run choice, with the entry registered in the cycle before
          xfer_len_q <= SEG_IDX_W'(act.size - 1'b1);
          if (!act.write) begin
            xfer_base_q <= entry_q.base;
            if (entry_bad) begin
              answer_q <= ANSWER_ERROR;
              state_q  <= S_ANSWER;
            end else if (entry_q.size == '0) begin
              answer_q <= ANSWER_ZERO;
              state_q  <= S_ANSWER;
            end else begin
              xfer_len_q <= SEG_IDX_W'(entry_q.size - 1'b1);
              state_q <= S_RUN_ADDR;
            end
          end else if (act.size == '0 || CAP_W'(act.size) <= cap_now) begin
            new_entry_q <= entry_bad ? '0 : entry_q;
            new_entry_q.size <= act.size;
            xfer_base_q <= entry_q.base;
            wresp_q <= RESP_OKAY;
            state_q <= act.size == '0 ? S_UPDATE : S_RUN_ADDR;
          end else if (wait_valid_q && !on_wait_q) begin
            state_q <= S_STALL;
          end else if (run_done) begin
            if (!run_ok) begin
              // Heap exhausted: the write-back waits for a higher limit
              wait_limit_q <= heap_limit;
              if (!on_wait_q) begin
                wait_valid_q <= 1'b1;
                wait_q <= cur_q;
                wait_data_q <= cur_data_q;
                cur_pending_q <= 1'b0;
              end
              on_wait_q <= 1'b0;
              state_q   <= cur_pending_q && on_wait_q ? S_ROUTE : S_IDLE;
            end else begin
              new_entry_q <= '0;
              new_entry_q.size <= act.size;
              new_entry_q.capacity <= cap_now == '0 ? CAP_W'(act.size) : CAP_GROWTH;
              new_entry_q.base <= run_result;
              xfer_base_q <= run_result;
              wresp_q <= RESP_OKAY;
              state_q <= cap_now != '0 ? S_RELEASE : S_RUN_ADDR;
            end
          end
        end
        S_RELEASE: if (run_done) state_q <= S_RUN_ADDR;
        S_RUN_ADDR: begin
          addr_q <= heap_base + ADDR_W'({xfer_base_q, 5'b0});
          xfer_end_q <= xfer_base_q + RUN_W'(xfer_len_q) + 1'b1;
          state_q <= S_CHECK;
        end
        S_CHECK: state_q <= S_ISSUE;
        S_ISSUE: begin
          if (!hazard && (act.write ? wr_ready : rd_ready)) begin
            state_q <= act.write ? S_UPDATE : S_DONE;
          end
        end
        S_UPDATE: begin
          // The entry changes once its run write is on its way
          line_q[act_slot] <= new_entry_q;
          row_q[way_q].dirty <= 1'b1;
          state_q <= act.size == '0 ? S_WRESP : S_DONE;
        end
        S_ANSWER: begin
          if (local_r_valid && local_r_ready) begin
            answer_beat_q <= answer_beat_q + 1'b1;
            if (local_r.last) state_q <= S_DONE;
          end
        end
        S_WRESP: if (local_b_ready) state_q <= S_DONE;
        S_DONE: begin
          if (on_wait_q) begin
            on_wait_q <= 1'b0;
            wait_valid_q <= 1'b0;
            state_q <= cur_pending_q ? S_ROUTE : S_IDLE;
          end else begin
            cur_pending_q <= 1'b0;
            state_q <= S_IDLE;
          end
        end
        S_STALL: begin
          if (!wait_valid_q) begin
            state_q <= S_ROUTE;
          end else if (retry_due) begin
            on_wait_q <= 1'b1;
            state_q   <= S_LOOKUP;
          end
        end
        S_FLUSH_SET: state_q <= S_FLUSH_TAG;
        S_FLUSH_TAG: begin
          if (md_result_valid) begin
            row_q <= md_result_row;
            flush_way_q <= '0;
            state_q <= S_FLUSH_WAY;
          end
        end
        S_FLUSH_WAY: begin
          if (row_q[flush_way_q].valid && row_q[flush_way_q].dirty) begin
            state_q <= S_FLUSH_DATA;
          end else if (flush_way_q == MD_WAY_W'(MD_WAYS - 1)) begin
            flush_set_q <= flush_set_q + 1'b1;
            state_q <= flush_set_q == MD_SET_W'(MD_SETS - 1) ? S_FLUSH_DONE : S_FLUSH_SET;
          end else begin
            flush_way_q <= flush_way_q + 1'b1;
          end
        end
        S_FLUSH_DATA: begin
          if (md_data_valid) begin
            lw_line_q <= {row_q[flush_way_q].tag, flush_set_q};
            lw_data_q <= md_data_damaged ? poisoned(md_data_line) : md_data_line;
            lw_async_q <= 1'b0;
            lw_return_q <= S_FLUSH_CLEAN;
            state_q <= S_LW_ADDR;
          end
        end
        S_FLUSH_DONE: if (flush_done_ready) state_q <= S_IDLE;
        S_FLUSH_CLEAN: begin
          row_q[flush_way_q].dirty <= 1'b0;
          if (lw_error_q) flush_error_q <= 1'b1;
          state_q <= S_FLUSH_WAY;
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Requests and write data
  assign req_ready = state_q == S_IDLE && !flush_valid && !retry_due && enabled;
  assign wdata_ready = state_q == S_WDATA;
  assign flush_ready = state_q == S_IDLE;
  assign flush_done = state_q == S_FLUSH_DONE;
  assign flush_error = flush_error_q;

  // Metadata cache commands
  assign md_lookup = state_q inside {S_LOOKUP, S_FLUSH_SET};
  assign md_lookup_line = state_q == S_FLUSH_SET ? LINE_NUM_W'(flush_set_q) : act_line;

  always_comb begin
    md_data_read = 1'b0;
    md_data_set  = act_set;
    md_data_way  = md_result_hit ? md_result_way : md_result_victim;
    if (state_q == S_TAG_WAIT && md_result_valid) begin
      md_data_read = md_result_hit || (md_result_row[md_result_victim].valid
          && md_result_row[md_result_victim].dirty);
    end else if (state_q == S_FLUSH_WAY && row_q[flush_way_q].valid
                 && row_q[flush_way_q].dirty) begin
      md_data_read = 1'b1;
      md_data_set  = flush_set_q;
      md_data_way  = flush_way_q;
    end
  end

  // Row writes: installed line, updated entry, dropped way, cleaned way
  always_comb begin
    md_write = 1'b0;
    md_write_data = 1'b0;
    md_write_set = act_set;
    md_write_way = way_q;
    md_write_row = row_q;
    md_write_line = line_q;
    if (update_due_q || (state_q == S_DECIDE && !md_result_hit_q)) begin
      md_write = 1'b1;
      md_write_data = 1'b1;
    end else if (state_q == S_DROP) begin
      md_write = 1'b1;
    end else if (clean_due_q) begin
      md_write = 1'b1;
      md_write_set = flush_set_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      md_result_hit_q <= 1'b0;
      update_due_q <= 1'b0;
      clean_due_q <= 1'b0;
    end else begin
      if (state_q == S_TAG_WAIT && md_result_valid) md_result_hit_q <= md_result_hit;
      update_due_q <= state_q == S_UPDATE;
      clean_due_q  <= state_q == S_FLUSH_CLEAN;
    end
  end

  assign md_touch = state_q == S_TAG_WAIT && md_result_valid;
  assign md_touch_set = act_set;
  assign md_touch_way = md_result_hit ? md_result_way : md_result_victim;

  // Run allocator
  assign run_valid = (state_q == S_TAKE && act.write && act.size != '0 &&
      CAP_W'(act.size) > cap_now && !(wait_valid_q && !on_wait_q) && run_ready && !run_busy_q)
      || (state_q == S_RELEASE && run_ready && !run_busy_q);
  assign run_take = state_q == S_TAKE;
  assign run_capacity = state_q == S_TAKE ? (cap_now == '0 ? CAP_W'(act.size) : CAP_GROWTH)
      : entry_q.capacity;
  assign run_base = entry_q.base;

  always_ff @(posedge clk) begin
    if (!rst_n) run_busy_q <= 1'b0;
    else if (run_valid) run_busy_q <= 1'b1;
    else if (run_done) run_busy_q <= 1'b0;
  end

  // Downstream commands
  assign rd_valid = state_q == S_FILL_ISSUE || (state_q == S_ISSUE && !act.write && !hazard);
  assign rd_id = state_q == S_FILL_ISSUE ? ID_SMT_LINE : DOWN_ID_W'(act.id);
  assign rd_addr = addr_q;
  assign rd_len = state_q == S_FILL_ISSUE ? '0 : xfer_len_q;
  assign rd_track = state_q == S_ISSUE;

  assign wr_valid = state_q == S_LW_ISSUE || (state_q == S_ISSUE && act.write && !hazard);
  assign wr_id = state_q == S_LW_ISSUE ? ID_SMT_LINE : DOWN_ID_W'(act.id);
  assign wr_addr = addr_q;
  assign wr_len = state_q == S_LW_ISSUE ? '0 : xfer_len_q;
  assign wr_data = state_q == S_LW_ISSUE ? {{(SEGS_PER_BLOCK - 1) * SEG_W{1'b0}}, lw_data_q}
      : act_data;
  assign wr_track = state_q == S_ISSUE;

  assign check_base = xfer_base_q;
  assign check_end = xfer_end_q;
  assign check_write = act.write;
  assign track_block = act.block;

  // Local answers
  always_comb begin
    local_r = '0;
    local_r.id = act.id;
    local_r.last = 1'b1;
    local_r.resp = answer_q == ANSWER_ERROR ? RESP_SLVERR : RESP_OKAY;
    if (answer_q == ANSWER_FORWARD && wait_q.size != '0) begin
      local_r.size = wait_q.size;
      local_r.seg  = answer_beat_q;
      local_r.data = wait_data_q[answer_beat_q];
      local_r.last = SIZE_W'(answer_beat_q) + 1'b1 == wait_q.size;
    end
  end

  assign local_r_valid = state_q == S_ANSWER;
  assign local_b_valid = state_q == S_WRESP;
  assign local_b = '{id: act.id, resp: wresp_q};

  // Events
  always_comb begin
    event_valid = 1'b0;
    event_kind  = ERR_NONE;
    event_addr  = block_base(act.block);
    if (state_q == S_TAG_WAIT && md_result_valid && md_result_damaged) begin
      event_valid = 1'b1;
      event_kind  = ERR_MDCACHE_UNCORRECTABLE;
    end else if (state_q inside {S_LINE_WAIT, S_VICTIM_WAIT, S_FLUSH_DATA} && md_data_valid
                 && md_data_damaged) begin
      event_valid = 1'b1;
      event_kind  = ERR_MDCACHE_UNCORRECTABLE;
      if (state_q != S_LINE_WAIT) event_addr = block_base({lw_line_next, {ENTRY_IDX_W{1'b0}}});
    end else if (state_q == S_TAKE && !act.write && entry_bad) begin
      event_valid = 1'b1;
      event_kind  = ERR_MDCACHE_UNCORRECTABLE;
    end else if (state_q == S_FILL_WAIT && !meta_r_pending_q && !meta_b_pending_q
                 && fill_error_q) begin
      event_valid = 1'b1;
      event_kind  = act.write ? ERR_WRITE_BACK_DOWNSTREAM : ERR_FILL_DOWNSTREAM;
    end else if (meta_b_line && meta_b_error) begin
      event_valid = 1'b1;
      event_kind  = ERR_WRITE_BACK_DOWNSTREAM;
      event_addr  = block_base({lw_line_q, {ENTRY_IDX_W{1'b0}}});
    end else if (state_q == S_TAKE && run_done && !run_ok) begin
      event_valid = 1'b1;
      event_kind  = ERR_HEAP_EXHAUSTED;
    end
  end

  assign lw_line_next = state_q == S_VICTIM_WAIT ? {row_q[way_q].tag, act_set}
      : {row_q[flush_way_q].tag, flush_set_q};

  assign count_hit = state_q == S_TAG_WAIT && md_result_valid && md_result_hit;
  assign count_miss = state_q == S_TAG_WAIT && md_result_valid && !md_result_hit;
  assign count_exhausted = state_q == S_TAKE && run_done && !run_ok;
  assign count_corrected = (md_result_valid && md_result_corrected)
      || (md_data_valid && md_data_corrected);
  assign count_uncorrectable = (md_result_valid && md_result_damaged)
      || (md_data_valid && md_data_damaged);

  assign heap_wait = wait_valid_q;
  assign idle = state_q == S_IDLE && !wait_valid_q && !meta_r_pending_q && !meta_b_pending_q;

endmodule
