// Miss target interface checks

module zf_up_miss_if_checker
  import zf_pkg::*;
(
    zf_up_miss_if.monitor bus
);

  // Channel handshakes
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

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_rbuf_beat_t))
  ) u_fill (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.fill_valid),
      .ready(bus.fill_ready),
      .payload(bus.fill)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_target_done_t))
  ) u_target_done (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.target_done_valid),
      .ready(bus.target_done_ready),
      .payload(bus.target_done)
  );

  // Keep the level signals known
  wake_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.wake))
  else $error("%m: wake unknown");

endmodule
