// Tag pipeline walker of one link bank

module zf_tag_pipe_walker
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk start from the compare stage
    input logic                              walk_start,
    input zf_tp_op_t                         walk_op,
    input zf_tp_row_t                        walk_row,
    input logic                              walk_row_single,
    input logic         [ CHAIN_SLOTS-1:0]   walk_partial_hit,
    input logic                              walk_lookup,

    // MSHR answer of the walked lookup, two cycles after its walk starts
    input zf_mshr_match_t query_resp,

    // Park from the write stage, waiting for pointers and a write-back slot
    input logic       park,
    input zf_tp_op_t  park_op,
    input zf_tp_row_t park_row,
    input logic       park_wait_open,

    // Open answer for this walker
    input logic open_resp_valid,
    input logic open_resp_accepted,

    // Victim pointers read by the parking write stage
    input logic                              park_ptrs_valid,
    input zf_seg_ptrs_t                      park_ptrs,
    input logic         [SEGS_PER_BLOCK-1:0] park_ptrs_bad,
    input logic                              park_ptrs_dropped,

    // Link bank read, granted when no node write takes the bank
    output logic                               link_rd_req,
    output logic          [    LINK_ROW_W-1:0] link_rd_row,
    input  logic                               link_rd_grant,
    input  zf_link_node_t                      link_rdata,
    input  logic          [SLOTS_PER_NODE-1:0] link_entry_single,
    input  logic          [SLOTS_PER_NODE-1:0] link_entry_double,
    input  logic                               link_single,
    input  logic                               link_double,

    // Entry into the search stage
    output logic       enter_req,
    input  logic       enter_grant,
    output zf_tp_op_t  enter_op,
    output zf_tp_row_t enter_row,
    output logic       enter_row_single,

    // Pointer read of the matching chained tag, asked for in the search stage
    output logic       early_req,
    output zf_tag_id_t early_id,

    // Write stage outcomes of the walked operation
    input logic release_slot,
    input logic walk_on,

    output logic        victim_hold,
    output zf_tag_id_t  victim_id,
    output logic        busy,
    output logic        walking,
    output logic        waiting,
    output zf_tp_walk_t walk,
    output zf_tp_walk_t walk_next
);

  typedef enum logic [2:0] {
    WALKER_IDLE = 3'd0,
    WALKER_WALK = 3'd1,
    WALKER_DONE = 3'd2,
    WALKER_HOLD = 3'd3,
    WALKER_WAIT = 3'd4
  } walker_state_e;

  logic                                  data_clk;
  walker_state_e                         state_q;
  walker_state_e                         state_d;
  logic                                  busy_q;
  logic                                  walking_q;
  logic                                  waiting_q;
  zf_tp_op_t                             op_q;
  zf_tp_row_t                            row_q;
  logic                                  row_single_q;
  zf_node_t                              next_q;
  logic          [      CHAIN_LEN_W-1:0] len_q;
  logic          [MAX_NODES_PER_SET-1:0] stop_mask_q;
  logic          [      CHAIN_SLOTS-1:0] partial_hit_q;
  logic                                  lookup_q;
  logic                                  read_q;
  logic                                  capture_soon_q;
  logic                                  capture_q;
  logic                                  ptrs_wait_q;
  logic                                  open_wait_q;
  logic                                  stop_clean;
  logic                                  stop_now;
  logic                                  wait_done;
  zf_tp_walk_t                           walk_q;
  zf_tp_walk_t                           walk_d;
  zf_node_t                              cur_node;
  logic          [    CHAIN_LEN_W-2:0]   cur_index;
  logic          [    CHAIN_LEN_W-2:0]   arrive_index;
  logic          [ SLOTS_PER_NODE-1:0]   arrive_partial_q;
  logic                                  arrive_stop_q;
  logic          [MAX_NODES_PER_SET-1:0] start_mask;
  logic          [MAX_NODES_PER_SET-1:0] fill_mask;
  logic                                  fill_stop;
  logic                                  fill_victim;
  logic                                  fill_victim_q;
  logic                                  early_wanted;
  zf_slot_t                              early_slot;
  zf_slot_t                              fill_slot_q;

  // Status flags come straight from flops, because the issue stage starts its pick from them
  assign busy = busy_q;

  // Keep a set-local victim out of the global victim search while its install waits
  assign victim_hold = state_q inside {WALKER_WAIT, WALKER_DONE, WALKER_HOLD} && op_q.second &&
      op_q.kind == OPK_INSTALL;
  assign victim_id = op_q.victim_id;
  assign walking = walking_q;
  assign waiting = waiting_q;

  // The stages take the walk as it stands after this cycle into registers of their own
  assign walk = walk_q;
  assign walk_next = walk_d;

  // The head is read in the compare cycle itself, later nodes from the next field just read
  assign arrive_index = walk_q.count[CHAIN_LEN_W-2:0];
  assign cur_index = (state_q == WALKER_IDLE) ? '0 :
      walk_q.count[CHAIN_LEN_W-2:0] + (CHAIN_LEN_W - 1)'(read_q);
  always_comb begin
    if (state_q == WALKER_IDLE) cur_node = walk_row.header.head;
    else if (read_q) cur_node = link_rdata.next;
    else cur_node = next_q;
  end

  // Stop at a node with a partial match for a lookup, else at the chain end. A damaged link also
  // stops the walk, but the walker then enters the write stage one cycle later, so that the entry
  // request and the early pointer read do not wait for the node's check bits.
  assign stop_clean = state_q == WALKER_WALK && read_q &&
      arrive_stop_q;
  assign stop_now = stop_clean || (state_q == WALKER_WALK && read_q && link_double);

  assign link_rd_req = (state_q == WALKER_IDLE && walk_start) ||
      (state_q == WALKER_WALK && !stop_now);
  assign link_rd_row = cur_node.row;

  // A fill stops at the first node with an empty slot, else at the node of the victim pointer.
  // The write stage sends it on when the victim lies further along.
  always_comb begin
    logic [CHAIN_SLOTS-1:0] empty;
    logic found;
    empty = ~walk_row.header.chain_valid & chain_slot_mask(walk_row.header.len);
    fill_mask = '0;
    found = 1'b0;
    for (int unsigned k = 0; k < MAX_NODES_PER_SET; k++) begin
      if (!found && (empty[2*k] || empty[2*k+1])) begin
        fill_mask[k] = 1'b1;
        found = 1'b1;
      end
    end
    fill_victim = !found && walk_row.header.victim >= POS_W'(WAYS);
    if (fill_victim) fill_mask[walk_row.header.victim[POS_W-2:1]] = 1'b1;
  end

  assign fill_stop = walk_op.kind == OPK_INSTALL && walk_op.install_kind == INSTALL_FILL &&
      !walk_op.walk_all;

  // Lookups stop at every node that holds a partial match
  always_comb begin
    for (int unsigned k = 0; k < MAX_NODES_PER_SET; k++) begin
      start_mask[k] = walk_lookup ? (walk_partial_hit[2*k] || walk_partial_hit[2*k+1]) :
          fill_stop && fill_mask[k];
    end
  end

  // Read the pointers of a single partial match while its node arrives
  // The node arriving now is the one in next_q, read in the cycle before
  // A finished walk that waits for the write stage reads them when it enters
  assign early_slot = lookup_q ? zf_slot_t'(arrive_partial_q[1]) : fill_slot_q;
  assign early_wanted = (lookup_q && $onehot(arrive_partial_q)) ||
      (fill_victim_q && arrive_stop_q);
  assign early_req = early_wanted && ((state_q == WALKER_WALK && read_q) ||
      (state_q == WALKER_DONE && !op_q.second));
  assign early_id = tag_id_chained(state_q == WALKER_DONE ? walk_q.node[arrive_index - 1'b1] :
                                   next_q, early_slot);

  // A park ends once the pointers and the open answer it waits for are in
  assign wait_done = state_q == WALKER_WAIT && (!ptrs_wait_q || park_ptrs_valid) &&
      (!open_wait_q || open_resp_valid);

  assign enter_req = stop_clean || state_q == WALKER_DONE || wait_done;
  // A walk that ends on the head enters the search stage in the cycle before the answer arrives,
  // which the search stage then takes, and a park in the cycle its last answer arrives
  always_comb begin
    enter_op = op_q;
    enter_op.query_late = capture_soon_q;
    if (capture_q) begin
      enter_op.query_hit  = query_resp.hit;
      enter_op.query_mshr = query_resp.mshr;
      enter_op.query_wb   = query_resp.write_back_pending;
    end
    if (state_q == WALKER_WAIT && park_ptrs_valid) begin
      enter_op.victim_ptrs = park_ptrs;
      enter_op.victim_ptr_bad = park_ptrs_bad;
    end
    if (state_q == WALKER_WAIT && open_resp_valid) enter_op.wb_ok = open_resp_accepted;
  end
  assign enter_row = row_q;
  assign enter_row_single = row_single_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WALKER_IDLE: begin
        if (walk_start) state_d = WALKER_WALK;
        if (park) state_d = WALKER_WAIT;
      end
      WALKER_WALK: begin
        if (stop_now) state_d = enter_grant ? WALKER_HOLD : WALKER_DONE;
      end
      WALKER_DONE: begin
        if (enter_grant) state_d = WALKER_HOLD;
      end
      WALKER_HOLD: begin
        if (park) state_d = WALKER_WAIT;
        else if (walk_on) state_d = WALKER_WALK;
        else if (release_slot) state_d = WALKER_IDLE;
      end
      WALKER_WAIT: begin
        if (wait_done) state_d = enter_grant ? WALKER_HOLD : WALKER_DONE;
      end
      default: state_d = WALKER_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= WALKER_IDLE;
      busy_q <= 1'b0;
      walking_q <= 1'b0;
      waiting_q <= 1'b0;
      read_q <= 1'b0;
      capture_soon_q <= 1'b0;
      capture_q <= 1'b0;
      ptrs_wait_q <= 1'b0;
      open_wait_q <= 1'b0;
    end else begin
      state_q <= state_d;
      busy_q <= state_d != WALKER_IDLE;
      walking_q <= state_d inside {WALKER_WALK, WALKER_DONE};
      waiting_q <= state_d == WALKER_DONE;
      capture_soon_q <= state_q == WALKER_IDLE && walk_start;
      capture_q <= capture_soon_q;
      unique case (state_q)
        WALKER_IDLE: begin
          read_q <= walk_start && link_rd_grant;
          if (park) begin
            ptrs_wait_q <= 1'b1;
            open_wait_q <= park_wait_open;
          end
        end
        WALKER_WALK: begin
          read_q <= link_rd_req && link_rd_grant;
        end
        WALKER_HOLD: begin
          read_q <= 1'b0;
          if (park) begin
            ptrs_wait_q <= 1'b1;
            open_wait_q <= park_wait_open;
          end
        end
        WALKER_WAIT: begin
          if (park_ptrs_valid) ptrs_wait_q <= 1'b0;
          // Damaged pointers get no write-back open, so no answer comes
          if (open_resp_valid || (park_ptrs_valid && park_ptrs_dropped)) open_wait_q <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // Gate the datapath registers while the walker is idle
  zf_clock_gate u_data_gate (
      .clk_i        (clk),
      .enable_i     (busy_q || walk_start || park),
      .test_enable_i(1'b0),
      .clk_o        (data_clk)
  );

  // Walked nodes: cleared at a start or an idle park, a node written with its read, and its data
  // with its arrival
  always_comb begin
    walk_d = walk_q;
    if (state_q == WALKER_IDLE && (walk_start || park)) walk_d = '0;
    if ((state_q == WALKER_WALK || state_q == WALKER_IDLE) && link_rd_req && link_rd_grant) begin
      walk_d.node[cur_index] = cur_node;
    end
    if (state_q == WALKER_WALK && read_q) begin
      walk_d.count = walk_q.count + 1'b1;
      walk_d.data[arrive_index] = link_rdata;
      walk_d.entry_single[arrive_index] = link_entry_single;
      walk_d.entry_double[arrive_index] = link_entry_double;
      walk_d.link_single[arrive_index] = link_single;
      walk_d.link_double[arrive_index] = link_double;
    end
  end

  // Operation, row, walk position and walked nodes
  always_ff @(posedge data_clk) begin
    if (state_q == WALKER_IDLE && walk_start) begin
      op_q <= walk_op;
      op_q.walked <= 1'b1;
      row_q <= walk_row;
      row_single_q <= walk_row_single;
      len_q <= walk_row.header.len;
      stop_mask_q <= start_mask;
      partial_hit_q <= walk_partial_hit;
      lookup_q <= walk_lookup;
      fill_victim_q <= fill_stop && fill_victim;
      fill_slot_q <= walk_row.header.victim[0];
    end
    if (capture_q) begin
      op_q.query_hit  <= query_resp.hit;
      op_q.query_mshr <= query_resp.mshr;
      op_q.query_wb   <= query_resp.write_back_pending;
    end
    if ((state_q == WALKER_IDLE || state_q == WALKER_HOLD) && park) begin
      op_q <= park_op;
      row_q <= park_row;
      row_single_q <= 1'b0;
    end
    if (enter_grant) row_single_q <= 1'b0;
    if (state_q == WALKER_WALK || (state_q == WALKER_IDLE && walk_start)) next_q <= cur_node;
    walk_q <= walk_d;

    // Decide with each read where the walk stops when its node arrives, so that the stop and the
    // early pointer read start from flops
    if (state_q == WALKER_IDLE && walk_start && link_rd_grant) begin
      arrive_partial_q <= walk_partial_hit[SLOTS_PER_NODE-1:0];
      arrive_stop_q <= start_mask[0] || walk_row.header.len <= CHAIN_LEN_W'(1);
    end else if (state_q == WALKER_WALK && link_rd_req && link_rd_grant) begin
      arrive_partial_q <= partial_hit_q[2*cur_index+:SLOTS_PER_NODE];
      arrive_stop_q <= stop_mask_q[cur_index] || CHAIN_LEN_W'(cur_index) + 1'b1 >= len_q;
    end
    if (state_q == WALKER_WAIT && park_ptrs_valid) begin
      op_q.victim_ptrs <= park_ptrs;
      op_q.victim_ptr_bad <= park_ptrs_bad;
    end
    if (state_q == WALKER_WAIT && open_resp_valid) op_q.wb_ok <= open_resp_accepted;
  end

endmodule
