// Tag pipeline walker and side slot of one link bank

module zf_tag_pipe_walker
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Walk start from the compare stage
    input logic                        walk_start,
    input zf_tp_op_t                   walk_op,
    input zf_node_t                    walk_head,
    input logic      [CHAIN_LEN_W-1:0] walk_stop,
    input logic                        walk_early,

    // Park from the write stage, waiting for pointers and a write-back slot
    input logic      park,
    input zf_tp_op_t park_op,
    input logic      park_wait_open,

    // Open answer for this slot
    input logic open_resp_valid,
    input logic open_resp_accepted,

    // Victim pointers read by the parking write stage
    input logic                              park_ptrs_valid,
    input zf_seg_ptrs_t                      park_ptrs,
    input logic         [SEGS_PER_BLOCK-1:0] park_ptrs_bad,

    // Link bank read, granted when no node write takes the bank
    output logic                               link_rd_req,
    output logic          [    LINK_ROW_W-1:0] link_rd_row,
    input  logic                               link_rd_grant,
    input  zf_link_node_t                      link_rdata,
    input  logic          [SLOTS_PER_NODE-1:0] link_entry_single,
    input  logic          [SLOTS_PER_NODE-1:0] link_entry_double,
    input  logic                               link_single,
    input  logic                               link_double,

    // Re-entry into the set read
    output logic      reenter_valid,
    input  logic      reenter_ready,
    output zf_tp_op_t reenter_op,

    // Release by the write stage of the re-entered operation
    input logic release_slot,

    output logic        busy,
    output zf_tp_walk_t walk
);

  typedef enum logic [2:0] {
    SLOT_IDLE  = 3'd0,
    SLOT_WALK  = 3'd1,
    SLOT_WAIT  = 3'd2,
    SLOT_READY = 3'd3,
    SLOT_HOLD  = 3'd4
  } slot_state_e;

  slot_state_e                   state_q;
  zf_tp_op_t                     op_q;
  zf_node_t                      next_q;
  logic        [CHAIN_LEN_W-1:0] stop_q;
  logic                          early_q;
  logic                          read_q;
  logic                          ptrs_wait_q;
  logic                          open_wait_q;
  logic                          stop_now;
  logic                          found;
  zf_tp_walk_t                   walk_q;
  zf_node_t                      cur_node;
  logic        [CHAIN_LEN_W-2:0] cur_index;

  assign busy = state_q != SLOT_IDLE;
  assign walk = walk_q;

  // Read the next node while the walk goes on
  assign cur_node = read_q ? link_rdata.next : next_q;
  assign cur_index = walk_q.count[CHAIN_LEN_W-2:0] + (CHAIN_LEN_W - 1)'(read_q);
  assign link_rd_req = state_q == SLOT_WALK && !stop_now;
  assign link_rd_row = cur_node.row;

  // Full match of a lookup ends the walk early
  always_comb begin
    found = 1'b0;
    for (int unsigned s = 0; s < SLOTS_PER_NODE; s++) begin
      if (link_rdata.entry[s].valid && link_rdata.entry[s].tag == op_q.tag) found = 1'b1;
    end
  end

  assign stop_now = read_q && ((early_q && found) || link_double ||
                               (walk_q.count + 1'b1 >= stop_q));

  assign reenter_valid = state_q == SLOT_READY;
  assign reenter_op = op_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SLOT_IDLE;
      read_q <= 1'b0;
      ptrs_wait_q <= 1'b0;
      open_wait_q <= 1'b0;
    end else begin
      unique case (state_q)
        SLOT_IDLE: begin
          if (walk_start) state_q <= SLOT_WALK;
          read_q <= 1'b0;
        end
        SLOT_WALK: begin
          read_q <= link_rd_req && link_rd_grant;
          if (stop_now) state_q <= SLOT_READY;
        end
        SLOT_WAIT: begin
          if (park_ptrs_valid) ptrs_wait_q <= 1'b0;
          if (open_resp_valid) open_wait_q <= 1'b0;
          if ((!ptrs_wait_q || park_ptrs_valid) && (!open_wait_q || open_resp_valid)) begin
            state_q <= SLOT_READY;
          end
        end
        SLOT_READY: begin
          if (reenter_ready) state_q <= SLOT_HOLD;
        end
        SLOT_HOLD: begin
          if (park) begin
            state_q <= SLOT_WAIT;
            ptrs_wait_q <= 1'b1;
            open_wait_q <= park_wait_open;
          end else if (release_slot) begin
            state_q <= SLOT_IDLE;
          end
        end
        default: state_q <= SLOT_IDLE;
      endcase
      if (state_q == SLOT_IDLE && park) begin
        state_q <= SLOT_WAIT;
        ptrs_wait_q <= 1'b1;
        open_wait_q <= park_wait_open;
      end
    end
  end

  // Operation, walk position and walked nodes
  always_ff @(posedge clk) begin
    if (state_q == SLOT_IDLE && walk_start) begin
      op_q <= walk_op;
      op_q.walked <= 1'b1;
      next_q <= walk_head;
      stop_q <= walk_stop;
      early_q <= walk_early;
      walk_q <= '0;
    end
    if ((state_q == SLOT_IDLE || state_q == SLOT_HOLD) && park) begin
      op_q <= park_op;
      if (state_q == SLOT_IDLE) walk_q <= '0;
    end
    if (state_q == SLOT_WALK) next_q <= cur_node;
    if (state_q == SLOT_WALK && link_rd_req && link_rd_grant) walk_q.node[cur_index] <= cur_node;
    if (state_q == SLOT_WALK && read_q) begin
      walk_q.count <= walk_q.count + 1'b1;
      walk_q.data[walk_q.count[CHAIN_LEN_W-2:0]] <= link_rdata;
      walk_q.entry_single[walk_q.count[CHAIN_LEN_W-2:0]] <= link_entry_single;
      walk_q.entry_double[walk_q.count[CHAIN_LEN_W-2:0]] <= link_entry_double;
      walk_q.link_single[walk_q.count[CHAIN_LEN_W-2:0]] <= link_single;
      walk_q.link_double[walk_q.count[CHAIN_LEN_W-2:0]] <= link_double;
    end
    if (state_q == SLOT_WAIT && park_ptrs_valid) begin
      op_q.victim_ptrs <= park_ptrs;
      op_q.victim_ptr_bad <= park_ptrs_bad;
    end
    if (state_q == SLOT_WAIT && open_resp_valid) op_q.wb_ok <= open_resp_accepted;
  end

endmodule
