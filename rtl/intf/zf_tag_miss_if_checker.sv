// MSHR interface checks

module zf_tag_miss_if_checker
  import zf_pkg::*;
(
    zf_tag_miss_if.monitor bus
);

  // Count the three cycles of the match in a shift register that rests while
  // empty, so the checker holds still in an idle slice. Neither strobe has a
  // ready, because neither side can stall the match.
  logic [2:0] query_due_q;

  always_ff @(posedge bus.clk) begin
    if (!bus.rst_n) query_due_q <= '0;
    else if (query_due_q != '0 || bus.query_valid)
      query_due_q <= {query_due_q[1:0], bus.query_valid};
  end

  query_resp_after_three :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) query_due_q[2] |-> bus.query_resp_valid)
  else $error("%m: no match answer three cycles after the query");

  query_resp_only_after_query :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.query_resp_valid |-> query_due_q[2])
  else $error("%m: match answer without a query three cycles before");

  query_payload_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.query_valid |-> !$isunknown(
      bus.query
  ))
  else $error("%m: query payload unknown");

  query_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(
      {bus.query_valid, bus.query_resp_valid}
  ))
  else $error("%m: query strobe unknown");

  install_wake_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.install_wake))
  else $error("%m: install wake-up unknown");

  mshr_free_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.mshr_free_valid) &&
      (!bus.mshr_free_valid || !$isunknown(bus.mshr_free)))
  else $error("%m: MSHR free strobe unknown");

  query_resp_seen :
  cover property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.query_resp_valid);

  query_back_to_back_seen :
  cover property (@(posedge bus.clk) disable iff (!bus.rst_n) bus.query_valid && query_due_q[0]);

  // Open and install channels

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_mshr_open_t))
  ) u_open (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.open_valid),
      .ready(bus.open_ready),
      .payload(bus.open)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_mshr_open_resp_t))
  ) u_open_resp (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.open_resp_valid),
      .ready(bus.open_resp_ready),
      .payload(bus.open_resp)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_fill_beat_t))
  ) u_block_data (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.block_data_valid),
      .ready(bus.block_data_ready),
      .payload(bus.block_data)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_install_t))
  ) u_install (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.install_valid),
      .ready(bus.install_ready),
      .payload(bus.install)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_install_resp_t))
  ) u_install_resp (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.install_resp_valid),
      .ready(bus.install_resp_ready),
      .payload(bus.install_resp)
  );

endmodule
