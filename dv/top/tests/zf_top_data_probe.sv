// Port D bank waits in the data array

// Each cycle in which port D asks for a bank: bit 0 is set when the command
// is accepted, bit 1 when the bank is granted to port B instead
bind zf_slice zf_top_event_probe #(
    .SOURCE(11)
) u_top_event_evict_wait (
    .clk   (u_data_array.clk),
    .rst_n (u_data_array.rst_n),
    .valid (u_data_array.lane_request[zf_pkg::PORT_EVICT]),
    .first ({
      62'd0,
      u_data_array.bank_grant[u_data_array.cmd[zf_pkg::PORT_EVICT].ptr.bank][zf_pkg::PORT_INSTALL],
      u_data_array.cmd_ready[zf_pkg::PORT_EVICT]
    }),
    .second(64'd0)
);
