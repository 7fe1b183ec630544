// Metadata miss checks

module zf_mem_store_miss_checker
  import zf_mem_store_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // Miss entries
    input logic         [MD_MISSES-1:0] busy,
    input zf_md_loc_t                   entry_loc     [MD_MISSES],
    input zf_line_num_t                 entry_line    [MD_MISSES],
    input logic                         alloc,
    input logic                         free_found,
    input logic                         alloc_prefetch,
    input logic                         spare,
    input logic         [MD_MISSES-1:0] wake,
    // SMT line writes waiting for their response
    input logic                         response,
    input logic                         response_known
);

  // Entries of one set replace different ways, and no two fetch one line
  logic way_shared;
  logic line_shared;
  logic set_shared;

  always_comb begin
    way_shared  = 1'b0;
    line_shared = 1'b0;
    set_shared  = 1'b0;
    for (int unsigned first = 0; first < MD_MISSES; first++) begin
      for (int unsigned second = first + 1; second < MD_MISSES; second++) begin
        if (busy[first] && busy[second]) begin
          if (entry_loc[first] == entry_loc[second]) way_shared = 1'b1;
          if (entry_line[first] == entry_line[second]) line_shared = 1'b1;
          if (entry_loc[first].set == entry_loc[second].set) set_shared = 1'b1;
        end
      end
    end
  end

  one_miss_per_way :
  assert property (@(posedge clk) disable iff (!rst_n) !way_shared)
  else $error("%m: two line misses replace one metadata way");

  one_miss_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !line_shared)
  else $error("%m: two line misses fetch one SMT line");

  prefetch_leaves_spare :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_prefetch |-> spare)
  else $error("%m: prefetch took one of the spare line miss entries");

  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_found)
  else $error("%m: line miss taken with every entry busy");

  wake_from_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (wake & ~busy) == '0)
  else $error("%m: parked ops woken by an idle entry");

  line_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) response |-> response_known)
  else $error("%m: SMT line write response for an idle ID");

  misses_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(busy) > 1);

  misses_share_set :
  cover property (@(posedge clk) disable iff (!rst_n) set_shared);

endmodule
