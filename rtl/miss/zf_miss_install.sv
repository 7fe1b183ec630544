// Miss engine port B writer

module zf_miss_install
  import zf_pkg::*;
#(
    localparam int unsigned FILL_ADDR_W = MSHR_W + SEG_IDX_W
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

    // Fill buffer read
    output logic                           fb_rd_req,
    output logic         [FILL_ADDR_W-1:0] fb_rd_addr,
    input  logic                           fb_rd_grant,
    input  zf_seg_data_t                   fb_rd_data,

    // Data port B
    output logic         cmd_valid,
    input  logic         cmd_ready,
    output zf_data_cmd_t cmd,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  zf_data_rsp_t rsp
);

  typedef enum logic [2:0] {
    WRITE_IDLE,
    WRITE_READ,
    WRITE_LATCH,
    WRITE_CMD,
    WRITE_WAIT
  } write_state_e;

  write_state_e               state_q;
  zf_mshr_idx_t               mshr_q;
  zf_seg_idx_t                seg_q;
  zf_seg_data_t               data_q;
  logic         [SEG_IDX_W:0] rsp_count_q;
  zf_mshr_idx_t               pick;

  always_comb begin
    pick = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (write_ready[m]) pick = zf_mshr_idx_t'(m);
    end
  end

  // Copy the four segments of the fill buffer to their new places
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= WRITE_IDLE;
      seg_q <= '0;
      rsp_count_q <= '0;
    end else begin
      case (state_q)
        WRITE_IDLE: begin
          seg_q <= '0;
          rsp_count_q <= '0;
          if (|write_ready) state_q <= WRITE_READ;
        end
        WRITE_READ: if (fb_rd_grant) state_q <= WRITE_LATCH;
        WRITE_LATCH: state_q <= WRITE_CMD;
        WRITE_CMD: begin
          if (cmd_ready) begin
            seg_q   <= seg_q + 1'b1;
            state_q <= (seg_q == zf_seg_idx_t'(SEGS_PER_BLOCK - 1)) ? WRITE_WAIT : WRITE_READ;
          end
        end
        WRITE_WAIT: begin
          if (rsp_count_q == (SEG_IDX_W + 1)'(SEGS_PER_BLOCK)) state_q <= WRITE_IDLE;
        end
        default: state_q <= WRITE_IDLE;
      endcase
      if (state_q != WRITE_IDLE && rsp_valid) rsp_count_q <= rsp_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WRITE_IDLE && (|write_ready)) mshr_q <= pick;
    if (state_q == WRITE_LATCH) data_q <= fb_rd_data;
  end

  assign write_start = state_q == WRITE_IDLE && (|write_ready);
  assign write_start_mshr = pick;
  assign write_done = state_q == WRITE_WAIT && rsp_count_q == (SEG_IDX_W + 1)'(SEGS_PER_BLOCK);
  assign write_done_mshr = mshr_q;

  assign fb_rd_req = state_q == WRITE_READ;
  assign fb_rd_addr = {mshr_q, seg_q};

  assign cmd_valid = state_q == WRITE_CMD;
  assign cmd.write = 1'b1;
  assign cmd.ptr = new_ptrs[mshr_q][seg_q];
  assign cmd.mask = '1;
  assign cmd.poison = '0;
  assign cmd.data = data_q;
  assign cmd.id = DATA_ID_W'({mshr_q, seg_q});
  assign rsp_ready = 1'b1;

  // Write responses carry no data
  /* verilator lint_off UNUSEDSIGNAL */
  zf_data_rsp_t rsp_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_unused = rsp;

endmodule
