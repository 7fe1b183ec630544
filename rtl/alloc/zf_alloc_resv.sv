// Reservations and grants

module zf_alloc_resv
  import zf_pkg::*;
#(
    parameter  int unsigned CLIENTS  = 3,
    parameter  int unsigned STAGE_W  = 4,
    localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1,
    localparam int unsigned LEVEL_W  = $clog2(CLIENTS + 1),
    localparam int unsigned TOTAL_W  = $clog2(NUM_SEGS + 1),
    localparam int unsigned WAIT_W   = $clog2(CLIENTS * SEGS_PER_BLOCK + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic        [CLIENTS-1:0] reserve_valid,
    output logic        [CLIENTS-1:0] reserve_ready,
    input  zf_reserve_t [CLIENTS-1:0] reserve,

    output logic      [CLIENTS-1:0] grant_valid,
    input  logic      [CLIENTS-1:0] grant_ready,
    output zf_grant_t [CLIENTS-1:0] grant,

    input  logic         [    STAGE_W-1:0] stage_count,
    input  zf_seg_ptrs_t                   stage_head,
    output logic         [SEG_COUNT_W-1:0] stage_take,
    input  logic         [    TOTAL_W-1:0] free_total,

    output logic              hold_waiting,
    output logic [WAIT_W-1:0] waiting_segs,
    output logic              idle
);

  typedef enum logic [1:0] {
    CLIENT_IDLE,
    CLIENT_HOLD,
    CLIENT_NO_WAIT,
    CLIENT_GRANTED
  } client_state_e;

  client_state_e [    CLIENTS-1:0]                  state_q;
  logic          [    CLIENTS-1:0][SEG_COUNT_W-1:0] count_q;
  logic          [    CLIENTS-1:0]                  grant_valid_q;
  zf_grant_t     [    CLIENTS-1:0]                  grant_q;

  // Hold reservations in the order they were accepted
  logic          [   CLIENT_W-1:0]                  order_q        [CLIENTS];
  logic          [    LEVEL_W-1:0]                  order_level_q;
  logic          [     WAIT_W-1:0]                  waiting_q;

  logic          [    CLIENTS-1:0]                  idle_clients;
  logic          [    CLIENTS-1:0]                  accept;
  logic          [   CLIENT_W-1:0]                  accept_client;
  logic          [    CLIENTS-1:0]                  no_wait;
  logic          [    CLIENTS-1:0]                  first_no_wait;
  logic          [   CLIENT_W-1:0]                  no_wait_client;
  logic          [   CLIENT_W-1:0]                  head_client;
  logic          [SEG_COUNT_W-1:0]                  head_count;
  logic          [SEG_COUNT_W-1:0]                  no_wait_count;
  logic                                             grant_hold;
  logic                                             grant_no_wait;
  logic                                             refuse_no_wait;
  logic                                             decide;
  logic          [   CLIENT_W-1:0]                  decide_client;
  logic          [SEG_COUNT_W-1:0]                  decide_count;
  zf_seg_ptrs_t                                     decide_ptrs;
  logic                                             accept_hold;
  zf_reserve_t                                      accept_reserve;

  // Accept one reservation per cycle, lowest client first
  for (genvar client = 0; client < CLIENTS; client++) begin : g_idle
    assign idle_clients[client] = state_q[client] == CLIENT_IDLE;
    assign no_wait[client] = state_q[client] == CLIENT_NO_WAIT;
  end

  always_comb begin
    logic [CLIENTS-1:0] asking;
    logic lower_asking;
    asking = reserve_valid & idle_clients;
    lower_asking = 1'b0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      reserve_ready[client] = idle_clients[client] && !lower_asking;
      lower_asking = lower_asking || asking[client];
    end
    accept = asking & (~asking + CLIENTS'(1));
  end

  always_comb begin
    accept_client = '0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (accept[client]) accept_client = CLIENT_W'(client);
    end
  end

  // Select by one-hot masks so that no index passes the last client
  always_comb begin
    accept_reserve = '0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (accept[client]) accept_reserve = reserve[client];
    end
  end

  assign accept_hold = accept != '0 && accept_reserve.hold;

  // Pick the decision of this cycle
  assign head_client = order_q[0];
  always_comb begin
    head_count = '0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (head_client == CLIENT_W'(client)) head_count = count_q[client];
    end
  end
  assign first_no_wait = no_wait & (~no_wait + CLIENTS'(1));

  always_comb begin
    no_wait_client = '0;
    no_wait_count  = '0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (first_no_wait[client]) begin
        no_wait_client = CLIENT_W'(client);
        no_wait_count  = count_q[client];
      end
    end
  end

  assign grant_hold = order_level_q != '0 && STAGE_W'(head_count) <= stage_count;
  assign grant_no_wait = !grant_hold && no_wait != '0 && order_level_q == '0
      && STAGE_W'(no_wait_count) <= stage_count;
  assign refuse_no_wait = !grant_hold && no_wait != '0
      && (order_level_q != '0 || TOTAL_W'(no_wait_count) > free_total);
  assign decide = grant_hold || grant_no_wait || refuse_no_wait;
  assign decide_client = grant_hold ? head_client : no_wait_client;
  assign decide_count = grant_hold ? head_count : (grant_no_wait ? no_wait_count : '0);
  assign stage_take = decide_count;

  // Give the staged pointers, unused ones zero
  always_comb begin
    for (int unsigned index = 0; index < SEGS_PER_BLOCK; index++) begin
      decide_ptrs[index] = (SEG_COUNT_W'(index) < decide_count) ? stage_head[index] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= '{default: CLIENT_IDLE};
      grant_valid_q <= '0;
      order_level_q <= '0;
      waiting_q     <= '0;
    end else begin
      for (int unsigned client = 0; client < CLIENTS; client++) begin
        if (grant_valid_q[client] && grant_ready[client]) begin
          grant_valid_q[client] <= 1'b0;
          state_q[client] <= CLIENT_IDLE;
        end
      end
      if (accept != '0) begin
        state_q[accept_client] <= accept_reserve.hold ? CLIENT_HOLD : CLIENT_NO_WAIT;
      end
      if (decide) begin
        state_q[decide_client] <= CLIENT_GRANTED;
        grant_valid_q[decide_client] <= 1'b1;
      end
      order_level_q <= order_level_q + LEVEL_W'(accept_hold) - LEVEL_W'(grant_hold);
      waiting_q <= waiting_q + WAIT_W'(accept_hold ? accept_reserve.count : '0)
          - WAIT_W'(grant_hold ? head_count : '0);
    end
  end

  // Shift the order queue on a hold grant, append at the level
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < CLIENTS; slot++) begin
      if (grant_hold) begin
        if (slot + 1 < CLIENTS) order_q[slot] <= order_q[slot+1];
        if (accept_hold && LEVEL_W'(slot + 1) == order_level_q) order_q[slot] <= accept_client;
      end else if (accept_hold && LEVEL_W'(slot) == order_level_q) begin
        order_q[slot] <= accept_client;
      end
    end
    if (accept != '0) count_q[accept_client] <= accept_reserve.count;
    if (decide) begin
      grant_q[decide_client].granted <= grant_hold || grant_no_wait;
      grant_q[decide_client].count   <= decide_count;
      grant_q[decide_client].ptrs    <= decide_ptrs;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant = grant_q;
  assign hold_waiting = order_level_q != '0;
  assign waiting_segs = waiting_q;
  assign idle = idle_clients == '1 && grant_valid_q == '0;

endmodule
