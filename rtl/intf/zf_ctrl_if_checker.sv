// Control interface checks

module zf_ctrl_if_checker
  import zf_pkg::*;
(
    zf_ctrl_if.monitor bus
);

  // Channel handshakes
  zf_handshake_checker #(
      .PAYLOAD_W($bits(zf_err_event_t))
  ) u_errlog (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .valid(bus.errlog_valid),
      .ready(bus.errlog_ready),
      .payload(bus.errlog)
  );

  // Keep the level signals known
  cfg_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.cfg))
  else $error("%m: cfg unknown");

  cmd_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.cmd))
  else $error("%m: cmd unknown");

  status_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.status))
  else $error("%m: status unknown");

  count_known :
  assert property (@(posedge bus.clk) disable iff (!bus.rst_n) !$isunknown(bus.count))
  else $error("%m: count unknown");

endmodule
