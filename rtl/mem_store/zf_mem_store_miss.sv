// Metadata line misses

module zf_mem_store_miss
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  zf_addr_t                         smt_base,
    // Queries at the end of the lookup, and the line one stage ahead
    input  zf_line_num_t                     query_line,
    input  logic                             query_next_valid,
    input  zf_line_num_t                     query_next_line,
    input  zf_md_way_t                       query_way,
    output logic                             line_pending,
    output zf_miss_idx_t                     line_entry,
    output logic                             way_reserved,
    output zf_miss_idx_t                     way_entry,
    output logic                             set_busy,
    output zf_miss_idx_t                     set_entry,
    output logic                             free_found,
    output zf_miss_idx_t                     free_entry,
    output logic                             spare,
    output logic            [ MD_MISSES-1:0] busy,
    output logic            [ MD_MISSES-1:0] wake,
    // New miss, with the victim way picked by the lookup
    input  logic                             alloc,
    input  zf_op_ref_t                       alloc_ref,
    input  zf_md_way_t                       alloc_victim,
    input  zf_md_tag_t                       alloc_victim_tag,
    // Ops past the lookup that still use a victim way
    output zf_md_loc_t                       entry_loc       [MD_MISSES],
    input  logic            [ MD_MISSES-1:0] way_in_use,
    input  logic                             hold,
    // Victim write-back through the line writer
    input  logic            [  MD_LINES-1:0] dirty_ways,
    output logic                             victim_valid,
    output zf_md_loc_t                       victim_loc,
    output zf_line_num_t                     victim_line,
    input  logic                             victim_taken,
    // Line reads, each after the writes of its line
    output zf_line_num_t                     fetch_line      [MD_MISSES],
    input  logic            [ MD_MISSES-1:0] fetch_blocked,
    output logic                             line_rd_valid,
    input  logic                             rd_ready,
    output zf_down_cmd_t                     line_rd_cmd,
    input  logic                             meta_r_valid,
    input  logic            [ DOWN_ID_W-1:0] meta_r_id,
    input  zf_seg_data_t                     meta_r_data,
    input  logic                             meta_r_error,
    input  logic                             meta_r_decerr,
    // Install of a fetched line
    output logic                             md_install,
    output zf_md_loc_t                       md_install_loc,
    output zf_md_tag_t                       md_install_tag,
    output zf_smt_line_t                     md_install_line,
    // Error answer of the op that missed, once the others stand aside
    output zf_op_ref_t                       fail_ref,
    // Failures are logged with the line address, so most of the op goes unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  zf_xfer_req_t                     fail_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  zf_data_slot_t                    fail_slot,
    output logic                             fail_fire,
    output zf_answer_t                       fail_answer,
    input  logic                             answer_ready_r,
    input  logic                             answer_ready_b,
    input  logic            [DATA_SLOTS-1:0] slot_filled,
    output logic                             md_clean,
    output zf_md_loc_t                       md_clean_loc,
    // Events
    output zf_store_event_t                  event_out,
    output logic                             quiet
);

  typedef enum logic [2:0] {
    F_IDLE,
    F_DRAIN,
    F_PROBE,
    F_FETCH,
    F_WAIT,
    F_SETTLE,
    F_ERROR
  } fetch_state_e;

  localparam int unsigned SETTLE_W = 2;
  localparam logic [SETTLE_W-1:0] SETTLE_CYCLES = 2'd2;

  fetch_state_e                 state_q     [MD_MISSES];
  zf_op_ref_t                   ref_q       [MD_MISSES];
  zf_line_num_t                 line_q      [MD_MISSES];
  zf_md_way_t                   way_q       [MD_MISSES];
  zf_md_tag_t                   victim_tag_q[MD_MISSES];
  logic         [MD_MISSES-1:0] written_q;
  logic         [MD_MISSES-1:0] decerr_q;
  logic         [ SETTLE_W-1:0] settle_q    [MD_MISSES];

  for (genvar entry = 0; entry < MD_MISSES; entry++) begin : g_entry_out
    assign busy[entry]       = state_q[entry] != F_IDLE;
    assign entry_loc[entry]  = '{set: line_q[entry][MD_SET_W-1:0], way: way_q[entry]};
    assign fetch_line[entry] = line_q[entry];
  end

  // Flag the entries whose line or set is the one at the end of the
  // lookup. The flags load as the line moves into the last stage, compared
  // one stage ahead, and an entry taken for the line matches it at once.
  // This keeps the line compares off the path of the lookup outcome.
  logic [MD_MISSES-1:0] line_same_q;
  logic [MD_MISSES-1:0] set_same_q;
  logic                 query_line_same;
  logic                 query_set_same;

  assign query_line_same = query_line == query_next_line;
  assign query_set_same  = query_line[MD_SET_W-1:0] == query_next_line[MD_SET_W-1:0];

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      if (query_next_valid) begin
        if (alloc && free_entry == zf_miss_idx_t'(entry)) begin
          line_same_q[entry] <= query_line_same;
          set_same_q[entry]  <= query_set_same;
        end else begin
          line_same_q[entry] <= line_q[entry] == query_next_line;
          set_same_q[entry]  <= line_q[entry][MD_SET_W-1:0] == query_next_line[MD_SET_W-1:0];
        end
      end else if (alloc && free_entry == zf_miss_idx_t'(entry)) begin
        line_same_q[entry] <= 1'b1;
        set_same_q[entry]  <= 1'b1;
      end
    end
  end

  // Queries
  always_comb begin
    line_pending = 1'b0;
    line_entry   = '0;
    way_reserved = 1'b0;
    way_entry    = '0;
    set_busy     = 1'b0;
    set_entry    = '0;
    free_found   = 1'b0;
    free_entry   = '0;
    for (int entry = MD_MISSES - 1; entry >= 0; entry--) begin
      if (busy[entry] && line_same_q[entry]) begin
        line_pending = 1'b1;
        line_entry   = zf_miss_idx_t'(entry);
      end
      if (busy[entry] && set_same_q[entry]) begin
        set_busy  = 1'b1;
        set_entry = zf_miss_idx_t'(entry);
        if (way_q[entry] == query_way) begin
          way_reserved = 1'b1;
          way_entry    = zf_miss_idx_t'(entry);
        end
      end
      if (!busy[entry]) begin
        free_found = 1'b1;
        free_entry = zf_miss_idx_t'(entry);
      end
    end
  end

  // A prefetch takes an entry only while more than the spare ones are free
  logic [MISS_W:0] free_count;

  always_comb begin
    free_count = '0;
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      free_count = free_count + (MISS_W + 1)'(!busy[entry]);
    end
  end

  assign spare = free_count > (MISS_W + 1)'(PREFETCH_SPARE);

  // Pick the lowest set bit, or entry 0 when none is set
  function automatic logic [MD_MISSES-1:0] lowest_entry(input logic [MD_MISSES-1:0] bits);
    logic [MD_MISSES-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < MD_MISSES; span *= 2) below |= below << span;
    lowest_entry = bits & ~below;
    lowest_entry[0] = bits[0] || bits == '0;
  endfunction

  // Victim capture, lowest entry first. The dirty flags come late from the
  // metadata cache, so each entry reads its flag through a decoded select
  // and the pick selects the location straight from its one-hot bits.
  logic         [MD_MISSES-1:0] wants_victim;
  logic         [MD_MISSES-1:0] victim_pick;
  zf_miss_idx_t                 victim_entry;

  always_comb begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      wants_victim[entry] = state_q[entry] == F_PROBE
          && (dirty_ways & (MD_LINES'(1) << entry_loc[entry])) != '0;
    end
  end

  assign victim_pick = lowest_entry(wants_victim);

  always_comb begin
    victim_entry = '0;
    victim_loc   = '0;
    victim_line  = '0;
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      if (victim_pick[entry]) begin
        victim_entry |= zf_miss_idx_t'(entry);
        victim_loc   |= entry_loc[entry];
        victim_line  |= {victim_tag_q[entry], line_q[entry][MD_SET_W-1:0]};
      end
    end
  end

  assign victim_valid = |wants_victim && !hold;

  // Line reads, lowest entry first, with the address selected straight
  // from the one-hot pick
  logic         [MD_MISSES-1:0] wants_read;
  logic         [MD_MISSES-1:0] read_pick;
  zf_miss_idx_t                 read_entry;
  zf_addr_t                     read_addr;

  always_comb begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      wants_read[entry] = state_q[entry] == F_FETCH && !fetch_blocked[entry];
    end
  end

  assign read_pick = lowest_entry(wants_read);

  // Line addresses, added in the cycle after an entry is taken, which is
  // ahead of its first read, so that no read or log entry waits for the add
  logic         alloc_q;
  zf_miss_idx_t alloc_entry_q;
  zf_line_num_t alloc_line_q;
  zf_addr_t     addr_q        [MD_MISSES];

  always_ff @(posedge clk) begin
    if (!rst_n) alloc_q <= 1'b0;
    else alloc_q <= alloc;
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      alloc_entry_q <= free_entry;
      alloc_line_q  <= query_line;
    end
    if (alloc_q) addr_q[alloc_entry_q] <= smt_base + ADDR_W'({alloc_line_q, 5'b0});
  end

  always_comb begin
    read_entry = '0;
    read_addr  = '0;
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      if (read_pick[entry]) begin
        read_entry |= zf_miss_idx_t'(entry);
        read_addr  |= addr_q[entry];
      end
    end
  end

  assign line_rd_valid = |wants_read;
  assign line_rd_cmd   = meta_cmd(ID_LINE_READ | DOWN_ID_W'(read_entry), read_addr);

  // Fetched line, installed in the next cycle
  logic         arrived;
  logic         fetched_q;
  zf_miss_idx_t fetched_entry_q;
  zf_smt_line_t fetched_line_q;
  logic         fetched_error_q;
  logic         fetched_decerr_q;

  assign arrived = meta_r_valid
      && meta_r_id[DOWN_ID_W-1:MISS_W] == ID_LINE_READ[DOWN_ID_W-1:MISS_W];

  always_ff @(posedge clk) begin
    if (!rst_n) fetched_q <= 1'b0;
    else fetched_q <= arrived;
  end

  always_ff @(posedge clk) begin
    if (arrived) begin
      fetched_entry_q  <= zf_miss_idx_t'(meta_r_id);
      fetched_line_q   <= meta_r_data;
      fetched_error_q  <= meta_r_error;
      fetched_decerr_q <= meta_r_decerr;
    end
  end

  assign md_install      = fetched_q && !fetched_error_q;
  assign md_install_loc  = entry_loc[fetched_entry_q];
  assign md_install_tag  = line_q[fetched_entry_q][LINE_NUM_W-1:MD_SET_W];
  assign md_install_line = fetched_line_q;

  // Failed line reads answer their op, lowest entry first. A failed
  // prefetch answers nobody and only ends; its parked ops then miss again.
  logic                         fail_valid;
  zf_miss_idx_t                 fail_entry;
  logic                         fail_end;

  // Keep the pick and its op reference in registers, loaded from the
  // entries that fail in the next cycle. The answer then starts from a
  // register, because the pick and the reference read ahead of the slot
  // checks made the longest path of the store.
  logic         [MD_MISSES-1:0] failing_next;
  zf_miss_idx_t                 fail_entry_next;
  logic                         fail_valid_q;
  zf_miss_idx_t                 fail_entry_q;
  zf_op_ref_t                   fail_ref_q;

  always_comb begin
    fail_entry_next = '0;
    for (int entry = MD_MISSES - 1; entry >= 0; entry--) begin
      failing_next[entry] = state_q[entry] == F_ERROR
          ? !(fail_end && fail_entry == zf_miss_idx_t'(entry))
          : state_q[entry] == F_WAIT && fetched_q && fetched_error_q
            && fetched_entry_q == zf_miss_idx_t'(entry);
      if (failing_next[entry]) fail_entry_next = zf_miss_idx_t'(entry);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_q <= 1'b0;
      fail_entry_q <= '0;
    end else begin
      fail_valid_q <= |failing_next;
      fail_entry_q <= fail_entry_next;
    end
  end

  // Read the reference as it will stand, since an entry taken in this cycle
  // can be the default pick
  always_ff @(posedge clk) begin
    fail_ref_q <= alloc && free_entry == fail_entry_next ? alloc_ref : ref_q[fail_entry_next];
  end

  assign fail_valid = fail_valid_q;
  assign fail_entry = fail_entry_q;
  assign fail_ref = fail_ref_q;
  assign fail_fire = fail_valid && !fail_ref.prefetch
      && (fail_req.write ? answer_ready_b && (fail_req.size == '0 || slot_filled[fail_slot])
          : answer_ready_r);
  assign fail_end = fail_fire || (fail_valid && fail_ref.prefetch);
  assign fail_answer = '{
          kind: fail_req.write ? ANSWER_WRITE : ANSWER_ERROR,
          id: fail_req.id,
          resp: RESP_SLVERR,
          size: '0,
          slot: fail_slot
      };

  // A victim written before a failed read stays, clean
  assign md_clean = fail_end && written_q[fail_entry];
  assign md_clean_loc = entry_loc[fail_entry];

  // Entry sequences
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < MD_MISSES; entry++) state_q[entry] <= F_IDLE;
    end else begin
      for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
        unique case (state_q[entry])
          F_DRAIN:  if (!way_in_use[entry] && !hold) state_q[entry] <= F_PROBE;
          F_PROBE: begin
            if (hold) state_q[entry] <= F_PROBE;
            else if (!wants_victim[entry]) state_q[entry] <= F_FETCH;
            else if (victim_taken && victim_entry == zf_miss_idx_t'(entry))
              state_q[entry] <= F_FETCH;
          end
          F_FETCH: begin
            if (wants_read[entry] && read_entry == zf_miss_idx_t'(entry) && rd_ready) begin
              state_q[entry] <= F_WAIT;
            end
          end
          F_WAIT: begin
            if (fetched_q && fetched_entry_q == zf_miss_idx_t'(entry)) begin
              state_q[entry] <= fetched_error_q ? F_ERROR : F_SETTLE;
            end
          end
          F_SETTLE: if (settle_q[entry] == '0) state_q[entry] <= F_IDLE;
          F_ERROR:  if (fail_end && fail_entry == zf_miss_idx_t'(entry)) state_q[entry] <= F_IDLE;
          default:  ;
        endcase
      end
      if (alloc) state_q[free_entry] <= F_DRAIN;
    end
  end

  // Lookups started before the install still see the old tags, so the
  // entry stays for the length of the lookup
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      if (state_q[entry] == F_WAIT) settle_q[entry] <= SETTLE_CYCLES;
      else if (state_q[entry] == F_SETTLE) settle_q[entry] <= settle_q[entry] - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      ref_q[free_entry] <= alloc_ref;
      line_q[free_entry] <= query_line;
      way_q[free_entry] <= alloc_victim;
      victim_tag_q[free_entry] <= alloc_victim_tag;
      written_q[free_entry] <= 1'b0;
    end
    if (fetched_q) decerr_q[fetched_entry_q] <= fetched_decerr_q;
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      if (state_q[entry] == F_PROBE && !hold && wants_victim[entry] && victim_taken
          && victim_entry == zf_miss_idx_t'(entry)) begin
        written_q[entry] <= 1'b1;
      end
    end
  end

  // Parked ops go back to the lookup when their entry ends
  always_comb begin
    for (int unsigned entry = 0; entry < MD_MISSES; entry++) begin
      wake[entry] = (state_q[entry] == F_SETTLE && settle_q[entry] == '0)
          || (fail_end && fail_entry == zf_miss_idx_t'(entry));
    end
  end

  // Failed line read, logged once at its end with the line address. A
  // failed prefetch is logged as a read because no op waits for it.
  always_comb begin
    event_out.valid = fail_end;
    event_out.kind = fail_req.write && !fail_ref.prefetch ? ERR_WRITE_BACK_DOWNSTREAM
        : ERR_FILL_DOWNSTREAM;
    event_out.addr = addr_q[fail_entry];
    event_out.detail = down_detail(decerr_q[fail_entry], TRAFFIC_LINE);
  end

  assign quiet = busy == '0 && !fetched_q;

endmodule
