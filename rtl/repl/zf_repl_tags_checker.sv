// Replacement tag store checks

module zf_repl_tags_checker
  import zf_pkg::*;
  import zf_repl_pkg::*;
#(
    parameter int unsigned OUTPUTS = 4,
    parameter int unsigned OUT_W   = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      search_step,
    input logic                      pick,
    input logic                      pick_half,
    input logic          [      1:0] head_valid,
    input zf_repl_move_t [      1:0] head,
    input logic          [      1:0] head_pop,
    input logic          [      1:0] offer_read,
    input logic          [OUT_W-1:0] out_count
);

  // Pop only offers that wait, the second only behind the first
  pop_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~head_valid) == '0)
  else $error("%m: offer popped that does not wait");

  second_behind_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop[1] |-> head_pop[0] && !search_step && head[1].tag_id[0] != head[0].tag_id[0])
  else $error("%m: second offer read without the first or in its half");

  // Leave the victim's half to the victim
  victim_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick && head_pop[0] |-> head[0].tag_id[0] != pick_half)
  else $error("%m: offer and victim read one half");

  pick_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> search_step)
  else $error("%m: victim read outside a search step");

  // Never overfill the offer queue
  out_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_count + OUT_W'(offer_read[0]) + OUT_W'(offer_read[1]) <= OUT_W'(OUTPUTS))
  else $error("%m: offer queue overfilled");

  two_reads_seen :
  cover property (@(posedge clk) disable iff (!rst_n) head_pop == 2'b11);

  offer_beside_victim_seen :
  cover property (@(posedge clk) disable iff (!rst_n) pick && head_pop[0]);

endmodule
