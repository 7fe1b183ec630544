// Compressor interface checks

module zf_comp_if_checker
  import zf_pkg::*;
(
    zf_comp_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_comp_in_t))
  ) u_beat (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.beat_valid),
      .ready(bus.beat_ready),
      .payload(bus.beat)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_comp_out_t))
  ) u_result (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.result_valid),
      .ready(bus.result_ready),
      .payload(bus.result)
  );

endmodule
