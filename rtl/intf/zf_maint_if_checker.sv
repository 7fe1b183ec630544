// Maintenance interface checks

module zf_maint_if_checker
  import zf_pkg::*;
(
    zf_maint_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_maint_cmd_t))
  ) u_maint (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.maint_valid),
      .ready(bus.maint_ready),
      .payload(bus.maint)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_maint_done_t))
  ) u_maint_done (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.maint_done_valid),
      .ready(bus.maint_done_ready),
      .payload(bus.maint_done)
  );

endmodule
