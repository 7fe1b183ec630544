// Miss engine checks

module zf_miss_checker
  import zf_pkg::*;
#(
    parameter int unsigned PACE_LIMIT = 5,
    localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1),
    localparam int unsigned PACE_W = $clog2(MSHRS + 1),
    localparam int unsigned WAIT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // MSHRs and targets
    input logic           [MSHRS-1:0]                   mshr_valid,
    input zf_block_addr_t [MSHRS-1:0]                   mshr_block,
    input logic           [MSHRS-1:0][     COUNT_W-1:0] target_count,
    input logic           [MSHRS-1:0][     COUNT_W-1:0] target_walked,
    input zf_req_idx_t    [MSHRS-1:0][MSHR_TARGETS-1:0] target_req,
    input logic           [MSHRS-1:0]                   walk_step,
    input logic           [MSHRS-1:0][MSHR_TARGETS-1:0] target_write,
    input zf_install_e    [MSHRS-1:0]                   mshr_kind,
    input logic           [MSHRS-1:0]                   mshr_error,
    input logic           [MSHRS-1:0]                   walk_in_flight,
    input logic           [MSHRS-1:0]                   mshr_installed,
    input logic           [MSHRS-1:0]                   mshr_sealed,
    input logic           [MSHRS-1:0]                   mshr_granted,
    input logic                                         fill_valid,
    input zf_req_idx_t                                  fill_req,
    input zf_mshr_idx_t                                 fill_mshr,
    input logic                                         done_valid,
    input logic                                         done_ready,
    input zf_req_idx_t                                  done_req,
    input logic                                         free_valid,
    input zf_mshr_idx_t                                 free_mshr,

    // Write-back table
    input logic           [  WB_DATA_SLOTS-1:0] slot_valid,
    input logic           [         WAIT_W-1:0] slot_waiting,
    input logic           [WB_ADDR_ENTRIES-1:0] table_valid,
    input zf_block_addr_t [WB_ADDR_ENTRIES-1:0] table_block,
    input logic           [WB_ADDR_ENTRIES-1:0] table_free,
    input logic                                 wresp_valid,
    input logic                                 wresp_ready,
    input zf_xfer_id_t                          wresp_id,

    // Downstream requests
    input logic           req_valid,
    input logic           req_ready,
    input logic           req_write,
    input zf_block_addr_t req_block
);

  logic [WB_ADDR_ENTRIES-1:0] resp_free;
  logic [MSHRS-1:0] paced;
  logic [PACE_W-1:0] paced_total;
  logic [PACE_W-1:0] paced_total_q;
  logic [PACE_W-1:0] room_now;
  logic [PACE_W-1:0] limit_now;
  logic [PACE_W-1:0] limit_q[3];

  // No two MSHRs hold one block
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned a = 0; a < MSHRS; a++) begin
        for (int unsigned b = a + 1; b < MSHRS; b++) begin
          assert (!(mshr_valid[a] && mshr_valid[b] && mshr_block[a] == mshr_block[b]))
          else $error("two MSHRs %0d and %0d hold one block", a, b);
        end
      end
    end
  end

  // No block has two write-backs in the table
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned a = 0; a < WB_ADDR_ENTRIES; a++) begin
        for (int unsigned b = a + 1; b < WB_ADDR_ENTRIES; b++) begin
          assert (!(table_valid[a] && table_valid[b] && table_block[a] == table_block[b]))
          else $error("table entries %0d and %0d hold one block", a, b);
        end
      end
    end
  end

  // Targets stay within four and are walked in acceptance order
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (mshr_valid[m]) begin
          assert (target_count[m] <= COUNT_W'(MSHR_TARGETS))
          else $error("MSHR %0d holds more than four targets", m);
          assert (target_walked[m] <= target_count[m])
          else $error("MSHR %0d walked past its targets", m);
        end
      end
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (walk_step[m]) begin
          assert (mshr_valid[m] && target_walked[m] < target_count[m])
          else $error("walk step of MSHR %0d without a target", m);
        end
      end
      if (fill_valid) begin
        assert (mshr_valid[fill_mshr] && target_walked[fill_mshr] < target_count[fill_mshr] &&
                fill_req == target_req[fill_mshr][target_walked[fill_mshr][TARGET_W-1:0]])
        else $error("read answered out of acceptance order");
      end
      if (free_valid) begin
        assert (mshr_valid[free_mshr])
        else $error("free of an idle MSHR");
      end
    end
  end

  // Every answered target is stepped or belongs to an installed MSHR
  always_ff @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      assert ((|walk_step) || (|target_req_match(done_req)))
      else $error("answer for request %0d that no MSHR holds", done_req);
    end
  end

  function automatic logic [MSHRS-1:0] target_req_match(input zf_req_idx_t req);
    logic [MSHRS-1:0] match;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      match[m] = 1'b0;
      for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
        if (mshr_valid[m] && COUNT_W'(t) < target_count[m] && target_req[m][t] == req) begin
          match[m] = 1'b1;
        end
      end
    end
    return match;
  endfunction

  // A fill never reads a block whose write-back waits for its response
  always_ff @(posedge clk) begin
    if (rst_n && req_valid && req_ready && !req_write) begin
      for (int unsigned e = 0; e < WB_ADDR_ENTRIES; e++) begin
        assert (!(table_valid[e] && table_block[e] == req_block))
        else $error("fill issued while entry %0d holds its block", e);
      end
    end
  end

  // A table entry is held until its write response, or a discard
  always_comb begin
    resp_free = '0;
    if (wresp_valid && wresp_ready) resp_free[zf_wb_entry_t'(wresp_id)] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && wresp_valid && wresp_ready) begin
      assert (table_valid[zf_wb_entry_t'(wresp_id)])
      else $error("write response for an empty table entry");
    end
  end

  for (genvar e = 0; e < WB_ADDR_ENTRIES; e++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
        table_valid[e] && !table_free[e] |=> table_valid[e])
    else $error("table entry %0d left without a response", e);
  end

  // Response-freed entries are a subset of the freed ones
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((resp_free & ~table_free) == '0)
      else $error("response did not free its entry");
    end
  end

  // Count the read misses whose answers have started while their fill still
  // counts, until the port B write starts in variant C and until the install
  // is answered in variant U, and the free write-back slots that no waiting
  // open claims
  always_comb begin
    paced_total = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      paced[m] = mshr_valid[m] && mshr_kind[m] == INSTALL_FILL && !mshr_error[m] &&
          !mshr_installed[m] && !(VARIANT == VARIANT_C && mshr_sealed[m]) &&
          !target_write[m][0] && (walk_in_flight[m] || target_walked[m] != '0);
      paced_total = paced_total + PACE_W'(paced[m]);
    end
    room_now = '0;
    for (int unsigned s = 0; s < WB_DATA_SLOTS; s++) room_now = room_now + PACE_W'(!slot_valid[s]);
    room_now  = (room_now > PACE_W'(slot_waiting)) ? room_now - PACE_W'(slot_waiting) : '0;
    limit_now = (room_now < PACE_W'(PACE_LIMIT)) ? room_now : PACE_W'(PACE_LIMIT);
  end

  always_ff @(posedge clk) begin
    paced_total_q <= paced_total;
    limit_q[0] <= limit_now;
    limit_q[1] <= limit_q[0];
    limit_q[2] <= limit_q[1];
  end

  // A read miss starts ahead of its install only with its reservation granted
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((paced & ~mshr_granted) == '0)
      else $error("read miss answered ahead of its install without a reservation");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) paced_total <= PACE_W'(PACE_LIMIT))
  else $error("%0d read misses answered ahead of their installs", paced_total);

  // The walker decides on the slots of three cycles before the count rises
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 3) && paced_total > paced_total_q |-> paced_total <= limit_q[2])
  else $error("%0d read misses answered ahead of their installs with room for %0d",
              paced_total, limit_q[2]);

endmodule
