// Reclaim interface checks

module zf_reclaim_if_checker
  import zf_pkg::*;
(
    zf_reclaim_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_reclaim_t))
  ) u_reclaim (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.reclaim_valid),
      .ready(bus.reclaim_ready),
      .payload(bus.reclaim)
  );

  // End only a search that was asked for
  ready_with_valid :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.reclaim_ready |-> bus.reclaim_valid)
  else $error("%m: reclaim ready without a request");

endmodule
