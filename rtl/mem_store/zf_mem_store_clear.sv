// SMT clear at the first enable

module zf_mem_store_clear
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  zf_addr_t                 smt_base,
    // SMT_SIZE is a multiple of 64 KiB
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_addr_t                 smt_size,
    /* verilator lint_on UNUSEDSIGNAL */
    // Zero lines to the write channel
    output logic                     wr_valid,
    input  logic                     wr_ready,
    output logic     [DOWN_ID_W-1:0] wr_id,
    output zf_addr_t                 wr_addr,
    // Responses of metadata writes
    input  logic                     b_valid,
    input  logic     [DOWN_ID_W-1:0] b_id,
    input  logic                     b_error,
    output logic                     error,
    output zf_addr_t                 error_addr,
    output logic                     busy
);

  // One SMT line covers 512 bytes of memory
  localparam int unsigned LINE_COVER_BIT = 9;
  localparam int unsigned LINES_W = ADDR_W - LINE_COVER_BIT;

  logic                      active_q;
  logic     [   LINES_W-1:0] remaining_q;
  zf_addr_t                  addr_q;
  logic     [CLEAR_ID_W-1:0] id_q;
  logic     [ CLEAR_IDS-1:0] busy_q;
  zf_addr_t                  sent_addr_q [CLEAR_IDS];
  logic                      issue;
  logic                      response;

  assign response = active_q && b_valid && b_id[DOWN_ID_W-1-:2] == ID_CLEAR_BASE[DOWN_ID_W-1-:2];
  assign wr_valid = active_q && remaining_q != '0 && !busy_q[id_q];
  assign issue = wr_valid && wr_ready;
  assign wr_id = ID_CLEAR_BASE | DOWN_ID_W'(id_q);
  assign wr_addr = addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      remaining_q <= '0;
      id_q <= '0;
      busy_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        remaining_q <= smt_size[ADDR_W-1:LINE_COVER_BIT];
        addr_q <= smt_base;
      end else if (active_q && remaining_q == '0 && busy_q == '0) begin
        active_q <= 1'b0;
      end
      if (issue) begin
        remaining_q <= remaining_q - 1'b1;
        addr_q <= addr_q + ADDR_W'(SEG_BYTES);
        id_q <= id_q + 1'b1;
      end
      for (int unsigned id = 0; id < CLEAR_IDS; id++) begin
        if (issue && id_q == CLEAR_ID_W'(id)) busy_q[id] <= 1'b1;
        else if (response && b_id[CLEAR_ID_W-1:0] == CLEAR_ID_W'(id)) busy_q[id] <= 1'b0;
      end
    end
  end

  // Keep the line address of every write in flight for its log entry
  always_ff @(posedge clk) begin
    if (issue) sent_addr_q[id_q] <= addr_q;
  end

  assign error = response && b_error;
  assign error_addr = sent_addr_q[b_id[CLEAR_ID_W-1:0]];
  assign busy = active_q;

endmodule
