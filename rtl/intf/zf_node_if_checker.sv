// Link node interface checks

module zf_node_if_checker
  import zf_pkg::*;
(
    zf_node_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_node_req_t))
  ) u_node_req (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.node_req_valid),
      .ready(bus.node_req_ready),
      .payload(bus.node_req)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_node_grant_t))
  ) u_node_grant (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.node_grant_valid),
      .ready(bus.node_grant_ready),
      .payload(bus.node_grant)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_node_free_t))
  ) u_node_free (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.node_free_valid),
      .ready(bus.node_free_ready),
      .payload(bus.node_free)
  );

  // Keep the level signals known
  node_avail_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.node_avail))
  else $error("%m: node_avail unknown");

endmodule
