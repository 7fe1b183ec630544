// Block transfer interface checks

module zf_xfer_if_checker
  import zf_pkg::*;
(
    zf_xfer_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_xfer_req_t))
  ) u_req (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.req_valid),
      .ready(bus.req_ready),
      .payload(bus.req)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_xfer_wdata_t))
  ) u_wdata (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.wdata_valid),
      .ready(bus.wdata_ready),
      .payload(bus.wdata)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_xfer_rdata_t))
  ) u_rdata (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.rdata_valid),
      .ready(bus.rdata_ready),
      .payload(bus.rdata)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_xfer_wresp_t))
  ) u_wresp (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.wresp_valid),
      .ready(bus.wresp_ready),
      .payload(bus.wresp)
  );

endmodule
