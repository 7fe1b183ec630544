// Recompression interface checks

module zf_recomp_if_checker
  import zf_pkg::*;
(
    zf_recomp_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_recomp_start_t))
  ) u_start (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.start_valid),
      .ready(bus.start_ready),
      .payload(bus.start)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_recomp_started_t))
  ) u_start_resp (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.start_resp_valid),
      .ready(bus.start_resp_ready),
      .payload(bus.start_resp)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_recomp_commit_t))
  ) u_commit (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.commit_valid),
      .ready(bus.commit_ready),
      .payload(bus.commit)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_recomp_done_t))
  ) u_commit_resp (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.commit_resp_valid),
      .ready(bus.commit_resp_ready),
      .payload(bus.commit_resp)
  );

endmodule
