// Control unit testbench

`define ZF_TB_UNIT(BUS, INDEX) \
  assign BUS.status = unit_status[INDEX]; \
  assign BUS.count = unit_count[INDEX]; \
  assign BUS.errlog_valid = err_valid[INDEX]; \
  assign BUS.errlog = err_event[INDEX]; \
  assign err_ready[INDEX] = BUS.errlog_ready; \
  assign unit_cfg[INDEX] = BUS.cfg; \
  assign unit_cmd[INDEX] = BUS.cmd;

module zf_ctrl_tb;
  import zf_pkg::*;
  import zf_ctrl_pkg::*;

  localparam int unsigned REINIT_BUSY = 60;
  localparam int unsigned SMT_BUSY = 120;
  localparam int unsigned WRITE_BACK_BUSY = 100;
  localparam int unsigned FLUSH_LATENCY = 30;
  localparam int unsigned EARLY_SETUP = 4;
  localparam int unsigned EARLY_WAIT_LIMIT = 8;
  localparam int unsigned WAIT_LIMIT = 3;
  localparam logic [APB_DATA_W-1:0] ALL_ONES = '1;
  localparam logic [APB_STRB_W-1:0] ALL_BYTES = '1;

  typedef struct {
    int unsigned   cycle;
    zf_maint_cmd_t cmd;
  } step_record_t;

  typedef struct {
    int unsigned   unit;
    zf_err_event_t event_value;
  } accepted_t;

  // Clock, reset and cycle count
  logic                             clk;
  logic                             rst_n;
  int unsigned                      cycle_q;
  int unsigned                      reset_cycle;

  // APB pins
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic            [APB_ADDR_W-1:0] paddr;
  logic            [APB_DATA_W-1:0] pwdata;
  logic            [APB_STRB_W-1:0] pstrb;
  logic            [APB_DATA_W-1:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             irq;

  // Stand-in units
  zf_unit_status_t                  base_status           [       UNITS];
  zf_unit_status_t                  unit_status           [       UNITS];
  zf_count_steps_t                  unit_count            [       UNITS];
  logic            [     UNITS-1:0] err_valid;
  zf_err_event_t                    err_event             [       UNITS];
  logic            [     UNITS-1:0] err_ready;
  zf_cfg_t                          unit_cfg              [       UNITS];
  zf_ctrl_cmd_t                     unit_cmd              [       UNITS];
  zf_err_event_t                    err_queue             [       UNITS] [$];
  accepted_t                        accepted              [           $];

  // Maintenance responders
  logic                             maint_ready;
  logic                             maint_done_valid;
  logic                             flush_ready;
  logic                             flush_done_valid;
  bit                               maint_stall;
  int unsigned                      maint_latency;
  int unsigned                      done_due              [           $];
  int unsigned                      flush_due             [           $];
  step_record_t                     steps                 [           $];
  step_record_t                     flushes               [           $];
  int unsigned                      dones_sent;
  int unsigned                      last_done_cycle;
  int unsigned                      reinit_cycles         [           $];
  int unsigned                      reinit_low_until;
  int unsigned                      smt_low_until;
  int unsigned                      smt_start_cycle;
  bit                               smt_seen;
  int unsigned                      write_back_until;
  bit                               write_back_auto;
  int unsigned                      last_busy_cycle;
  bit                               pause_seen_in_walk;
  bit                               smt_level_mode;
  logic            [     UNITS-1:0] pause_ack_off;
  bit                               paused_status_in_walk;

  // Levels seen at the units
  int unsigned                      ready_rise;
  int unsigned                      ready_fall;
  int unsigned                      init_rise;
  int unsigned                      busy_fall;
  logic                             busy_prev;
  logic                             ready_prev;
  logic                             init_prev;
  logic                             store_enable_prev;

  // Counter model
  logic            [ COUNTER_W-1:0] model_count           [NUM_COUNTERS];

  // APB results
  int unsigned                      apb_done_cycle;
  int unsigned                      wait_violations;

  // Case results
  string                            case_name;
  bit                               case_ok;
  int unsigned                      passed;
  int unsigned                      failed;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle_q <= cycle_q + 1;

  // Stop a hung run; a whole run takes about 15,000 cycles
  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL: watchdog (case %s)", case_name);
    $display("ctrl variant %s: %0d passed, %0d failed", VARIANT == VARIANT_U ? "U" : "C", passed,
             failed + 1);
    $finish;
  end

  // Interfaces and their checkers
  zf_ctrl_if u_up_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_tag_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_alloc_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_repl_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_recomp_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_miss_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_store_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_ctrl_if u_data_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_maint_if u_maint_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zf_maint_if u_flush_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if_checker u_up_checker (.bus(u_up_if));
  zf_ctrl_if_checker u_tag_checker (.bus(u_tag_if));
  zf_ctrl_if_checker u_alloc_checker (.bus(u_alloc_if));
  zf_ctrl_if_checker u_repl_checker (.bus(u_repl_if));
  zf_ctrl_if_checker u_recomp_checker (.bus(u_recomp_if));
  zf_ctrl_if_checker u_miss_checker (.bus(u_miss_if));
  zf_ctrl_if_checker u_store_checker (.bus(u_store_if));
  zf_ctrl_if_checker u_data_checker (.bus(u_data_if));
  zf_maint_if_checker u_maint_checker (.bus(u_maint_if));
  zf_maint_if_checker u_flush_checker (.bus(u_flush_if));

  `ZF_TB_UNIT(u_up_if, CU_UP_PORT)
  `ZF_TB_UNIT(u_tag_if, CU_TAG_PIPE)
  `ZF_TB_UNIT(u_alloc_if, CU_ALLOC)
  `ZF_TB_UNIT(u_repl_if, CU_REPL)
  `ZF_TB_UNIT(u_recomp_if, CU_RECOMP)
  `ZF_TB_UNIT(u_miss_if, CU_MISS)
  `ZF_TB_UNIT(u_store_if, CU_STORE)
  `ZF_TB_UNIT(u_data_if, CU_DATA)

  assign u_maint_if.maint_ready = maint_ready;
  assign u_maint_if.maint_done_valid = maint_done_valid;
  assign u_maint_if.maint_done = '0;
  assign u_flush_if.maint_ready = flush_ready;
  assign u_flush_if.maint_done_valid = flush_done_valid;
  assign u_flush_if.maint_done = '0;

  // Device under test
  zf_ctrl u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (psel),
      .apb_penable     (penable),
      .apb_pwrite      (pwrite),
      .apb_paddr       (paddr),
      .apb_pwdata      (pwdata),
      .apb_pstrb       (pstrb),
      .apb_pprot       (3'b000),
      .apb_prdata      (prdata),
      .apb_pready      (pready),
      .apb_pslverr     (pslverr),
      .irq             (irq),
      .up_port_ctrl    (u_up_if),
      .tag_pipe_ctrl   (u_tag_if),
      .alloc_ctrl      (u_alloc_if),
      .repl_ctrl       (u_repl_if),
      .recomp_ctrl     (u_recomp_if),
      .miss_ctrl       (u_miss_if),
      .store_ctrl      (u_store_if),
      .data_ctrl       (u_data_if),
      .maint_ctrl      (u_maint_if),
      .store_maint_ctrl(u_flush_if)
  );

  // Monitors keep their bookkeeping in blocking assignments, read by the cases at once
  /* verilator lint_off BLKSEQ */

  // Unit levels: the base levels of the case, lowered while a responder is busy
  always_comb begin
    for (int unsigned u = 0; u < UNITS; u++) begin
      unit_status[u] = base_status[u];
      if (u == CU_UP_PORT) unit_status[u].request_seen = base_status[u].request_seen;
      else unit_status[u].request_seen = 1'b0;
      if (u != CU_REPL) unit_status[u].pool_count = '0;
      if (u inside {CU_REPL, CU_RECOMP, CU_ALLOC}) begin
        unit_status[u].paused = unit_cmd[u].pause && !pause_ack_off[u];
      end
    end
    if (cycle_q < reinit_low_until) begin
      unit_status[CU_TAG_PIPE].init_done = 1'b0;
      unit_status[CU_ALLOC].init_done = 1'b0;
      unit_status[CU_REPL].init_done = 1'b0;
    end
    if (cycle_q < smt_low_until && !smt_level_mode) unit_status[CU_STORE].init_done = 1'b0;
    unit_status[CU_STORE].smt_cleared = smt_level_mode && smt_seen && cycle_q >= smt_low_until;
    if (cycle_q < write_back_until) unit_status[CU_MISS].drained = 1'b0;
  end

  // Error events: one queue per unit, offered in order
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= '0;
    end else begin
      for (int unsigned u = 0; u < UNITS; u++) begin
        logic busy;
        busy = err_valid[u];
        if (err_valid[u] && err_ready[u]) begin
          accepted.push_back('{unit: u, event_value: err_event[u]});
          void'(err_queue[u].pop_front());
          busy = 1'b0;
        end
        if (!busy) begin
          err_valid[u] <= err_queue[u].size() != 0;
          if (err_queue[u].size() != 0) err_event[u] <= err_queue[u][0];
        end
      end
    end
  end

  // Counter model
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NUM_COUNTERS; c++) begin
        for (int unsigned u = 0; u < UNITS; u++) begin
          if (VARIANT == VARIANT_U || u != CU_STORE) begin
            model_count[c] = model_count[c] + COUNTER_W'(unit_count[u][c]);
          end
        end
      end
    end
  end

  // Maintenance step responder
  always @(posedge clk) begin
    if (!rst_n) begin
      maint_ready <= 1'b0;
      maint_done_valid <= 1'b0;
      done_due.delete();
    end else begin
      if (u_maint_if.maint_valid && maint_ready) begin
        steps.push_back('{cycle: cycle_q, cmd: u_maint_if.maint});
        done_due.push_back(cycle_q + maint_latency + (maint_stall ? $urandom_range(0, 16) : 0));
        if (cycle_q <= last_busy_cycle) begin
          $display("ctrl: step at cycle %0d before the drain ended at %0d", cycle_q,
                   last_busy_cycle);
          if (u_maint_if.maint.whole) case_ok = 1'b0;
        end
        if (unit_cmd[CU_TAG_PIPE].pause) pause_seen_in_walk = 1'b1;
        if (u_dut.paused) paused_status_in_walk = 1'b1;
      end
      if (maint_done_valid && u_maint_if.maint_done_ready) begin
        maint_done_valid <= 1'b0;
        dones_sent++;
        last_done_cycle = cycle_q;
        if (write_back_auto && dones_sent == NUM_SETS) write_back_until = cycle_q + WRITE_BACK_BUSY;
      end
      if (!(maint_done_valid && !u_maint_if.maint_done_ready) && done_due.size() != 0
          && done_due[0] <= cycle_q) begin
        maint_done_valid <= 1'b1;
        void'(done_due.pop_front());
      end
      maint_ready <= maint_stall ? 1'($urandom_range(0, 1)) : 1'b1;
    end
  end

  // Metadata write-back responder
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_ready <= 1'b0;
      flush_done_valid <= 1'b0;
      flush_due.delete();
    end else begin
      if (u_flush_if.maint_valid && flush_ready) begin
        flushes.push_back('{cycle: cycle_q, cmd: u_flush_if.maint});
        flush_due.push_back(cycle_q + FLUSH_LATENCY);
      end
      if (flush_done_valid && u_flush_if.maint_done_ready) flush_done_valid <= 1'b0;
      if (!flush_done_valid && flush_due.size() != 0 && flush_due[0] <= cycle_q) begin
        flush_done_valid <= 1'b1;
        void'(flush_due.pop_front());
      end
      flush_ready <= 1'($urandom_range(0, 1));
    end
  end

  // Reinitialization and SMT clear responders, and level edges
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_prev <= 1'b0;
      init_prev <= 1'b0;
      busy_prev <= 1'b0;
      store_enable_prev <= 1'b0;
    end else begin
      if (unit_cmd[CU_TAG_PIPE].reinit) begin
        reinit_cycles.push_back(cycle_q);
        reinit_low_until = cycle_q + 1 + REINIT_BUSY;
      end
      if (unit_cfg[CU_STORE].enable && !store_enable_prev && !smt_seen) begin
        smt_seen = 1'b1;
        smt_start_cycle = cycle_q;
        if (VARIANT == VARIANT_U) smt_low_until = cycle_q + 2 + SMT_BUSY;
      end
      if (unit_cfg[CU_UP_PORT].enable && !ready_prev) ready_rise = cycle_q;
      if (!unit_cfg[CU_UP_PORT].enable && ready_prev) ready_fall = cycle_q;
      if (u_dut.init_done && !init_prev) init_rise = cycle_q;
      if (!u_dut.maint_busy && busy_prev) busy_fall = cycle_q;
      busy_prev <= u_dut.maint_busy;
      ready_prev <= unit_cfg[CU_UP_PORT].enable;
      init_prev <= u_dut.init_done;
      store_enable_prev <= unit_cfg[CU_STORE].enable;
      for (int unsigned u = 0; u < UNITS; u++) begin
        if (!unit_status[u].drained) last_busy_cycle = cycle_q;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Case bookkeeping
  task automatic begin_case(input string name);
    case_name = {VARIANT == VARIANT_U ? "u_" : "c_", name};
    case_ok   = 1'b1;
    $display("ctrl: case %s", name);
  endtask

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $display("ctrl: %s: %s", case_name, what);
      case_ok = 1'b0;
    end
  endtask

  task automatic end_case();
    if (case_ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", case_name);
    end
  endtask

  // Advance to just after the next rising edge
  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // One cycle with an AR or AW handshake seen by the upstream port
  task automatic pulse_request();
    base_status[CU_UP_PORT].request_seen = 1'b1;
    step();
    base_status[CU_UP_PORT].request_seen = 1'b0;
  endtask

  // Reset with every unit drained and, when asked, initialized
  task automatic reset_dut(input bit initialized);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    for (int unsigned u = 0; u < UNITS; u++) begin
      base_status[u] = '0;
      base_status[u].init_done = initialized;
      base_status[u].drained = 1'b1;
      base_status[u].mshrs_empty = 1'b1;
      unit_count[u] = '0;
      err_queue[u].delete();
    end
    accepted.delete();
    steps.delete();
    flushes.delete();
    reinit_cycles.delete();
    maint_stall = 1'b0;
    maint_latency = 1;
    smt_level_mode = 1'b0;
    pause_ack_off = '0;
    dones_sent = 0;
    reinit_low_until = 0;
    smt_low_until = 0;
    smt_seen = 1'b0;
    write_back_until = 0;
    write_back_auto = 1'b0;
    ready_rise = 0;
    ready_fall = 0;
    init_rise = 0;
    busy_fall = 0;
    for (int unsigned c = 0; c < NUM_COUNTERS; c++) model_count[c] = '0;
    step(5);
    rst_n = 1'b1;
    reset_cycle = cycle_q;
  endtask

  // One APB transfer: setup, access, wait for pready
  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] data, input logic [APB_STRB_W-1:0] strb,
                     output logic [APB_DATA_W-1:0] rdata, output bit err);
    int unsigned waits;
    int unsigned setup_age;
    setup_age = cycle_q - reset_cycle;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : '0;
    pstrb = write ? strb : '0;
    step();
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      waits++;
      step();
    end
    rdata = prdata;
    err = pslverr;
    apb_done_cycle = cycle_q;
    if (waits > (setup_age < EARLY_SETUP ? EARLY_WAIT_LIMIT : WAIT_LIMIT)) wait_violations++;
    step();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output bit err);
    apb(1'b0, addr, '0, '0, data, err);
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic [APB_STRB_W-1:0] strb, output bit err);
    logic [APB_DATA_W-1:0] unused_data;
    apb(1'b1, addr, data, strb, unused_data, err);
  endtask

  // Read and compare value and error flag
  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                             input bit err_expected, input string what);
    logic [APB_DATA_W-1:0] data;
    bit                    err;
    reg_read(addr, data, err);
    check(data == value && err == err_expected, $sformatf(
          "%s: read 0x%03x gave 0x%08x err %0d, expected 0x%08x err %0d",
          what,
          addr,
          data,
          err,
          value,
          err_expected
          ));
  endtask

  task automatic expect_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                              input logic [APB_STRB_W-1:0] strb, input bit err_expected,
                              input string what);
    bit err;
    reg_write(addr, data, strb, err);
    check(err == err_expected, $sformatf(
          "%s: write 0x%03x gave err %0d, expected %0d", what, addr, err, err_expected));
  endtask

  // STATUS without BACKGROUND_PAUSED, which is set whenever the stand-in units sit idle
  task automatic expect_status(input logic [APB_DATA_W-1:0] value, input string what);
    logic [APB_DATA_W-1:0] data;
    bit                    err;
    reg_read(REG_STATUS, data, err);
    data[4] = 1'b0;
    check(data == value && !err, $sformatf(
          "%s: STATUS 0x%08x err %0d, expected 0x%08x", what, data, err, value));
  endtask

  task automatic read_value(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit err;
    reg_read(addr, data, err);
    check(!err, $sformatf("read 0x%03x refused", addr));
  endtask

  // Expected registers after reset
  function automatic logic [APB_DATA_W-1:0] config_value();
    return APB_DATA_W'((16 << 16) | (32 << 8) | ((SET_W - 6) << 4) | int'(VARIANT));
  endfunction

  function automatic bit is_layout(input logic [APB_ADDR_W-1:0] addr);
    return addr >= REG_SMT_BASE_LO && addr <= REG_STACK_BASE_HI;
  endfunction

  function automatic bit has_register(input logic [APB_ADDR_W-1:0] addr);
    if (is_layout(addr)) return VARIANT == VARIANT_U;
    if (32'(addr) >= 32'(REG_COUNTER_BASE) && 32'(addr) < 32'(REG_COUNTER_BASE) + 4 * NUM_COUNTERS)
      return 1'b1;
    return addr inside {REG_ID, REG_CONFIG, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
        REG_MAINT_CTRL, REG_MAINT_ADDR_LO, REG_MAINT_ADDR_HI, REG_ERRLOG_STATUS, REG_ERRLOG_INFO,
        REG_ERRLOG_ADDR_LO, REG_ERRLOG_ADDR_HI, REG_ERRLOG_POP};
  endfunction

  function automatic bit is_read_only(input logic [APB_ADDR_W-1:0] addr);
    if (32'(addr) >= 32'(REG_COUNTER_BASE) && 32'(addr) < 32'(REG_COUNTER_BASE) + 4 * NUM_COUNTERS)
      return 1'b1;
    return addr inside {REG_ID, REG_CONFIG, REG_STATUS, REG_ERRLOG_STATUS, REG_ERRLOG_INFO,
        REG_ERRLOG_ADDR_LO, REG_ERRLOG_ADDR_HI};
  endfunction

  function automatic logic [APB_DATA_W-1:0] reset_value(input logic [APB_ADDR_W-1:0] addr);
    if (addr == REG_ID) return ID_VALUE;
    if (addr == REG_CONFIG) return config_value();
    if (addr == REG_CTRL) return 32'h0000_0002;
    return '0;
  endfunction

  // Bring the slice up: initialized, enabled and, in variant U, SMT cleared
  task automatic bring_up();
    bit err;
    reg_write(REG_CTRL, 32'h3, ALL_BYTES, err);
    check(!err, "CTRL write refused");
    for (int unsigned i = 0; i < 1000 && !unit_cfg[CU_UP_PORT].enable; i++) step();
    check(unit_cfg[CU_UP_PORT].enable, "READY did not rise");
  endtask

  // Offer one error event from a unit
  function automatic zf_err_event_t make_event(
      input logic [ERR_KIND_W-1:0] kind, input zf_unit_e source,
      input logic [ERR_DETAIL_W-1:0] detail, input zf_addr_t addr);
    zf_err_event_t value;
    value.kind   = zf_err_kind_e'(kind);
    value.source = source;
    value.detail = detail;
    value.addr   = addr;
    return value;
  endfunction

  task automatic wait_errlog_idle();
    bit pending;
    do begin
      pending = 1'b0;
      for (int unsigned u = 0; u < UNITS; u++) begin
        if (VARIANT == VARIANT_U || u != CU_STORE) begin
          pending |= err_queue[u].size() != 0 || err_valid[u];
        end
      end
      step();
    end while (pending);
    step(4);
  endtask

  // Cases

  // Outputs are low from the first cycle of reset
  task automatic case_reset_outputs();
    begin_case("reset_outputs");
    reset_dut(1'b1);
    step(4);
    expect_write(REG_IRQ_ENABLE, 32'h1F, ALL_BYTES, 1'b0, "IRQ_ENABLE");
    err_queue[CU_MISS].push_back(make_event(5, UNIT_MISS, 1, 48'h100));
    wait_errlog_idle();
    check(irq, "irq not high before reset");
    psel = 1'b1;
    penable = 1'b1;
    rst_n = 1'b0;
    #1;
    check(!irq && !pready && !pslverr, "irq or pready high in the first reset cycle");
    for (int unsigned i = 0; i < 4; i++) begin
      step();
      check(!irq && !pready && !pslverr, "irq or pready high in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    end_case();
  endtask

  // Every register reads its reset value, the first transfer right after reset
  task automatic case_reset_values();
    logic [APB_ADDR_W-1:0] addr;
    begin_case("reset_values");
    reset_dut(1'b0);
    for (int unsigned word = 0; word < 64 + NUM_COUNTERS; word++) begin
      addr = APB_ADDR_W'(word < 64 ? 4 * word : 32'(REG_COUNTER_BASE) + 4 * (word - 64));
      if (has_register(addr)) expect_read(addr, reset_value(addr), 1'b0, "reset value");
    end
    check(unit_cfg[CU_TAG_PIPE].comp_enable && !unit_cfg[CU_TAG_PIPE].enable,
          "configuration after reset");
    check(unit_cfg[CU_UP_PORT].enable == 1'b0, "READY set after reset");
    end_case();
  endtask

  // Every offset without a register answers PSLVERR and reads zero
  task automatic case_unmapped();
    logic [APB_DATA_W-1:0] data;
    bit                    err;
    logic [APB_ADDR_W-1:0] addr;
    begin_case("unmapped_offsets");
    reset_dut(1'b1);
    for (int unsigned word = 0; word < 1024; word++) begin
      addr = APB_ADDR_W'(4 * word);
      reg_read(addr, data, err);
      if (has_register(addr)) check(!err, $sformatf("read 0x%03x refused", addr));
      else check(err && data == '0, $sformatf("read 0x%03x gave 0x%08x err %0d", addr, data, err));
    end
    for (int unsigned word = 0; word < 1024; word += 7) begin
      addr = APB_ADDR_W'(4 * word);
      if (!has_register(addr)) expect_write(addr, ALL_ONES, ALL_BYTES, 1'b1, "unmapped write");
    end
    expect_read(REG_CTRL, 32'h2, 1'b0, "CTRL after unmapped writes");
    expect_read(REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE after unmapped writes");
    end_case();
  endtask

  // Writes to read-only registers are refused whatever their strobes
  task automatic case_read_only();
    logic [APB_ADDR_W-1:0] addr;
    begin_case("read_only_writes");
    reset_dut(1'b1);
    for (int unsigned word = 0; word < 64 + NUM_COUNTERS; word++) begin
      addr = APB_ADDR_W'(word < 64 ? 4 * word : 32'(REG_COUNTER_BASE) + 4 * (word - 64));
      if (has_register(addr) && is_read_only(addr)) begin
        expect_write(addr, ALL_ONES, ALL_BYTES, 1'b1, "read-only write");
        expect_write(addr, ALL_ONES, 4'b0000, 1'b1, "read-only write without strobes");
      end
    end
    expect_read(REG_ID, ID_VALUE, 1'b0, "ID after writes");
    expect_read(REG_CONFIG, config_value(), 1'b0, "CONFIG after writes");
    expect_status(32'h1, "STATUS after writes");
    expect_read(REG_ERRLOG_STATUS, 32'h0, 1'b0, "ERRLOG_STATUS after writes");
    expect_read(REG_ERRLOG_POP, 32'h0, 1'b0, "write-only register reads zero");
    end_case();
  endtask

  // Read-write registers hold their fields, reserved bits read zero
  task automatic case_read_write();
    begin_case("read_write_registers");
    reset_dut(1'b1);
    expect_write(REG_CTRL, ALL_ONES & ~(32'(1) << CTRL_COUNTER_CLEAR), ALL_BYTES, 1'b0, "CTRL");
    expect_read(REG_CTRL, 32'h3, 1'b0, "CTRL fields");
    check(unit_cfg[CU_MISS].enable && unit_cfg[CU_MISS].comp_enable, "cfg after CTRL write");
    expect_write(REG_CTRL, 32'h0, ALL_BYTES, 1'b0, "CTRL clear");
    expect_read(REG_CTRL, 32'h0, 1'b0, "CTRL cleared");
    check(!unit_cfg[CU_MISS].enable && !unit_cfg[CU_MISS].comp_enable, "cfg after CTRL clear");
    expect_write(REG_IRQ_ENABLE, ALL_ONES, ALL_BYTES, 1'b0, "IRQ_ENABLE");
    expect_read(REG_IRQ_ENABLE, 32'h1F, 1'b0, "IRQ_ENABLE fields");
    expect_write(REG_MAINT_ADDR_LO, ALL_ONES, ALL_BYTES, 1'b0, "MAINT_ADDR_LO");
    expect_read(REG_MAINT_ADDR_LO, 32'hFFFF_FF80, 1'b0, "MAINT_ADDR_LO fields");
    expect_write(REG_MAINT_ADDR_HI, ALL_ONES, ALL_BYTES, 1'b0, "MAINT_ADDR_HI");
    expect_read(REG_MAINT_ADDR_HI, 32'h0000_FFFF, 1'b0, "MAINT_ADDR_HI fields");
    expect_write(REG_MAINT_CTRL, 32'h7FFF_FFFF, ALL_BYTES, 1'b0, "MAINT_CTRL without START");
    expect_read(REG_MAINT_CTRL, 32'h0000_0013, 1'b0, "MAINT_CTRL fields");
    check(steps.size() == 0, "MAINT_CTRL without START sent a step");
    if (VARIANT == VARIANT_U) begin
      for (int unsigned pair = 0; pair < LAYOUT_REGS / 2; pair++) begin
        logic [APB_ADDR_W-1:0] lo;
        logic [APB_DATA_W-1:0] lo_mask;
        lo = APB_ADDR_W'(REG_SMT_BASE_LO + 8 * pair);
        lo_mask = (2 * pair == LAYOUT_SMT_SIZE) ? 32'hFFFF_0000 : 32'hFFFF_F000;
        expect_write(lo, ALL_ONES, ALL_BYTES, 1'b0, "layout low half");
        if (2 * pair == LAYOUT_HEAP_LIMIT) expect_read(lo, 32'h0, 1'b0, "held limit low half");
        expect_write(lo + 4, ALL_ONES, ALL_BYTES, 1'b0, "layout high half");
        expect_read(lo, lo_mask, 1'b0, "layout low half fields");
        expect_read(lo + 4, 32'h0000_FFFF, 1'b0, "layout high half fields");
      end
      check(
          unit_cfg[CU_STORE].smt_base == 48'hFFFF_FFFF_F000
            && unit_cfg[CU_STORE].smt_size == 48'hFFFF_FFFF_0000
            && unit_cfg[CU_STORE].heap_base == 48'hFFFF_FFFF_F000
            && unit_cfg[CU_STORE].heap_limit == 48'hFFFF_FFFF_F000
            && unit_cfg[CU_STORE].stack_base == 48'hFFFF_FFFF_F000,
          "layout in cfg");
    end else begin
      check(unit_cfg[CU_MISS].smt_base == '0 && unit_cfg[CU_MISS].heap_limit == '0,
            "layout cfg not zero in variant C");
    end
    end_case();
  endtask

  // Byte strobes write single bytes; trigger bits in unstrobed bytes do nothing
  task automatic case_strobes();
    begin_case("byte_strobes");
    reset_dut(1'b1);
    expect_write(REG_MAINT_ADDR_LO, 32'h1122_3380, 4'b0001, 1'b0, "byte 0");
    expect_read(REG_MAINT_ADDR_LO, 32'h0000_0080, 1'b0, "byte 0 written");
    expect_write(REG_MAINT_ADDR_LO, 32'hAABB_CCDD, 4'b0100, 1'b0, "byte 2");
    expect_read(REG_MAINT_ADDR_LO, 32'h00BB_0080, 1'b0, "byte 2 merged");
    expect_write(REG_MAINT_ADDR_LO, 32'h5566_7700, 4'b1010, 1'b0, "bytes 1 and 3");
    expect_read(REG_MAINT_ADDR_LO, 32'h55BB_7780, 1'b0, "bytes 1 and 3 merged");
    expect_write(REG_MAINT_ADDR_HI, 32'h0000_ABCD, 4'b0010, 1'b0, "high byte 1");
    expect_read(REG_MAINT_ADDR_HI, 32'h0000_AB00, 1'b0, "high byte 1 merged");
    expect_write(REG_CTRL, 32'h0000_0101, 4'b0010, 1'b0, "CTRL byte 1 only");
    expect_read(REG_CTRL, 32'h2, 1'b0, "ENABLE kept without its strobe");
    expect_write(REG_IRQ_ENABLE, 32'h1F, 4'b1110, 1'b0, "IRQ_ENABLE without byte 0");
    expect_read(REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE kept");
    expect_write(REG_MAINT_CTRL, 32'h8000_0011, 4'b0001, 1'b0, "START without its strobe");
    step(3);
    check(steps.size() == 0 && !u_dut.maint_busy, "START without its strobe started");
    expect_read(REG_MAINT_CTRL, 32'h11, 1'b0, "OP and WHOLE written by byte 0");
    unit_count[CU_UP_PORT][CNT_READ_HITS] = 3'd5;
    step();
    unit_count[CU_UP_PORT][CNT_READ_HITS] = 3'd0;
    step(3);
    expect_write(REG_CTRL, 32'h0000_0102, 4'b0001, 1'b0, "COUNTER_CLEAR without its strobe");
    expect_read(counter_offset(CNT_READ_HITS), 32'd5, 1'b0, "counter kept");
    err_queue[CU_TAG_PIPE].push_back(make_event(2, UNIT_TAG_PIPE, 3, 48'h80));
    wait_errlog_idle();
    expect_write(REG_IRQ_STATUS, 32'h1F, 4'b1110, 1'b0, "W1C without byte 0");
    expect_read(REG_IRQ_STATUS, 32'h1, 1'b0, "IRQ_STATUS kept");
    expect_write(REG_ERRLOG_POP, 32'h1, 4'b1110, 1'b0, "POP without byte 0");
    expect_read(REG_ERRLOG_STATUS, 32'h1, 1'b0, "entry kept");
    end_case();
  endtask

  // Address bits 1:0 are ignored
  task automatic case_address_low_bits();
    begin_case("address_low_bits");
    reset_dut(1'b1);
    expect_read(REG_ID | 12'h3, ID_VALUE, 1'b0, "ID at offset 3");
    expect_write(REG_IRQ_ENABLE | 12'h1, 32'h15, ALL_BYTES, 1'b0, "IRQ_ENABLE at offset 1");
    expect_read(REG_IRQ_ENABLE | 12'h2, 32'h15, 1'b0, "IRQ_ENABLE at offset 2");
    expect_read(12'h018 | 12'h3, 32'h0, 1'b1, "unmapped at offset 3");
    end_case();
  endtask

  // Counters add the steps of every unit; occupancy comes from the pool levels
  task automatic case_counters();
    logic [APB_DATA_W-1:0] expected;
    begin_case("counter_steps");
    reset_dut(1'b1);
    base_status[CU_REPL].pool_count[0] = POOL_COUNT_W'(1);
    base_status[CU_REPL].pool_count[1] = POOL_COUNT_W'(4095);
    base_status[CU_REPL].pool_count[2] = POOL_COUNT_W'(300);
    base_status[CU_REPL].pool_count[3] = POOL_COUNT_W'(7);
    for (int unsigned i = 0; i < 400; i++) begin
      for (int unsigned u = 0; u < UNITS; u++) begin
        for (int unsigned c = 0; c < NUM_COUNTERS; c++) begin
          unit_count[u][c] = (i < 20) ? 3'd7 : 3'($urandom_range(0, 7) * $urandom_range(0, 1));
        end
      end
      step();
    end
    for (int unsigned u = 0; u < UNITS; u++) unit_count[u] = '0;
    step(4);
    for (int unsigned c = 0; c < NUM_COUNTERS; c++) begin
      if (c >= FIRST_POOL_COUNTER && c < FIRST_POOL_COUNTER + POOLS) begin
        expected = APB_DATA_W'(base_status[CU_REPL].pool_count[c-FIRST_POOL_COUNTER]);
      end else begin
        expected = model_count[c];
      end
      expect_read(counter_offset(zf_counter_e'(c)), expected, 1'b0, $sformatf("counter %0d", c));
    end
    if (VARIANT == VARIANT_C) begin
      expect_read(counter_offset(CNT_MDCACHE_HITS), model_count[CNT_MDCACHE_HITS], 1'b0,
                  "store steps ignored in variant C");
    end
    end_case();

    begin_case("counter_clear");
    expect_write(REG_CTRL, 32'h0000_0102, ALL_BYTES, 1'b0, "COUNTER_CLEAR");
    expect_read(REG_CTRL, 32'h2, 1'b0, "COUNTER_CLEAR reads zero");
    for (int unsigned c = 0; c < NUM_COUNTERS; c++) begin
      if (c >= FIRST_POOL_COUNTER && c < FIRST_POOL_COUNTER + POOLS) begin
        expected = APB_DATA_W'(base_status[CU_REPL].pool_count[c-FIRST_POOL_COUNTER]);
      end else begin
        expected = '0;
      end
      expect_read(counter_offset(zf_counter_e'(c)), expected, 1'b0, $sformatf(
                  "counter %0d after clear", c));
    end
    unit_count[CU_MISS][CNT_EVICTIONS] = 3'd3;
    step(10);
    unit_count[CU_MISS][CNT_EVICTIONS] = 3'd0;
    step(3);
    expect_read(counter_offset(CNT_EVICTIONS), 32'd30, 1'b0, "counting after clear");
    end_case();

    begin_case("counter_wrap");
    u_dut.u_counters.g_counter[CNT_WRITE_BACKS].g_event.count_q = 32'hFFFF_FFF0;
    unit_count[CU_MISS][CNT_WRITE_BACKS] = 3'd4;
    unit_count[CU_UP_PORT][CNT_WRITE_BACKS] = 3'd4;
    step(4);
    unit_count[CU_MISS][CNT_WRITE_BACKS] = 3'd0;
    unit_count[CU_UP_PORT][CNT_WRITE_BACKS] = 3'd0;
    step(3);
    expect_read(counter_offset(CNT_WRITE_BACKS), 32'h0000_0010, 1'b0, "wrapped counter");
    end_case();
  endtask

  // Source codes as listed in the interface document
  function automatic logic [ERR_SOURCE_W-1:0] documented_source(input zf_unit_e unit);
    unique case (unit)
      UNIT_UP_PORT: return 4'd1;
      UNIT_TAG_PIPE: return 4'd2;
      UNIT_ALLOC: return 4'd3;
      UNIT_REPL: return 4'd4;
      UNIT_RECOMP: return 4'd5;
      UNIT_MISS: return 4'd6;
      UNIT_MEM_STORE: return 4'd7;
      default: return 4'd0;
    endcase
  endfunction

  // Entries leave in handshake order with the register source codes
  task automatic case_errlog_order();
    logic          [  APB_DATA_W-1:0] info;
    logic          [  APB_DATA_W-1:0] lo;
    logic          [  APB_DATA_W-1:0] hi;
    zf_err_event_t                    expected;
    logic          [ERR_SOURCE_W-1:0] code;
    begin_case("errlog_push_pop");
    reset_dut(1'b1);
    err_queue[CU_MISS].push_back(make_event(5, UNIT_MISS, 16'h0009, 48'h1234_5678_9A80));
    err_queue[CU_TAG_PIPE].push_back(make_event(2, UNIT_TAG_PIPE, 16'h1ABC, 48'h0000_0001_FF80));
    err_queue[CU_UP_PORT].push_back(make_event(1, UNIT_UP_PORT, 16'h0123, 48'hFFFF_FFFF_FF80));
    err_queue[CU_ALLOC].push_back(make_event(9, UNIT_ALLOC, 16'd20, 48'h0));
    err_queue[CU_STORE].push_back(make_event(7, UNIT_MEM_STORE, 16'd3, 48'h8000_0000_0080));
    err_queue[CU_RECOMP].push_back(make_event(1, UNIT_RECOMP, 16'h00FF, 48'h4000));
    wait_errlog_idle();
    check(accepted.size() == (VARIANT == VARIANT_U ? 6 : 5), $sformatf(
          "%0d events taken", accepted.size()));
    expect_read(REG_ERRLOG_STATUS, 32'(accepted.size()), 1'b0, "entries held");
    foreach (accepted[i]) begin
      expected = accepted[i].event_value;
      code = documented_source(expected.source);
      read_value(REG_ERRLOG_INFO, info);
      read_value(REG_ERRLOG_ADDR_LO, lo);
      read_value(REG_ERRLOG_ADDR_HI, hi);
      check(info == {8'h00, expected.detail, code, expected.kind}, $sformatf(
            "entry %0d info 0x%08x", i, info));
      check({hi[15:0], lo} == expected.addr && hi[31:16] == '0, $sformatf(
            "entry %0d address 0x%04x_%08x", i, hi, lo));
      expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "pop");
    end
    expect_read(REG_ERRLOG_STATUS, 32'h0, 1'b0, "log empty");
    expect_read(REG_ERRLOG_INFO, 32'h0, 1'b0, "empty log info");
    expect_read(REG_ERRLOG_ADDR_LO, 32'h0, 1'b0, "empty log address");
    expect_read(REG_ERRLOG_ADDR_HI, 32'h0, 1'b0, "empty log address high");
    expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "pop of an empty log");
    expect_read(REG_ERRLOG_STATUS, 32'h0, 1'b0, "empty after empty pop");
    if (VARIANT == VARIANT_C) check(err_queue[CU_STORE].size() == 1, "store event taken in C");
    end_case();
  endtask

  // An event offered earlier is logged earlier, whichever unit offers it
  task automatic case_errlog_event_order();
    logic [APB_DATA_W-1:0] info;
    int unsigned offered;
    begin_case("errlog_event_order");
    reset_dut(1'b1);
    for (int unsigned phase = 0; phase < 2 * UNITS; phase++) begin
      step(phase);
      err_queue[CU_MISS].push_back(make_event(5, UNIT_MISS, ERR_DETAIL_W'(2 * phase), 48'h0));
      step(1 + phase % 2);
      err_queue[CU_TAG_PIPE].push_back(make_event(2, UNIT_TAG_PIPE, ERR_DETAIL_W'(2 * phase + 1),
                                                  48'h0));
      wait_errlog_idle();
      expect_read(REG_ERRLOG_STATUS, 32'h2, 1'b0, "two entries held");
      for (int unsigned k = 0; k < 2; k++) begin
        read_value(REG_ERRLOG_INFO, info);
        offered = int'(info[23:8]) - 2 * phase;
        check(info[23:8] == 16'(2 * phase + k), $sformatf(
              "phase %0d: entry %0d holds the event offered as %0d", phase, k, offered));
        check(info == {8'h00, 16'(2 * phase + k),
                       documented_source(k == 0 ? UNIT_MISS : UNIT_TAG_PIPE),
                       k == 0 ? 4'd5 : 4'd2}, $sformatf(
              "phase %0d: entry %0d info 0x%08x", phase, k, info));
        expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "pop");
      end
    end
    end_case();
  endtask

  // A full log drops new entries and keeps the oldest
  task automatic case_errlog_overflow();
    logic [APB_DATA_W-1:0] first_info;
    logic [APB_DATA_W-1:0] info;
    begin_case("errlog_overflow");
    reset_dut(1'b1);
    for (int unsigned i = 0; i < 11; i++) begin
      err_queue[i%2==0?CU_MISS : CU_DATA].push_back(
          make_event(6, UNIT_MISS, ERR_DETAIL_W'(i), zf_addr_t'(i) << 7));
    end
    wait_errlog_idle();
    check(accepted.size() == 11, "not every event taken");
    expect_read(REG_ERRLOG_STATUS, 32'h0000_0108, 1'b0, "full with overflow");
    expect_read(REG_IRQ_STATUS, 32'h12, 1'b0, "overflow and downstream causes");
    read_value(REG_ERRLOG_INFO, first_info);
    check(first_info[23:8] == 16'(accepted[0].event_value.detail), "oldest entry not at head");
    err_queue[CU_MISS].push_back(make_event(6, UNIT_MISS, 99, 48'h0));
    wait_errlog_idle();
    read_value(REG_ERRLOG_INFO, info);
    check(info == first_info, "head changed by a dropped entry");
    for (int unsigned i = 0; i < 7; i++) begin
      read_value(REG_ERRLOG_INFO, info);
      check(info == {8'h00, 16'(accepted[i].event_value.detail), 4'd6, 4'd6}, $sformatf(
            "entry %0d out of order", i));
      expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "pop");
    end
    expect_read(REG_ERRLOG_STATUS, 32'h0000_0101, 1'b0, "overflow kept until empty");
    expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "last pop");
    expect_read(REG_ERRLOG_STATUS, 32'h0, 1'b0, "overflow cleared by emptying pop");
    expect_write(REG_IRQ_STATUS, 32'h10, ALL_BYTES, 1'b0, "clear overflow cause");
    expect_read(REG_IRQ_STATUS, 32'h02, 1'b0, "overflow cause cleared");
    end_case();
  endtask

  // A lost report of a unit makes no entry and sets the overflow flags
  task automatic case_errlog_lost_report();
    logic [APB_DATA_W-1:0] info;
    begin_case("errlog_lost_report");
    reset_dut(1'b1);
    err_queue[CU_REPL].push_back(make_event(10, UNIT_REPL, 16'd7, 48'h0));
    err_queue[CU_MISS].push_back(make_event(15, UNIT_MISS, 16'd0, 48'h0));
    wait_errlog_idle();
    expect_read(REG_ERRLOG_STATUS, 32'h0000_0101, 1'b0, "one entry with overflow");
    expect_read(REG_IRQ_STATUS, 32'h11, 1'b0, "overflow and uncorrectable causes");
    read_value(REG_ERRLOG_INFO, info);
    check(info == {8'h00, 16'd7, documented_source(UNIT_REPL), 4'd10}, $sformatf(
          "entry info 0x%08x", info));
    expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "pop");
    expect_read(REG_ERRLOG_STATUS, 32'h0, 1'b0, "overflow cleared by emptying pop");
    err_queue[CU_MISS].push_back(make_event(15, UNIT_MISS, 16'd0, 48'h0));
    wait_errlog_idle();
    expect_read(REG_ERRLOG_STATUS, 32'h0000_0100, 1'b0, "lost report alone sets overflow");
    end_case();
  endtask

  // Every kind raises its cause whatever IRQ_ENABLE holds
  task automatic case_irq_causes();
    logic [APB_DATA_W-1:0] expected;
    begin_case("irq_causes");
    reset_dut(1'b1);
    for (int unsigned kind = 1; kind <= 11; kind++) begin
      expected = '0;
      if (kind inside {1, 2, 3, 4, 8, 9, 10, 11}) expected[IRQ_UNCORRECTABLE] = 1'b1;
      if (kind inside {5, 6}) expected[IRQ_DOWNSTREAM_ERROR] = 1'b1;
      if (kind == 7) expected[IRQ_HEAP_EXHAUSTED] = 1'b1;
      err_queue[CU_TAG_PIPE].push_back(make_event(ERR_KIND_W'(kind), UNIT_TAG_PIPE, 0, 48'h0));
      wait_errlog_idle();
      expect_read(REG_IRQ_STATUS, expected, 1'b0, $sformatf("kind %0d cause", kind));
      check(!irq, "irq high with IRQ_ENABLE clear");
      expect_write(REG_IRQ_STATUS, ALL_ONES, ALL_BYTES, 1'b0, "W1C");
      expect_read(REG_IRQ_STATUS, 32'h0, 1'b0, "cleared");
      expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "pop");
    end
    end_case();

    begin_case("irq_line");
    err_queue[CU_MISS].push_back(make_event(5, UNIT_MISS, 0, 48'h0));
    wait_errlog_idle();
    check(!irq, "irq high while masked");
    expect_write(REG_IRQ_ENABLE, 32'h1, ALL_BYTES, 1'b0, "enable another cause");
    step(2);
    check(!irq, "irq high for a masked cause");
    expect_write(REG_IRQ_ENABLE, 32'h2, ALL_BYTES, 1'b0, "enable the cause");
    check(!irq, "irq rose in the cycle after the enable write");
    step();
    check(irq, "irq not high one cycle after enabling");
    expect_write(REG_IRQ_STATUS, 32'h2, ALL_BYTES, 1'b0, "clear the cause");
    check(irq, "irq fell without the register delay");
    step();
    check(!irq, "irq still high after clearing");
    end_case();
  endtask

  // A cause in the cycle of the W1C write keeps its bit
  task automatic case_irq_same_cycle();
    int unsigned set_cycle;
    int unsigned commit_cycle;
    int unsigned hits;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] count;
    begin_case("irq_w1c_new_cause");
    reset_dut(1'b1);
    hits = 0;
    for (int unsigned delay = 0; delay < 16; delay++) begin
      expect_write(REG_IRQ_STATUS, ALL_ONES, ALL_BYTES, 1'b0, "clear");
      step(8);
      set_cycle = 0;
      commit_cycle = 0;
      fork
        begin
          step(delay);
          expect_write(REG_IRQ_STATUS, 32'h2, ALL_BYTES, 1'b0, "W1C");
          commit_cycle = apb_done_cycle;
        end
        begin
          step(8);
          err_queue[CU_MISS].push_back(make_event(5, UNIT_MISS, ERR_DETAIL_W'(delay), 48'h0));
          while (!u_dut.irq_cause[IRQ_DOWNSTREAM_ERROR]) step();
          set_cycle = cycle_q;
        end
      join
      wait_errlog_idle();
      read_value(REG_IRQ_STATUS, status);
      if (set_cycle == commit_cycle) hits++;
      check(status[IRQ_DOWNSTREAM_ERROR] == (set_cycle >= commit_cycle), $sformatf(
            "cause at cycle %0d, clear at %0d, bit %0d",
            set_cycle,
            commit_cycle,
            status[IRQ_DOWNSTREAM_ERROR]
            ));
      read_value(REG_ERRLOG_STATUS, count);
      while (count != 0) begin
        expect_write(REG_ERRLOG_POP, 32'h1, ALL_BYTES, 1'b0, "pop");
        read_value(REG_ERRLOG_STATUS, count);
      end
    end
    check(hits != 0, "no cause fell in the clearing cycle");
    end_case();
  endtask

  // INIT_DONE, ENABLE and READY, with the SMT clear in variant U
  task automatic case_enable_sequence();
    int unsigned write_cycle;
    begin_case("enable_sequence");
    reset_dut(1'b0);
    expect_write(REG_CTRL, 32'h3, ALL_BYTES, 1'b0, "ENABLE before INIT_DONE");
    expect_status(32'h0, "not initialized");
    step(300);
    check(!unit_cfg[CU_UP_PORT].enable && !unit_cfg[CU_STORE].enable, "opened before INIT_DONE");
    for (int unsigned u = 0; u < UNITS; u++) base_status[u].init_done = 1'b1;
    step(10);
    check(init_rise != 0, "INIT_DONE did not rise");
    if (VARIANT == VARIANT_C) begin
      check(ready_rise != 0 && ready_rise - init_rise <= 4, $sformatf(
            "READY at %0d, INIT_DONE at %0d", ready_rise, init_rise));
    end else begin
      check(smt_seen && smt_start_cycle >= init_rise, "SMT clear not started after INIT_DONE");
      check(!unit_cfg[CU_UP_PORT].enable, "READY during the SMT clear");
      step(SMT_BUSY / 2);
      expect_status(32'h1, "INIT_DONE kept during the SMT clear");
      while (cycle_q < smt_low_until) step();
      step(16);
      check(ready_rise >= smt_low_until && ready_rise - smt_low_until <= 16, $sformatf(
            "READY at %0d, SMT clear done at %0d", ready_rise, smt_low_until));
    end
    expect_status(32'h3, "INIT_DONE and READY");
    expect_write(REG_CTRL, 32'h2, ALL_BYTES, 1'b0, "clear ENABLE");
    write_cycle = apb_done_cycle;
    step(2);
    check(ready_fall == write_cycle + 1, $sformatf(
          "READY fell at %0d, write done at %0d", ready_fall, write_cycle));
    expect_status(32'h1, "READY clear with ENABLE clear");
    expect_write(REG_CTRL, 32'h3, ALL_BYTES, 1'b0, "set ENABLE");
    write_cycle = apb_done_cycle;
    step(6);
    check(ready_rise > write_cycle && ready_rise - write_cycle <= 4, $sformatf(
          "READY again at %0d, write done at %0d", ready_rise, write_cycle));
    end_case();

    begin_case("enable_after_init");
    reset_dut(1'b0);
    step(20);
    for (int unsigned u = 0; u < UNITS; u++) base_status[u].init_done = 1'b1;
    step(5);
    expect_status(32'h1, "INIT_DONE without ENABLE");
    check(!unit_cfg[CU_UP_PORT].enable, "READY without ENABLE");
    expect_write(REG_CTRL, 32'h3, ALL_BYTES, 1'b0, "set ENABLE");
    write_cycle = apb_done_cycle;
    if (VARIANT == VARIANT_C) begin
      step(6);
      check(ready_rise > write_cycle && ready_rise - write_cycle <= 4, $sformatf(
            "READY at %0d, write done at %0d", ready_rise, write_cycle));
    end else begin
      while (!smt_seen && cycle_q < reset_cycle + 400) step();
      check(smt_seen && smt_start_cycle - reset_cycle >= SMT_CLEAR_DELAY, $sformatf(
            "SMT clear started %0d cycles after reset", smt_start_cycle - reset_cycle));
      while (cycle_q < smt_low_until + 20) step();
      check(ready_rise >= smt_low_until && ready_rise - smt_low_until <= 16, "READY after clear");
    end
    end_case();
  endtask

  // HEAP_LIMIT pairing and the raise-only rule; other layout writes refused while enabled
  task automatic case_heap_limit();
    begin_case("heap_limit");
    reset_dut(1'b1);
    if (VARIANT == VARIANT_C) begin
      expect_write(REG_HEAP_LIMIT_LO, 32'h5000, ALL_BYTES, 1'b1, "layout in variant C");
      expect_read(REG_HEAP_LIMIT_LO, 32'h0, 1'b1, "layout reads zero in variant C");
      check(unit_cfg[CU_MISS].heap_limit == '0, "limit in cfg");
      end_case();
      return;
    end
    expect_write(REG_HEAP_LIMIT_LO, 32'h0000_5FFF, ALL_BYTES, 1'b0, "low half");
    expect_read(REG_HEAP_LIMIT_LO, 32'h0, 1'b0, "low half held");
    check(unit_cfg[CU_STORE].heap_limit == '0, "held half in use");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0000_0001, ALL_BYTES, 1'b0, "high half");
    expect_read(REG_HEAP_LIMIT_LO, 32'h0000_5000, 1'b0, "low half in use");
    expect_read(REG_HEAP_LIMIT_HI, 32'h0000_0001, 1'b0, "high half in use");
    check(unit_cfg[CU_STORE].heap_limit == 48'h0001_0000_5000, "limit in cfg");
    expect_write(REG_HEAP_LIMIT_LO, 32'h0000_1000, ALL_BYTES, 1'b0, "lower while disabled");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0, ALL_BYTES, 1'b0, "lower while disabled");
    check(unit_cfg[CU_STORE].heap_limit == 48'h1000, "lowered limit");
    expect_write(REG_CTRL, 32'h3, ALL_BYTES, 1'b0, "enable");
    for (int unsigned word = 0; word < LAYOUT_REGS; word++) begin
      logic [APB_ADDR_W-1:0] addr;
      addr = APB_ADDR_W'(REG_SMT_BASE_LO + 4 * word);
      if (!(word inside {LAYOUT_HEAP_LIMIT, LAYOUT_HEAP_LIMIT + 1})) begin
        expect_write(addr, ALL_ONES, ALL_BYTES, 1'b1, "layout write while enabled");
        expect_read(addr, 32'h0, 1'b0, "refused layout write");
      end
    end
    expect_write(REG_HEAP_LIMIT_LO, 32'h0000_3000, ALL_BYTES, 1'b0, "raise low half");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0, ALL_BYTES, 1'b0, "raise");
    check(unit_cfg[CU_STORE].heap_limit == 48'h3000, "raised limit");
    expect_write(REG_HEAP_LIMIT_LO, 32'h0000_2000, ALL_BYTES, 1'b0, "lower low half");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0, ALL_BYTES, 1'b1, "lower refused");
    check(unit_cfg[CU_STORE].heap_limit == 48'h3000, "limit lowered");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0, ALL_BYTES, 1'b0, "equal limit");
    check(unit_cfg[CU_STORE].heap_limit == 48'h3000, "held half not dropped");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0000_0002, 4'b0001, 1'b0, "raise by high half");
    check(unit_cfg[CU_STORE].heap_limit == 48'h0002_0000_3000, "high half raise");
    expect_write(REG_HEAP_LIMIT_LO, 32'hFFFF_F000, ALL_BYTES, 1'b0, "raise low half");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0000_0001, ALL_BYTES, 1'b1, "lower by high half");
    expect_write(REG_HEAP_LIMIT_HI, 32'h0000_0002, ALL_BYTES, 1'b0, "equal high half");
    check(unit_cfg[CU_STORE].heap_limit == 48'h0002_0000_3000, "dropped half applied");
    expect_read(REG_HEAP_LIMIT_LO, 32'h0000_3000, 1'b0, "limit low half");
    end_case();
  endtask

  // STATUS.HEAP_WAIT follows the store
  task automatic case_heap_wait();
    begin_case("heap_wait");
    reset_dut(1'b1);
    base_status[CU_STORE].heap_wait = 1'b1;
    step(3);
    expect_status(VARIANT == VARIANT_U ? 32'h9 : 32'h1, "HEAP_WAIT");
    base_status[CU_STORE].heap_wait = 1'b0;
    step(3);
    expect_status(32'h1, "HEAP_WAIT cleared");
    end_case();
  endtask

  // START rules and a by-address operation
  task automatic case_maint_address();
    zf_block_addr_t block;
    bit             err;
    int unsigned    start_cycle;
    begin_case("maint_start_rules");
    reset_dut(1'b0);
    expect_write(REG_MAINT_CTRL, 32'h8000_0001, ALL_BYTES, 1'b1, "START before INIT_DONE");
    for (int unsigned u = 0; u < UNITS; u++) base_status[u].init_done = 1'b1;
    step(4);
    expect_write(REG_MAINT_CTRL, 32'h8000_0010, ALL_BYTES, 1'b1, "START with OP 0");
    expect_read(REG_MAINT_CTRL, 32'h0, 1'b0, "refused write had no effect");
    step(4);
    check(steps.size() == 0 && !u_dut.maint_busy, "refused START started");
    end_case();

    begin_case("maint_by_address");
    bring_up();
    block = BLOCK_ADDR_W'(48'h1234_5678_9A80 >> BLOCK_OFF_W);
    expect_write(REG_MAINT_ADDR_LO, 32'h5678_9ABF, ALL_BYTES, 1'b0, "address low");
    expect_write(REG_MAINT_ADDR_HI, 32'h0000_1234, ALL_BYTES, 1'b0, "address high");
    expect_write(REG_IRQ_ENABLE, 32'h8, ALL_BYTES, 1'b0, "enable MAINT_DONE");
    maint_latency = 80;
    reg_write(REG_MAINT_CTRL, 32'h8000_0003, ALL_BYTES, err);
    check(!err, "START refused");
    start_cycle = apb_done_cycle;
    expect_status(32'h7, "MAINT_BUSY with READY kept");
    expect_read(REG_MAINT_CTRL, 32'h8000_0003, 1'b0, "START reads MAINT_BUSY");
    expect_write(REG_MAINT_CTRL, 32'h8000_0001, ALL_BYTES, 1'b1, "START while busy");
    expect_write(REG_MAINT_CTRL, 32'h0000_0002, ALL_BYTES, 1'b1, "MAINT_CTRL while busy");
    expect_write(REG_MAINT_ADDR_LO, 32'h0, ALL_BYTES, 1'b1, "MAINT_ADDR_LO while busy");
    expect_write(REG_MAINT_ADDR_HI, 32'h0, ALL_BYTES, 1'b1, "MAINT_ADDR_HI while busy");
    expect_read(REG_MAINT_ADDR_LO, 32'h5678_9A80, 1'b0, "address kept");
    check(steps.size() == 1, $sformatf("%0d steps", steps.size()));
    if (steps.size() == 1) begin
      check(steps[0].cycle > start_cycle, "step before the START write completed");
      check(
          steps[0].cmd.op == MAINT_CLEAN_INVALIDATE && !steps[0].cmd.whole
            && steps[0].cmd.block == block && steps[0].cmd.set == block_set(
          block), "step fields");
    end
    check(!unit_cmd[CU_UP_PORT].drain && !unit_cmd[CU_TAG_PIPE].pause, "drain or pause set");
    check(!irq, "irq before done");
    while (dones_sent == 0) step();
    if (VARIANT == VARIANT_U) begin
      // A clean by address ends with the store's write fence
      while (flushes.size() == 0 && cycle_q < start_cycle + 1000) step();
      check(flushes.size() == 1, "no write fence after the clean");
      check(u_dut.maint_busy, "completed before the write fence");
      if (flushes.size() == 1) begin
        check(
            !flushes[0].cmd.whole && flushes[0].cmd.op == MAINT_CLEAN_INVALIDATE
                && flushes[0].cmd.block == block,
            "write fence fields");
      end
      while (u_dut.maint_busy && cycle_q < start_cycle + 2000) step();
    end
    step(2);
    if (VARIANT == VARIANT_U) begin
      check(flushes.size() == 1 && busy_fall > flushes[0].cycle + FLUSH_LATENCY,
            "completed before the write fence answered");
    end
    expect_status(32'h3, "MAINT_BUSY fell");
    expect_read(REG_IRQ_STATUS, 32'h8, 1'b0, "MAINT_DONE");
    check(irq, "irq for MAINT_DONE");
    check(
        steps.size() == 1 && flushes.size() == (VARIANT == VARIANT_U ? 1 : 0)
            && reinit_cycles.size() == 0,
        "extra steps, flushes or reinitialization");
    end_case();
  endtask

  // Whole-slice operation against the responders
  task automatic case_maint_whole(input zf_maint_op_e op);
    bit                           err;
    int unsigned                  start_cycle;
    int unsigned                  drain_end;
    int unsigned                  visits         [NUM_SETS];
    bit                           ascending;
    bit                           invalidating;
    bit                           flush_expected;
    logic        [APB_DATA_W-1:0] status;
    begin_case($sformatf("maint_whole_%s", op.name()));
    reset_dut(1'b1);
    bring_up();
    invalidating = op inside {MAINT_INVALIDATE, MAINT_CLEAN_INVALIDATE};
    flush_expected = VARIANT == VARIANT_U && op inside {MAINT_CLEAN, MAINT_CLEAN_INVALIDATE};
    maint_stall = 1'b1;
    maint_latency = 2;
    write_back_auto = 1'b1;
    pause_seen_in_walk = 1'b0;
    paused_status_in_walk = 1'b0;
    base_status[CU_UP_PORT].drained = 1'b0;
    base_status[CU_REPL].drained = 1'b0;
    reg_write(REG_MAINT_CTRL, 32'h8000_0010 | 32'(op), ALL_BYTES, err);
    check(!err, "START refused");
    start_cycle = apb_done_cycle;
    step();
    check(ready_fall == start_cycle + 1, $sformatf(
          "READY fell at %0d, START at %0d", ready_fall, start_cycle));
    check(unit_cmd[CU_RECOMP].drain, "drain not requested");

    // Hold the drain levels busy for a while
    step(150);
    base_status[CU_UP_PORT].drained = 1'b1;
    step(100);
    base_status[CU_REPL].drained = 1'b1;
    drain_end = cycle_q;
    read_value(REG_STATUS, status);
    check(status == 32'h5, $sformatf("STATUS 0x%08x during the operation", status));
    check(steps.size() == 0, "walk began during the drain");

    while (u_dut.maint_busy && cycle_q < drain_end + 40 * NUM_SETS + 2000) step();
    check(!u_dut.maint_busy, "operation did not complete");
    step(3);

    // Every set once, in ascending order, after the drain
    foreach (visits[s]) visits[s] = 0;
    ascending = 1'b1;
    foreach (steps[i]) begin
      visits[steps[i].cmd.set]++;
      if (i != 0 && steps[i].cmd.set != steps[i-1].cmd.set + 1'b1) ascending = 1'b0;
      check(steps[i].cmd.whole && steps[i].cmd.op == op, "step fields");
    end
    foreach (visits[s]) check(visits[s] == 1, $sformatf("set %0d visited %0d times", s, visits[s]));
    check(ascending, "sets not walked in ascending order");
    check(steps.size() != 0 && steps[0].cycle > drain_end, "walk before the drain ended");
    check(pause_seen_in_walk, "background not paused during the walk");
    check(!paused_status_in_walk, "idle pause during maintenance");

    // Write-backs, reinitialization and the metadata write-back in order
    check(reinit_cycles.size() == (invalidating ? 1 : 0), $sformatf(
          "%0d reinitialization pulses", reinit_cycles.size()));
    if (invalidating && reinit_cycles.size() == 1) begin
      check(reinit_cycles[0] >= last_done_cycle + WRITE_BACK_BUSY,
            "reinitialization before the write-backs");
    end
    check(flushes.size() == (flush_expected ? 1 : 0), $sformatf(
          "%0d metadata write-backs", flushes.size()));
    if (flushes.size() == 1) begin
      check(flushes[0].cmd.whole && flushes[0].cmd.op == op, "metadata write-back fields");
      check(flushes[0].cycle >= last_done_cycle + WRITE_BACK_BUSY, "flush before write-backs");
      if (invalidating && reinit_cycles.size() == 1) begin
        check(flushes[0].cycle > reinit_cycles[0] + REINIT_BUSY, "flush before reinit ended");
      end
    end
    check(busy_fall >= last_done_cycle + WRITE_BACK_BUSY, "completed before the write-backs");
    if (reinit_cycles.size() != 0) begin
      check(busy_fall > reinit_cycles[0] + REINIT_BUSY, "completed before reinitialization ended");
    end
    if (flushes.size() != 0) begin
      check(busy_fall > flushes[0].cycle + FLUSH_LATENCY,
            "completed before the metadata write-back");
    end
    expect_read(REG_IRQ_STATUS, 32'h8, 1'b0, "MAINT_DONE");
    expect_status(32'h3, "acceptance reopened");
    check(!unit_cmd[CU_RECOMP].drain && !u_dut.walking, "drain or walk pause kept");
    end_case();
  endtask

  // Background work pauses after 16 quiet cycles with the slice idle
  task automatic case_background_pause();
    int unsigned last_request;
    int unsigned pause_cycle;
    begin_case("background_pause");
    reset_dut(1'b1);
    bring_up();
    for (int unsigned i = 0; i < 100; i++) begin
      base_status[CU_UP_PORT].request_seen = i % 12 == 0;
      step();
      if (i >= 3) check(!unit_cmd[CU_REPL].pause, "paused with requests arriving");
    end
    pulse_request();
    last_request = cycle_q - 1;
    pause_cycle = 0;
    for (int unsigned i = 0; i < 40 && pause_cycle == 0; i++) begin
      step();
      if (unit_cmd[CU_REPL].pause) pause_cycle = cycle_q;
    end
    check(pause_cycle > last_request + 16 && pause_cycle <= last_request + 20, $sformatf(
          "paused at %0d, last request at %0d", pause_cycle, last_request));
    expect_read(REG_STATUS, 32'h13, 1'b0, "BACKGROUND_PAUSED");
    pulse_request();
    step(2);
    check(!unit_cmd[CU_REPL].pause, "pause kept after a request");
    end_case();

    begin_case("pause_needs_idle");
    foreach (base_status[u]) begin
      base_status[u].drained = 1'b0;
      step(40);
      check(unit_cmd[CU_REPL].pause == (u != CU_UP_PORT), $sformatf(
            "pause %0d with unit %0d busy", unit_cmd[CU_REPL].pause, u));
      base_status[u].drained = 1'b1;
      step(40);
      check(unit_cmd[CU_REPL].pause, "no pause with every unit idle");
    end
    base_status[CU_MISS].mshrs_empty = 1'b0;
    step(40);
    check(!unit_cmd[CU_REPL].pause, "paused with an MSHR in use");
    base_status[CU_MISS].mshrs_empty = 1'b1;
    step(40);
    check(unit_cmd[CU_REPL].pause, "no pause after the MSHRs emptied");
    maint_latency = 100;
    expect_write(REG_MAINT_CTRL, 32'h8000_0001, ALL_BYTES, 1'b0, "by-address clean");
    step(2);
    check(!unit_cmd[CU_REPL].pause, "pause kept during maintenance");
    while (u_dut.maint_busy) begin
      check(!unit_cmd[CU_REPL].pause, "paused during maintenance");
      step();
    end
    step(20);
    check(unit_cmd[CU_REPL].pause, "no pause after maintenance");
    end_case();

    // A waiting reservation ends the pause and keeps it off until it is granted
    begin_case("pause_waits_reservation");
    check(unit_cmd[CU_REPL].pause, "not paused at the start");
    base_status[CU_ALLOC].reservation_waiting = 1'b1;
    step(3);
    check(!unit_cmd[CU_REPL].pause && !unit_cmd[CU_ALLOC].pause, "pause kept with a reservation");
    for (int unsigned i = 0; i < 40; i++) begin
      step();
      check(!unit_cmd[CU_REPL].pause, "paused while a reservation waits");
    end
    expect_read(REG_STATUS, 32'h03, 1'b0, "BACKGROUND_PAUSED clear while a reservation waits");
    base_status[CU_ALLOC].reservation_waiting = 1'b0;
    step(4);
    check(unit_cmd[CU_REPL].pause, "no pause after the reservation was granted");
    end_case();

    // BACKGROUND_PAUSED follows the acknowledgement of every pausing unit
    begin_case("paused_acknowledge");
    foreach (pause_ack_off[u]) begin
      if (u inside {CU_REPL, CU_RECOMP, CU_ALLOC}) begin
        pause_ack_off[u] = 1'b1;
        step(3);
        check(unit_cmd[u].pause, $sformatf("pause withdrawn from unit %0d", u));
        expect_read(REG_STATUS, 32'h03, 1'b0, $sformatf("unit %0d has not acknowledged", u));
        pause_ack_off[u] = 1'b0;
        step(3);
        expect_read(REG_STATUS, 32'h13, 1'b0, $sformatf("unit %0d acknowledged", u));
      end
    end
    end_case();
  endtask

  // Recompression starts are deferred while fills wait for port B and once the port is
  // quiet. The allocator is told when no request was offered or taken for 32 cycles.
  task automatic case_recompression_defer();
    int unsigned last_request;
    int unsigned defer_cycle;
    begin_case("recompression_defer");
    reset_dut(1'b1);
    bring_up();
    base_status[CU_MISS].mshrs_empty = 1'b0;
    for (int unsigned i = 0; i < 40; i++) begin
      base_status[CU_UP_PORT].request_seen = i % 8 == 0;
      step();
      if (i >= 3) check(!unit_cmd[CU_RECOMP].defer, "deferred with requests arriving");
      if (i >= 3) check(!unit_cmd[CU_ALLOC].quiet, "quiet with requests arriving");
    end
    base_status[CU_MISS].fills_unwritten = 1'b1;
    step(3);
    check(unit_cmd[CU_RECOMP].defer && !unit_cmd[CU_RECOMP].pause,
          "no defer while a fill waits for port B");
    check(!unit_cmd[CU_ALLOC].quiet, "quiet while a fill waits for port B");
    base_status[CU_MISS].fills_unwritten = 1'b0;
    step(3);
    check(!unit_cmd[CU_RECOMP].defer, "defer kept after the fills were written");
    pulse_request();
    last_request = cycle_q - 1;
    defer_cycle = 0;
    for (int unsigned i = 0; i < 40 && defer_cycle == 0; i++) begin
      step();
      if (unit_cmd[CU_RECOMP].defer) defer_cycle = cycle_q;
    end
    check(defer_cycle > last_request + 16 && defer_cycle <= last_request + 19, $sformatf(
          "deferred at %0d, last request at %0d", defer_cycle, last_request));
    check(!unit_cmd[CU_ALLOC].quiet, "quiet within 32 cycles of a request");
    step(20);
    check(unit_cmd[CU_ALLOC].quiet, "not quiet 37 cycles after a request");
    check(unit_cmd[CU_RECOMP].defer && !unit_cmd[CU_RECOMP].pause,
          "defer withdrawn or paused while an MSHR is in use");
    base_status[CU_UP_PORT].request_offered = 1'b1;
    step(30);
    check(!unit_cmd[CU_ALLOC].quiet, "quiet with a request offered and not taken");
    check(unit_cmd[CU_RECOMP].defer, "defer withdrawn with a request offered and not taken");
    base_status[CU_UP_PORT].request_offered = 1'b0;
    step(40);
    check(unit_cmd[CU_ALLOC].quiet, "not quiet once the offer was withdrawn");
    pulse_request();
    step(2);
    check(!unit_cmd[CU_RECOMP].defer, "defer kept after a request");
    check(!unit_cmd[CU_ALLOC].quiet, "quiet kept after a request");
    base_status[CU_MISS].mshrs_empty = 1'b1;
    end_case();
  endtask

  // The answer hold follows, one cycle later, the work left of the miss engine and
  // the store, and no status that waits on an upstream answer, on background work
  // or on the short ops of the tag pipeline and data array
  task automatic hold_term(input int unsigned unit, input string field, input bit expected);
    zf_unit_status_t saved;
    bit seen_early;
    saved = base_status[unit];
    unique case (field)
      "work_left": base_status[unit].work_left = 1'b1;
      "drained": base_status[unit].drained = 1'b0;
      "mshrs_empty": base_status[unit].mshrs_empty = 1'b0;
      "reservation_waiting": base_status[unit].reservation_waiting = 1'b1;
      "fills_unwritten": base_status[unit].fills_unwritten = 1'b1;
      default: check(1'b0, {"unknown field ", field});
    endcase
    #1;
    seen_early = unit_cmd[CU_UP_PORT].hold_answer;
    step();
    check(!seen_early, $sformatf("hold from unit %0d %s before a register", unit, field));
    check(unit_cmd[CU_UP_PORT].hold_answer == expected, $sformatf(
          "hold %0d one cycle after unit %0d %s", unit_cmd[CU_UP_PORT].hold_answer, unit, field));
    step(30);
    check(unit_cmd[CU_UP_PORT].hold_answer == expected, $sformatf(
          "hold %0d with unit %0d %s kept", unit_cmd[CU_UP_PORT].hold_answer, unit, field));
    base_status[unit] = saved;
    step();
    check(!unit_cmd[CU_UP_PORT].hold_answer, $sformatf(
          "hold kept one cycle after unit %0d %s ended", unit, field));
    step(2);
  endtask

  task automatic case_answer_hold();
    begin_case("answer_hold");
    reset_dut(1'b1);
    bring_up();
    step(40);
    check(!unit_cmd[CU_UP_PORT].hold_answer, "hold with every unit idle");
    check(unit_cmd[CU_REPL].pause, "not paused before the terms");
    hold_term(CU_MISS, "work_left", 1'b1);
    hold_term(CU_STORE, "work_left", VARIANT == VARIANT_U);
    hold_term(CU_TAG_PIPE, "drained", 1'b0);
    hold_term(CU_DATA, "drained", 1'b0);
    hold_term(CU_MISS, "mshrs_empty", 1'b0);
    hold_term(CU_MISS, "drained", 1'b0);
    hold_term(CU_MISS, "fills_unwritten", 1'b0);
    hold_term(CU_UP_PORT, "drained", 1'b0);
    hold_term(CU_ALLOC, "drained", 1'b0);
    hold_term(CU_ALLOC, "reservation_waiting", 1'b0);
    hold_term(CU_REPL, "drained", 1'b0);
    hold_term(CU_RECOMP, "drained", 1'b0);
    hold_term(CU_STORE, "drained", 1'b0);
    foreach (unit_cmd[u]) begin
      check(unit_cmd[u].hold_answer == unit_cmd[CU_UP_PORT].hold_answer, $sformatf(
            "unit %0d sees another hold", u));
    end
    // The pause goes on under the hold, which only the upstream port acts on
    base_status[CU_MISS].work_left = 1'b1;
    step(40);
    check(unit_cmd[CU_UP_PORT].hold_answer && unit_cmd[CU_REPL].pause,
          "pause withdrawn under the hold of an idle slice");
    base_status[CU_MISS].work_left = 1'b0;
    step(2);
    end_case();
  endtask

  // Variant U: a store that raises smt_cleared and keeps INIT_DONE opens READY as well
  task automatic case_smt_cleared_level();
    begin_case("smt_cleared_level");
    reset_dut(1'b1);
    smt_level_mode = 1'b1;
    expect_write(REG_CTRL, 32'h3, ALL_BYTES, 1'b0, "set ENABLE");
    if (VARIANT == VARIANT_C) begin
      step(6);
      check(ready_rise != 0, "READY did not rise without a store");
    end else begin
      while (!smt_seen && cycle_q < reset_cycle + 400) step();
      check(smt_seen, "SMT clear not started");
      step(SMT_BUSY / 2);
      check(!unit_cfg[CU_UP_PORT].enable, "READY before smt_cleared");
      while (cycle_q < smt_low_until + 20) step();
      check(ready_rise >= smt_low_until && ready_rise - smt_low_until <= 16, $sformatf(
            "READY at %0d, smt_cleared at %0d", ready_rise, smt_low_until));
    end
    end_case();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    wait_violations = 0;
    cycle_q = 0;
    $display("ctrl: variant %s, %0d sets", VARIANT.name(), NUM_SETS);

    case_reset_outputs();
    case_reset_values();
    case_unmapped();
    case_read_only();
    case_read_write();
    case_strobes();
    case_address_low_bits();
    case_counters();
    case_errlog_order();
    case_errlog_event_order();
    case_errlog_overflow();
    case_errlog_lost_report();
    case_irq_causes();
    case_irq_same_cycle();
    case_enable_sequence();
    case_heap_limit();
    case_heap_wait();
    case_maint_address();
    case_maint_whole(MAINT_CLEAN);
    case_maint_whole(MAINT_INVALIDATE);
    case_maint_whole(MAINT_CLEAN_INVALIDATE);
    case_background_pause();
    case_recompression_defer();
    case_smt_cleared_level();
    case_answer_hold();

    begin_case("apb_wait_states");
    check(wait_violations == 0, $sformatf("%0d transfers over the wait bound", wait_violations));
    end_case();

    $display("ctrl variant %s: %0d passed, %0d failed", VARIANT == VARIANT_U ? "U" : "C", passed,
             failed);
    if (failed != 0) $fatal(1, "ctrl: %0d cases failed", failed);
    $finish;
  end

endmodule
