// Replacement RAM group checks

module zf_repl_ram_group_checker
  import zf_pkg::*;
#(
    parameter int unsigned READS  = 1,
    parameter int unsigned DEPTH  = 6,
    parameter int unsigned FILL_W = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic       [    READS-1:0]             rd_valid,
    input logic       [    READS-1:0]             rd_grant,
    input zf_tag_id_t [    READS-1:0]             rd_id,
    input logic       [TAG_BANKS-1:0]             bank_read,
    input logic       [TAG_BANKS-1:0][FILL_W-1:0] fill
);

  // Grant only a request, and read its bank
  for (genvar port = 0; port < READS; port++) begin : g_port
    grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_grant[port] |-> rd_valid[port] && bank_read[rd_id[port][TAG_BANK_W-1:0]])
    else $error("%m: read granted without a request or a bank access");
  end

  // Grant one read per bank
  for (genvar first = 0; first < READS; first++) begin : g_first
    for (genvar other = first + 1; other < READS; other++) begin : g_other
      grant_one_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_grant[first] && rd_grant[other]
          |-> rd_id[first][TAG_BANK_W-1:0] != rd_id[other][TAG_BANK_W-1:0])
      else $error("%m: two reads of one bank");
    end
  end

  // Never overfill a write queue
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    queue_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) fill[bank] <= FILL_W'(DEPTH))
    else $error("%m: write queue overfilled");
  end

endmodule
