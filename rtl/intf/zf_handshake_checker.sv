// Valid/ready channel checks

module zf_handshake_checker #(
    parameter int unsigned PAYLOAD_W = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 valid,
    input logic                 ready,
    input logic [PAYLOAD_W-1:0] payload
);

  // Hold valid until the transfer
  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  // Hold the payload while waiting
  payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("%m: payload changed while valid waited for ready");

  // Keep the handshake known
  handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, ready}))
  else $error("%m: valid or ready unknown");

  transfer_seen :
  cover property (@(posedge clk) disable iff (!rst_n) valid && ready);

  stall_seen :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready);

endmodule
