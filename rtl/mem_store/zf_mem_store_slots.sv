// Write data slots and local answers

module zf_mem_store_slots
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Slots, data beats of a new write-back and local answers
           zf_mem_store_slot_if.slots                      slot,
    input  zf_size_t                                       take_size,
    input  logic                                           wdata_valid,
    output logic                                           wdata_ready,
    // Beats are counted from the size, so the last flag is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_xfer_wdata_t                                 wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Data of the block write being issued
    output zf_seg_data_t              [SEGS_PER_BLOCK-1:0] write_data,
    // Answers to the miss engine
    output logic                                           local_r_valid,
    input  logic                                           local_r_ready,
    output zf_xfer_rdata_t                                 local_r,
    output logic                                           local_b_valid,
    input  logic                                           local_b_ready,
    output zf_xfer_wresp_t                                 local_b,
    output logic                                           idle
);

  localparam int unsigned QUEUE_W = $clog2(ANSWER_QUEUE);

  localparam int unsigned RX_W = $clog2(DATA_SLOTS);

  // Slot state
  logic          [DATA_SLOTS-1:0] busy_q;
  logic          [DATA_SLOTS-1:0] release_q;

  // Write-backs whose data beats are still to come, in request order. New
  // requests are taken while the beats of earlier ones arrive.
  zf_data_slot_t                  rx_slot_q      [DATA_SLOTS];
  zf_size_t                       rx_size_q      [DATA_SLOTS];
  logic          [      RX_W-1:0] rx_head_q;
  logic          [      RX_W-1:0] rx_tail_q;
  logic          [        RX_W:0] rx_count_q;
  zf_seg_idx_t                    rx_beat_q;
  logic                           rx_valid;
  zf_data_slot_t                  rx_slot;
  logic                           rx_beat;
  logic                           rx_last;

  // Forwarded beats and the block held for a write
  logic                           forward_read;
  logic                           block_held_q;
  logic                           forward_wait_q;
  logic                           forward_held_q;
  zf_seg_data_t                   forward_beat_q;

  always_comb begin
    slot.free_found = 1'b0;
    slot.free_slot  = '0;
    for (int index = DATA_SLOTS - 1; index >= 0; index--) begin
      if (!busy_q[index]) begin
        slot.free_found = 1'b1;
        slot.free_slot  = zf_data_slot_t'(index);
      end
    end
  end

  assign rx_valid = rx_count_q != '0;
  assign rx_slot = rx_slot_q[rx_head_q];
  assign rx_beat = wdata_valid && rx_valid;
  assign rx_last = SIZE_W'(rx_beat_q) + 1'b1 == rx_size_q[rx_head_q];
  assign wdata_ready = rx_valid;

  // Read answers, with the slots they forward from
  logic        [ANSWER_QUEUE-1:0] r_valid_q;
  zf_answer_t                     r_entry_q  [ANSWER_QUEUE];
  logic        [     QUEUE_W-1:0] r_head_q;
  logic        [     QUEUE_W-1:0] r_tail_q;
  zf_seg_idx_t                    r_beat_q;
  logic        [  DATA_SLOTS-1:0] referenced;

  always_comb begin
    referenced = '0;
    for (int unsigned entry = 0; entry < ANSWER_QUEUE; entry++) begin
      if (r_valid_q[entry] && r_entry_q[entry].kind == ANSWER_FORWARD
          && r_entry_q[entry].size != '0) begin
        referenced[r_entry_q[entry].slot] = 1'b1;
      end
    end
  end

  // A released slot stays busy while a queued answer still reads it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      release_q <= '0;
      slot.filled <= '0;
    end else begin
      for (int unsigned index = 0; index < DATA_SLOTS; index++) begin
        if (release_q[index] && !referenced[index]) begin
          busy_q[index] <= 1'b0;
          release_q[index] <= 1'b0;
          slot.filled[index] <= 1'b0;
        end
      end
      if (slot.release_valid) release_q[slot.release_slot] <= 1'b1;
      if (slot.take) begin
        busy_q[slot.free_slot] <= 1'b1;
        slot.filled[slot.free_slot] <= 1'b0;
      end
      if (rx_beat && rx_last) slot.filled[rx_slot] <= 1'b1;
    end
  end

  // Receive order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_head_q  <= '0;
      rx_tail_q  <= '0;
      rx_count_q <= '0;
      rx_beat_q  <= '0;
    end else begin
      if (slot.take) rx_tail_q <= rx_tail_q + 1'b1;
      if (rx_beat && rx_last) rx_head_q <= rx_head_q + 1'b1;
      rx_count_q <= rx_count_q + (RX_W + 1)'(slot.take) - (RX_W + 1)'(rx_beat && rx_last);
      if (rx_beat) rx_beat_q <= rx_last ? '0 : rx_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot.take) begin
      rx_slot_q[rx_tail_q] <= slot.free_slot;
      rx_size_q[rx_tail_q] <= take_size;
    end
  end

  // Read answer queue
  zf_answer_t r_head;
  logic       r_data_ready;
  logic       r_last;
  logic       r_push;
  logic       r_pop;

  assign r_head = r_entry_q[r_head_q];
  assign r_push = slot.answer_valid && slot.answer.kind != ANSWER_WRITE;
  assign slot.answer_ready_r = !r_valid_q[r_tail_q];
  assign r_data_ready = r_head.kind != ANSWER_FORWARD || r_head.size == '0 || forward_held_q;
  assign local_r_valid = r_valid_q[r_head_q] && r_data_ready;
  assign r_last = r_head.kind != ANSWER_FORWARD || r_head.size == '0
      || SIZE_W'(r_beat_q) + 1'b1 == r_head.size;
  assign r_pop = local_r_valid && local_r_ready && r_last;

  always_comb begin
    local_r = '0;
    local_r.id = r_head.id;
    local_r.last = 1'b1;
    local_r.resp = r_head.resp;
    if (r_head.kind == ANSWER_FORWARD && r_head.size != '0) begin
      local_r.size = r_head.size;
      local_r.seg  = r_beat_q;
      local_r.data = forward_beat_q;
      local_r.last = r_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= '0;
      r_head_q  <= '0;
      r_tail_q  <= '0;
      r_beat_q  <= '0;
    end else begin
      if (r_push) begin
        r_valid_q[r_tail_q] <= 1'b1;
        r_tail_q <= r_tail_q + 1'b1;
      end
      if (r_pop) begin
        r_valid_q[r_head_q] <= 1'b0;
        r_head_q <= r_head_q + 1'b1;
        r_beat_q <= '0;
      end else if (local_r_valid && local_r_ready) begin
        r_beat_q <= r_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_push) r_entry_q[r_tail_q] <= slot.answer;
  end

  // Slot data, one RAM per beat, so a block write reads its whole block at
  // once and a forwarded fill reads one beat
  logic          [SEGS_PER_BLOCK-1:0] beat_read;
  zf_data_slot_t                      read_slot;
  zf_seg_data_t  [SEGS_PER_BLOCK-1:0] beat_data;

  assign forward_read = r_valid_q[r_head_q] && r_head.kind == ANSWER_FORWARD && r_head.size != '0
      && slot.filled[r_head.slot] && !forward_held_q && !forward_wait_q && !slot.block_read;

  assign read_slot = slot.block_read ? slot.block_slot : r_head.slot;

  for (genvar beat = 0; beat < SEGS_PER_BLOCK; beat++) begin : g_beat_ram
    assign beat_read[beat] = slot.block_read || (forward_read && r_beat_q == SEG_IDX_W'(beat));

    zf_ram_1r1w #(
        .DEPTH(DATA_SLOTS),
        .WIDTH(SEG_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (rx_beat && rx_beat_q == SEG_IDX_W'(beat)),
        .wr_addr(rx_slot),
        .wr_data(wdata.data),
        .rd_en  (beat_read[beat]),
        .rd_addr(read_slot),
        .rd_data(beat_data[beat])
    );
  end

  assign write_data = beat_data;

  // The block read goes first. A forward read in between takes the RAM
  // outputs, so the block is read again.

  assign slot.block_held = block_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_held_q   <= 1'b0;
      forward_wait_q <= 1'b0;
      forward_held_q <= 1'b0;
    end else begin
      block_held_q   <= slot.block_read || (block_held_q && !forward_read && !slot.block_taken);
      forward_wait_q <= forward_read;
      if (forward_wait_q) forward_held_q <= 1'b1;
      else if (local_r_valid && local_r_ready) forward_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_wait_q) forward_beat_q <= beat_data[r_beat_q];
  end

  // Write answer queue
  logic           [ANSWER_QUEUE-1:0] b_valid_q;
  zf_xfer_wresp_t                    b_entry_q [ANSWER_QUEUE];
  logic           [     QUEUE_W-1:0] b_head_q;
  logic           [     QUEUE_W-1:0] b_tail_q;
  logic                              b_push;

  assign b_push = slot.answer_valid && slot.answer.kind == ANSWER_WRITE;
  assign slot.answer_ready_b = !b_valid_q[b_tail_q];
  assign local_b_valid = b_valid_q[b_head_q];
  assign local_b = b_entry_q[b_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= '0;
      b_head_q  <= '0;
      b_tail_q  <= '0;
    end else begin
      if (b_push) begin
        b_valid_q[b_tail_q] <= 1'b1;
        b_tail_q <= b_tail_q + 1'b1;
      end
      if (local_b_valid && local_b_ready) begin
        b_valid_q[b_head_q] <= 1'b0;
        b_head_q <= b_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_push) b_entry_q[b_tail_q] <= '{id: slot.answer.id, resp: slot.answer.resp};
  end

  assign idle = busy_q == '0 && r_valid_q == '0 && b_valid_q == '0 && !rx_valid;

endmodule
