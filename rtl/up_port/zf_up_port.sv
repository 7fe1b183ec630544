// Upstream port

module zf_up_port
  import zf_pkg::*;
  import zf_up_port_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Upstream AXI4 slave
    input  logic                  [   UP_ID_W-1:0] s_axi_awid,
    input  zf_addr_t                               s_axi_awaddr,
    input  logic                  [ AXI_LEN_W-1:0] s_axi_awlen,
    input  logic                  [           2:0] s_axi_awsize,
    input  logic                  [           1:0] s_axi_awburst,
    // Exclusive access and attributes have no effect
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   s_axi_awlock,
    input  logic                  [           3:0] s_axi_awcache,
    input  logic                  [           2:0] s_axi_awprot,
    input  logic                  [           3:0] s_axi_awqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   s_axi_awvalid,
    output logic                                   s_axi_awready,
    input  logic                  [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic                  [AXI_STRB_W-1:0] s_axi_wstrb,
    // Beats are counted by awlen
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   s_axi_wvalid,
    output logic                                   s_axi_wready,
    output logic                  [   UP_ID_W-1:0] s_axi_bid,
    output logic                  [           1:0] s_axi_bresp,
    output logic                                   s_axi_bvalid,
    input  logic                                   s_axi_bready,
    input  logic                  [   UP_ID_W-1:0] s_axi_arid,
    input  zf_addr_t                               s_axi_araddr,
    input  logic                  [ AXI_LEN_W-1:0] s_axi_arlen,
    input  logic                  [           2:0] s_axi_arsize,
    input  logic                  [           1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   s_axi_arlock,
    input  logic                  [           3:0] s_axi_arcache,
    input  logic                  [           2:0] s_axi_arprot,
    input  logic                  [           3:0] s_axi_arqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   s_axi_arvalid,
    output logic                                   s_axi_arready,
    output logic                  [   UP_ID_W-1:0] s_axi_rid,
    output logic                  [AXI_DATA_W-1:0] s_axi_rdata,
    output logic                  [           1:0] s_axi_rresp,
    output logic                                   s_axi_rlast,
    output logic                                   s_axi_rvalid,
    input  logic                                   s_axi_rready,
    // Tag pipeline
           zf_lookup_if.up_port                    lookup,
           zf_complete_if.up_port                  complete,
    // Miss engine
           zf_up_miss_if.up_port                   miss,
    // Control
           zf_ctrl_if.unit                         ctrl,
           zf_maint_if.unit                        maint
);

  // Acceptance
  logic                             open;
  logic           [REQ_ENTRIES-1:0] entry_valid;
  logic           [REQ_ENTRIES-1:0] free_vec;
  logic           [REQ_ENTRIES-1:0] low_mask;
  logic           [REQ_ENTRIES-1:0] high_mask;
  logic           [REQ_ENTRIES-1:0] free_left         [ TAKE_CASES];
  zf_req_idx_t                      low_left          [ TAKE_CASES];
  zf_req_idx_t                      high_left         [ TAKE_CASES];
  logic           [ TAKE_CASES-1:0] any_left;
  logic           [ TAKE_CASES-1:0] two_left;
  logic           [     TAKE_W-1:0] taken;
  logic                             any_free;
  logic                             two_free;
  zf_req_idx_t                      low_free;
  zf_req_idx_t                      high_free;
  logic                             aw_turn_q;
  logic           [PAIR_WAIT_W-1:0] pair_wait_q;
  logic                             one_left;
  logic                             both_waiting_q;
  logic                             pair_hold;
  logic                             free_soon;
  logic                             freed_q;
  logic                             arready;
  logic                             awready;
  logic                             maint_ready;
  logic                             ar_fire;
  logic                             aw_fire;
  logic                             maint_fire;
  logic                             ar_supported;
  logic                             aw_supported;
  logic                             ar_in_range;
  logic                             aw_in_range;
  zf_up_insert_t                    ar_insert;
  zf_up_insert_t                    aw_insert;
  zf_up_insert_t                    maint_insert;
  logic                             ins_a_valid;
  zf_req_idx_t                      ins_a_entry;
  zf_up_insert_t                    ins_a;
  logic                             ins_b_valid;
  zf_req_idx_t                      ins_b_entry;
  zf_up_insert_t                    ins_b;
  logic           [REQ_ENTRIES-1:0] entry_new;
  zf_up_wjob_t                      wjob;

  // Table state
  logic           [REQ_ENTRIES-1:0] entry_read;
  logic           [REQ_ENTRIES-1:0] entry_id_pred;
  logic           [REQ_ENTRIES-1:0] entry_unsupported;
  logic           [REQ_ENTRIES-1:0] entry_critical;
  logic           [REQ_ENTRIES-1:0] entry_done;
  logic           [REQ_ENTRIES-1:0] entry_done_error;
  logic           [REQ_ENTRIES-1:0] entry_held;
  logic           [REQ_ENTRIES-1:0] entry_wdata_done;
  logic           [REQ_ENTRIES-1:0] entry_wake_wait;
  logic           [REQ_ENTRIES-1:0] entry_whole;
  logic           [    UP_ID_W-1:0] entry_id          [REQ_ENTRIES];
  logic           [  AXI_LEN_W-1:0] entry_len         [REQ_ENTRIES];
  zf_up_stage_e                     entry_stage       [REQ_ENTRIES];
  zf_req_kind_e                     entry_kind        [REQ_ENTRIES];
  zf_block_addr_t                   entry_block       [REQ_ENTRIES];
  logic                             wdone_valid;
  zf_req_idx_t                      wdone_entry;
  logic                             r_free_valid;
  zf_req_idx_t                      r_free_entry;
  logic                             b_free_valid;
  zf_req_idx_t                      b_free_entry;
  logic                             m_free_valid;
  zf_req_idx_t                      m_free_entry;
  logic                             burst_active;
  zf_req_idx_t                      burst_entry;
  logic                             writes_owed;
  logic           [REQ_ENTRIES-1:0] entry_b_sent;
  logic           [REQ_ENTRIES-1:0] entry_sending;
  logic                             b_waiting;
  logic                             b_sent;
  logic                             r_started;

  // Answer hold
  logic           [REQ_ENTRIES-1:0] open_read;
  logic           [REQ_ENTRIES-1:0] open_write;
  logic           [REQ_ENTRIES-1:0] open_maint;
  logic                             hold_q;
  logic           [            1:0] reads_open_q;
  logic           [            1:0] writes_open_q;
  logic           [            1:0] maint_open_q;
  logic                             r_started_q;
  logic                             b_sent_q;
  logic                             m_free_q;
  logic                             reads_single;
  logic                             reads_none;
  logic                             writes_single;
  logic                             writes_none;
  logic                             maint_none;
  logic                             start_hold;
  logic                             b_hold;

  // Channel outputs before the reset gate
  logic                             wready;
  logic                             rvalid;
  logic                             bvalid;

  // Unit status and error report
  logic                             init_done_q;
  logic                             request_seen_q;
  logic                             request_offered_q;
  logic                             damage_take;
  logic                             damage_hold;
  logic                             errlog_valid_q;
  logic                             errlog_clk;
  zf_err_event_t                    errlog_q;
  logic                             uncorrectable_q;

  // Lowest and highest set bit, as balanced trees; 0 when no bit is set
  function automatic zf_req_idx_t lowest(logic [REQ_ENTRIES-1:0] bits);
    logic [REQ_ENTRIES-1:0] found;
    zf_req_idx_t [REQ_ENTRIES-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < REQ_W; level++) begin
      for (int node = 0; node < (REQ_ENTRIES >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | REQ_W'(1 << level));
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return found[0] ? index[0] : '0;
  endfunction

  function automatic zf_req_idx_t highest(logic [REQ_ENTRIES-1:0] bits);
    logic [REQ_ENTRIES-1:0] found;
    zf_req_idx_t [REQ_ENTRIES-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < REQ_W; level++) begin
      for (int node = 0; node < (REQ_ENTRIES >> (level + 1)); node++) begin
        index[node] = found[2*node+1] ? (index[2*node+1] | REQ_W'(1 << level)) : index[2*node];
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return index[0];
  endfunction

  // Set bits counted up to 3, as a balanced tree
  function automatic logic [1:0] count_to_three(logic [REQ_ENTRIES-1:0] bits);
    logic [REQ_ENTRIES-1:0][1:0] count;
    logic [2:0] sum;
    for (int node = 0; node < REQ_ENTRIES; node++) count[node] = {1'b0, bits[node]};
    for (int level = 0; level < REQ_W; level++) begin
      for (int node = 0; node < (REQ_ENTRIES >> (level + 1)); node++) begin
        sum = {1'b0, count[2*node]} + {1'b0, count[2*node+1]};
        count[node] = sum[2] ? 2'd3 : sum[1:0];
      end
    end
    return count[0];
  endfunction

  // Supported form: two 32-byte beats, INCR at 64 bytes or WRAP at 32 bytes
  function automatic logic supported(logic [AXI_LEN_W-1:0] len, logic [2:0] size, logic [1:0] burst,
                                     logic [SECTOR_BIT-1:0] offset);
    return len == AXI_LEN_W'(1) && size == SIZE_32_BYTES &&
        ((burst == BURST_INCR && offset == '0) ||
         (burst == BURST_WRAP && offset[SECTOR_BIT-2:0] == '0));
  endfunction

  // Pick the free entries of the next cycle from registers. The lowest and the
  // highest free entry are found for each way in which this cycle's picks can
  // be taken, and the handshakes only select among them, so no search runs
  // from the channel pins. An entry freed in this cycle can be picked one cycle
  // later than it is free.
  assign free_vec  = ~entry_valid;
  assign low_mask  = REQ_ENTRIES'(1) << low_free;
  assign high_mask = REQ_ENTRIES'(1) << high_free;

  always_comb begin
    for (int unsigned c = 0; c < TAKE_CASES; c++) begin
      free_left[c] = free_vec & ~(c[0] ? low_mask : '0) & ~(c[1] ? high_mask : '0);
      low_left[c]  = lowest(free_left[c]);
      high_left[c] = highest(free_left[c]);
      any_left[c]  = |free_left[c];
      two_left[c]  = any_left[c] && low_left[c] != high_left[c];
    end
  end

  assign taken = {ins_b_valid, ins_a_valid};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_free  <= 1'b1;
      two_free  <= 1'b1;
      low_free  <= '0;
      high_free <= REQ_W'(REQ_ENTRIES - 1);
    end else begin
      any_free  <= any_left[taken];
      two_free  <= two_left[taken];
      low_free  <= low_left[taken];
      high_free <= high_left[taken];
    end
  end

  // Maintenance steps go first, in a cycle of their own
  assign open = ctrl.cfg.enable && !maint.maint_valid;

  // Hold an AR and AW that have both waited since the cycle before while one
  // entry is left, so that the pair can be taken in one cycle once a second
  // entry frees. A valid stays high until its handshake, so the registered
  // view of both channels stands for this cycle's. They wait only while a last
  // R beat or a B is offered, or an entry freed in the cycle before is not yet
  // picked. The wait is bounded because the master may hold its responses.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_q <= 1'b0;
      both_waiting_q <= 1'b0;
    end else begin
      freed_q <= r_free_valid || b_free_valid || m_free_valid;
      both_waiting_q <= s_axi_arvalid && !ar_fire && s_axi_awvalid && !aw_fire;
    end
  end

  assign free_soon = (rvalid && s_axi_rlast) || bvalid || freed_q;
  assign one_left = any_free && !two_free;
  assign pair_hold = one_left && both_waiting_q && free_soon &&
      pair_wait_q != PAIR_WAIT_W'(PAIR_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n || !(open && one_left && both_waiting_q)) pair_wait_q <= '0;
    else if (pair_hold) pair_wait_q <= pair_wait_q + 1'b1;
  end

  // Give the last entry to AR and AW in turn. A channel that is valid alone
  // takes the turn for the next cycle, and after a handshake of one channel
  // of a pair the turn passes to the other.
  always_ff @(posedge clk) begin
    if (!rst_n) aw_turn_q <= 1'b0;
    else if (s_axi_arvalid != s_axi_awvalid) aw_turn_q <= s_axi_awvalid;
    else if (ar_fire != aw_fire) aw_turn_q <= ar_fire;
  end

  // Ready comes from registers only, so no handshake pin reaches it
  assign arready = open && any_free && (two_free || (!pair_hold && !aw_turn_q));
  assign awready = open && any_free && (two_free || (!pair_hold && aw_turn_q));
  assign maint_ready = any_free;

  assign s_axi_arready = arready && rst_n;
  assign s_axi_awready = awready && rst_n;
  assign maint.maint_ready = maint_ready && rst_n;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign maint_fire = maint.maint_valid && maint.maint_ready;

  // Variant U holds only addresses below SMT_SIZE
  if (VARIANT == VARIANT_U) begin : g_range
    assign ar_in_range = s_axi_araddr < ctrl.cfg.smt_size;
    assign aw_in_range = s_axi_awaddr < ctrl.cfg.smt_size;
  end else begin : g_no_range
    assign ar_in_range = 1'b1;
    assign aw_in_range = 1'b1;
  end

  assign ar_supported = ar_in_range && supported(
      s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_araddr[SECTOR_BIT-1:0]
  );
  assign aw_supported = aw_in_range && supported(
      s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awaddr[SECTOR_BIT-1:0]
  );

  // New entries
  always_comb begin
    ar_insert = '0;
    ar_insert.kind = REQ_READ;
    ar_insert.block = addr_block(s_axi_araddr);
    ar_insert.sector = addr_sector(s_axi_araddr);
    ar_insert.critical = s_axi_araddr[SECTOR_BIT-1];
    ar_insert.id = s_axi_arid;
    ar_insert.len = s_axi_arlen;
    ar_insert.unsupported = !ar_supported;

    aw_insert = '0;
    aw_insert.kind = REQ_WRITE;
    aw_insert.block = addr_block(s_axi_awaddr);
    aw_insert.sector = addr_sector(s_axi_awaddr);
    aw_insert.critical = s_axi_awaddr[SECTOR_BIT-1];
    aw_insert.id = s_axi_awid;
    aw_insert.len = s_axi_awlen;
    aw_insert.unsupported = !aw_supported;

    maint_insert = '0;
    maint_insert.kind = zf_req_kind_e'({1'b1, maint.maint.op});
    maint_insert.whole = maint.maint.whole;
    maint_insert.block = maint.maint.whole ? block_of('0, maint.maint.set) : maint.maint.block;
  end

  assign ins_a_valid = ar_fire || maint_fire;
  assign ins_a_entry = low_free;
  // AR is closed while a step is shown, so the step's valid alone selects the record
  assign ins_a = maint.maint_valid ? maint_insert : ar_insert;
  assign ins_b_valid = aw_fire;
  assign ins_b_entry = high_free;
  assign ins_b = aw_insert;

  always_comb begin
    entry_new = '0;
    if (ins_a_valid) entry_new[ins_a_entry] = 1'b1;
    if (ins_b_valid) entry_new[ins_b_entry] = 1'b1;
  end

  // Request table
  zf_up_port_table u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .ins_a_valid      (ins_a_valid),
      .ins_a_entry      (ins_a_entry),
      .ins_a            (ins_a),
      .ar_id            (s_axi_arid),
      .ins_b_valid      (ins_b_valid),
      .ins_b_entry      (ins_b_entry),
      .ins_b            (ins_b),
      .wdone_valid      (wdone_valid),
      .wdone_entry      (wdone_entry),
      .lookup_valid     (lookup.lookup_valid),
      .lookup_ready     (lookup.lookup_ready),
      .lookup           (lookup.lookup),
      .lookup_whole     (lookup.lookup_whole),
      .lookup_critical  (lookup.lookup_critical),
      .complete_valid   (complete.complete_valid),
      .complete         (complete.complete),
      .target_done_valid(miss.target_done_valid),
      .target_done      (miss.target_done),
      .wake             (miss.wake),
      .r_free_valid     (r_free_valid),
      .r_free_entry     (r_free_entry),
      .b_hold           (b_hold),
      .bvalid           (bvalid),
      .bready           (s_axi_bready),
      .bid              (s_axi_bid),
      .bresp            (s_axi_bresp),
      .maint_done_valid (maint.maint_done_valid),
      .maint_done_ready (maint.maint_done_ready),
      .maint_done       (maint.maint_done),
      .entry_valid      (entry_valid),
      .entry_read       (entry_read),
      .entry_id_pred    (entry_id_pred),
      .entry_unsupported(entry_unsupported),
      .entry_critical   (entry_critical),
      .entry_done       (entry_done),
      .entry_done_error (entry_done_error),
      .entry_held       (entry_held),
      .entry_wdata_done (entry_wdata_done),
      .entry_wake_wait  (entry_wake_wait),
      .entry_whole      (entry_whole),
      .entry_id         (entry_id),
      .entry_len        (entry_len),
      .entry_stage      (entry_stage),
      .entry_kind       (entry_kind),
      .entry_block      (entry_block),
      .entry_b_sent     (entry_b_sent),
      .b_waiting        (b_waiting),
      .b_sent           (b_sent),
      .b_free_valid     (b_free_valid),
      .b_free_entry     (b_free_entry),
      .m_free_valid     (m_free_valid),
      .m_free_entry     (m_free_entry)
  );

  assign complete.complete_ready = 1'b1;
  assign miss.target_done_ready  = 1'b1;

  // Write data
  always_comb begin
    wjob = '0;
    wjob.entry = ins_b_entry;
    wjob.unsupported = !aw_supported;
    wjob.len = s_axi_awlen;
    wjob.critical = aw_insert.critical;
  end

  zf_up_port_wdata u_wdata (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (aw_fire),
      .push           (wjob),
      .wdata          (s_axi_wdata),
      .wstrb          (s_axi_wstrb),
      .wvalid         (s_axi_wvalid),
      .wready         (wready),
      .wdone_valid    (wdone_valid),
      .wdone_entry    (wdone_entry),
      .tag_req_valid  (lookup.wbuf_req_valid),
      .tag_req_ready  (lookup.wbuf_req_ready),
      .tag_req        (lookup.wbuf_req),
      .tag_data_valid (lookup.wbuf_data_valid),
      .tag_data_ready (lookup.wbuf_data_ready),
      .tag_data       (lookup.wbuf_data),
      .miss_req_valid (miss.wbuf_req_valid),
      .miss_req_ready (miss.wbuf_req_ready),
      .miss_req       (miss.wbuf_req),
      .miss_data_valid(miss.wbuf_data_valid),
      .miss_data_ready(miss.wbuf_data_ready),
      .miss_data      (miss.wbuf_data),
      .owed_any       (writes_owed)
  );

  assign s_axi_wready = wready && rst_n;

  // Read data
  zf_up_port_rdata u_rdata (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_new        (entry_new),
      .entry_read       (entry_read),
      .entry_id_pred    (entry_id_pred),
      .entry_unsupported(entry_unsupported),
      .entry_critical   (entry_critical),
      .entry_done       (entry_done),
      .entry_done_error (entry_done_error),
      .entry_id         (entry_id),
      .entry_len        (entry_len),
      .hit_valid        (complete.hit_data_valid),
      .hit_ready        (complete.hit_data_ready),
      .hit              (complete.hit_data),
      .damage_hold      (damage_hold),
      .fill_valid       (miss.fill_valid),
      .fill_ready       (miss.fill_ready),
      .fill             (miss.fill),
      .start_hold       (start_hold),
      .rvalid           (rvalid),
      .rready           (s_axi_rready),
      .rid              (s_axi_rid),
      .rdata            (s_axi_rdata),
      .rresp            (s_axi_rresp),
      .rlast            (s_axi_rlast),
      .entry_sending    (entry_sending),
      .started          (r_started),
      .r_free_valid     (r_free_valid),
      .r_free_entry     (r_free_entry),
      .burst_active     (burst_active),
      .burst_entry      (burst_entry)
  );

  assign s_axi_rvalid = rvalid && rst_n;
  assign s_axi_bvalid = bvalid && rst_n;

  // Requests not yet answered: no R beat sent, no B loaded, maintenance not done
  always_comb begin
    for (int unsigned e = 0; e < REQ_ENTRIES; e++) begin
      open_read[e] = entry_read[e] && !entry_sending[e];
      open_write[e] = entry_valid[e] && entry_kind[e] == REQ_WRITE && !entry_b_sent[e];
      open_maint[e] = entry_valid[e] && entry_kind[e][2];
    end
  end

  // Hold back the answer that would leave no request open while control asks for
  // it and no AR, AW or maintenance step is offered. The counts are taken one
  // cycle early and corrected by that cycle's answer starts, so that the hold
  // reaches the R start and the B load from registers. A request offered in
  // that cycle drops hold_q, and every insertion comes from an offer, so no
  // insertion has to be counted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      reads_open_q <= '0;
      writes_open_q <= '0;
      maint_open_q <= '0;
      r_started_q <= 1'b0;
      b_sent_q <= 1'b0;
      m_free_q <= 1'b0;
    end else begin
      hold_q <= ctrl.cmd.hold_answer && !s_axi_arvalid && !s_axi_awvalid && !maint.maint_valid;
      reads_open_q <= count_to_three(open_read);
      writes_open_q <= count_to_three(open_write);
      maint_open_q <= count_to_three(open_maint);
      r_started_q <= r_started;
      b_sent_q <= b_sent;
      m_free_q <= m_free_valid;
    end
  end

  assign reads_single = reads_open_q <= 2'd1 || (reads_open_q == 2'd2 && r_started_q);
  assign reads_none = reads_open_q == 2'd0 || (reads_open_q == 2'd1 && r_started_q);
  assign writes_single = writes_open_q <= 2'd1 || (writes_open_q == 2'd2 && b_sent_q);
  assign writes_none = writes_open_q == 2'd0 || (writes_open_q == 2'd1 && b_sent_q);
  assign maint_none = maint_open_q == 2'd0 || (maint_open_q == 2'd1 && m_free_q);

  // An open read and an open write that can both be answered in one cycle would
  // leave nothing open together. The B then goes, and the R is held.
  assign start_hold = hold_q && maint_none && reads_single &&
      (writes_none || (writes_single && b_waiting));
  assign b_hold = hold_q && maint_none && writes_single && reads_none;

  // Unit status: the port needs no initialization
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      request_seen_q <= 1'b0;
      request_offered_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
      request_seen_q <= ar_fire || aw_fire;
      request_offered_q <= s_axi_arvalid || s_axi_awvalid;
    end
  end

  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = init_done_q;
    ctrl.status.drained = !(|entry_valid) && !writes_owed;
    ctrl.status.request_seen = request_seen_q;
    ctrl.status.request_offered = request_offered_q;
  end

  // Log a damaged word of a raw hit beat. A second damaged beat waits while the
  // report before it has not been taken.
  assign damage_hold = errlog_valid_q && !ctrl.errlog_ready;
  assign damage_take = complete.hit_data_valid && complete.hit_data_ready &&
      complete.hit_data.damaged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errlog_valid_q  <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      if (damage_take) errlog_valid_q <= 1'b1;
      else if (ctrl.errlog_ready) errlog_valid_q <= 1'b0;
      uncorrectable_q <= damage_take;
    end
  end

  // Gate the error report, which loads only for a damaged beat
  zf_clock_gate u_errlog_gate (
      .clk_i        (clk),
      .enable_i     (damage_take),
      .test_enable_i(1'b0),
      .clk_o        (errlog_clk)
  );

  always_ff @(posedge errlog_clk) begin
    if (damage_take) begin
      errlog_q.kind   <= ERR_DATA_UNCORRECTABLE;
      errlog_q.source <= UNIT_UP_PORT;
      errlog_q.detail <= ERR_DETAIL_W'(complete.hit_data.ptr);
      errlog_q.addr   <= block_base(entry_block[complete.hit_data.req]);
    end
  end

  assign ctrl.errlog_valid = errlog_valid_q;
  assign ctrl.errlog = errlog_q;

  always_comb begin
    ctrl.count = '0;
    ctrl.count[CNT_UNCORRECTABLE_ERRORS] = COUNT_STEP_W'(uncorrectable_q);
  end

endmodule
