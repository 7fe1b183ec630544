// Miss engine target walker

module zf_miss_walk
  import zf_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1),
    localparam int unsigned FILL_ADDR_W = MSHR_W + SEG_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // MSHR state
    input logic           [MSHRS-1:0]                   walk_pending,
    input logic           [MSHRS-1:0]                   error_pending,
    input logic           [MSHRS-1:0]                   answer_pending,
    input zf_req_idx_t    [MSHRS-1:0][MSHR_TARGETS-1:0] target_req,
    input logic           [MSHRS-1:0][MSHR_TARGETS-1:0] target_write,
    input logic           [MSHRS-1:0][MSHR_TARGETS-1:0] target_sector,
    input logic           [MSHRS-1:0][     COUNT_W-1:0] target_count,
    input logic           [MSHRS-1:0][     COUNT_W-1:0] target_walked,
    input logic           [MSHRS-1:0]                   resv_granted,
    input logic           [MSHRS-1:0]                   fill_failed,
    input zf_seg_ptrs_t   [MSHRS-1:0]                   new_ptrs,
    input zf_block_addr_t [MSHRS-1:0]                   mshr_block,

    // MSHR updates
    output logic         walk_step,
    output zf_mshr_idx_t walk_step_mshr,
    output logic         walk_dirty,
    output logic         free_valid,
    output zf_mshr_idx_t free_mshr,
    output logic         busy,
    output zf_mshr_idx_t busy_mshr,

    // Fill buffer ports
    output logic                           fb_rd_req,
    output logic         [FILL_ADDR_W-1:0] fb_rd_addr,
    input  logic                           fb_rd_grant,
    input  zf_seg_data_t                   fb_rd_data,
    output logic                           fb_wr_req,
    output logic         [FILL_ADDR_W-1:0] fb_wr_addr,
    output zf_seg_data_t                   fb_wr_data,
    input  logic                           fb_wr_grant,

    // Upstream port
    output logic            wbuf_req_valid,
    input  logic            wbuf_req_ready,
    output zf_wbuf_req_t    wbuf_req,
    input  logic            wbuf_data_valid,
    output logic            wbuf_data_ready,
    input  zf_wbuf_data_t   wbuf_data,
    output logic            fill_valid,
    input  logic            fill_ready,
    output zf_rbuf_beat_t   fill,
    output logic            target_done_valid,
    input  logic            target_done_ready,
    output zf_target_done_t target_done,

    // Reservation return and error log
    output logic          release_valid,
    input  logic          release_ready,
    output zf_seg_free_t  release_segs,
    output logic          err_valid,
    input  logic          err_ready,
    output zf_err_event_t err
);

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_READ_LATCH,
    WALK_READ_SEND,
    WALK_WRITE_REQ,
    WALK_WRITE_READ,
    WALK_WRITE_LATCH,
    WALK_WRITE_DATA,
    WALK_WRITE_MERGE,
    WALK_DONE,
    WALK_ERROR,
    WALK_LOG,
    WALK_RELEASE,
    WALK_ANSWER,
    WALK_FREE
  } walk_state_e;

  walk_state_e                  state_q;
  zf_mshr_idx_t                 mshr_q;
  logic                         beat_q;
  zf_resp_e                     resp_q;
  logic                         step_q;
  logic                         dirty_q;
  logic         [  COUNT_W-1:0] answer_q;
  zf_seg_data_t                 data_q;
  logic         [    MSHRS-1:0] any_job;
  zf_mshr_idx_t                 pick;
  logic         [ TARGET_W-1:0] target;
  logic         [SEG_IDX_W-1:0] seg;

  function automatic zf_mshr_idx_t lowest(input logic [MSHRS-1:0] vec);
    zf_mshr_idx_t index;
    index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (vec[m]) index = zf_mshr_idx_t'(m);
    end
    return index;
  endfunction

  // Pick the next MSHR with work
  assign any_job = walk_pending | error_pending | answer_pending;
  assign pick = (|answer_pending) ? lowest(
      answer_pending
  ) : (|error_pending) ? lowest(
      error_pending
  ) : lowest(
      walk_pending
  );
  assign target = target_walked[mshr_q][TARGET_W-1:0];
  assign seg = {target_sector[mshr_q][target], beat_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= WALK_IDLE;
      beat_q   <= 1'b0;
      answer_q <= '0;
    end else begin
      case (state_q)
        WALK_IDLE: begin
          beat_q   <= 1'b0;
          answer_q <= '0;
          if (|any_job) begin
            if (answer_pending[pick]) begin
              state_q <= WALK_ANSWER;
            end else if (error_pending[pick]) begin
              state_q <= WALK_ERROR;
            end else if (target_write[pick][target_walked[pick][TARGET_W-1:0]]) begin
              state_q <= WALK_WRITE_REQ;
            end else begin
              state_q <= WALK_READ;
            end
          end
        end

        // Read target, both beats of its sector
        WALK_READ: if (fb_rd_grant) state_q <= WALK_READ_LATCH;
        WALK_READ_LATCH: state_q <= WALK_READ_SEND;
        WALK_READ_SEND: begin
          if (fill_ready) begin
            beat_q  <= 1'b1;
            state_q <= beat_q ? WALK_DONE : WALK_READ;
          end
        end

        // Write target, merged one beat at a time
        WALK_WRITE_REQ:   if (wbuf_req_ready) state_q <= WALK_WRITE_READ;
        WALK_WRITE_READ:  if (fb_rd_grant) state_q <= WALK_WRITE_LATCH;
        WALK_WRITE_LATCH: state_q <= WALK_WRITE_DATA;
        WALK_WRITE_DATA:  if (wbuf_data_valid) state_q <= WALK_WRITE_MERGE;
        WALK_WRITE_MERGE: begin
          if (fb_wr_grant) begin
            beat_q  <= 1'b1;
            state_q <= beat_q ? WALK_IDLE : WALK_WRITE_REQ;
          end
        end

        WALK_DONE: if (target_done_ready) state_q <= WALK_IDLE;

        // Failed MSHR, every target gets SLVERR
        WALK_ERROR: begin
          if (target_walked[mshr_q] != target_count[mshr_q]) begin
            state_q <= WALK_DONE;
          end else if (fill_failed[mshr_q]) begin
            state_q <= WALK_LOG;
          end else if (resv_granted[mshr_q]) begin
            state_q <= WALK_RELEASE;
          end else begin
            state_q <= WALK_FREE;
          end
        end
        WALK_LOG: begin
          if (err_ready) state_q <= resv_granted[mshr_q] ? WALK_RELEASE : WALK_FREE;
        end
        WALK_RELEASE: if (release_ready) state_q <= WALK_FREE;

        // Installed block, writes answered
        WALK_ANSWER: begin
          if (answer_q == target_count[mshr_q]) begin
            state_q <= WALK_FREE;
          end else if (!target_write[mshr_q][answer_q[TARGET_W-1:0]] || target_done_ready) begin
            answer_q <= answer_q + 1'b1;
          end
        end

        WALK_FREE: state_q <= WALK_IDLE;
        default:   state_q <= WALK_IDLE;
      endcase
    end
  end

  // Job context
  always_ff @(posedge clk) begin
    if (state_q == WALK_IDLE && (|any_job)) begin
      mshr_q <= pick;
    end
    if (state_q == WALK_READ_LATCH || state_q == WALK_WRITE_LATCH) begin
      data_q <= fb_rd_data;
    end
    if (state_q == WALK_WRITE_DATA && wbuf_data_valid) begin
      for (int unsigned b = 0; b < SEG_BYTES; b++) begin
        if (wbuf_data.strb[b]) data_q[8*b+:8] <= wbuf_data.data[8*b+:8];
      end
    end
    if (state_q == WALK_READ_SEND) begin
      resp_q <= RESP_OKAY;
    end else if (state_q == WALK_ERROR) begin
      resp_q <= RESP_SLVERR;
    end
  end

  // A walked target counts once its last action is taken
  always_comb begin
    step_q  = 1'b0;
    dirty_q = 1'b0;
    if (state_q == WALK_DONE && target_done_ready) step_q = 1'b1;
    if (state_q == WALK_WRITE_MERGE && fb_wr_grant && beat_q) begin
      step_q  = 1'b1;
      dirty_q = 1'b1;
    end
  end

  assign walk_step = step_q;
  assign walk_step_mshr = mshr_q;
  assign walk_dirty = dirty_q;
  assign free_valid = state_q == WALK_FREE;
  assign free_mshr = mshr_q;
  assign busy = state_q != WALK_IDLE;
  assign busy_mshr = mshr_q;

  // Fill buffer
  assign fb_rd_req = (state_q == WALK_READ) || (state_q == WALK_WRITE_READ);
  assign fb_rd_addr = {mshr_q, seg};
  assign fb_wr_req = state_q == WALK_WRITE_MERGE;
  assign fb_wr_addr = {mshr_q, seg};
  assign fb_wr_data = data_q;

  // Upstream channels
  assign wbuf_req_valid = state_q == WALK_WRITE_REQ;
  assign wbuf_req.req = target_req[mshr_q][target];
  assign wbuf_req.beat = beat_q;
  assign wbuf_data_ready = state_q == WALK_WRITE_DATA;

  assign fill_valid = state_q == WALK_READ_SEND;
  assign fill.req = target_req[mshr_q][target];
  assign fill.beat = beat_q;
  assign fill.data = data_q;
  assign fill.error = 1'b0;

  always_comb begin
    target_done_valid = 1'b0;
    target_done.req   = target_req[mshr_q][target];
    target_done.resp  = resp_q;
    if (state_q == WALK_DONE) begin
      target_done_valid = 1'b1;
    end else if (state_q == WALK_ANSWER) begin
      target_done_valid = (answer_q != target_count[mshr_q]) &&
          target_write[mshr_q][answer_q[TARGET_W-1:0]];
      target_done.req = target_req[mshr_q][answer_q[TARGET_W-1:0]];
      target_done.resp = RESP_OKAY;
    end
  end

  // Reservation return and fill error log
  assign release_valid = state_q == WALK_RELEASE;
  assign release_segs.mask = '1;
  assign release_segs.ptrs = new_ptrs[mshr_q];

  assign err_valid = state_q == WALK_LOG;
  assign err.kind = ERR_FILL_DOWNSTREAM;
  assign err.source = UNIT_MISS;
  assign err.detail = ERR_DETAIL_W'(mshr_q);
  assign err.addr = block_base(mshr_block[mshr_q]);

  // Write data comes back in request order
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{wbuf_data.req, wbuf_data.beat};

endmodule
