// Allocation interface checks

module zf_alloc_if_checker
  import zf_pkg::*;
(
    zf_alloc_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_reserve_t))
  ) u_reserve (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.reserve_valid),
      .ready(bus.reserve_ready),
      .payload(bus.reserve)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_grant_t))
  ) u_grant (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.grant_valid),
      .ready(bus.grant_ready),
      .payload(bus.grant)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_seg_free_t))
  ) u_free (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.free_valid),
      .ready(bus.free_ready),
      .payload(bus.free)
  );

endmodule
