// Miss engine MSHR completion

module zf_miss_finish
  import zf_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1)
) (
    input logic clk,
    input logic rst_n,

    // MSHR state
    input logic                                         pick_valid,
    input logic                                         pick_answer,
    input zf_mshr_idx_t                                 pick,
    input zf_req_idx_t    [MSHRS-1:0][MSHR_TARGETS-1:0] target_req,
    input logic           [MSHRS-1:0][MSHR_TARGETS-1:0] target_write,
    input logic           [MSHRS-1:0][     COUNT_W-1:0] target_count,
    input logic           [MSHRS-1:0][     COUNT_W-1:0] target_walked,
    input logic           [MSHRS-1:0]                   resv_granted,
    input logic           [MSHRS-1:0]                   fill_failed,
    input zf_seg_ptrs_t   [MSHRS-1:0]                   new_ptrs,
    input zf_block_addr_t [MSHRS-1:0]                   mshr_block,
    input zf_resp_e       [MSHRS-1:0]                   fill_resp,

    // MSHR updates
    output logic         [MSHRS-1:0] finish_step,
    output logic                     free_valid,
    output zf_mshr_idx_t             free_mshr,

    // Target answers
    output logic            done_valid,
    input  logic            done_ready,
    output zf_target_done_t done,

    // Reservation return and error log
    output logic          release_valid,
    input  logic          release_ready,
    output zf_seg_free_t  release_segs,
    output logic          err_valid,
    input  logic          err_ready,
    output zf_err_event_t err
);

  localparam logic [1:0] CLASS_BLOCK_DATA = 2'd0;

  typedef enum logic [2:0] {
    FINISH_IDLE,
    FINISH_ANSWER,
    FINISH_ERROR,
    FINISH_LOG,
    FINISH_RELEASE
  } finish_state_e;

  finish_state_e                    state_q;
  zf_mshr_idx_t                     mshr_q;
  logic          [MSHR_TARGETS-1:0] writes_q;
  logic          [    TARGET_W-1:0] write_index;
  logic          [MSHR_TARGETS-1:0] pick_writes;
  logic          [    TARGET_W-1:0] error_target;
  logic                             error_left;

  always_comb begin
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      pick_writes[t] = target_write[pick][t] && (COUNT_W'(t) < target_count[pick]);
    end
    write_index = '0;
    for (int t = MSHR_TARGETS - 1; t >= 0; t--) begin
      if (writes_q[t]) write_index = TARGET_W'(t);
    end
  end

  assign error_target = target_walked[mshr_q][TARGET_W-1:0];
  assign error_left   = target_walked[mshr_q] != target_count[mshr_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FINISH_IDLE;
    end else begin
      case (state_q)
        FINISH_IDLE: begin
          if (pick_valid) state_q <= pick_answer ? FINISH_ANSWER : FINISH_ERROR;
        end

        // Answer the writes of an installed block, then free
        FINISH_ANSWER: if (writes_q == '0) state_q <= FINISH_IDLE;

        // Failed MSHR, every target left gets SLVERR. Leave the MSHR busy
        // while its reservation waits, because the grant still arrives for
        // it; the MSHR is picked again once granted. In variant U the
        // memory-side store has logged the failure itself.
        FINISH_ERROR: begin
          if (!error_left) begin
            if (!resv_granted[mshr_q]) begin
              state_q <= FINISH_IDLE;
            end else if (fill_failed[mshr_q] && VARIANT == VARIANT_C) begin
              state_q <= FINISH_LOG;
            end else begin
              state_q <= FINISH_RELEASE;
            end
          end
        end
        FINISH_LOG: if (err_ready) state_q <= FINISH_RELEASE;
        FINISH_RELEASE: if (release_ready) state_q <= FINISH_IDLE;
        default: state_q <= FINISH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FINISH_IDLE && pick_valid) begin
      mshr_q   <= pick;
      writes_q <= pick_answer ? pick_writes : '0;
    end else if (state_q == FINISH_ANSWER && done_valid && done_ready) begin
      writes_q[write_index] <= 1'b0;
    end
  end

  // The MSHR frees in the cycle its last action is taken
  always_comb begin
    free_valid = 1'b0;
    case (state_q)
      FINISH_ANSWER:  free_valid = writes_q == '0;
      FINISH_RELEASE: free_valid = release_ready;
      default:        free_valid = 1'b0;
    endcase
  end

  assign free_mshr = mshr_q;

  always_comb begin
    finish_step = '0;
    if (state_q == FINISH_ERROR && error_left && done_ready) finish_step[mshr_q] = 1'b1;
  end

  always_comb begin
    done_valid = 1'b0;
    done.req   = target_req[mshr_q][write_index];
    done.resp  = RESP_OKAY;
    if (state_q == FINISH_ANSWER) begin
      done_valid = writes_q != '0;
    end else if (state_q == FINISH_ERROR) begin
      done_valid = error_left;
      done.req   = target_req[mshr_q][error_target];
      done.resp  = RESP_SLVERR;
    end
  end

  // Reservation return and fill error log
  assign release_valid = state_q == FINISH_RELEASE;
  assign release_segs.mask = '1;
  assign release_segs.ptrs = new_ptrs[mshr_q];

  assign err_valid = state_q == FINISH_LOG;
  assign err.kind = ERR_FILL_DOWNSTREAM;
  assign err.source = UNIT_MISS;
  assign err.detail = ERR_DETAIL_W'({CLASS_BLOCK_DATA, fill_resp[mshr_q]});
  assign err.addr = block_base(mshr_block[mshr_q]);

endmodule
