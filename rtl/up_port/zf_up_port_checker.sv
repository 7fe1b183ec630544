// Upstream port checks

module zf_up_port_checker
  import zf_pkg::*;
  import zf_up_port_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // AXI channels
    input logic                              arready,
    input logic                              awvalid,
    input logic                              awready,
    input logic                              wvalid,
    input logic                              wready,
    input logic                              rvalid,
    input logic                              rready,
    input logic            [    UP_ID_W-1:0] rid,
    input logic            [ AXI_DATA_W-1:0] rdata,
    input logic            [            1:0] rresp,
    input logic                              rlast,
    input logic                              bvalid,
    input logic                              bready,
    input logic            [    UP_ID_W-1:0] bid,
    input logic            [            1:0] bresp,
    // Table events
    input logic                              ins_a_valid,
    input zf_req_idx_t                       ins_a_entry,
    input logic                              ins_b_valid,
    input zf_req_idx_t                       ins_b_entry,
    // Only the entry indices of the records are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              lookup_valid,
    input logic                              lookup_ready,
    input zf_lookup_t                        lookup,
    input logic                              complete_valid,
    input zf_complete_t                      complete,
    input logic                              target_done_valid,
    input zf_target_done_t                   target_done,
    input logic                              tag_wbuf_valid,
    input zf_wbuf_req_t                      tag_wbuf,
    input logic                              miss_wbuf_valid,
    input zf_wbuf_req_t                      miss_wbuf,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              wdone_valid,
    input logic                              r_free_valid,
    input zf_req_idx_t                       r_free_entry,
    input logic                              b_free_valid,
    input zf_req_idx_t                       b_free_entry,
    input logic                              m_free_valid,
    input zf_req_idx_t                       m_free_entry,
    input logic                              burst_active,
    input zf_req_idx_t                       burst_entry,
    // Hit data and error reports; only the flags and report fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              hit_valid,
    input logic                              hit_ready,
    input zf_rbuf_beat_t                     hit,
    input logic                              fill_valid,
    input zf_rbuf_beat_t                     fill,
    input logic                              errlog_valid,
    input zf_err_event_t                     errlog,
    /* verilator lint_on UNUSEDSIGNAL */
    // Table state
    input logic            [REQ_ENTRIES-1:0] entry_valid,
    input logic            [REQ_ENTRIES-1:0] entry_unsupported,
    input logic            [REQ_ENTRIES-1:0] entry_whole,
    input logic            [REQ_ENTRIES-1:0] entry_wdata_done,
    input logic            [REQ_ENTRIES-1:0] entry_held,
    input logic            [REQ_ENTRIES-1:0] entry_wake_wait,
    input logic            [    UP_ID_W-1:0] entry_id         [REQ_ENTRIES],
    input zf_up_stage_e                      entry_stage      [REQ_ENTRIES],
    input zf_req_kind_e                      entry_kind       [REQ_ENTRIES],
    input zf_block_addr_t                    entry_block      [REQ_ENTRIES]
);

  localparam int unsigned N = REQ_ENTRIES;
  localparam int unsigned OWED_W = REQ_W + 1;

  logic [      N-1:0] older_q    [N];
  logic               in_burst_q;
  logic [UP_ID_W-1:0] burst_id_q;
  logic [ OWED_W-1:0] owed_q;

  // Outputs are low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_quiet :
      assert (!arready && !awready && !wready && !rvalid && !bvalid)
      else $error("%m: ready or valid high in reset");
    end
  end

  // Response channels hold until taken
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("%m: R beat changed before it was taken");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("%m: B changed before it was taken");

  // AR and AW both ready only while two entries are free
  pair_ready_two_free :
  assert property (@(posedge clk) disable iff (!rst_n) arready && awready |-> $countones(
      ~entry_valid
  ) >= 2)
  else $error("%m: AR and AW both ready with fewer than two entries free");

  // A damaged beat is an error beat from a raw hit, and its report follows at once
  damaged_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid && hit.damaged |-> hit.error)
  else $error("%m: damaged hit beat without an error");

  fill_not_damaged :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> !fill.damaged)
  else $error("%m: fill beat marked damaged");

  damage_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit_valid && hit_ready && hit.damaged |=>
      errlog_valid && errlog.kind == ERR_DATA_UNCORRECTABLE && errlog.source == UNIT_UP_PORT)
  else $error("%m: damaged hit beat not reported");

  // W only for writes accepted in earlier cycles
  always_ff @(posedge clk) begin
    if (!rst_n) owed_q <= '0;
    else owed_q <= owed_q + OWED_W'(awvalid && awready) - OWED_W'(wdone_valid);
  end

  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> owed_q != '0)
  else $error("%m: W beat taken with no earlier write waiting for data");

  // Entries older than each entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < N; e++) older_q[e] <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (ins_a_valid) older_q[e][ins_a_entry] <= 1'b0;
        if (ins_b_valid) older_q[e][ins_b_entry] <= 1'b0;
      end
      if (ins_a_valid) older_q[ins_a_entry] <= entry_valid;
      if (ins_b_valid) begin
        older_q[ins_b_entry] <= entry_valid;
        if (ins_a_valid) older_q[ins_b_entry][ins_a_entry] <= 1'b1;
      end
    end
  end

  // No R interleaving
  always_ff @(posedge clk) begin
    if (!rst_n) in_burst_q <= 1'b0;
    else if (rvalid && rready) begin
      in_burst_q <= !rlast;
      burst_id_q <= rid;
    end
  end

  r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && in_burst_q |-> rid == burst_id_q)
  else $error("%m: R beats of two bursts interleaved");

  // Event checks against the table
  always @(posedge clk) begin
    if (rst_n) begin
      // Per-ID response order
      if (r_free_valid) begin
        for (int unsigned f = 0; f < N; f++) begin
          r_id_order :
          assert (!(older_q[r_free_entry][f] && entry_valid[f] && entry_kind[f] == REQ_READ &&
                    entry_id[f] == entry_id[r_free_entry]))
          else $error("%m: R of entry %0d passed older entry %0d of its ID", r_free_entry, f);
        end
      end
      if (b_free_valid) begin
        for (int unsigned f = 0; f < N; f++) begin
          b_id_order :
          assert (!(older_q[b_free_entry][f] && entry_valid[f] && entry_kind[f] == REQ_WRITE &&
                    entry_id[f] == entry_id[b_free_entry]))
          else $error("%m: B of entry %0d passed older entry %0d of its ID", b_free_entry, f);
        end
      end

      // Lookups in acceptance order per block
      if (lookup_valid && lookup_ready) begin
        lookup_waiting :
        assert (entry_valid[lookup.req] && entry_stage[lookup.req] == ST_WAIT &&
                !entry_unsupported[lookup.req] && !entry_held[lookup.req] &&
                !entry_wake_wait[lookup.req] &&
                (entry_kind[lookup.req] != REQ_WRITE || entry_wdata_done[lookup.req]))
        else $error("%m: lookup of entry %0d that does not wait", lookup.req);
        if (!entry_whole[lookup.req]) begin
          for (int unsigned f = 0; f < N; f++) begin
            lookup_block_order :
            assert (!(older_q[lookup.req][f] && entry_valid[f] && !entry_unsupported[f] &&
                      !entry_whole[f] && entry_block[f] == entry_block[lookup.req] &&
                      entry_stage[f] inside {ST_WAIT, ST_PIPE}))
            else
              $error("%m: lookup of entry %0d passed older entry %0d of its block", lookup.req, f);
          end
        end
      end

      // Answers match the entry state
      if (complete_valid) begin
        complete_in_pipe :
        assert (entry_valid[complete.req] && entry_stage[complete.req] == ST_PIPE)
        else $error("%m: completion for entry %0d not in the pipeline", complete.req);
        maint_not_parked :
        assert (!(complete.outcome == OUTCOME_PARKED && entry_kind[complete.req][2]))
        else $error("%m: maintenance step %0d parked", complete.req);
      end
      if (target_done_valid) begin
        target_parked :
        assert (entry_valid[target_done.req] &&
                entry_stage[target_done.req] inside {ST_PIPE, ST_PARKED})
        else $error("%m: target answer for entry %0d not parked", target_done.req);
      end
      if (tag_wbuf_valid) begin
        tag_wbuf_write :
        assert (entry_valid[tag_wbuf.req] && entry_kind[tag_wbuf.req] == REQ_WRITE &&
                entry_wdata_done[tag_wbuf.req])
        else $error("%m: write-buffer read of entry %0d without data", tag_wbuf.req);
      end
      if (miss_wbuf_valid) begin
        miss_wbuf_write :
        assert (entry_valid[miss_wbuf.req] && entry_kind[miss_wbuf.req] == REQ_WRITE &&
                entry_wdata_done[miss_wbuf.req])
        else $error("%m: write-buffer read of entry %0d without data", miss_wbuf.req);
      end

      // Open burst and frees belong to live entries
      if (burst_active) begin
        burst_live :
        assert (entry_valid[burst_entry] && entry_kind[burst_entry] == REQ_READ)
        else $error("%m: open burst on entry %0d that is not a live read", burst_entry);
      end
      if (r_free_valid) begin
        r_free_read :
        assert (entry_valid[r_free_entry] && entry_kind[r_free_entry] == REQ_READ)
        else $error("%m: R freed entry %0d that is not a live read", r_free_entry);
      end
      if (b_free_valid) begin
        b_free_write :
        assert (entry_valid[b_free_entry] && entry_kind[b_free_entry] == REQ_WRITE &&
                entry_stage[b_free_entry] == ST_DONE && entry_wdata_done[b_free_entry])
        else $error("%m: B freed entry %0d that is not a finished write", b_free_entry);
      end
      if (m_free_valid) begin
        m_free_maint :
        assert (entry_valid[m_free_entry] && entry_kind[m_free_entry][2])
        else $error("%m: maintenance free of entry %0d that is no step", m_free_entry);
      end
      if (ins_a_valid) begin
        insert_free_a :
        assert (!entry_valid[ins_a_entry])
        else $error("%m: entry %0d reused while live", ins_a_entry);
      end
      if (ins_b_valid) begin
        insert_free_b :
        assert (!entry_valid[ins_b_entry] && !(ins_a_valid && ins_a_entry == ins_b_entry))
        else $error("%m: entry %0d reused while live", ins_b_entry);
      end
    end
  end

endmodule
