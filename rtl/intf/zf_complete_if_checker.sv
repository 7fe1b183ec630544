// Completion interface checks

module zf_complete_if_checker
  import zf_pkg::*;
(
    zf_complete_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_complete_t))
  ) u_complete (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.complete_valid),
      .ready(bus.complete_ready),
      .payload(bus.complete)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_rbuf_beat_t))
  ) u_hit_data (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.hit_data_valid),
      .ready(bus.hit_data_ready),
      .payload(bus.hit_data)
  );

endmodule
