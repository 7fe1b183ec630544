// SMT line writes: victims, dropped lines and the metadata write-back

module zf_mem_store_lines
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  zf_addr_t                            smt_base,
    // Dirty victim of a miss, read from the data RAM
    input  logic                                victim_valid,
    input  zf_md_loc_t                          victim_loc,
    input  zf_line_num_t                        victim_line,
    input  logic                                ram_free,
    output logic                                victim_taken,
    // Dropped line with its poisoned copy
    output logic                                drop_ready,
    input  logic                                drop_valid,
    input  logic                                drop_dirty,
    input  zf_line_num_t                        drop_line,
    input  zf_smt_line_t                        drop_data,
    // Metadata write-back of the whole cache
    input  logic                                flush_valid,
    input  logic                                flush_allowed,
    output logic                                flush_ready,
    output logic                                flush_done,
    input  logic                                flush_done_ready,
    output logic                                flush_error,
    output logic                                flushing,
    // Metadata cache
    output logic                                md_lookup,
    output zf_line_num_t                        md_lookup_line,
    input  logic                                md_result_valid,
    input  zf_md_row_t                          md_result_row,
    input  logic         [         MD_WAYS-1:0] md_result_dirty_ways,
    output logic                                md_data_read,
    output zf_md_loc_t                          md_data_loc,
    input  logic                                md_data_valid,
    input  zf_smt_line_t                        md_data_line,
    input  logic         [ENTRIES_PER_LINE-1:0] md_data_damaged,
    output logic                                md_clean,
    output zf_md_loc_t                          md_clean_loc,
    // Line reads wait for earlier writes of their line
    input  zf_line_num_t                        fetch_line          [MD_MISSES],
    input  logic         [       MD_MISSES-1:0] fetch_load,
    input  zf_line_num_t                        fetch_load_line,
    output logic         [       MD_MISSES-1:0] fetch_blocked,
    // Downstream line writes
    output logic                                line_wr_valid,
    input  logic                                wr_ready,
    output zf_down_cmd_t                        line_wr_cmd,
    output zf_smt_line_t                        line_wr_data,
    output zf_line_num_t                        query_line,
    input  logic                                line_busy,
    input  logic                                meta_b_valid,
    input  logic         [       DOWN_ID_W-1:0] meta_b_id,
    input  logic                                meta_b_error,
    input  logic                                meta_b_decerr,
    // Failed line writes
    output logic                                event_valid,
    output zf_addr_t                            event_addr,
    output logic         [    ERR_DETAIL_W-1:0] event_detail,
    output logic                                idle
);

  typedef enum logic [1:0] {
    W_IDLE,
    W_READ,
    W_HOLD
  } writer_state_e;

  typedef enum logic [2:0] {
    FL_IDLE,
    FL_SET,
    FL_TAG,
    FL_WAY,
    FL_WAIT,
    FL_DONE
  } flush_state_e;

  localparam int unsigned WRITE_W = $clog2(LINE_WRITES);

  writer_state_e                   state_q;
  zf_line_num_t                    line_q;
  zf_smt_line_t                    data_q;
  logic          [            1:0] read_q;
  flush_state_e                    flush_q;
  zf_md_set_t                      flush_set_q;
  zf_md_way_t                      flush_way_q;
  zf_md_row_t                      flush_row_q;
  logic          [    MD_WAYS-1:0] flush_dirty_q;
  logic                            flush_error_q;

  // Lines written and waiting for their response, each under its own ID
  logic          [LINE_WRITES-1:0] sent_valid_q;
  zf_line_num_t                    sent_line_q     [LINE_WRITES];
  zf_addr_t                        sent_addr_q     [LINE_WRITES];
  logic                            sent_free_found;
  logic          [    WRITE_W-1:0] sent_free;
  logic                            response;
  logic          [    WRITE_W-1:0] response_slot;

  always_comb begin
    sent_free_found = 1'b0;
    sent_free = '0;
    for (int slot = LINE_WRITES - 1; slot >= 0; slot--) begin
      if (!sent_valid_q[slot]) begin
        sent_free_found = 1'b1;
        sent_free = WRITE_W'(slot);
      end
    end
  end

  // The IDs are shared with the SMT clear, so a response counts only for a
  // write in flight
  assign response_slot = WRITE_W'(meta_b_id);
  assign response = meta_b_valid && sent_valid_q[response_slot]
      && meta_b_id[DOWN_ID_W-1:WRITE_W] == ID_LINE_WRITE[DOWN_ID_W-1:WRITE_W];

  logic hand_over;
  logic writer_empty;

  // Victim read, taken while the writer is free and the data RAM is not
  // written. A dropped line waits while a victim read takes the free writer,
  // so that its copy is not lost.
  logic flush_read;

  assign flush_read   = flush_q == FL_WAY && flush_dirty_q[flush_way_q] && state_q == W_IDLE;
  assign victim_taken = victim_valid && state_q == W_IDLE && ram_free && !flushing;
  assign drop_ready   = state_q == W_IDLE && !victim_taken;

  always_comb begin
    md_data_read = victim_taken || flush_read;
    md_data_loc  = victim_loc;
    if (flush_read) begin
      md_data_loc = '{set: flush_set_q, way: flush_way_q};
    end
  end

  // Writer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      read_q  <= '0;
    end else begin
      read_q <= {read_q[0], md_data_read};
      unique case (state_q)
        W_IDLE: begin
          if (md_data_read) state_q <= W_READ;
          else if (drop_valid && drop_dirty) state_q <= W_HOLD;
        end
        W_READ:  if (read_q[1] && md_data_valid) state_q <= W_HOLD;
        W_HOLD:  if (hand_over) state_q <= W_IDLE;
        default: state_q <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == W_IDLE) begin
      if (victim_taken) line_q <= victim_line;
      else if (flush_read) line_q <= {flush_row_q[flush_way_q], flush_set_q};
      else if (drop_valid) begin
        line_q <= drop_line;
        data_q <= drop_data;
      end
    end
    if (state_q == W_READ && read_q[1] && md_data_valid) begin
      data_q <= poisoned(md_data_line, md_data_damaged);
    end
  end

  // The line address is added in the cycle after the line is taken. A
  // dropped line reaches W_HOLD in that cycle, so the write waits for it.
  zf_addr_t line_addr_q;
  logic     addr_ready_q;

  always_ff @(posedge clk) begin
    line_addr_q <= smt_base + ADDR_W'({line_q, 5'b0});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) addr_ready_q <= 1'b0;
    else addr_ready_q <= state_q != W_IDLE;
  end

  // Issue register. The writer hands a held line over and reads the next
  // victim while this one waits for the write channel, which block writes
  // keep busy for four beats at a time.
  logic         out_valid_q;
  zf_line_num_t out_line_q;
  zf_smt_line_t out_data_q;
  zf_addr_t     out_addr_q;
  logic         line_sent;

  assign line_sent = line_wr_valid && wr_ready;
  assign hand_over = state_q == W_HOLD && addr_ready_q && (!out_valid_q || line_sent);

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else if (hand_over) out_valid_q <= 1'b1;
    else if (line_sent) out_valid_q <= 1'b0;
  end

  assign writer_empty = state_q == W_IDLE && !out_valid_q;

  always_ff @(posedge clk) begin
    if (hand_over) begin
      out_line_q <= line_q;
      out_data_q <= data_q;
      out_addr_q <= line_addr_q;
    end
  end

  assign query_line = out_line_q;
  assign line_wr_valid = out_valid_q && !line_busy && sent_free_found;
  assign line_wr_cmd = meta_cmd(ID_LINE_WRITE | DOWN_ID_W'(sent_free), out_addr_q);
  assign line_wr_data = out_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_q <= '0;
    end else begin
      if (response) sent_valid_q[response_slot] <= 1'b0;
      if (line_sent) sent_valid_q[sent_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_sent) begin
      sent_line_q[sent_free] <= out_line_q;
      sent_addr_q[sent_free] <= out_addr_q;
    end
  end

  // A line read waits while its line is held or written. Whether each
  // fetched line equals the line of the writer, of the issue register and
  // of each sent write is kept in flags, updated as either side loads. A
  // compare of every pair in the cycle of the read made the longest path
  // to the downstream command.
  logic                            writer_load;
  zf_line_num_t                    writer_line_next;
  zf_line_num_t                    out_line_next;
  logic         [   MD_MISSES-1:0] writer_same_q;
  logic         [   MD_MISSES-1:0] out_same_q;
  logic         [LINE_WRITES-1:0]  sent_same_q   [MD_MISSES];

  assign writer_load = state_q == W_IDLE && (victim_taken || flush_read || drop_valid);

  always_comb begin
    writer_line_next = line_q;
    if (state_q == W_IDLE) begin
      if (victim_taken) writer_line_next = victim_line;
      else if (flush_read) writer_line_next = {flush_row_q[flush_way_q], flush_set_q};
      else if (drop_valid) writer_line_next = drop_line;
    end
  end

  assign out_line_next = hand_over ? line_q : out_line_q;

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      if (fetch_load[entry]) begin
        writer_same_q[entry] <= writer_line_next == fetch_load_line;
        out_same_q[entry] <= out_line_next == fetch_load_line;
      end else begin
        if (writer_load) writer_same_q[entry] <= writer_line_next == fetch_line[entry];
        if (hand_over) out_same_q[entry] <= writer_same_q[entry];
      end
      for (int unsigned write = 0; write < LINE_WRITES; write++) begin
        if (fetch_load[entry]) begin
          sent_same_q[entry][write] <= (line_sent && sent_free == WRITE_W'(write)
              ? out_line_q : sent_line_q[write]) == fetch_load_line;
        end else if (line_sent && sent_free == WRITE_W'(write)) begin
          sent_same_q[entry][write] <= out_same_q[entry];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      fetch_blocked[entry] = (state_q != W_IDLE && writer_same_q[entry])
          || (out_valid_q && out_same_q[entry])
          || (sent_valid_q & sent_same_q[entry]) != '0;
    end
  end

  assign event_valid = response && meta_b_error;
  assign event_addr = sent_addr_q[response_slot];
  assign event_detail = down_detail(meta_b_decerr, TRAFFIC_LINE);

  // Whole-cache write-back, one dirty way at a time
  assign flushing = flush_q != FL_IDLE;
  assign flush_ready = flush_q == FL_IDLE && flush_allowed && writer_empty;
  assign flush_done = flush_q == FL_DONE;
  assign flush_error = flush_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= FL_IDLE;
      flush_error_q <= 1'b0;
    end else begin
      if (flushing && event_valid) flush_error_q <= 1'b1;
      unique case (flush_q)
        FL_IDLE: begin
          if (flush_valid && flush_ready) begin
            flush_set_q <= '0;
            flush_error_q <= 1'b0;
            flush_q <= FL_SET;
          end
        end
        FL_SET:  flush_q <= FL_TAG;
        FL_TAG: begin
          if (md_result_valid) begin
            flush_row_q <= md_result_row;
            flush_dirty_q <= md_result_dirty_ways;
            flush_way_q <= '0;
            flush_q <= FL_WAY;
          end
        end
        FL_WAY: begin
          if (flush_dirty_q[flush_way_q]) begin
            if (flush_read) flush_q <= FL_WAIT;
          end else if (flush_way_q == MD_WAY_W'(MD_WAYS - 1)) begin
            flush_set_q <= flush_set_q + 1'b1;
            flush_q <= flush_set_q == MD_SET_W'(MD_SETS - 1) ? FL_DONE : FL_SET;
          end else begin
            flush_way_q <= flush_way_q + 1'b1;
          end
        end
        FL_WAIT: begin
          if (writer_empty && sent_valid_q == '0) begin
            flush_dirty_q[flush_way_q] <= 1'b0;
            flush_q <= FL_WAY;
          end
        end
        FL_DONE: if (flush_done_ready) flush_q <= FL_IDLE;
        default: flush_q <= FL_IDLE;
      endcase
    end
  end

  assign md_lookup = flush_q == FL_SET;
  assign md_lookup_line = LINE_NUM_W'(flush_set_q);

  assign md_clean = flush_q == FL_WAIT && writer_empty && sent_valid_q == '0;
  assign md_clean_loc = '{set: flush_set_q, way: flush_way_q};

  assign idle = writer_empty && sent_valid_q == '0 && flush_q == FL_IDLE;

endmodule
