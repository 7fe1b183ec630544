// Metadata misses, dropped lines and the whole-cache write-back

module zf_mem_store_miss
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  zf_addr_t                       smt_base,
    // Pipeline state
    input  logic                           l3_miss,
    input  zf_op_ref_t                     l3_ref,
    input  zf_line_num_t                   l3_line,
    input  logic                           drop_start,
    input  zf_line_num_t                   drop_line,
    input  zf_md_way_t                     drop_way,
    input  zf_smt_line_t                   drop_data,
    input  logic                           back_empty,
    input  logic                           front_empty,
    input  logic                           x_valid,
    output logic                           idle,
    output logic                           quiet,
    output logic                           decide_open,
    output logic                           port_open,
    // Missing op, its request read back from the queue
    output zf_op_ref_t                     miss_ref,
    input  zf_xfer_req_t                   miss_req,
    input  zf_data_slot_t                  miss_slot,
    output logic                           answer_fire,
    output zf_answer_t                     answer,
    input  logic                           answer_ready_r,
    input  logic                           answer_ready_b,
    input  logic          [DATA_SLOTS-1:0] slot_filled,
    // Metadata write-back of the whole cache
    input  logic                           flush_valid,
    output logic                           flush_ready,
    output logic                           flush_done,
    input  logic                           flush_done_ready,
    output logic                           flush_error,
    // Metadata cache
    output logic                           md_lookup,
    output zf_line_num_t                   md_lookup_line,
    input  logic                           md_result_valid,
    input  zf_md_way_t                     md_result_victim,
    input  zf_md_row_t                     md_result_row,
    input  logic          [   MD_WAYS-1:0] md_result_dirty_ways,
    output logic                           md_data_read,
    output zf_md_set_t                     md_data_set,
    output zf_md_way_t                     md_data_way,
    input  logic                           md_data_valid,
    input  zf_smt_line_t                   md_data_line,
    input  logic                           md_data_damaged,
    output logic                           md_install,
    output zf_md_set_t                     md_install_set,
    output zf_md_way_t                     md_install_way,
    output zf_md_tag_t                     md_install_tag,
    output zf_smt_line_t                   md_install_line,
    output logic                           md_clean,
    output zf_md_set_t                     md_clean_set,
    output zf_md_way_t                     md_clean_way,
    output logic                           md_drop,
    output zf_md_set_t                     md_drop_set,
    output zf_md_way_t                     md_drop_way,
    input  logic                           md_probe_dirty,
    output zf_md_set_t                     md_probe_set,
    output zf_md_way_t                     md_probe_way,
    // SMT line reads and writes
    output logic                           line_rd_valid,
    input  logic                           rd_ready,
    output zf_addr_t                       line_rd_addr,
    output logic                           line_wr_valid,
    input  logic                           wr_ready,
    output zf_addr_t                       line_wr_addr,
    output zf_smt_line_t                   line_wr_data,
    output zf_line_num_t                   query_line,
    input  logic                           line_busy,
    input  logic                           meta_r_valid,
    input  logic          [ DOWN_ID_W-1:0] meta_r_id,
    input  zf_seg_data_t                   meta_r_data,
    input  logic                           meta_r_error,
    input  logic                           meta_b_valid,
    input  logic          [ DOWN_ID_W-1:0] meta_b_id,
    input  logic                           meta_b_error,
    // Events
    output logic                           event_valid,
    output zf_err_kind_e                   event_kind,
    output zf_addr_t                       event_addr
);

  typedef enum logic [4:0] {
    M_IDLE,
    M_DRAIN,
    M_VICTIM_READ,
    M_VICTIM_WAIT,
    M_FETCH,
    M_FETCH_WAIT,
    M_INSTALL,
    M_ERROR,
    M_DROP_DRAIN,
    M_DROP_WAIT,
    M_DROP,
    M_LW_HOLD,
    M_LW_ISSUE,
    M_FLUSH_SET,
    M_FLUSH_TAG,
    M_FLUSH_WAY,
    M_FLUSH_READ,
    M_FLUSH_DATA,
    M_FLUSH_WAIT,
    M_FLUSH_DONE
  } miss_state_e;

  localparam int unsigned POISON_BIT = SMT_ENTRY_W - 1;

  // Poisoned copy of a damaged line
  function automatic zf_smt_line_t poisoned(zf_smt_line_t line);
    zf_smt_line_t marked;
    marked = line;
    for (int unsigned entry = 0; entry < ENTRIES_PER_LINE; entry++) begin
      marked[entry][POISON_BIT] = 1'b1;
    end
    return marked;
  endfunction

  function automatic zf_addr_t line_addr(zf_addr_t base, zf_line_num_t line);
    return base + ADDR_W'({line, 5'b0});
  endfunction

  miss_state_e                state_q;
  miss_state_e                lw_return_q;
  zf_op_ref_t                 miss_ref_q;
  zf_line_num_t               miss_line_q;
  zf_md_way_t                 miss_way_q;
  zf_md_tag_t                 victim_tag_q;
  zf_line_num_t               lw_line_q;
  zf_smt_line_t               lw_data_q;
  zf_smt_line_t               fetch_line_q;
  logic                       fetch_error_q;
  logic                       victim_written_q;
  logic                       meta_r_pending_q;
  logic                       meta_b_pending_q;
  logic                       lw_error_q;
  zf_md_set_t                 flush_set_q;
  zf_md_way_t                 flush_way_q;
  zf_md_row_t                 flush_row_q;
  logic         [MD_WAYS-1:0] flush_dirty_q;
  logic                       flush_error_q;
  logic                       meta_r_line;
  logic                       meta_b_line;

  assign meta_r_line = meta_r_valid && meta_r_id == ID_SMT_LINE;
  assign meta_b_line = meta_b_valid && meta_b_id == ID_SMT_LINE;
  assign miss_ref = miss_ref_q;

  // Pipeline gates: lookups run only while idle, decisions and block
  // transfers also while the stages below the lookup drain
  assign idle = state_q == M_IDLE;
  assign quiet = idle && !meta_r_pending_q && !meta_b_pending_q;
  assign decide_open = state_q inside {M_IDLE, M_DRAIN};
  assign port_open = state_q inside {M_IDLE, M_DRAIN, M_DROP_DRAIN};

  // Error answer of the missing op once its write data is in
  assign answer_fire = state_q == M_ERROR
      && (miss_req.write ? answer_ready_b && (miss_req.size == '0 || slot_filled[miss_slot])
          : answer_ready_r);
  assign answer = '{
          kind: miss_req.write ? ANSWER_WRITE : ANSWER_ERROR,
          id: miss_req.id,
          resp: RESP_SLVERR,
          size: '0,
          slot: miss_slot
      };

  // Line read and write responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_r_pending_q <= 1'b0;
      meta_b_pending_q <= 1'b0;
    end else begin
      if (state_q == M_FETCH && rd_ready) meta_r_pending_q <= 1'b1;
      else if (meta_r_line) meta_r_pending_q <= 1'b0;
      if (state_q == M_LW_ISSUE && wr_ready) meta_b_pending_q <= 1'b1;
      else if (meta_b_line) meta_b_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == M_FETCH) fetch_error_q <= 1'b0;
    else if (meta_r_line) begin
      fetch_line_q  <= meta_r_data;
      fetch_error_q <= meta_r_error;
    end
    if (state_q == M_LW_ISSUE) lw_error_q <= 1'b0;
    else if (meta_b_line && meta_b_error) lw_error_q <= 1'b1;
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= M_IDLE;
      flush_error_q <= 1'b0;
      victim_written_q <= 1'b0;
    end else begin
      unique case (state_q)
        M_IDLE, M_DRAIN: begin
          if (drop_start) begin
            miss_line_q <= drop_line;
            miss_way_q <= drop_way;
            lw_line_q <= drop_line;
            lw_data_q <= poisoned(drop_data);
            state_q <= M_DROP_DRAIN;
          end else if (state_q == M_DRAIN) begin
            if (back_empty) state_q <= M_VICTIM_READ;
          end else if (l3_miss) begin
            miss_ref_q <= l3_ref;
            miss_line_q <= l3_line;
            miss_way_q <= md_result_victim;
            victim_tag_q <= md_result_row[md_result_victim];
            victim_written_q <= 1'b0;
            state_q <= M_DRAIN;
          end else if (flush_valid && front_empty && back_empty) begin
            flush_set_q <= '0;
            flush_error_q <= 1'b0;
            state_q <= M_FLUSH_SET;
          end
        end
        M_VICTIM_READ: begin
          // Earlier writes may have dirtied the victim since the lookup
          state_q <= md_probe_dirty ? M_VICTIM_WAIT : M_FETCH;
        end
        M_VICTIM_WAIT: begin
          if (md_data_valid) begin
            lw_line_q <= {victim_tag_q, miss_line_q[MD_SET_W-1:0]};
            lw_data_q <= md_data_damaged ? poisoned(md_data_line) : md_data_line;
            lw_return_q <= M_FETCH;
            victim_written_q <= 1'b1;
            state_q <= M_LW_HOLD;
          end
        end
        M_FETCH: if (rd_ready) state_q <= M_FETCH_WAIT;
        M_FETCH_WAIT: begin
          if (!meta_r_pending_q && !meta_b_pending_q) begin
            state_q <= fetch_error_q ? M_ERROR : M_INSTALL;
          end
        end
        M_INSTALL: state_q <= M_IDLE;
        M_ERROR: if (answer_fire) state_q <= M_IDLE;
        M_DROP_DRAIN: begin
          if (!x_valid) begin
            if (md_probe_dirty) begin
              lw_return_q <= M_DROP_WAIT;
              state_q <= M_LW_HOLD;
            end else begin
              state_q <= M_DROP;
            end
          end
        end
        M_DROP_WAIT: if (!meta_b_pending_q) state_q <= M_DROP;
        M_DROP: state_q <= M_IDLE;
        M_LW_HOLD: if (!line_busy) state_q <= M_LW_ISSUE;
        M_LW_ISSUE: if (wr_ready) state_q <= lw_return_q;
        M_FLUSH_SET: state_q <= M_FLUSH_TAG;
        M_FLUSH_TAG: begin
          if (md_result_valid) begin
            flush_row_q <= md_result_row;
            flush_dirty_q <= md_result_dirty_ways;
            flush_way_q <= '0;
            state_q <= M_FLUSH_WAY;
          end
        end
        M_FLUSH_WAY: begin
          if (flush_dirty_q[flush_way_q]) begin
            state_q <= M_FLUSH_READ;
          end else if (flush_way_q == MD_WAY_W'(MD_WAYS - 1)) begin
            flush_set_q <= flush_set_q + 1'b1;
            state_q <= flush_set_q == MD_SET_W'(MD_SETS - 1) ? M_FLUSH_DONE : M_FLUSH_SET;
          end else begin
            flush_way_q <= flush_way_q + 1'b1;
          end
        end
        M_FLUSH_READ: state_q <= M_FLUSH_DATA;
        M_FLUSH_DATA: begin
          if (md_data_valid) begin
            lw_line_q <= {flush_row_q[flush_way_q], flush_set_q};
            lw_data_q <= md_data_damaged ? poisoned(md_data_line) : md_data_line;
            lw_return_q <= M_FLUSH_WAIT;
            state_q <= M_LW_HOLD;
          end
        end
        M_FLUSH_WAIT: begin
          if (!meta_b_pending_q) begin
            if (lw_error_q) flush_error_q <= 1'b1;
            flush_dirty_q[flush_way_q] <= 1'b0;
            state_q <= M_FLUSH_WAY;
          end
        end
        M_FLUSH_DONE: if (flush_done_ready) state_q <= M_IDLE;
        default: state_q <= M_IDLE;
      endcase
    end
  end

  assign flush_ready = state_q == M_IDLE && !drop_start && !l3_miss && front_empty && back_empty;
  assign flush_done = state_q == M_FLUSH_DONE;
  assign flush_error = flush_error_q;

  // Metadata cache commands
  assign md_lookup = state_q == M_FLUSH_SET;
  assign md_lookup_line = LINE_NUM_W'(flush_set_q);

  always_comb begin
    md_data_read = 1'b0;
    md_data_set  = flush_set_q;
    md_data_way  = flush_way_q;
    if (state_q == M_VICTIM_READ && md_probe_dirty) begin
      md_data_read = 1'b1;
      md_data_set  = miss_line_q[MD_SET_W-1:0];
      md_data_way  = miss_way_q;
    end else if (state_q == M_FLUSH_READ) begin
      md_data_read = 1'b1;
    end
  end

  assign md_probe_set = miss_line_q[MD_SET_W-1:0];
  assign md_probe_way = miss_way_q;

  assign md_install = state_q == M_INSTALL;
  assign md_install_set = miss_line_q[MD_SET_W-1:0];
  assign md_install_way = miss_way_q;
  assign md_install_tag = miss_line_q[LINE_NUM_W-1:MD_SET_W];
  assign md_install_line = fetch_line_q;

  // A victim written before a failed fetch stays, clean
  always_comb begin
    md_clean = 1'b0;
    md_clean_set = flush_set_q;
    md_clean_way = flush_way_q;
    if (state_q == M_FLUSH_WAIT && !meta_b_pending_q) begin
      md_clean = 1'b1;
    end else if (answer_fire && victim_written_q) begin
      md_clean = 1'b1;
      md_clean_set = miss_line_q[MD_SET_W-1:0];
      md_clean_way = miss_way_q;
    end
  end

  assign md_drop = state_q == M_DROP;
  assign md_drop_set = miss_line_q[MD_SET_W-1:0];
  assign md_drop_way = miss_way_q;

  // SMT line commands
  assign query_line = lw_line_q;
  assign line_rd_valid = state_q == M_FETCH;
  assign line_rd_addr = line_addr(smt_base, miss_line_q);
  assign line_wr_valid = state_q == M_LW_ISSUE;
  assign line_wr_addr = line_addr(smt_base, lw_line_q);
  assign line_wr_data = lw_data_q;

  // Events
  always_comb begin
    event_valid = 1'b0;
    event_kind  = ERR_WRITE_BACK_DOWNSTREAM;
    event_addr  = block_base({lw_line_q, {ENTRY_IDX_W{1'b0}}});
    if (meta_b_line && meta_b_error) begin
      event_valid = 1'b1;
    end else if (state_q == M_FETCH_WAIT && !meta_r_pending_q && !meta_b_pending_q
                 && fetch_error_q) begin
      event_valid = 1'b1;
      event_kind  = miss_req.write ? ERR_WRITE_BACK_DOWNSTREAM : ERR_FILL_DOWNSTREAM;
      event_addr  = block_base(miss_req.block);
    end
  end

endmodule
