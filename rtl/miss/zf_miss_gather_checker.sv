// Fill gather checks

module zf_miss_gather_checker
  import zf_pkg::*;
#(
    localparam int unsigned COUNT_W = MSHR_W + 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       beat_valid,
    input zf_mshr_idx_t               beat_mshr,
    input logic                       push,
    input logic                       pop,
    input zf_mshr_idx_t               pop_mshr,
    input logic         [COUNT_W-1:0] count,
    input logic                       stream,
    input logic                       stream_beat,
    input zf_size_t                   stream_size,
    input zf_size_t                   stream_count,
    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input zf_size_t                   cmd_size,
    input zf_mshr_idx_t               cmd_mshr,
    input logic                       seg_valid,
    input logic                       seg_ready,
    input zf_seg_data_t               seg_data
);

  // Blocks waiting or being read, by MSHR
  logic [MSHRS-1:0] queued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      if (pop) queued_q[pop_mshr] <= 1'b0;
      if (push) queued_q[beat_mshr] <= 1'b1;
    end
  end

  // A queued block's rows are not written again before its last read
  beat_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> !queued_q[beat_mshr])
  else $error("%m: beat of MSHR %0d while its block waits in the gather", beat_mshr);

  // A streamed block takes no beat past its size
  stream_beat_in_size :
  assert property (@(posedge clk) disable iff (!rst_n) stream_beat |-> stream_count < stream_size)
  else $error("%m: streamed block took %0d beats of %0d", stream_count + 1'b1, stream_size);

  // Queue bounds
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < COUNT_W'(MSHRS))
  else $error("%m: gather queue overflow");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("%m: gather queue underflow");

  // Command and segment held until taken
  cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=>
      cmd_valid && $stable(
      {cmd_size, cmd_mshr}
  ))
  else $error("%m: decompressor command dropped or changed before ready");

  seg_held :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !seg_ready |=>
      seg_valid && $stable(
      seg_data
  ))
  else $error("%m: segment dropped or changed before ready");

  interleave_seen :
  cover property (@(posedge clk) disable iff (!rst_n) count > COUNT_W'(1));

  stream_interleave_seen :
  cover property (@(posedge clk) disable iff (!rst_n) stream && beat_valid && !stream_beat);

endmodule
