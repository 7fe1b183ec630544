// Data-array port checks

module zf_data_port_if_checker
  import zf_pkg::*;
(
    zf_data_port_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_data_cmd_t))
  ) u_cmd (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.cmd_valid),
      .ready(bus.cmd_ready),
      .payload(bus.cmd)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_data_rsp_t))
  ) u_rsp (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.rsp_valid),
      .ready(bus.rsp_ready),
      .payload(bus.rsp)
  );

endmodule
