// Link-node free lists

module zf_alloc_nodes
  import zf_pkg::*;
#(
    localparam int unsigned BANK_NODES = NUM_NODES / TAG_BANKS,
    localparam int unsigned COUNT_W    = $clog2(BANK_NODES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic         req_valid,
    output logic         req_ready,
    input  zf_node_req_t req,

    output logic           grant_valid,
    input  logic           grant_ready,
    output zf_node_grant_t grant,

    input  logic          free_valid,
    output logic          free_ready,
    input  zf_node_free_t free,

    output logic [TAG_BANKS-1:0] node_avail,

    output logic [TAG_BANKS-1:0] bank_corrected,
    output logic [TAG_BANKS-1:0] bank_dropped
);

  logic           [TAG_BANKS-1:0]                 avail;
  logic           [TAG_BANKS-1:0][LINK_ROW_W-1:0] top;
  logic           [TAG_BANKS-1:0]                 pop;
  logic           [TAG_BANKS-1:0]                 push;
  logic           [TAG_BANKS-1:0][   COUNT_W-1:0] bank_free;
  logic                                           take;
  logic                                           grant_valid_q;
  zf_node_grant_t                                 grant_q;
  logic                                           grant_clk;

  assign free_ready = 1'b1;

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    assign pop[bank]  = take && req.bank == TAG_BANK_W'(bank);
    assign push[bank] = free_valid && free.node.bank == TAG_BANK_W'(bank);

    zf_alloc_stack #(
        .ROWS(BANK_NODES)
    ) u_stack (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .avail     (avail[bank]),
        .top       (top[bank]),
        .pop       (pop[bank]),
        .push      (push[bank]),
        .push_row  (free.node.row),
        .free_count(bank_free[bank]),
        .corrected (bank_corrected[bank]),
        .dropped   (bank_dropped[bank])
    );

    assign node_avail[bank] = bank_free[bank] != '0;
  end

  // Take a node while the grant register is free or leaving. A clear refills
  // the stacks, so a node popped in that cycle would be handed out twice.
  assign req_ready = avail[req.bank] && (!grant_valid_q || grant_ready) && !clear;
  assign take = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      grant_valid_q <= 1'b0;
    end else if (take) begin
      grant_valid_q <= 1'b1;
    end else if (grant_ready) begin
      grant_valid_q <= 1'b0;
    end
  end

  // Gate the grant register, which loads only when a node is taken
  zf_clock_gate u_grant_gate (
      .clk_i        (clk),
      .enable_i     (take),
      .test_enable_i(1'b0),
      .clk_o        (grant_clk)
  );

  always_ff @(posedge grant_clk) begin
    if (take) begin
      grant_q.node.row  <= top[req.bank];
      grant_q.node.bank <= req.bank;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant = grant_q;

endmodule
