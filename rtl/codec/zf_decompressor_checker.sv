// Decompressor checker

module zf_decompressor_checker
  import zf_pkg::SEG_W, zf_pkg::SEGS_PER_BLOCK, zf_pkg::SIZE_W, zf_pkg::SIZE_RAW;
#(
    parameter  int unsigned TAG_W     = 8,
    localparam int unsigned QUARTER_W = $clog2(SEGS_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,

    input logic              cmd_valid,
    input logic              cmd_ready,
    input logic [SIZE_W-1:0] cmd_size,
    input logic              cmd_sector,
    input logic [ TAG_W-1:0] cmd_tag,

    input logic             seg_valid,
    input logic             seg_ready,
    input logic [SEG_W-1:0] seg_data,

    input logic                 out_valid,
    input logic                 out_ready,
    input logic [    SEG_W-1:0] out_data,
    input logic [QUARTER_W-1:0] out_index,
    input logic                 out_last,
    input logic                 out_error,
    input logic [    TAG_W-1:0] out_tag,

    input logic              command_valid,
    input logic [SIZE_W-1:0] command_size,
    input logic              fill_load,
    input logic              fill_valid,
    input logic [SIZE_W-1:0] fill_size,
    input logic [SIZE_W-1:0] fill_count,
    input logic              hold_valid,
    input logic              skid_valid
);

  localparam int unsigned SEGMENT_LATENCY = 3;
  localparam int unsigned ZERO_LATENCY = 4;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned OUTSTANDING_MAX = 4;

  logic cmd_fire;
  logic seg_fire;
  logic out_fire;
  logic last_seg;
  logic path_idle;
  logic [QUARTER_W-1:0] beat_q;
  logic first_error_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [OUTSTANDING_W-1:0] queue_tail;
  logic [OUTSTANDING_MAX-1:0] queue_sector_q;
  logic [OUTSTANDING_MAX-1:0][TAG_W-1:0] queue_tag_q;
  logic block_out;

  assign cmd_fire = cmd_valid && cmd_ready;
  assign seg_fire = seg_valid && seg_ready;
  assign out_fire = out_valid && out_ready;
  assign last_seg = seg_fire
      && (fill_load ? command_size == SIZE_W'(1) : fill_count + 1'b1 == fill_size);
  assign path_idle = !hold_valid && !out_valid;
  assign block_out = out_fire && out_last;
  assign queue_tail = outstanding_q - OUTSTANDING_W'(block_out);

  // Track the beat within a block and its error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (out_fire) beat_q <= beat_q + 1'b1;
      outstanding_q <= outstanding_q + OUTSTANDING_W'(cmd_fire) - OUTSTANDING_W'(block_out);
    end
  end

  // Keep sector and tag of every command in flight, oldest first
  always_ff @(posedge clk) begin
    if (block_out) begin
      for (int entry = 0; entry < OUTSTANDING_MAX - 1; entry++) begin
        queue_sector_q[entry] <= queue_sector_q[entry+1];
        queue_tag_q[entry] <= queue_tag_q[entry+1];
      end
    end
    if (cmd_fire && queue_tail < OUTSTANDING_W'(OUTSTANDING_MAX)) begin
      queue_sector_q[queue_tail[OUTSTANDING_W-2:0]] <= cmd_sector;
      queue_tag_q[queue_tail[OUTSTANDING_W-2:0]] <= cmd_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire && beat_q == '0) first_error_q <= out_error;
  end

  // Input channels
  cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      {cmd_size, cmd_sector, cmd_tag}
  ))
  else $error("%m: command changed or dropped before cmd_ready");

  cmd_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmd_size <= SIZE_RAW)
  else $error("%m: command size %0d out of range", cmd_size);

  seg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_data
  ))
  else $error("%m: segment changed or dropped before seg_ready");

  handshake_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, cmd_ready, seg_valid, seg_ready, out_valid, out_ready}
  ))
  else $error("%m: handshake unknown");

  // Output beats
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready
      |=> out_valid && $stable(
      {out_data, out_index, out_last, out_error, out_tag}
  ))
  else $error("%m: output beat changed or dropped before out_ready");

  last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_last == (beat_q == QUARTER_W'(SEGS_PER_BLOCK - 1)))
  else $error("%m: out_last on beat %0d", beat_q);

  critical_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && outstanding_q != '0
      |-> out_index == {queue_sector_q[0] ^ beat_q[QUARTER_W-1], beat_q[QUARTER_W-2:0]})
  else $error("%m: quarter %0d out of order on beat %0d", out_index, beat_q);

  tag_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && outstanding_q != '0 |-> out_tag == queue_tag_q[0])
  else $error("%m: tag of another command");

  error_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && beat_q != '0 |-> out_error == first_error_q)
  else $error("%m: error changed within a block");

  beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire && !out_last |=> out_valid)
  else $error("%m: gap between beats of one block");

  // Block accounting
  block_owed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> outstanding_q != '0)
  else $error("%m: output beat without a command");

  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("%m: more blocks in flight than stages");

  segments_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_count <= fill_size)
  else $error("%m: more segments than the size");

  seg_ready_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_ready |-> (fill_valid && fill_count < fill_size) || command_valid)
  else $error("%m: seg_ready without a block that needs a segment");

  skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> out_valid)
  else $error("%m: skid entry without an output beat");

  // First beat latency on an idle output path
  segment_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_seg && path_idle |-> ##[1:SEGMENT_LATENCY] out_valid)
  else $error("%m: no output beat %0d cycles after the last segment", SEGMENT_LATENCY);

  zero_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_fire && cmd_size == '0 && !fill_valid && path_idle |-> ##[1:ZERO_LATENCY] out_valid)
  else $error("%m: no output beat %0d cycles after a size 0 command", ZERO_LATENCY);

  error_seen :
  cover property (@(posedge clk) disable iff (!rst_n) out_fire && out_error);

  skid_seen :
  cover property (@(posedge clk) disable iff (!rst_n) skid_valid);

endmodule
