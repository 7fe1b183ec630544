// Offer interface checks

module zf_offer_if_checker
  import zf_pkg::*;
(
    zf_offer_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_offer_t))
  ) u_offer (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.offer_valid),
      .ready(bus.offer_ready),
      .payload(bus.offer)
  );

endmodule
