// Tag pipeline checks

module zf_tag_pipe_checker
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             s1_valid,
    input zf_set_t                          s1_set,
    input logic                             s2_valid,
    input zf_set_t                          s2_set,
    input logic                             s3_valid,
    input zf_set_t                          s3_set,
    input zf_tp_walk_t                      s3_walk,
    input zf_tp_walk_t                      s3_bank_walk,
    input logic                             s4_valid,
    input zf_set_t                          s4_set,
    input zf_tp_walk_t                      s4_walk,
    input zf_tp_walk_t                      s4_bank_walk,
    input zf_set_t                          wr_set,
    input logic                             issue,
    input zf_set_t                          issue_set,
    input logic             [TAG_BANKS-1:0] walker_busy,
    input zf_set_t                          walker_set        [TAG_BANKS],
    input logic             [TAG_BANKS-1:0] walk_start,
    input logic             [TAG_BANKS-1:0] park,
    input logic                             s4_held,
    input logic                             row_write,
    input logic                             s2_advance,
    input logic             [TAG_BANKS-1:0] enter_grant,
    input logic                             early_fire,
    input logic                             ptr_busy,
    input logic                             s4_walked,
    input logic                             w_walk_on,
    input logic                             fast_valid,
    input logic                             fast_taken,
    input logic                             fast_pick,
    input logic                             job_valid,
    input logic                             early_hit,
    input zf_tp_job_e                       w_job_kind,
    input zf_tp_row_t                       s3_row,
    input logic                             w_hit,
    input logic                             free_slot_valid,
    input logic                             w_park,
    input logic                             w_replay,
    input logic                             replay_ready,
    input logic                             complete_valid,
    input logic                             complete_ready,
    input zf_complete_t                     complete,
    input logic                             install_resp_valid,
    input logic                             install_resp_ready,
    input zf_install_resp_t                 install_resp,
    input logic             [HIT_SLOTS-1:0] slot_valid,
    input logic                             jobs_pending,
    input logic                             data_idle
);

  localparam int unsigned SLOT_FREE_BOUND = 4;
  localparam int unsigned STALE_W = $clog2(SLOT_FREE_BOUND + 1);

  // One operation per set between set read and write stage
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && s2_valid |-> s1_set != s2_set);
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && s3_valid |-> s1_set != s3_set);
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s3_valid |-> s2_set != s3_set);
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && s4_valid |-> s1_set != s4_set);
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s4_valid |-> s2_set != s4_set);
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && s4_valid |-> s3_set != s4_set);

  // An issued set is in no stage and no walker, and its set RAM bank is not being written
  always_comb begin
    if (rst_n && issue) begin
      for (int unsigned b = 0; b < TAG_BANKS; b++) begin
        assert (!(walker_busy[b] && walker_set[b] == issue_set));
      end
      assert (!(s1_valid && s1_set == issue_set));
      assert (!(s2_valid && s2_set == issue_set));
      assert (!(s3_valid && s3_set == issue_set));
      assert (!(s4_valid && s4_set == issue_set));
      assert (!(row_write && set_bank(wr_set) == set_bank(issue_set)));
    end
  end

  // The walk registers of the search and write stages hold their bank's walk
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> s3_walk == s3_bank_walk);
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> s4_walk == s4_bank_walk);

  // A walk starts, and an operation that has not walked parks, only on an idle walker
  assert property (@(posedge clk) disable iff (!rst_n) (walk_start & walker_busy) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s4_valid && !s4_held |-> (park & walker_busy) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(walk_start));

  // A finished walk takes the search stage only when the compare stage leaves it free
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(enter_grant));
  assert property (@(posedge clk) disable iff (!rst_n) enter_grant != '0 |-> !s2_advance);

  // An early pointer read never meets an write-stage access
  assert property (@(posedge clk) disable iff (!rst_n) early_fire |-> !ptr_busy);

  // The settled raw read agrees with the write stage's own decision
  assert property (@(posedge clk) disable iff (!rst_n)
                   fast_valid |-> early_hit && w_job_kind == JOB_RAW_READ);
  assert property (@(posedge clk) disable iff (!rst_n) fast_taken |-> !job_valid);
  assert property (@(posedge clk) disable iff (!rst_n) fast_pick |-> !job_valid);

  // Only a walked lookup walks on
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid && w_walk_on |-> s4_walked);

  // A hit takes a busy slot only when one is free
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid && w_hit |-> free_slot_valid);

  // Once no hit job is left in the pointer stage, the queues or the data unit, every hit slot
  // is free within a few cycles
  logic [STALE_W-1:0] stale_q;
  always_ff @(posedge clk) begin
    if (!rst_n) stale_q <= '0;
    else if (slot_valid == '0 || (s4_valid && w_hit) || jobs_pending || !data_idle) stale_q <= '0;
    else if (stale_q != STALE_W'(SLOT_FREE_BOUND)) stale_q <= stale_q + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) stale_q < STALE_W'(SLOT_FREE_BOUND))
  else $error("hit slot %b still busy with no job in flight", slot_valid);

  // An operation either parks or replays, never both
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> !(w_park && w_replay));

  // A block address is held by at most one primary way of a set
  always_comb begin
    if (rst_n && s3_valid) begin
      for (int unsigned a = 0; a < WAYS; a++) begin
        for (int unsigned b = a + 1; b < WAYS; b++) begin
          assert (!(s3_row.way[a].valid && s3_row.way[b].valid &&
                    s3_row.way[a].tag == s3_row.way[b].tag));
        end
      end
    end
  end

  // Handshakes hold their payload until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   complete_valid && !complete_ready |=> complete_valid && $stable(
      complete
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   install_resp_valid && !install_resp_ready |=>
                   install_resp_valid && $stable(
      install_resp
  ));

  logic unused;
  assign unused = replay_ready ^ (^s3_row.header);

endmodule
