// Upstream port read buffer and R channel

module zf_up_port_rdata
  import zf_pkg::*;
  import zf_up_port_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Entries started this cycle
    input  logic          [REQ_ENTRIES-1:0] entry_new,
    // Entry state from the table
    input  logic          [REQ_ENTRIES-1:0] entry_read,
    input  logic          [REQ_ENTRIES-1:0] entry_id_pred,
    input  logic          [REQ_ENTRIES-1:0] entry_unsupported,
    input  logic          [REQ_ENTRIES-1:0] entry_critical,
    input  logic          [REQ_ENTRIES-1:0] entry_done,
    input  logic          [REQ_ENTRIES-1:0] entry_done_error,
    input  logic          [    UP_ID_W-1:0] entry_id         [REQ_ENTRIES],
    input  logic          [  AXI_LEN_W-1:0] entry_len        [REQ_ENTRIES],
    // Hit data and fill data
    input  logic                            hit_valid,
    output logic                            hit_ready,
    input  zf_rbuf_beat_t                   hit,
    // A damaged hit beat waits while its error report cannot be made
    input  logic                            damage_hold,
    input  logic                            fill_valid,
    output logic                            fill_ready,
    input  zf_rbuf_beat_t                   fill,
    // No new burst starts while start_hold is set
    input  logic                            start_hold,
    // R channel
    output logic                            rvalid,
    input  logic                            rready,
    output logic          [    UP_ID_W-1:0] rid,
    output logic          [ AXI_DATA_W-1:0] rdata,
    output logic          [            1:0] rresp,
    output logic                            rlast,
    // Entries whose burst has started, and a start in this cycle
    output logic          [REQ_ENTRIES-1:0] entry_sending,
    output logic                            started,
    // Last beat taken
    output logic                            r_free_valid,
    output zf_req_idx_t                     r_free_entry,
    // Burst in progress, for the checker
    output logic                            burst_active,
    output zf_req_idx_t                     burst_entry
);

  localparam int unsigned N = REQ_ENTRIES;

  // Beats present per entry and half of the sector
  logic          [         N-1:0] have_q          [SECTOR_SEGS];
  logic          [         N-1:0] error_q         [SECTOR_SEGS];

  // Buffer write
  logic                           fill_turn_q;
  logic                           write_hit;
  logic                           write_fill;
  zf_rbuf_beat_t                  write_beat;

  // Beat scheduling
  logic          [         N-1:0] available_first;
  logic          [         N-1:0] start_vec;
  logic                           start_any;
  zf_req_idx_t                    start_pick;
  logic                           burst_q;
  zf_req_idx_t                    burst_entry_q;
  logic          [ AXI_LEN_W-1:0] burst_beat_q;
  logic                           slot_free;
  zf_req_idx_t                    cur_entry;
  logic          [ AXI_LEN_W-1:0] cur_beat;
  logic                           cur_half;
  logic                           cur_available;
  logic                           cur_last;
  logic                           cur_error;
  logic                           cur_zero;
  logic                           send;
  logic                           buf_rd_en;
  logic          [BUF_ADDR_W-1:0] buf_rd_addr;
  logic          [     SEG_W-1:0] buf_rd_data;

  // R register
  logic                           send_clk;
  logic                           rvalid_q;
  zf_req_idx_t                    r_entry_q;
  logic          [   UP_ID_W-1:0] rid_q;
  logic                           rlast_q;
  logic                           rerror_q;
  logic                           rzero_q;

  // Take hit and fill beats in turn when both come
  assign write_hit  = hit_valid && (!fill_valid || !fill_turn_q) && !(hit.damaged && damage_hold);
  assign write_fill = fill_valid && !write_hit;
  assign hit_ready  = write_hit;
  assign fill_ready = write_fill;
  assign write_beat = write_hit ? hit : fill;

  always_ff @(posedge clk) begin
    if (!rst_n) fill_turn_q <= 1'b0;
    else if (hit_valid && fill_valid) fill_turn_q <= !fill_turn_q;
  end

  zf_ram_1r1w #(
      .DEPTH(N * SECTOR_SEGS),
      .WIDTH(SEG_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (write_hit || write_fill),
      .wr_addr({write_beat.req, write_beat.beat}),
      .wr_data(write_beat.data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // Mark arrived beats; a new entry starts empty
  always_ff @(posedge clk) begin
    for (int unsigned half = 0; half < SECTOR_SEGS; half++) begin
      for (int unsigned e = 0; e < N; e++) begin
        if (!rst_n || entry_new[e]) begin
          have_q[half][e]  <= 1'b0;
          error_q[half][e] <= 1'b0;
        end else if ((write_hit || write_fill) && write_beat.req == REQ_W'(e) &&
                     write_beat.beat == SECTOR_SEG_W'(half)) begin
          have_q[half][e]  <= 1'b1;
          error_q[half][e] <= write_beat.error;
        end
      end
    end
  end

  // A burst starts once the entry is answered and its critical beat is there, or
  // its answer is an error. Waiting for the answer keeps the entry live until the
  // tag pipeline and miss engine are done with it.
  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      available_first[e] = entry_done[e] && ((entry_critical[e] ? have_q[1][e] : have_q[0][e]) ||
          entry_done_error[e]);
      entry_sending[e] = (burst_q && burst_entry_q == REQ_W'(e)) ||
          (rvalid_q && r_entry_q == REQ_W'(e));
      start_vec[e] = entry_read[e] && !entry_id_pred[e] && available_first[e] && !entry_sending[e];
    end
  end

  zf_up_port_arb #(
      .N(N)
  ) u_r_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (start_vec),
      .advance    (send && !burst_q),
      .grant_valid(start_any),
      .grant      (start_pick)
  );

  // Next beat: the open burst, else a new one
  assign cur_entry = burst_q ? burst_entry_q : start_pick;
  assign cur_beat = burst_q ? burst_beat_q : '0;
  assign cur_half = entry_critical[cur_entry] ^ cur_beat[0];
  assign cur_available = entry_unsupported[cur_entry] || entry_done_error[cur_entry] ||
      (cur_half ? have_q[1][cur_entry] : have_q[0][cur_entry]);
  assign cur_last = entry_unsupported[cur_entry] ? cur_beat == entry_len[cur_entry] : cur_beat[0];
  assign cur_error = entry_unsupported[cur_entry] || entry_done_error[cur_entry] ||
      (cur_half ? error_q[1][cur_entry] : error_q[0][cur_entry]);
  assign cur_zero = entry_unsupported[cur_entry] ||
      !(cur_half ? have_q[1][cur_entry] : have_q[0][cur_entry]);

  assign slot_free = !rvalid_q || rready;
  assign send = slot_free && (burst_q ? cur_available : start_any && !start_hold);
  assign started = send && !burst_q;
  assign buf_rd_en = send && !cur_zero;
  assign buf_rd_addr = {cur_entry, cur_half};

  // Open burst
  always_ff @(posedge clk) begin
    if (!rst_n) burst_q <= 1'b0;
    else if (send) burst_q <= !cur_last;
  end

  // Gate the burst position and the R register, which load only when a beat is sent. The
  // gate opens whenever a beat can be sent, because the send itself comes late out of the
  // arbiter.
  zf_clock_gate u_send_gate (
      .clk_i        (clk),
      .enable_i     (slot_free && (burst_q || start_any)),
      .test_enable_i(1'b0),
      .clk_o        (send_clk)
  );

  always_ff @(posedge send_clk) begin
    if (send) begin
      burst_entry_q <= cur_entry;
      burst_beat_q  <= cur_beat + 1'b1;
    end
  end

  // R register; the data comes from the buffer's read register
  always_ff @(posedge clk) begin
    if (!rst_n) rvalid_q <= 1'b0;
    else if (send) rvalid_q <= 1'b1;
    else if (rready) rvalid_q <= 1'b0;
  end

  always_ff @(posedge send_clk) begin
    if (send) begin
      r_entry_q <= cur_entry;
      rid_q <= entry_id[cur_entry];
      rlast_q <= cur_last;
      rerror_q <= cur_error;
      rzero_q <= cur_zero;
    end
  end

  assign rvalid = rvalid_q;
  assign rid = rid_q;
  assign rdata = rzero_q ? '0 : buf_rd_data;
  // Hold the response at OKAY while no beat is valid, as on the B channel
  assign rresp = (rvalid_q && rerror_q) ? RESP_SLVERR : RESP_OKAY;
  assign rlast = rlast_q;

  assign r_free_valid = rvalid_q && rready && rlast_q;
  assign r_free_entry = r_entry_q;
  assign burst_active = burst_q;
  assign burst_entry = burst_entry_q;

  // Damage reports are made by the port itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{write_beat.damaged, write_beat.ptr};

endmodule
