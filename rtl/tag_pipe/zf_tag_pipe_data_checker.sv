// Tag pipeline data unit checks

module zf_tag_pipe_data_checker
  import zf_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          write_ack,
    input logic          write_block_valid,
    input logic          write_err_valid,
    input logic          write_err_ready,
    input zf_err_event_t write_err
);

  // Every write response finds the block of its write
  assert property (@(posedge clk) disable iff (!rst_n) write_ack |-> write_block_valid)
  else $error("%m: write response without its block");

  // A damaged-word report holds until the error queue takes it
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_err_valid && !write_err_ready |=> write_err_valid && $stable(
      write_err
  ))
  else $error("%m: damaged-word report withdrawn");

  write_err_seen :
  cover property (@(posedge clk) disable iff (!rst_n) write_err_valid && write_err_ready);

endmodule
