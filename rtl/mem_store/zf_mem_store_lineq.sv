// Line read stages and line queue

module zf_mem_store_lineq
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                squash_all,
    // Hit at the end of the lookup
    input  logic                                hit_go,
    input  zf_op_ref_t                          hit_ref,
    input  zf_line_num_t                        hit_line,
    input  zf_md_way_t                          hit_way,
    output logic                                wait_busy,
    output logic                                room,
    // Data RAM read of the line, taken after an install, update or victim read
    input  logic                                ram_taken,
    output logic                                hit_read,
    output logic                                wait_read,
    output zf_md_loc_t                          read_loc,
    input  logic                                data_valid,
    input  zf_smt_line_t                        data_line,
    input  logic                                data_corrected,
    input  logic         [ENTRIES_PER_LINE-1:0] data_damaged,
    // Oldest op with its line
    output logic                                head_valid,
    output zf_op_ref_t                          head_ref,
    output logic                                head_ref_load,
    output logic         [            OP_W-1:0] head_next_pos,
    output zf_line_num_t                        head_line_num,
    output zf_md_way_t                          head_way,
    output zf_smt_line_t                        head_line,
    output logic                                head_corrected,
    output logic         [ENTRIES_PER_LINE-1:0] head_damaged,
    input  logic                                head_done,
    // Entry update written by the decision
    input  logic                                update_valid,
    input  zf_md_loc_t                          update_loc,
    input  zf_smt_line_t                        update_line,
    // Victim ways of the line misses still in use here
    input  zf_md_loc_t                          miss_loc      [MD_MISSES],
    output logic         [       MD_MISSES-1:0] way_in_use,
    output logic                                empty
);

  localparam int unsigned READ_STAGES = 2;
  localparam int unsigned LQ_W = $clog2(LINE_QUEUE);

  // A hit whose line read waits one cycle for the data RAM
  logic                                                wait_valid_q;
  zf_op_ref_t                                          wait_ref_q;
  zf_line_num_t                                        wait_line_q;
  zf_md_way_t                                          wait_way_q;

  // Line read stages
  logic         [ READ_STAGES:1]                       rd_stage_valid_q;
  zf_op_ref_t                                          rd_ref_q         [READ_STAGES+1];
  zf_line_num_t                                        rd_line_q        [READ_STAGES+1];
  zf_md_way_t                                          rd_way_q         [READ_STAGES+1];

  // Ops with their line, waiting for the decision
  logic         [LINE_QUEUE-1:0]                       lq_valid_q;
  zf_op_ref_t                                          lq_ref_q         [   LINE_QUEUE];
  zf_line_num_t                                        lq_line_num_q    [   LINE_QUEUE];
  zf_md_way_t                                          lq_way_q         [   LINE_QUEUE];
  zf_smt_line_t                                        lq_data_q        [   LINE_QUEUE];
  logic         [LINE_QUEUE-1:0]                       lq_corrected_q;
  logic         [LINE_QUEUE-1:0][ENTRIES_PER_LINE-1:0] lq_damaged_q;
  logic         [      LQ_W-1:0]                       lq_head_q;
  logic         [      LQ_W-1:0]                       lq_tail_q;
  logic         [        LQ_W:0]                       lq_count;

  always_comb begin
    lq_count = '0;
    for (int unsigned entry = 0; entry < LINE_QUEUE; entry++) begin
      lq_count = lq_count + (LQ_W + 1)'(lq_valid_q[entry]);
    end
  end

  // Room for the op and for those whose line read is on its way
  assign room = lq_count + (LQ_W + 1)'(wait_valid_q) + (LQ_W + 1)'(rd_stage_valid_q[1])
      + (LQ_W + 1)'(rd_stage_valid_q[2]) < (LQ_W + 1)'(LINE_QUEUE);

  assign wait_busy = wait_valid_q;
  assign wait_read = wait_valid_q && !ram_taken && !squash_all;
  assign hit_read = hit_go && !wait_valid_q && !ram_taken;

  // Select the location by the wait register alone. A waiting op blocks the
  // hit's read, so the result is the same whenever a read starts, and the
  // data RAM's other users stay off the address path.
  assign read_loc = wait_valid_q ?
      '{set: wait_line_q[MD_SET_W-1:0], way: wait_way_q}
      : '{set: hit_line[MD_SET_W-1:0], way: hit_way};

  // Wait register
  always_ff @(posedge clk) begin
    if (!rst_n) wait_valid_q <= 1'b0;
    else if (squash_all) wait_valid_q <= 1'b0;
    else wait_valid_q <= (hit_go && !hit_read) || (wait_valid_q && !wait_read);
  end

  // Gate the op and line registers while no op is on its way here
  logic data_clk;

  zf_clock_gate u_data_gate (
      .clk_i        (clk),
      .enable_i     (hit_go || wait_valid_q || rd_stage_valid_q != '0 || update_valid),
      .test_enable_i(1'b0),
      .clk_o        (data_clk)
  );

  always_ff @(posedge data_clk) begin
    if (hit_go && !hit_read) begin
      wait_ref_q  <= hit_ref;
      wait_line_q <= hit_line;
      wait_way_q  <= hit_way;
    end
  end

  // Line read, the waiting op first
  always_ff @(posedge clk) begin
    if (!rst_n) rd_stage_valid_q <= '0;
    else if (squash_all) rd_stage_valid_q <= '0;
    else rd_stage_valid_q <= {rd_stage_valid_q[READ_STAGES-1:1], wait_read || hit_read};
  end

  always_ff @(posedge data_clk) begin
    if (wait_read) begin
      rd_ref_q[1]  <= wait_ref_q;
      rd_line_q[1] <= wait_line_q;
      rd_way_q[1]  <= wait_way_q;
    end else if (hit_read) begin
      rd_ref_q[1]  <= hit_ref;
      rd_line_q[1] <= hit_line;
      rd_way_q[1]  <= hit_way;
    end
    if (rd_stage_valid_q[1]) begin
      rd_ref_q[2]  <= rd_ref_q[1];
      rd_line_q[2] <= rd_line_q[1];
      rd_way_q[2]  <= rd_way_q[1];
    end
  end

  // Line queue
  logic push;

  assign push = rd_stage_valid_q[READ_STAGES] && data_valid;

  // A decision's update reaches the copies of its line here that were read
  // before it: the queued copies at once, and the copy that arrives in the
  // same or the next cycle as it is pushed. No read starts in the cycle of
  // an update, because the update takes the data RAM. Later ops of a line
  // therefore need not wait for the writes ahead of them.
  logic         update_q;
  zf_md_loc_t   update_loc_q;
  zf_smt_line_t update_line_q;
  zf_md_loc_t   push_loc;
  logic         push_now;
  logic         push_late;

  always_ff @(posedge clk) begin
    if (!rst_n) update_q <= 1'b0;
    else update_q <= update_valid;
  end

  always_ff @(posedge data_clk) begin
    if (update_valid) begin
      update_loc_q  <= update_loc;
      update_line_q <= update_line;
    end
  end

  assign push_loc  = '{set: rd_line_q[READ_STAGES][MD_SET_W-1:0], way: rd_way_q[READ_STAGES]};
  assign push_now  = update_valid && push_loc == update_loc;
  assign push_late = update_q && push_loc == update_loc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lq_valid_q <= '0;
      lq_head_q  <= '0;
      lq_tail_q  <= '0;
    end else if (squash_all) begin
      lq_valid_q <= '0;
      lq_head_q  <= '0;
      lq_tail_q  <= '0;
    end else begin
      if (head_done) begin
        lq_valid_q[lq_head_q] <= 1'b0;
        lq_head_q <= lq_head_q + 1'b1;
      end
      if (push) begin
        lq_valid_q[lq_tail_q] <= 1'b1;
        lq_tail_q <= lq_tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge data_clk) begin
    for (int unsigned entry = 0; entry < LINE_QUEUE; entry++) begin
      if (update_valid && lq_valid_q[entry]
          && lq_line_num_q[entry][MD_SET_W-1:0] == update_loc.set
          && lq_way_q[entry] == update_loc.way) begin
        lq_data_q[entry] <= update_line;
        lq_corrected_q[entry] <= 1'b0;
        lq_damaged_q[entry] <= '0;
      end
    end
    if (push) begin
      lq_ref_q[lq_tail_q] <= rd_ref_q[READ_STAGES];
      lq_line_num_q[lq_tail_q] <= rd_line_q[READ_STAGES];
      lq_way_q[lq_tail_q] <= rd_way_q[READ_STAGES];
      if (push_now || push_late) begin
        lq_data_q[lq_tail_q] <= push_now ? update_line : update_line_q;
        lq_corrected_q[lq_tail_q] <= 1'b0;
        lq_damaged_q[lq_tail_q] <= '0;
      end else begin
        lq_data_q[lq_tail_q] <= data_line;
        lq_corrected_q[lq_tail_q] <= data_corrected;
        lq_damaged_q[lq_tail_q] <= data_damaged;
      end
    end
  end

  // Keep a copy of the head's op reference, loaded as the head moves or its
  // entry is pushed. The decision indexes the operation queue with it, and a
  // read through the head pointer made that the longest path of the store.
  zf_op_ref_t head_ref_q;
  zf_op_ref_t stay_ref;
  zf_op_ref_t next_ref;
  logic [LQ_W-1:0] head_after;

  assign head_after = lq_head_q + 1'b1;
  assign stay_ref = push && lq_tail_q == lq_head_q ? rd_ref_q[READ_STAGES] : lq_ref_q[lq_head_q];
  assign next_ref = push && lq_tail_q == head_after ? rd_ref_q[READ_STAGES] : lq_ref_q[head_after];

  assign head_ref_load = push || head_done;
  assign head_next_pos = head_done ? next_ref.pos[OP_W-1:0] : stay_ref.pos[OP_W-1:0];

  always_ff @(posedge clk) begin
    if (head_ref_load) head_ref_q <= head_done ? next_ref : stay_ref;
  end

  assign head_valid     = lq_valid_q[lq_head_q];
  assign head_ref       = head_ref_q;
  assign head_line_num  = lq_line_num_q[lq_head_q];
  assign head_way       = lq_way_q[lq_head_q];
  assign head_line      = lq_data_q[lq_head_q];
  assign head_corrected = lq_corrected_q[lq_head_q];
  assign head_damaged   = lq_damaged_q[lq_head_q];

  // Victim ways still read or written by ops here
  always_comb begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      way_in_use[entry] = wait_valid_q && wait_line_q[MD_SET_W-1:0] == miss_loc[entry].set
          && wait_way_q == miss_loc[entry].way;
      for (int unsigned stage = 1; stage <= READ_STAGES; stage++) begin
        if (rd_stage_valid_q[stage] && rd_line_q[stage][MD_SET_W-1:0] == miss_loc[entry].set
            && rd_way_q[stage] == miss_loc[entry].way) begin
          way_in_use[entry] = 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < LINE_QUEUE; slot++) begin
        if (lq_valid_q[slot] && lq_line_num_q[slot][MD_SET_W-1:0] == miss_loc[entry].set
            && lq_way_q[slot] == miss_loc[entry].way) begin
          way_in_use[entry] = 1'b1;
        end
      end
    end
  end

  assign empty = !wait_valid_q && rd_stage_valid_q == '0 && lq_valid_q == '0;

endmodule
