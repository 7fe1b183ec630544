// Segment release interface checks

module zf_release_if_checker
  import zf_pkg::*;
(
    zf_release_if.monitor bus
);

  // Release handshake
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
