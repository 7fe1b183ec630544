// Miss engine port B writer

module zf_miss_install
  import zf_pkg::*;
#(
    localparam int unsigned ROW_W = MSHR_W + 1,
    localparam int unsigned SECTOR_W = SECTOR_SEGS * SEG_W,
    localparam int unsigned RSP_COUNT_W = SEG_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // MSHR file
    input  logic         [MSHRS-1:0] write_ready,
    input  zf_seg_ptrs_t [MSHRS-1:0] new_ptrs,
    output logic                     write_start,
    output zf_mshr_idx_t             write_start_mshr,
    output logic                     write_done,
    output zf_mshr_idx_t             write_done_mshr,

    // Fill buffer, one sector per access
    output logic                fb_rd_req,
    output logic [   ROW_W-1:0] fb_rd_row,
    input  logic                fb_rd_grant,
    input  logic [SECTOR_W-1:0] fb_rd_data,

    // Port D command of the write-back slots, whose bank a sector avoids
    input logic              evict_cmd_valid,
    input logic [BANK_W-1:0] evict_cmd_bank,

    // Data port B
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output zf_data_cmd_t cmd,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  zf_data_rsp_t rsp
);

  typedef struct packed {
    zf_mshr_idx_t        mshr;
    logic                sector;
    zf_seg_ptr_t [1:0]   ptrs;
    logic [SECTOR_W-1:0] data;
  } sector_t;

  // Block being read out of the fill buffer
  logic                                      active_q;
  zf_mshr_idx_t                              mshr_q;
  logic                                      sector_q;
  logic                                      read;
  logic                                      last_read;
  logic                                      load;
  zf_mshr_idx_t                              pick;

  // Two sectors between the fill buffer and port B
  logic                                      read_q;
  zf_mshr_idx_t                              read_mshr_q;
  logic                                      read_sector_q;
  sector_t      [      1:0]                  slot_q;
  logic                                      head_q;
  logic                                      tail_q;
  logic         [      1:0]                  level_q;
  logic                                      half_q;
  logic                                      pop;
  sector_t                                   head;
  zf_seg_idx_t                               cmd_seg;
  logic                                      wait_q;
  logic                                      swap_q;
  logic                                      swap;
  logic                                      cmd_half;

  // Write answers per MSHR
  logic         [MSHRS-1:0][RSP_COUNT_W-1:0] rsp_count_q;
  zf_mshr_idx_t                              rsp_mshr;
  logic                                      data_clk;

  always_comb begin
    pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (write_ready[m]) pick = zf_mshr_idx_t'(m);
    end
  end

  // Read both sectors, the next block may start as the last read goes
  assign read = active_q && ((2'(level_q) + 2'(read_q)) < 2'd2);
  assign last_read = read && fb_rd_grant && sector_q;
  assign load = (|write_ready) && (!active_q || last_read);

  assign fb_rd_req = read;
  assign fb_rd_row = {mshr_q, sector_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      sector_q <= 1'b0;
      read_q   <= 1'b0;
    end else begin
      if (load) begin
        active_q <= 1'b1;
        sector_q <= 1'b0;
      end else if (last_read) begin
        active_q <= 1'b0;
      end else if (read && fb_rd_grant) begin
        sector_q <= 1'b1;
      end
      read_q <= read && fb_rd_grant;
    end
  end

  // Gate the block and sector registers while no block is read or queued
  zf_clock_gate u_data_gate (
      .clk_i        (clk),
      .enable_i     (load || (read && fb_rd_grant) || read_q),
      .test_enable_i(1'b0),
      .clk_o        (data_clk)
  );

  always_ff @(posedge data_clk) begin
    if (load) mshr_q <= pick;
    if (read && fb_rd_grant) begin
      read_mshr_q   <= mshr_q;
      read_sector_q <= sector_q;
    end
  end

  assign write_start = load;
  assign write_start_mshr = pick;

  // Queue the read sectors and send them one segment per cycle
  assign pop = cmd_valid && cmd_ready && half_q;
  assign head = slot_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= 1'b0;
      tail_q  <= 1'b0;
      level_q <= '0;
      half_q  <= 1'b0;
    end else begin
      if (read_q) tail_q <= !tail_q;
      if (pop) head_q <= !head_q;
      level_q <= level_q + 2'(read_q) - 2'(pop);
      if (cmd_valid && cmd_ready) half_q <= !half_q;
    end
  end

  always_ff @(posedge data_clk) begin
    if (read_q) begin
      slot_q[tail_q].mshr <= read_mshr_q;
      slot_q[tail_q].sector <= read_sector_q;
      slot_q[tail_q].ptrs <= {
        new_ptrs[read_mshr_q][{read_sector_q, 1'b1}], new_ptrs[read_mshr_q][{read_sector_q, 1'b0}]
      };
      slot_q[tail_q].data <= fb_rd_data;
    end
  end

  // Send the high half of a sector first when the low half's bank is the one
  // that port D reads in this cycle. The two streams take their blocks from
  // the same bank rotation, and without the swap they collide on every
  // segment once they fall into step. The order is chosen only for a fresh
  // command, so a waiting command keeps its payload.
  assign swap = (half_q || wait_q) ? swap_q :
      (evict_cmd_valid && head.ptrs[0].bank == evict_cmd_bank &&
       head.ptrs[1].bank != evict_cmd_bank);
  assign cmd_half = half_q ^ swap;
  assign cmd_seg = {head.sector, cmd_half};
  assign cmd_valid = level_q != '0;
  assign cmd.write = 1'b1;
  assign cmd.ptr = head.ptrs[cmd_half];
  assign cmd.mask = '1;
  assign cmd.poison = '0;
  assign cmd.data = cmd_half ? head.data[SEG_W+:SEG_W] : head.data[SEG_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      swap_q <= 1'b0;
    end else begin
      wait_q <= cmd_valid && !cmd_ready;
      if (cmd_valid) swap_q <= swap;
    end
  end
  assign cmd.id = DATA_ID_W'({head.mshr, cmd_seg});

  // Count the write answers, the block is written with its fourth
  assign rsp_ready = 1'b1;
  assign rsp_mshr = rsp.id[SEG_IDX_W+:MSHR_W];
  assign write_done = rsp_valid && (rsp_count_q[rsp_mshr] == RSP_COUNT_W'(SEGS_PER_BLOCK - 1));
  assign write_done_mshr = rsp_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_count_q <= '0;
    end else if (rsp_valid) begin
      rsp_count_q[rsp_mshr] <= rsp_count_q[rsp_mshr] + 1'b1;
    end
  end

  // Write answers carry no data
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{rsp.corrected, rsp.uncorrectable, rsp.data, rsp.write, rsp.id};

endmodule
