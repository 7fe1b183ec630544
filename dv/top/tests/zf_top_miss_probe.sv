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

// Replacement operations: kind
bind zf_repl_if zf_top_event_probe #(
    .SOURCE(0)
) u_event_repl_op (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (op_valid && op_ready),
    .first (64'(op.kind)),
    .second(64'(op.pool))
);

// MSHR and write-back opens: kind and MSHR, block
bind zf_tag_miss_if zf_top_event_probe #(
    .SOURCE(1)
) u_event_open (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (open_valid && open_ready),
    .first ({48'd0, 8'(open.kind), 8'(open.mshr)}),
    .second(64'(open.block))
);

// Open answers: accepted, retry and MSHR, write-back entry
bind zf_tag_miss_if zf_top_event_probe #(
    .SOURCE(2)
) u_event_open_resp (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (open_resp_valid && open_resp_ready),
    .first ({40'd0, 8'(open_resp.accepted), 8'(open_resp.retry), 8'(open_resp.mshr)}),
    .second(64'(open_resp.wb_entry))
);

// Installs: MSHR, kind
bind zf_tag_miss_if zf_top_event_probe #(
    .SOURCE(3)
) u_event_install (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (install_valid && install_ready),
    .first (64'(install.mshr)),
    .second(64'(install.kind))
);

// Install answers: MSHR, result
bind zf_tag_miss_if zf_top_event_probe #(
    .SOURCE(4)
) u_event_install_resp (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (install_resp_valid && install_resp_ready),
    .first (64'(install_resp.mshr)),
    .second(64'(install_resp.result))
);

// Lookup completions: request, outcome, retry and MSHR
bind zf_complete_if zf_top_event_probe #(
    .SOURCE(5)
) u_event_complete (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (complete_valid && complete_ready),
    .first (64'(complete.req)),
    .second({40'd0, 8'(complete.outcome), 8'(complete.retry), 8'(complete.mshr)})
);

// Answers of requests parked in an MSHR: request
bind zf_up_miss_if zf_top_event_probe #(
    .SOURCE(6)
) u_event_target_done (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (target_done_valid && target_done_ready),
    .first (64'(target_done.req)),
    .second(64'(target_done.resp))
);

// Retry wake-ups: reasons
bind zf_up_miss_if zf_top_event_probe #(
    .SOURCE(7)
) u_event_wake (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (|wake),
    .first (64'(wake)),
    .second(64'd0)
);

// Block transfer requests: write and ID, block
bind zf_xfer_if zf_top_event_probe #(
    .SOURCE(8)
) u_event_xfer_req (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (req_valid && req_ready),
    .first ({48'd0, 8'(req.write), 8'(req.id)}),
    .second(64'(req.block))
);

// Last read segments: ID, response
bind zf_xfer_if zf_top_event_probe #(
    .SOURCE(9)
) u_event_xfer_rdata (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (rdata_valid && rdata_ready && rdata.last),
    .first (64'(rdata.id)),
    .second(64'(rdata.resp))
);

// Write responses: ID, response
bind zf_xfer_if zf_top_event_probe #(
    .SOURCE(10)
) u_event_xfer_wresp (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (wresp_valid && wresp_ready),
    .first (64'(wresp.id)),
    .second(64'(wresp.resp))
);
