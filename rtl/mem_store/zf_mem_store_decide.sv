// Decision and issue of block transfers

module zf_mem_store_decide
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  zf_addr_t                                        heap_base,
    // Oldest op with its line
    input  logic                                            d_valid,
    input  logic                                            d_replay,
    input  zf_xfer_req_t                                    op_req,
    input  zf_data_slot_t                                   op_slot,
    input  zf_smt_line_t                                    d_line,
    input  zf_md_loc_t                                      d_loc,
    input  logic                     [ENTRIES_PER_LINE-1:0] d_damaged_entries,
    input  logic                                            hold,
    output logic                                            d_done,
    output zf_block_addr_t                                  d_block,
    // Damaged line
    input  logic                                            drop_ready,
    output logic                                            drop_start,
    output zf_md_loc_t                                      drop_loc,
    output zf_smt_line_t                                    drop_data,
    // Entry update of the cached line
    output logic                                            md_update,
    output zf_md_loc_t                                      md_update_loc,
    output zf_smt_line_t                                    md_update_line,
    // Allocation queue, write data slots and local answers
           zf_mem_store_hq_if.user                          hq,
           zf_mem_store_slot_if.user                        slot,
    // Error answer of a failed line read, which goes first
    input  logic                                            fail_fire,
    input  zf_answer_t                                      fail_answer,
    input  logic                                            fail_release,
    input  zf_data_slot_t                                   fail_slot,
    output logic                                            x_fire,
    // SMT lines go downstream ahead of block transfers
    input  logic                                            line_rd_valid,
    input  zf_down_cmd_t                                    line_rd_cmd,
    input  logic                                            line_wr_valid,
    input  zf_down_cmd_t                                    line_wr_cmd,
    input  zf_smt_line_t                                    line_wr_data,
    input  zf_line_num_t                                    line_query,
    output logic                                            line_x_write,
    // Downstream commands
           zf_mem_store_down_if.pipe                        down,
    // A fill of an invalid entry
    output logic                                            bad_fill,
    output logic                                            x_valid
);

  typedef enum logic [1:0] {
    X_READ,
    X_WRITE,
    X_ANSWER
  } x_kind_e;

  // Request and entry of the op
  zf_xfer_req_t  d_req;
  zf_data_slot_t d_slot;

  assign d_req   = d_replay ? hq.replay_head.req : op_req;
  assign d_slot  = d_replay ? hq.replay_head.slot : op_slot;
  assign d_block = d_req.block;

  logic          [ENTRY_IDX_W-1:0] d_index;
  zf_smt_entry_t                   d_entry;
  logic                            d_bad;
  zf_cap_t                         d_cap_now;
  logic                            d_damaged;
  logic                            d_fits;
  logic                            d_forward;

  assign d_damaged      = |d_damaged_entries;
  assign d_index        = d_req.block[ENTRY_IDX_W-1:0];
  assign d_entry        = d_line[d_index];
  assign d_bad          = smt_invalid(d_entry);
  assign d_cap_now      = d_bad ? '0 : d_entry.capacity;
  assign d_fits         = d_req.size == '0 || CAP_W'(d_req.size) <= d_cap_now;
  assign hq.query_block = d_req.block;
  assign d_forward      = !d_replay && hq.match;

  // Decision outcome
  logic                          d_to_x;
  logic                          d_to_queue;
  logic                          d_update;
  zf_smt_entry_t                 d_new_entry;
  x_kind_e                       d_x_kind;
  zf_answer_t                    d_answer;
  zf_run_t                       d_base;
  logic          [SEG_IDX_W-1:0] d_len;
  logic                          d_release;
  logic                          d_reserve;

  // A write-back that needs a run takes one the allocator keeps ready,
  // unless the allocation queue head asks for a run. The head is served
  // from the same ready runs, and a heap wait keeps the head asking, so
  // write-backs that wait for heap space keep their order. A growth also
  // needs room to free its old run.
  zf_cap_t                       d_cap_need;
  logic                          d_reserve_ok;

  assign d_cap_need = d_cap_now == '0 ? CAP_W'(d_req.size) : CAP_GROWTH;
  assign d_reserve_ok = !hq.head_wants_run && hq.ready_valid[2'(d_cap_need - 1'b1)]
      && (d_cap_now == '0 || hq.free_ready);

  always_comb begin
    d_to_x = 1'b0;
    d_to_queue = 1'b0;
    d_update = 1'b0;
    d_x_kind = X_ANSWER;
    d_answer = '{kind: ANSWER_ZERO, id: d_req.id, resp: RESP_OKAY, size: '0, slot: d_slot};
    d_len = SEG_IDX_W'(d_req.size - 1'b1);
    d_release = 1'b0;
    d_reserve = 1'b0;
    hq.replay_need_run = 1'b0;
    if (!d_req.write) begin
      d_to_x = 1'b1;
      if (d_forward) begin
        d_answer.kind = ANSWER_FORWARD;
        d_answer.size = hq.match_size;
        d_answer.slot = hq.match_slot;
      end else if (d_bad) begin
        d_answer.kind = ANSWER_ERROR;
        d_answer.resp = RESP_SLVERR;
      end else if (d_entry.size != '0) begin
        d_x_kind = X_READ;
        d_len = SEG_IDX_W'(d_entry.size - 1'b1);
      end
    end else if (d_forward) begin
      // A later write-back of a block already queued for a run waits behind it
      d_to_queue = 1'b1;
    end else if (d_replay && hq.replay_head.have_run) begin
      d_to_x = 1'b1;
      d_update = 1'b1;
      d_x_kind = X_WRITE;
      d_release = 1'b1;
    end else if (d_fits) begin
      d_to_x = 1'b1;
      d_update = 1'b1;
      d_x_kind = d_req.size == '0 ? X_ANSWER : X_WRITE;
      d_answer.kind = ANSWER_WRITE;
      d_release = d_req.size != '0;
    end else if (d_replay) begin
      hq.replay_need_run = 1'b1;
    end else if (d_reserve_ok) begin
      d_to_x = 1'b1;
      d_update = 1'b1;
      d_reserve = 1'b1;
      d_x_kind = X_WRITE;
      d_release = 1'b1;
    end else begin
      d_to_queue = 1'b1;
    end
  end

  // Entry and run of an update, chosen without the queue checks, which only
  // decide whether the entry is written. This keeps the allocation queue
  // and its block match off the path into the data RAM.
  always_comb begin
    d_new_entry = '0;
    d_new_entry.size = d_req.size;
    d_base = d_entry.base;
    if (!d_req.write) begin
      d_new_entry = d_entry;
    end else if (d_replay && hq.replay_head.have_run) begin
      d_new_entry.capacity = hq.replay_head.cap;
      d_new_entry.base = hq.replay_head.run;
      d_base = hq.replay_head.run;
    end else if (d_fits) begin
      d_new_entry = d_bad ? '0 : d_entry;
      d_new_entry.size = d_req.size;
    end else begin
      d_new_entry.capacity = d_cap_need;
      d_new_entry.base = hq.ready_base[2'(d_cap_need-1'b1)];
      d_base = hq.ready_base[2'(d_cap_need-1'b1)];
    end
  end

  // Issue stage
  logic                           x_valid_q;
  logic                           x_checked_q;
  x_kind_e                        x_kind_q;
  zf_xfer_id_t                    x_id_q;
  zf_block_addr_t                 x_block_q;
  zf_data_slot_t                  x_slot_q;
  logic                           x_release_q;
  zf_run_t                        x_base_q;
  zf_run_t                        x_end_q;
  zf_addr_t                       x_addr_q;
  logic           [SEG_IDX_W-1:0] x_len_q;
  zf_answer_t                     x_answer_q;
  logic                           x_free;

  // The op completes unless it waits for the issue stage or its line is
  // damaged
  assign d_done = d_valid && !d_damaged && (!d_to_x || x_free) && !hold;

  // Entry update of the cached line
  zf_smt_line_t updated_line;

  always_comb begin
    updated_line = d_line;
    updated_line[d_index] = d_new_entry;
  end

  assign md_update = d_done && d_update;
  assign md_update_loc = d_loc;
  assign md_update_line = updated_line;

  // Allocation queue entries
  assign hq.push = d_done && d_to_queue;
  assign hq.push_entry = '{
          req: d_req,
          slot: d_slot,
          need_run: !d_forward,
          cap: d_cap_need,
          old_cap: d_cap_now,
          old_base: d_entry.base
      };

  assign hq.replay_done = d_done && d_replay;

  // Reserve takes, frees after them, and the capacities that found none
  assign hq.ready_take = d_done && d_reserve;
  assign hq.ready_cap = d_cap_need;
  assign hq.free_valid = d_done && d_reserve && d_cap_now != '0;
  assign hq.free_cap = d_cap_now;
  assign hq.free_base = d_entry.base;
  assign hq.arm = d_done && d_to_queue && !d_forward;
  assign hq.arm_cap = d_cap_need;

  // A damaged line is dropped, its damaged entries marked invalid
  assign drop_start = d_valid && d_damaged && !hold && drop_ready;
  assign drop_loc = d_loc;
  assign drop_data = poisoned(d_line, d_damaged_entries);

  assign bad_fill = d_done && !d_req.write && !d_forward && d_bad;

  // Issue
  logic x_answer_room;

  assign x_answer_room = x_answer_q.kind == ANSWER_WRITE ? slot.answer_ready_b : slot.answer_ready_r;

  always_comb begin
    x_fire = 1'b0;
    if (x_valid_q && !fail_fire) begin
      unique case (x_kind_q)
        X_READ:  x_fire = x_checked_q && !down.hazard && down.rd_ready && !line_rd_valid;
        X_WRITE: begin
          x_fire = x_checked_q && !down.hazard && down.wr_ready && slot.answer_ready_b
              && slot.block_held && !line_wr_valid;
        end
        default: x_fire = x_answer_room;
      endcase
    end
  end

  assign x_free  = !x_valid_q || x_fire;
  assign x_valid = x_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid_q   <= 1'b0;
      x_checked_q <= 1'b0;
    end else begin
      if (d_done && d_to_x) begin
        x_valid_q   <= 1'b1;
        x_checked_q <= 1'b0;
      end else begin
        if (x_fire) x_valid_q <= 1'b0;
        if (x_valid_q) x_checked_q <= 1'b1;
      end
    end
  end

  // Gate the issue stage registers, which load only when an op passes the
  // decision, and the address in the cycle after
  logic x_load;
  logic x_add;
  logic x_clk;

  assign x_load = d_done && d_to_x;
  assign x_add  = x_valid_q && !x_checked_q;

  zf_clock_gate u_issue_gate (
      .clk_i        (clk),
      .enable_i     (x_load || x_add),
      .test_enable_i(1'b0),
      .clk_o        (x_clk)
  );

  always_ff @(posedge x_clk) begin
    if (x_load) begin
      x_kind_q <= d_x_kind;
      x_id_q <= d_req.id;
      x_block_q <= d_req.block;
      x_slot_q <= d_slot;
      x_release_q <= d_release;
      x_base_q <= d_base;
      x_end_q <= d_base + RUN_W'(d_len) + 1'b1;
      x_len_q <= d_len;
      x_answer_q <= d_x_kind == X_WRITE ?
      '{kind: ANSWER_WRITE, id: d_req.id, resp: RESP_OKAY, size: d_req.size, slot: d_slot}
      : d_answer;
    end
  end

  // The transfer address is added in the first cycle of the issue stage,
  // because a transfer goes downstream only once its check has been made
  always_ff @(posedge x_clk) begin
    if (x_add) x_addr_q <= heap_base + ADDR_W'({x_base_q, 5'b0});
  end

  assign down.check_base = x_base_q;
  assign down.check_end = x_end_q;
  assign down.check_write = x_kind_q == X_WRITE;
  assign down.track_block = x_block_q;
  assign slot.block_slot = x_slot_q;

  // The slot data of a block write is read in the cycle before its issue
  assign slot.block_read = x_valid_q && x_kind_q == X_WRITE && slot.filled[x_slot_q] && !slot.block_held;
  assign slot.block_taken = x_fire && x_kind_q == X_WRITE;

  // A line write also waits for a block write of its line held here
  assign line_x_write = x_valid_q && x_kind_q == X_WRITE
      && x_block_q[BLOCK_ADDR_W-1:ENTRY_IDX_W] == line_query;

  // Downstream commands: SMT lines first, then block transfers
  zf_down_cmd_t block_cmd;

  assign block_cmd = '{id: DOWN_ID_W'(x_id_q), addr: x_addr_q, len: x_len_q, track: 1'b1};

  always_comb begin
    down.rd_valid = 1'b0;
    down.rd_cmd   = block_cmd;
    if (line_rd_valid) begin
      down.rd_valid = 1'b1;
      down.rd_cmd   = line_rd_cmd;
    end else if (x_valid_q && x_kind_q == X_READ) begin
      down.rd_valid = x_checked_q && !down.hazard && !fail_fire;
    end
  end

  always_comb begin
    down.wr_valid = 1'b0;
    down.wr_cmd = block_cmd;
    down.wr_line = 1'b0;
    down.wr_line_data = line_wr_data;
    if (line_wr_valid) begin
      down.wr_valid = 1'b1;
      down.wr_cmd   = line_wr_cmd;
      down.wr_line  = 1'b1;
    end else if (x_valid_q && x_kind_q == X_WRITE) begin
      down.wr_valid = x_checked_q && !down.hazard && slot.answer_ready_b && slot.block_held && !fail_fire;
    end
  end

  // Answers and slot release
  always_comb begin
    slot.answer_valid = 1'b0;
    slot.answer = x_answer_q;
    slot.release_valid = 1'b0;
    slot.release_slot = x_slot_q;
    if (fail_fire) begin
      slot.answer_valid = 1'b1;
      slot.answer = fail_answer;
      slot.release_valid = fail_release;
      slot.release_slot = fail_slot;
    end else if (x_fire) begin
      slot.answer_valid  = x_kind_q != X_READ;
      slot.release_valid = x_release_q;
    end
  end

endmodule
