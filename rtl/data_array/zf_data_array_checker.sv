// Data-array checks

module zf_data_array_checker
  import zf_pkg::*;
#(
    parameter  int unsigned RSP_DEPTH     = 5,
    localparam int unsigned COUNT_W       = $clog2(RSP_DEPTH + 1),
    localparam int unsigned WAIT_W        = 3,
    localparam int unsigned MERGE_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,

    input logic         [DATA_PORTS-1:0] cmd_valid,
    input logic         [DATA_PORTS-1:0] cmd_ready,
    input zf_data_cmd_t [DATA_PORTS-1:0] cmd,
    input logic         [DATA_PORTS-1:0] rsp_valid,
    input logic         [DATA_PORTS-1:0] rsp_ready,
    input zf_data_rsp_t [DATA_PORTS-1:0] rsp,

    input logic [DATA_PORTS-1:0]              lane_merge,
    input logic [DATA_PORTS-1:0][COUNT_W-1:0] lane_credit,

    input logic [DATA_BANKS-1:0][DATA_PORTS-1:0] bank_request,
    input logic [DATA_BANKS-1:0][DATA_PORTS-1:0] bank_grant,
    input logic [DATA_BANKS-1:0][DATA_PORTS-1:0] bank_merge_valid,
    input logic [DATA_BANKS-1:0]                 bank_locked,
    input logic [DATA_BANKS-1:0]                 bank_access,
    input logic [DATA_BANKS-1:0]                 bank_write_back,

    input logic [DATA_PORTS-1:0] read_issued,
    input logic [DATA_PORTS-1:0] read_done
);

  logic [DATA_BANKS-1:0][DATA_PORTS-1:0][WAIT_W-1:0] wait_q;

  // Count grants to other ports while a port requests a bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
        for (int unsigned port = 0; port < DATA_PORTS; port++) begin
          if (!bank_request[bank][port] || bank_grant[bank][port]) wait_q[bank][port] <= '0;
          else if (bank_grant[bank] != '0) wait_q[bank][port] <= wait_q[bank][port] + WAIT_W'(1);
        end
      end
    end
  end

  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    // Grant at most one requesting port, and none while locked
    grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_grant[bank]))
    else $error("%m: bank %0d granted %b", bank, bank_grant[bank]);

    grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_grant[bank] & ~bank_request[bank]) == '0)
    else $error("%m: bank %0d granted a port without a request", bank);

    grant_unlocked :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_locked[bank] |-> bank_grant[bank] == '0)
    else $error("%m: bank %0d granted while locked", bank);

    // Enable the macros exactly for a grant or a write-back
    access_on_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_grant[bank] != '0) || bank_write_back[bank] |=> bank_access[bank])
    else $error("%m: bank %0d skipped a granted access", bank);

    no_idle_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_grant[bank] == '0) && !bank_write_back[bank] |=> !bank_access[bank])
    else $error("%m: bank %0d enabled without a grant", bank);

    // Merged rows come back to a locked bank only
    merge_to_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_merge_valid[bank] != '0) |-> bank_locked[bank] && bank_write_back[bank])
    else $error("%m: bank %0d got a merged row while not locked", bank);

    for (genvar port = 0; port < DATA_PORTS; port++) begin : g_port
      // Write back a masked write at a fixed distance, so the lock is bounded. The
      // distance is counted in a shift register that rests while empty, so that the
      // checker keeps still in an idle slice.
      logic [MERGE_LATENCY-1:0] merge_due_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          merge_due_q <= '0;
        end else if (merge_due_q != '0 || (bank_grant[bank][port] && lane_merge[port])) begin
          merge_due_q <= {
            merge_due_q[MERGE_LATENCY-2:0], bank_grant[bank][port] && lane_merge[port]
          };
        end
      end

      merge_write_back :
      assert property (@(posedge clk) disable iff (!rst_n)
          merge_due_q[MERGE_LATENCY-1] |-> bank_merge_valid[bank][port])
      else $error("%m: masked write of port %0d on bank %0d not written back", port, bank);

      // Rotating priority serves a waiting port within three other grants
      fair_grant :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[bank][port]) < DATA_PORTS)
      else $error("%m: port %0d waited %0d grants on bank %0d", port, wait_q[bank][port], bank);
    end
  end

  for (genvar port = 0; port < DATA_PORTS; port++) begin : g_port
    ready_with_valid :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_ready[port] |-> cmd_valid[port])
    else $error("%m: port %0d ready without a command", port);

    credit_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(lane_credit[port]) <= RSP_DEPTH)
    else $error("%m: port %0d holds %0d credits", port, lane_credit[port]);

    // Fence pulses follow the read handshakes by one cycle
    read_issued_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid[port] && cmd_ready[port] && !cmd[port].write |=> read_issued[port])
    else $error("%m: port %0d read accepted without read_issued", port);

    read_issued_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(cmd_valid[port] && cmd_ready[port] && !cmd[port].write) |=> !read_issued[port])
    else $error("%m: port %0d read_issued without a read", port);

    read_done_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[port] && rsp_ready[port] && !rsp[port].write |=> read_done[port])
    else $error("%m: port %0d read answered without read_done", port);

    read_done_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rsp_valid[port] && rsp_ready[port] && !rsp[port].write) |=> !read_done[port])
    else $error("%m: port %0d read_done without an answer", port);
  end

endmodule
