// Release fence

module zf_alloc_fence
  import zf_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned SNAP_W  = 10,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned SEGS_W  = $clog2(DEPTH * SEGS_PER_BLOCK + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic         in_valid,
    output logic         in_ready,
    input  zf_seg_free_t in,

    input logic [DATA_PORTS-1:0] read_issued,
    input logic [DATA_PORTS-1:0] read_done,

    output logic        out_valid,
    input  logic        out_ready,
    output zf_seg_ptr_t out_ptr,

    output logic              empty,
    output logic [SEGS_W-1:0] seg_count
);

  typedef logic [DATA_PORTS-1:0][SNAP_W-1:0] snap_t;

  // Released groups with the read counts at release
  zf_seg_free_t                      group_q     [DEPTH];
  snap_t                             snap_q      [DEPTH];
  logic                              group_clk;
  logic         [         PTR_W-1:0] head_q;
  logic         [         PTR_W-1:0] tail_q;
  logic         [       LEVEL_W-1:0] level_q;
  logic         [SEGS_PER_BLOCK-1:0] sent_q;
  logic         [        SEGS_W-1:0] seg_count_q;

  // Reads issued and answered per port
  snap_t                             issued_q;
  snap_t                             done_q;
  snap_t                             snap_now;

  logic                              accept;
  logic         [         DEPTH-1:0] answered;
  logic                              head_clear;
  logic         [SEGS_PER_BLOCK-1:0] remaining;
  logic         [SEGS_PER_BLOCK-1:0] pick;
  logic         [       SEG_IDX_W:0] in_segs;
  logic                              head_pop;
  logic                              send;

  assign in_ready = level_q != LEVEL_W'(DEPTH);
  assign accept   = in_valid && in_ready;

  // Count the reads issued up to this cycle
  always_comb begin
    for (int unsigned port = 0; port < DATA_PORTS; port++) begin
      snap_now[port] = issued_q[port] + SNAP_W'(read_issued[port]);
    end
  end

  // Clear the head once every port has answered its earlier reads. Every
  // entry is compared, and the head only selects its result, so that the
  // head pointer does not run through a subtract.
  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      answered[entry] = 1'b1;
      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        if (done_q[port] - snap_q[entry][port] >= SNAP_W'(2 ** (SNAP_W - 1))) begin
          answered[entry] = 1'b0;
        end
      end
    end
  end

  assign head_clear = level_q != '0 && answered[head_q];

  // Send the lowest pointer of the head not sent yet
  assign remaining = group_q[head_q].mask & ~sent_q;
  assign pick = remaining & (~remaining + SEGS_PER_BLOCK'(1));

  always_comb begin
    out_ptr = '0;
    for (int unsigned index = 0; index < SEGS_PER_BLOCK; index++) begin
      if (pick[index]) out_ptr = group_q[head_q].ptrs[index];
    end
  end

  assign out_valid = head_clear && remaining != '0;
  assign send = out_valid && out_ready;
  assign head_pop = head_clear && (remaining & ~(pick &{SEGS_PER_BLOCK{send}})) == '0;

  // Count the released segments
  always_comb begin
    in_segs = '0;
    for (int unsigned index = 0; index < SEGS_PER_BLOCK; index++) begin
      in_segs = in_segs + (SEG_IDX_W + 1)'(in.mask[index]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      done_q   <= '0;
    end else begin
      issued_q <= snap_now;
      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        done_q[port] <= done_q[port] + SNAP_W'(read_done[port]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head_q      <= '0;
      tail_q      <= '0;
      level_q     <= '0;
      sent_q      <= '0;
      seg_count_q <= '0;
    end else begin
      if (accept) tail_q <= tail_q + PTR_W'(1);
      if (head_pop) begin
        head_q <= head_q + PTR_W'(1);
        sent_q <= '0;
      end else if (send) begin
        sent_q <= sent_q | pick;
      end
      level_q <= level_q + LEVEL_W'(accept) - LEVEL_W'(head_pop);
      seg_count_q <= seg_count_q + SEGS_W'(accept ? in_segs : '0) - SEGS_W'(send);
    end
  end

  // Gate the fenced groups, which load only when a group is accepted
  zf_clock_gate u_group_gate (
      .clk_i        (clk),
      .enable_i     (accept),
      .test_enable_i(1'b0),
      .clk_o        (group_clk)
  );

  // Group storage needs no reset
  always_ff @(posedge group_clk) begin
    if (accept) begin
      group_q[tail_q] <= in;
      snap_q[tail_q]  <= snap_now;
    end
  end

  assign empty = level_q == '0;
  assign seg_count = seg_count_q;

endmodule
