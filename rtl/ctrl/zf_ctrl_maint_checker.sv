// Maintenance sequencer checker

module zf_ctrl_maint_checker (
    input logic clk,
    input logic rst_n,
    input logic step_valid,
    input logic step_state
);

  // The registered step valid holds exactly in the step states
  step_valid_state :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid == step_state)
  else $error("%m: step valid differs from the sequencer state");

endmodule
