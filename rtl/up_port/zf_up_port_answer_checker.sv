// Upstream port answer count checks

module zf_up_port_answer_checker
  import zf_pkg::*;
  import zf_up_port_pkg::*;
#(
    localparam int unsigned OWED_W = REQ_W + 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               arvalid,
    input logic               arready,
    input logic [UP_ID_W-1:0] arid,
    input logic               awvalid,
    input logic               awready,
    input logic [UP_ID_W-1:0] awid,
    input logic               rvalid,
    input logic               rready,
    input logic               rlast,
    input logic [UP_ID_W-1:0] rid,
    input logic               bvalid,
    input logic               bready,
    input logic [UP_ID_W-1:0] bid
);

  logic [OWED_W-1:0] read_owed_q [UP_IDS];
  logic [OWED_W-1:0] write_owed_q[UP_IDS];
  logic              r_end;
  logic              b_end;

  assign r_end = rvalid && rready && rlast;
  assign b_end = bvalid && bready;

  // Count the answers each ID still owes per direction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned id = 0; id < UP_IDS; id++) begin
        read_owed_q[id]  <= '0;
        write_owed_q[id] <= '0;
      end
    end else begin
      for (int unsigned id = 0; id < UP_IDS; id++) begin
        read_owed_q[id] <= read_owed_q[id] + OWED_W'(arvalid && arready && arid == UP_ID_W'(id)) -
            OWED_W'(r_end && rid == UP_ID_W'(id));
        write_owed_q[id] <= write_owed_q[id] + OWED_W'(awvalid && awready && awid == UP_ID_W'(id)) -
            OWED_W'(b_end && bid == UP_ID_W'(id));
      end
    end
  end

  // Every burst and B answers a request that is still owed, so none is answered twice
  r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_owed_q[rid] != '0)
  else $error("%m: R on ID %0d with no read owed", rid);

  b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> write_owed_q[bid] != '0)
  else $error("%m: B on ID %0d with no write owed", bid);

  // The table never holds more requests than it has entries
  owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_owed_q[arid] <= OWED_W'(REQ_ENTRIES) && write_owed_q[awid] <= OWED_W'(REQ_ENTRIES))
  else $error("%m: more requests owed than table entries");

endmodule
