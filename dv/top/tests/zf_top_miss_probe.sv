// Handshake probes on the miss, tick and transfer interfaces

module zf_top_event_probe #(
    parameter int unsigned SOURCE = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic [63:0] first,
    input logic [63:0] second
);

  import "DPI-C" function int unsigned zf_top_event_register(
    input int unsigned source,
    input string name
  );
  import "DPI-C" function void zf_top_event(
    input int unsigned source,
    input int unsigned instance_id,
    input longint unsigned first,
    input longint unsigned second
  );

  int unsigned instance_id;

  // Name the instance once, so that the testbench can tell instances apart
  initial instance_id = zf_top_event_register(SOURCE, $sformatf("%m"));

  // Report each handshake in its cycle
  always @(posedge clk) begin
    if (rst_n && valid) zf_top_event(SOURCE, instance_id, first, second);
  end

endmodule

// The probes are bound into the slice and name its interface instances,
// because the simulator takes no module instance inside an interface.

// Replacement operations: kind
bind zf_slice zf_top_event_probe #(
    .SOURCE(0)
) u_top_event_repl_op (
    .clk   (u_repl.clk),
    .rst_n (u_repl.rst_n),
    .valid (u_repl.op_valid && u_repl.op_ready),
    .first (64'(u_repl.op.kind)),
    .second(64'(u_repl.op.pool))
);

// MSHR and write-back opens: kind and MSHR, block
bind zf_slice zf_top_event_probe #(
    .SOURCE(1)
) u_top_event_open (
    .clk   (u_tag_miss.clk),
    .rst_n (u_tag_miss.rst_n),
    .valid (u_tag_miss.open_valid && u_tag_miss.open_ready),
    .first ({48'd0, 8'(u_tag_miss.open.kind), 8'(u_tag_miss.open.mshr)}),
    .second(64'(u_tag_miss.open.block))
);

// Open answers: accepted, retry and MSHR, write-back entry
bind zf_slice zf_top_event_probe #(
    .SOURCE(2)
) u_top_event_open_resp (
    .clk   (u_tag_miss.clk),
    .rst_n (u_tag_miss.rst_n),
    .valid (u_tag_miss.open_resp_valid && u_tag_miss.open_resp_ready),
    .first ({
      40'd0,
      8'(u_tag_miss.open_resp.accepted),
      8'(u_tag_miss.open_resp.retry),
      8'(u_tag_miss.open_resp.mshr)
    }),
    .second(64'(u_tag_miss.open_resp.wb_entry))
);

// Installs: MSHR, kind
bind zf_slice zf_top_event_probe #(
    .SOURCE(3)
) u_top_event_install (
    .clk   (u_tag_miss.clk),
    .rst_n (u_tag_miss.rst_n),
    .valid (u_tag_miss.install_valid && u_tag_miss.install_ready),
    .first (64'(u_tag_miss.install.mshr)),
    .second(64'(u_tag_miss.install.kind))
);

// Install answers: MSHR, result
bind zf_slice zf_top_event_probe #(
    .SOURCE(4)
) u_top_event_install_resp (
    .clk   (u_tag_miss.clk),
    .rst_n (u_tag_miss.rst_n),
    .valid (u_tag_miss.install_resp_valid && u_tag_miss.install_resp_ready),
    .first (64'(u_tag_miss.install_resp.mshr)),
    .second(64'(u_tag_miss.install_resp.result))
);

// Lookup completions: request, outcome, retry and MSHR
bind zf_slice zf_top_event_probe #(
    .SOURCE(5)
) u_top_event_complete (
    .clk   (u_complete.clk),
    .rst_n (u_complete.rst_n),
    .valid (u_complete.complete_valid && u_complete.complete_ready),
    .first (64'(u_complete.complete.req)),
    .second({
      40'd0,
      8'(u_complete.complete.outcome),
      8'(u_complete.complete.retry),
      8'(u_complete.complete.mshr)
    })
);

// Answers of requests parked in an MSHR: request
bind zf_slice zf_top_event_probe #(
    .SOURCE(6)
) u_top_event_target_done (
    .clk   (u_up_miss.clk),
    .rst_n (u_up_miss.rst_n),
    .valid (u_up_miss.target_done_valid && u_up_miss.target_done_ready),
    .first (64'(u_up_miss.target_done.req)),
    .second(64'(u_up_miss.target_done.resp))
);

// Retry wake-ups: reasons
bind zf_slice zf_top_event_probe #(
    .SOURCE(7)
) u_top_event_wake (
    .clk   (u_up_miss.clk),
    .rst_n (u_up_miss.rst_n),
    .valid (|u_up_miss.wake),
    .first (64'(u_up_miss.wake)),
    .second(64'd0)
);

// Block transfer requests: write and ID, block
bind zf_slice zf_top_event_probe #(
    .SOURCE(8)
) u_top_event_xfer_req (
    .clk   (u_xfer.clk),
    .rst_n (u_xfer.rst_n),
    .valid (u_xfer.req_valid && u_xfer.req_ready),
    .first ({48'd0, 8'(u_xfer.req.write), 8'(u_xfer.req.id)}),
    .second(64'(u_xfer.req.block))
);

// Last read segments: ID, response
bind zf_slice zf_top_event_probe #(
    .SOURCE(9)
) u_top_event_xfer_rdata (
    .clk   (u_xfer.clk),
    .rst_n (u_xfer.rst_n),
    .valid (u_xfer.rdata_valid && u_xfer.rdata_ready && u_xfer.rdata.last),
    .first (64'(u_xfer.rdata.id)),
    .second(64'(u_xfer.rdata.resp))
);

// Write responses: ID, response
bind zf_slice zf_top_event_probe #(
    .SOURCE(10)
) u_top_event_xfer_wresp (
    .clk   (u_xfer.clk),
    .rst_n (u_xfer.rst_n),
    .valid (u_xfer.wresp_valid && u_xfer.wresp_ready),
    .first (64'(u_xfer.wresp.id)),
    .second(64'(u_xfer.wresp.resp))
);
