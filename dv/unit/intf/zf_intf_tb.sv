// Interface and checker testbench

`define ZF_TB_CHANNEL(INDEX, BUS, NAME, TYPE) \
  zf_tb_source #( \
      .WIDTH($bits(TYPE)), \
      .SEED (INDEX + 1) \
  ) u_source_``INDEX ( \
      .clk    (clk), \
      .rst_n  (rst_n), \
      .fault  (channel_fault[INDEX]), \
      .valid  (BUS.NAME``_valid), \
      .ready  (BUS.NAME``_ready), \
      .payload(BUS.NAME) \
  ); \
  zf_tb_sink #( \
      .WIDTH($bits(TYPE)), \
      .SEED (INDEX + 1) \
  ) u_sink_``INDEX ( \
      .clk       (clk), \
      .rst_n     (rst_n), \
      .valid     (BUS.NAME``_valid), \
      .ready     (BUS.NAME``_ready), \
      .payload   (BUS.NAME), \
      .received  (received[INDEX]), \
      .mismatches(mismatches[INDEX]) \
  );

module zf_intf_tb;
  import zf_pkg::*;
  import zf_intf_tb_pkg::*;

  localparam int unsigned CHANNELS = 42;
  localparam int unsigned FIRST_RUN = 1500;
  localparam int unsigned SECOND_RUN = 1000;
  localparam int unsigned MIN_TRANSFERS = 100;
  localparam int unsigned OUTSTANDING_MAX = 6;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);

  logic        clk;
  logic        rst_n;
  fault_e      fault;
  fault_e      channel_fault    [CHANNELS];
  int unsigned received         [CHANNELS];
  int unsigned mismatches       [CHANNELS];
  int unsigned total_transfers;
  int unsigned total_mismatches;
  int unsigned short_channels;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Interfaces
  zf_lookup_if u_lookup_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_complete_if u_complete_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_up_miss_if u_up_miss_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_tag_miss_if u_tag_miss_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_alloc_if u_alloc_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_release_if u_release_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_node_if u_node_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_fence_if u_fence_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_reclaim_if u_reclaim_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_repl_if u_repl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_offer_if u_offer_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_recomp_if u_recomp_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_comp_if u_comp_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_data_port_if u_data_port_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_xfer_if u_xfer_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_ctrl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_maint_if u_maint_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Checkers
  zf_lookup_if_checker u_lookup_checker (.bus(u_lookup_if));
  zf_complete_if_checker u_complete_checker (.bus(u_complete_if));
  zf_up_miss_if_checker u_up_miss_checker (.bus(u_up_miss_if));
  zf_tag_miss_if_checker u_tag_miss_checker (.bus(u_tag_miss_if));
  zf_alloc_if_checker u_alloc_checker (.bus(u_alloc_if));
  zf_release_if_checker u_release_checker (.bus(u_release_if));
  zf_node_if_checker u_node_checker (.bus(u_node_if));
  zf_fence_if_checker u_fence_checker (.bus(u_fence_if));
  zf_reclaim_if_checker u_reclaim_checker (.bus(u_reclaim_if));
  zf_repl_if_checker u_repl_checker (.bus(u_repl_if));
  zf_offer_if_checker u_offer_checker (.bus(u_offer_if));
  zf_recomp_if_checker u_recomp_checker (.bus(u_recomp_if));
  zf_comp_if_checker u_comp_checker (.bus(u_comp_if));
  zf_data_port_if_checker u_data_port_checker (.bus(u_data_port_if));
  zf_xfer_if_checker u_xfer_checker (.bus(u_xfer_if));
  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl_if));
  zf_maint_if_checker u_maint_checker (.bus(u_maint_if));

  // Inject the fault on the lookup channel only
  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      channel_fault[channel] = (channel == 0) ? fault : FAULT_NONE;
    end
  end

  // Random traffic on every channel
  `ZF_TB_CHANNEL(0, u_lookup_if, lookup, zf_lookup_t)
  // Hold the install wake-up, a strobe without a handshake
  assign u_tag_miss_if.install_wake = 1'b0;
  assign u_tag_miss_if.mshr_free_valid = 1'b0;
  assign u_tag_miss_if.mshr_free = '0;

  // Hold the lookup side fields, which have no handshake of their own
  assign u_lookup_if.lookup_whole = 1'b0;
  assign u_lookup_if.lookup_critical = 1'b0;
  `ZF_TB_CHANNEL(1, u_lookup_if, wbuf_req, zf_wbuf_req_t)
  `ZF_TB_CHANNEL(2, u_lookup_if, wbuf_data, zf_wbuf_data_t)
  `ZF_TB_CHANNEL(3, u_complete_if, complete, zf_complete_t)
  `ZF_TB_CHANNEL(4, u_complete_if, hit_data, zf_rbuf_beat_t)
  `ZF_TB_CHANNEL(5, u_up_miss_if, wbuf_req, zf_wbuf_req_t)
  `ZF_TB_CHANNEL(6, u_up_miss_if, wbuf_data, zf_wbuf_data_t)
  `ZF_TB_CHANNEL(7, u_up_miss_if, fill, zf_rbuf_beat_t)
  `ZF_TB_CHANNEL(8, u_up_miss_if, target_done, zf_target_done_t)
  // MSHR match: both directions are strobes, so the sinks take every beat and
  // their readies stay in the testbench
  logic [2:0] query_fired;
  int unsigned answer_index;
  logic query_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  logic query_resp_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  zf_tb_source #(
      .WIDTH($bits(zf_mshr_query_t)),
      .SEED (10)
  ) u_source_9 (
      .clk    (clk),
      .rst_n  (rst_n),
      .fault  (channel_fault[9]),
      .valid  (u_tag_miss_if.query_valid),
      .ready  (query_taken),
      .payload(u_tag_miss_if.query)
  );
  zf_tb_sink #(
      .WIDTH       ($bits(zf_mshr_query_t)),
      .SEED        (10),
      .ALWAYS_READY(1'b1)
  ) u_sink_9 (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (u_tag_miss_if.query_valid),
      .ready     (query_taken),
      .payload   (u_tag_miss_if.query),
      .received  (received[9]),
      .mismatches(mismatches[9])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_fired  <= '0;
      answer_index <= 0;
    end else begin
      query_fired <= {query_fired[1:0], u_tag_miss_if.query_valid};
      if (query_fired[2]) answer_index <= answer_index + 1;
    end
  end

  assign u_tag_miss_if.query_resp_valid = query_fired[2];
  assign u_tag_miss_if.query_resp = $bits(zf_mshr_match_t)'(pattern_word(11, answer_index, 0));

  zf_tb_sink #(
      .WIDTH       ($bits(zf_mshr_match_t)),
      .SEED        (11),
      .ALWAYS_READY(1'b1)
  ) u_sink_10 (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (u_tag_miss_if.query_resp_valid),
      .ready     (query_resp_taken),
      .payload   (u_tag_miss_if.query_resp),
      .received  (received[10]),
      .mismatches(mismatches[10])
  );

  `ZF_TB_CHANNEL(11, u_tag_miss_if, open, zf_mshr_open_t)
  `ZF_TB_CHANNEL(12, u_tag_miss_if, open_resp, zf_mshr_open_resp_t)
  `ZF_TB_CHANNEL(13, u_tag_miss_if, block_data, zf_fill_beat_t)
  `ZF_TB_CHANNEL(14, u_tag_miss_if, install, zf_install_t)
  `ZF_TB_CHANNEL(15, u_tag_miss_if, install_resp, zf_install_resp_t)
  `ZF_TB_CHANNEL(16, u_alloc_if, reserve, zf_reserve_t)
  `ZF_TB_CHANNEL(17, u_alloc_if, grant, zf_grant_t)
  `ZF_TB_CHANNEL(18, u_alloc_if, free, zf_seg_free_t)
  `ZF_TB_CHANNEL(19, u_node_if, node_req, zf_node_req_t)
  `ZF_TB_CHANNEL(20, u_node_if, node_grant, zf_node_grant_t)
  `ZF_TB_CHANNEL(21, u_node_if, node_free, zf_node_free_t)
  // The reclaim answer ends a waiting request, so its ready follows valid
  zf_tb_source #(
      .WIDTH($bits(zf_reclaim_t)),
      .SEED (23)
  ) u_source_22 (
      .clk    (clk),
      .rst_n  (rst_n),
      .fault  (channel_fault[22]),
      .valid  (u_reclaim_if.reclaim_valid),
      .ready  (u_reclaim_if.reclaim_ready),
      .payload(u_reclaim_if.reclaim)
  );
  zf_tb_sink #(
      .WIDTH            ($bits(zf_reclaim_t)),
      .SEED             (23),
      .READY_NEEDS_VALID(1'b1)
  ) u_sink_22 (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (u_reclaim_if.reclaim_valid),
      .ready     (u_reclaim_if.reclaim_ready),
      .payload   (u_reclaim_if.reclaim),
      .received  (received[22]),
      .mismatches(mismatches[22])
  );
  `ZF_TB_CHANNEL(23, u_repl_if, op, zf_repl_op_t)
  `ZF_TB_CHANNEL(24, u_repl_if, victim, zf_victim_t)
  `ZF_TB_CHANNEL(25, u_offer_if, offer, zf_offer_t)
  `ZF_TB_CHANNEL(26, u_recomp_if, start, zf_recomp_start_t)
  `ZF_TB_CHANNEL(27, u_recomp_if, start_resp, zf_recomp_started_t)
  `ZF_TB_CHANNEL(28, u_recomp_if, commit, zf_recomp_commit_t)
  `ZF_TB_CHANNEL(29, u_recomp_if, commit_resp, zf_recomp_done_t)
  `ZF_TB_CHANNEL(30, u_comp_if, beat, zf_comp_in_t)
  `ZF_TB_CHANNEL(31, u_comp_if, result, zf_comp_out_t)
  `ZF_TB_CHANNEL(32, u_data_port_if, cmd, zf_data_cmd_t)
  `ZF_TB_CHANNEL(33, u_data_port_if, rsp, zf_data_rsp_t)
  `ZF_TB_CHANNEL(34, u_xfer_if, req, zf_xfer_req_t)
  `ZF_TB_CHANNEL(35, u_xfer_if, wdata, zf_xfer_wdata_t)
  `ZF_TB_CHANNEL(36, u_xfer_if, rdata, zf_xfer_rdata_t)
  `ZF_TB_CHANNEL(37, u_xfer_if, wresp, zf_xfer_wresp_t)
  `ZF_TB_CHANNEL(38, u_ctrl_if, errlog, zf_err_event_t)
  `ZF_TB_CHANNEL(39, u_maint_if, maint, zf_maint_cmd_t)
  `ZF_TB_CHANNEL(40, u_maint_if, maint_done, zf_maint_done_t)
  `ZF_TB_CHANNEL(41, u_release_if, free, zf_seg_free_t)

  // Random levels and fence pulses. The fence fault answers port 0 with no read in flight.
  logic [DATA_PORTS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic [DATA_PORTS-1:0]                    issue_draw;
  logic [DATA_PORTS-1:0]                    done_draw;
  logic [DATA_PORTS-1:0]                    issue;
  logic [DATA_PORTS-1:0]                    done;

  always_comb begin
    for (int unsigned port = 0; port < DATA_PORTS; port++) begin
      issue[port] = issue_draw[port] && (outstanding[port] < OUTSTANDING_W'(OUTSTANDING_MAX));
      done[port]  = done_draw[port] && (outstanding[port] != 0 || (fault == FAULT_FENCE && port == 0));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u_up_miss_if.wake <= '0;
      u_node_if.node_avail <= '0;
      u_repl_if.pending <= '0;
      u_repl_if.busy_id <= '0;
      u_repl_if.busy_live <= 1'b0;
      u_repl_if.busy <= 1'b0;
      u_ctrl_if.cfg <= '0;
      u_ctrl_if.cmd <= '0;
      u_ctrl_if.status <= '0;
      u_ctrl_if.count <= '0;
      u_fence_if.read_issued <= '0;
      u_fence_if.read_done <= '0;
      issue_draw <= '0;
      done_draw <= '0;
      outstanding <= '0;
    end else begin
      u_up_miss_if.wake <= $bits(zf_wake_t)'($urandom);
      u_node_if.node_avail <= TAG_BANKS'($urandom);
      u_repl_if.pending <= $bits(zf_pending_t)'({$urandom, $urandom, $urandom, $urandom});
      u_repl_if.busy_id <= zf_tag_id_t'($urandom);
      u_repl_if.busy_live <= 1'($urandom);
      u_repl_if.busy <= 1'($urandom);
      u_ctrl_if.cfg <= $bits(
          zf_cfg_t
      )'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      u_ctrl_if.cmd <= $bits(zf_ctrl_cmd_t)'($urandom);
      u_ctrl_if.status <= $bits(zf_unit_status_t)'({$urandom, $urandom, $urandom, $urandom});
      u_ctrl_if.count <= zf_count_steps_t'({$urandom, $urandom, $urandom});
      u_fence_if.read_issued <= issue;
      u_fence_if.read_done <= done;
      issue_draw <= DATA_PORTS'($urandom);
      done_draw <= DATA_PORTS'($urandom);
      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        outstanding[port] <= outstanding[port] + OUTSTANDING_W'(issue[port])
            - OUTSTANDING_W'(done[port]);
      end
    end
  end

  // Sum the sink counts of one run
  task automatic tally(input string run);
    int unsigned transfers;
    int unsigned errors;
    transfers = 0;
    errors = 0;
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      transfers += received[channel];
      errors += mismatches[channel];
      if (received[channel] < MIN_TRANSFERS) begin
        short_channels++;
        $display("intf tb: channel %0d moved only %0d transfers", channel, received[channel]);
      end
    end
    total_transfers += transfers;
    total_mismatches += errors;
    $display("intf tb: %s, %0d transfers, %0d mismatches", run, transfers, errors);
  endtask

  // Reset, run, reset in mid-traffic, run again
  initial begin
    string fault_name;
    fault = FAULT_NONE;
    total_transfers = 0;
    total_mismatches = 0;
    short_channels = 0;
    if ($value$plusargs("fault=%s", fault_name)) begin
      case (fault_name)
        "none":   fault = FAULT_NONE;
        "drop":   fault = FAULT_DROP;
        "change": fault = FAULT_CHANGE;
        "fence":  fault = FAULT_FENCE;
        default:  $fatal(1, "intf tb: unknown fault %s", fault_name);
      endcase
    end
    $display("intf tb: %0d channels, fault %s", CHANNELS, fault.name());

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (FIRST_RUN) @(posedge clk);
    tally("first run");

    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("intf tb: reset in mid-traffic");
    repeat (SECOND_RUN) @(posedge clk);
    tally("second run");

    if (total_mismatches != 0 || short_channels != 0) begin
      $fatal(1, "intf tb: FAIL, %0d mismatches, %0d short channels", total_mismatches,
             short_channels);
    end
    $display("intf tb: PASS, %0d transfers", total_transfers);
    $finish;
  end

endmodule
