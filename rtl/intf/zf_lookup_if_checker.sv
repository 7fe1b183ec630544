// Lookup interface checks

module zf_lookup_if_checker
  import zf_pkg::*;
(
    zf_lookup_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_lookup_t) + 2)
  ) u_lookup (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.lookup_valid),
      .ready(bus.lookup_ready),
      .payload({bus.lookup, bus.lookup_whole, bus.lookup_critical})
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_wbuf_req_t))
  ) u_wbuf_req (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.wbuf_req_valid),
      .ready(bus.wbuf_req_ready),
      .payload(bus.wbuf_req)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_wbuf_data_t))
  ) u_wbuf_data (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.wbuf_data_valid),
      .ready(bus.wbuf_data_ready),
      .payload(bus.wbuf_data)
  );

endmodule
