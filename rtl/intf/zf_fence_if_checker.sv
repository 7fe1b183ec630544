// Fence interface checks

module zf_fence_if_checker
  import zf_pkg::*;
(
    zf_fence_if.monitor bus
);

  localparam int unsigned OUTSTANDING_W = 8;

  logic [DATA_PORTS-1:0][OUTSTANDING_W-1:0] outstanding;

  // Count reads in flight per port
  always_ff @(posedge bus.clk) begin
    if (!bus.rst_n) begin
      outstanding <= '0;
    end else begin
      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        outstanding[port] <= outstanding[port] + OUTSTANDING_W'(bus.read_issued[port])
            - OUTSTANDING_W'(bus.read_done[port]);
      end
    end
  end

  // Answer only reads already in flight
  for (genvar port = 0; port < DATA_PORTS; port++) begin : g_port
    done_after_issue :
    assert property (@(posedge bus.clk) disable iff (!bus.rst_n)
        bus.read_done[port] |-> outstanding[port] != '0)
    else $error("%m: read done on port %0d with no read in flight", port);
  end

  // Keep the pulses known
  read_issued_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.read_issued))
  else $error("%m: read_issued unknown");

  read_done_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.read_done))
  else $error("%m: read_done unknown");

endmodule
