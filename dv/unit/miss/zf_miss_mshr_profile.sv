// MSHR lifetime profile

module zf_miss_mshr_profile
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Opens
    input logic          open_apply,
    input logic          open_accept,
    input zf_mshr_open_t open_q,
    input zf_mshr_idx_t  free_index,

    // MSHR state
    input logic [MSHRS-1:0] mshr_valid,
    input logic [MSHRS-1:0] wait_table_q,
    input logic [MSHRS-1:0] fill_sent_q,
    input logic [MSHRS-1:0] data_ready_q,
    input logic [MSHRS-1:0] resv_granted,
    input logic [MSHRS-1:0] sealed_q,
    input logic [MSHRS-1:0] written_q,
    input logic [MSHRS-1:0] installed_q,
    input logic [MSHRS-1:0] error_q,

    // Events
    input logic             fill_req_valid,
    input logic             fill_req_ready,
    input zf_mshr_idx_t     fill_mshr_q,
    input logic             install_valid,
    input logic             install_ready,
    input zf_mshr_idx_t     install_mshr_q,
    input logic             install_resp_valid,
    input zf_install_resp_t install_resp,
    input logic             free_valid,
    input zf_mshr_idx_t     free_mshr
);

  localparam int unsigned PHASES = 8;
  localparam int unsigned BUCKETS = 12;
  localparam int unsigned BUCKET_CYCLES = 32;
  localparam int unsigned STARVED_FILLS = 16;

  // Phases of an MSHR, in the order they pass
  typedef enum int unsigned {
    PHASE_TABLE,
    PHASE_REQUEST,
    PHASE_DATA,
    PHASE_GRANT,
    PHASE_SEAL,
    PHASE_WRITE,
    PHASE_INSTALL,
    PHASE_FINISH
  } phase_e;

  string phase_name[PHASES] = '{
      "wait table   ",
      "fill request ",
      "fill data    ",
      "reservation  ",
      "walk to seal ",
      "port B write ",
      "install      ",
      "finish       "
  };

  longint unsigned cycle;
  longint unsigned opened_at[MSHRS];
  longint unsigned entered_at[MSHRS];
  logic [MSHRS-1:0] fill_kind;
  phase_e phase_q[MSHRS];
  longint unsigned phase_sum[PHASES];
  longint unsigned life_sum;
  longint unsigned life_max;
  longint unsigned lives;
  longint unsigned life_bucket[BUCKETS];
  longint unsigned opens_new;
  longint unsigned opens_new_refused;
  longint unsigned opens_merge;
  longint unsigned opens_merge_refused;
  longint unsigned refused_in_phase[PHASES];
  longint unsigned starved_cycles;
  longint unsigned starved_in_phase[PHASES];
  longint unsigned starved_free;
  longint unsigned free_sum;
  int unsigned in_data;
  longint unsigned written_at[MSHRS];
  longint unsigned install_sent_at[MSHRS];
  longint unsigned install_wait_sum;
  longint unsigned install_pipe_sum;
  longint unsigned install_firsts;
  logic [MSHRS-1:0] install_once;
  longint unsigned installs_sent;
  longint unsigned installs_replayed;
  bit enabled;

  // Count always in a build that asks for it, otherwise on the plusarg
`ifdef ZF_MISS_PROFILE
  initial enabled = 1'b1;
`else
  initial enabled = $test$plusargs("miss_profile");
`endif

  // Phase an MSHR is in, from its state bits
  function automatic phase_e phase_of(input int unsigned m);
    if (installed_q[m]) return PHASE_FINISH;
    if (written_q[m]) return PHASE_INSTALL;
    if (sealed_q[m]) return PHASE_WRITE;
    if (resv_granted[m] && data_ready_q[m]) return PHASE_SEAL;
    if (data_ready_q[m] || error_q[m]) return PHASE_GRANT;
    if (wait_table_q[m]) return PHASE_TABLE;
    if (fill_kind[m] && !fill_sent_q[m]) return PHASE_REQUEST;
    return PHASE_DATA;
  endfunction

  always_comb begin
    in_data = 0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (mshr_valid[m] && phase_of(m) == PHASE_DATA) in_data++;
    end
  end

  // Count opens, phase changes and frees
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else if (enabled) begin
      cycle <= cycle + 1;

      if (open_apply && open_q.kind == OPEN_MERGE) begin
        opens_merge <= opens_merge + 1;
        if (!open_accept) opens_merge_refused <= opens_merge_refused + 1;
      end else if (open_apply) begin
        opens_new <= opens_new + 1;
        if (!open_accept) begin
          opens_new_refused <= opens_new_refused + 1;
          for (int unsigned m = 0; m < MSHRS; m++) begin
            if (mshr_valid[m]) refused_in_phase[phase_of(m)] += 1;
          end
        end else begin
          opened_at[free_index] <= cycle;
          entered_at[free_index] <= cycle;
          fill_kind[free_index] <= open_q.kind == OPEN_MISS;
          phase_q[free_index] <= (open_q.kind == OPEN_MISS) ? PHASE_REQUEST : PHASE_DATA;
        end
      end

      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (mshr_valid[m] && !(free_valid && free_mshr == zf_mshr_idx_t'(m)) && phase_of(
                m
            ) != phase_q[m]) begin
          phase_sum[phase_q[m]] += cycle - entered_at[m];
          entered_at[m] <= cycle;
          phase_q[m] <= phase_of(m);
        end
      end

      // Cycles with fewer fills at DRAM than its latency needs, and what the
      // MSHRs do meanwhile
      free_sum <= free_sum + longint'($countones(~mshr_valid));
      if (lives != 0 && in_data < STARVED_FILLS) begin
        starved_cycles <= starved_cycles + 1;
        starved_free   <= starved_free + longint'($countones(~mshr_valid));
        for (int unsigned m = 0; m < MSHRS; m++) begin
          if (mshr_valid[m]) starved_in_phase[phase_of(m)] += 1;
        end
      end

      if (install_valid && install_ready) installs_sent <= installs_sent + 1;

      // Split the install phase at the first handshake
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (mshr_valid[m] && written_q[m] && phase_q[m] == PHASE_WRITE) begin
          written_at[m]   <= cycle;
          install_once[m] <= 1'b0;
        end
      end
      if (install_valid && install_ready && !install_once[install_mshr_q]) begin
        install_once[install_mshr_q] <= 1'b1;
        install_sent_at[install_mshr_q] <= cycle;
        install_firsts <= install_firsts + 1;
        install_wait_sum <= install_wait_sum + (cycle - written_at[install_mshr_q]);
      end
      if (install_resp_valid && install_resp.result != INSTALL_REPLAY) begin
        install_pipe_sum <= install_pipe_sum + (cycle - install_sent_at[install_resp.mshr]);
      end
      if (install_resp_valid && install_resp.result == INSTALL_REPLAY) begin
        installs_replayed <= installs_replayed + 1;
      end

      if (free_valid) begin
        phase_sum[phase_q[free_mshr]] += cycle - entered_at[free_mshr];
        if (fill_kind[free_mshr]) begin
          lives <= lives + 1;
          life_sum <= life_sum + (cycle - opened_at[free_mshr]);
          if (cycle - opened_at[free_mshr] > life_max) life_max <= cycle - opened_at[free_mshr];
          life_bucket[((cycle - opened_at[free_mshr]) / BUCKET_CYCLES < BUCKETS - 1) ?
              (cycle - opened_at[free_mshr]) / BUCKET_CYCLES : BUCKETS - 1] += 1;
        end
      end
    end
  end

  // Report the figures at the end of the run
  final begin
    if (enabled) begin
      $display("miss profile: %0d cycles, new opens %0d, refused %0d; merges %0d, refused %0d",
               cycle, opens_new, opens_new_refused, opens_merge, opens_merge_refused);
      $display("miss profile: fill MSHR lifetimes %0d, mean %0d, max %0d cycles", lives,
               (lives != 0) ? life_sum / lives : 0, life_max);
      for (int unsigned b = 0; b < BUCKETS; b++) begin
        $display("miss profile:   lifetime %4d to %4d cycles: %0d", b * BUCKET_CYCLES,
                 (b + 1) * BUCKET_CYCLES - 1, life_bucket[b]);
      end
      for (int unsigned p = 0; p < PHASES; p++) begin
        $display(
            "miss profile:   phase %s mean %6.1f cycles, %5.1f MSHRs at a refused open",
            phase_name[p], (lives != 0) ? real'(phase_sum[p]) / real'(lives) : 0.0,
            (opens_new_refused != 0) ? real'(refused_in_phase[p]) / real'(opens_new_refused) : 0.0);
      end
      $display(
          "miss profile: mean free MSHRs %5.1f; %0d cycles with fewer than %0d fills out, %5.1f MSHRs free then",
          (cycle != 0) ? real'(free_sum) / real'(cycle) : 0.0, starved_cycles, STARVED_FILLS,
          (starved_cycles != 0) ? real'(starved_free) / real'(starved_cycles) : 0.0);
      for (int unsigned p = 0; p < PHASES; p++) begin
        $display("miss profile:   in those cycles, phase %s %5.1f MSHRs", phase_name[p],
                 (starved_cycles != 0) ? real'(starved_in_phase[p]) / real'(starved_cycles) : 0.0);
      end
      $display(
          "miss profile: %0d installs: %5.1f cycles from written to the first handshake, %5.1f from there to the answer",
          install_firsts,
          (install_firsts != 0) ? real'(install_wait_sum) / real'(install_firsts) : 0.0,
          (install_firsts != 0) ? real'(install_pipe_sum) / real'(install_firsts) : 0.0);
      $display("miss profile: installs sent %0d, replayed %0d", installs_sent, installs_replayed);
    end
  end

  // Fill request handshakes are not needed beyond the state bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{fill_req_valid, fill_req_ready, fill_mshr_q, install_mshr_q};

endmodule
