// Compressed fill segments gathered per MSHR

module zf_miss_gather
  import zf_pkg::*;
#(
    localparam int unsigned ROWS = MSHRS * SEGS_PER_BLOCK,
    localparam int unsigned ROW_W = MSHR_W + SEG_IDX_W,
    localparam int unsigned COUNT_W = MSHR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Beats of compressed answers, taken in every cycle
    input logic         beat_valid,
    input zf_mshr_idx_t beat_mshr,
    input zf_size_t     beat_size,
    input zf_seg_idx_t  beat_seg,
    input logic         beat_last,
    input zf_seg_data_t beat_data,

    // Whole blocks to the decompressor, a command and then its segments
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output zf_size_t     cmd_size,
    output zf_mshr_idx_t cmd_mshr,
    output logic         seg_valid,
    input  logic         seg_ready,
    output zf_seg_data_t seg_data
);

  // Segment rows by MSHR and segment index
  logic                     read_go;
  logic         [ROW_W-1:0] read_row;
  zf_seg_data_t             read_data;

  zf_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(SEG_W)
  ) u_segments (
      .clk    (clk),
      .wr_en  (beat_valid && beat_size != '0),
      .wr_addr({beat_mshr, beat_seg}),
      .wr_data(beat_data),
      .rd_en  (read_go),
      .rd_addr(read_row),
      .rd_data(read_data)
  );

  // Complete answers in arrival order, at most one per MSHR
  zf_mshr_idx_t               done_mshr_q[MSHRS];
  zf_size_t                   done_size_q[MSHRS];
  zf_mshr_idx_t               head_q;
  zf_mshr_idx_t               tail_q;
  logic         [COUNT_W-1:0] count_q;
  logic                       push;
  logic                       pop;

  // Stream a block whose first segment comes in with nothing queued or being
  // read and the decompressor's command stage free. Its segments are read
  // from the rows as they are written, and beats of other IDs are gathered
  // behind it. The start goes into registers only, to keep the read data
  // channel off the decompressor's input paths.
  logic         stream_q;
  zf_mshr_idx_t stream_mshr_q;
  zf_size_t     stream_size_q;
  zf_size_t     stream_count_q;
  logic         stream_start;
  logic         stream_beat;
  logic         stream_end;
  logic         cmd_sent_q;

  assign stream_start = beat_valid && beat_seg == '0 && !beat_last && !stream_q
      && count_q == '0 && !cmd_sent_q && cmd_ready;
  assign stream_beat = stream_q && beat_valid && beat_mshr == stream_mshr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_q <= 1'b0;
    end else begin
      if (stream_start) stream_q <= 1'b1;
      else if (stream_end) stream_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start) begin
      stream_mshr_q  <= beat_mshr;
      stream_size_q  <= beat_size;
      stream_count_q <= zf_size_t'(1);
    end else if (stream_beat) begin
      stream_count_q <= stream_count_q + 1'b1;
    end
  end

  // Queue every other block once its last beat is in
  assign push = beat_valid && beat_last && !stream_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      done_mshr_q[tail_q] <= beat_mshr;
      done_size_q[tail_q] <= beat_size;
    end
  end

  // Command of the streamed or head block, then one segment read per cycle
  logic         cmd_fire;
  zf_seg_idx_t  read_seg;
  zf_seg_idx_t  read_seg_q;
  logic         read_last;
  logic         read_pending_q;
  logic         hold_valid_q;
  zf_seg_data_t hold_q;

  assign cmd_mshr = stream_q ? stream_mshr_q : done_mshr_q[head_q];
  assign cmd_size = stream_q ? stream_size_q : done_size_q[head_q];
  assign cmd_valid = (stream_q || count_q != '0) && !cmd_sent_q;

  // Read only when the segment shown now leaves, so that a read's data is
  // either taken or held in the cycle after it. The first segment is read
  // with its command. A streamed block's segment waits until it is written.
  assign cmd_fire = cmd_valid && cmd_ready && cmd_size != '0;
  assign read_seg = cmd_sent_q ? read_seg_q : '0;
  assign read_go = (cmd_sent_q || cmd_fire) && !hold_valid_q && (!read_pending_q || seg_ready)
      && (!stream_q || zf_size_t'(read_seg) < stream_count_q);
  assign read_row = {cmd_mshr, read_seg};
  assign read_last = zf_size_t'(read_seg) == cmd_size - 1'b1;
  assign pop = !stream_q && ((cmd_valid && cmd_ready && cmd_size == '0) || (read_go && read_last));
  assign stream_end = stream_q && read_go && read_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_sent_q <= 1'b0;
      read_seg_q <= '0;
      read_pending_q <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      if (read_go) begin
        cmd_sent_q <= !read_last;
        read_seg_q <= read_seg + 1'b1;
      end else if (cmd_fire) begin
        cmd_sent_q <= 1'b1;
        read_seg_q <= '0;
      end
      read_pending_q <= read_go;
      if (read_pending_q && !seg_ready) hold_valid_q <= 1'b1;
      else if (seg_ready) hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q && !seg_ready) hold_q <= read_data;
  end

  assign seg_valid = read_pending_q || hold_valid_q;
  assign seg_data  = hold_valid_q ? hold_q : read_data;

endmodule
