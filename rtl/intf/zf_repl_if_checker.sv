// Replacement interface checks

module zf_repl_if_checker
  import zf_pkg::*;
(
    zf_repl_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_repl_op_t))
  ) u_op (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.op_valid),
      .ready(bus.op_ready),
      .payload(bus.op)
  );

  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_victim_t))
  ) u_victim (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.victim_valid),
      .ready(bus.victim_ready),
      .payload(bus.victim)
  );

  // Keep the level signals known
  pending_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.pending))
  else $error("%m: pending unknown");

  busy_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown({bus.busy_id, bus.busy_live, bus.busy}))
  else $error("%m: busy query unknown");

endmodule
