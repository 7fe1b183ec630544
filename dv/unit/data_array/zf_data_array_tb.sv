// Data-array unit testbench

module zf_data_array_tb;
  import zf_pkg::*;
  import zf_data_array_tb_pkg::*;

  localparam int unsigned ROWS = BANK_ROWS;
  localparam int unsigned WORDS = ECC_WORDS_PER_SEG;
  localparam int unsigned CODE_W = ECC_WORD_W + DATA_CHK_W;
  localparam int unsigned CODE_ROW_W = WORDS * CODE_W;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned WRITE_BACK_DELAY = 5;
  localparam int unsigned HOT_ROWS = 8;
  localparam int unsigned RING = 8;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam zf_ram_pkg::zf_ram_macro_e MACRO = zf_ram_pkg::pick_macro(ROWS, CODE_ROW_W, 1'b0);
  localparam int unsigned MACRO_DEPTH = zf_ram_pkg::macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = zf_ram_pkg::macro_width(MACRO);
  localparam int unsigned TILE_COLS = zf_ram_pkg::tile_cols(MACRO, CODE_ROW_W);

  // Stored word states of the reference model
  typedef enum byte {
    WORD_CLEAN,
    WORD_SINGLE,
    WORD_DAMAGED
  } word_state_e;

  typedef struct {
    bit           write;
    int unsigned  bank;
    int unsigned  row;
    logic [31:0]  mask;
    logic [3:0]   poison;
    logic [255:0] data;
  } tb_cmd_t;

  typedef struct {
    bit           write;
    logic [255:0] data;
    logic [3:0]   known;
    logic [3:0]   corrected;
    logic [3:0]   uncorrectable;
    logic [9:0]   id;
    longint       accepted_at;
  } tb_expect_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Interfaces, design and interface checks
  zf_data_port_if u_port[DATA_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_fence_if u_fence (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_data_array u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .hit_port    (u_port[PORT_HIT]),
      .install_port(u_port[PORT_INSTALL]),
      .recomp_port (u_port[PORT_RECOMP]),
      .evict_port  (u_port[PORT_EVICT]),
      .fence       (u_fence),
      .ctrl        (u_ctrl)
  );

  for (genvar port = 0; port < DATA_PORTS; port++) begin : g_port_checker
    zf_data_port_if_checker u_checker (.bus(u_port[port]));
  end

  zf_fence_if_checker u_fence_checker (.bus(u_fence));

  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  // Port signals as arrays
  logic         [DATA_PORTS-1:0] cmd_valid;
  logic         [DATA_PORTS-1:0] cmd_ready;
  zf_data_cmd_t                  cmd       [DATA_PORTS];
  logic         [DATA_PORTS-1:0] rsp_valid;
  logic         [DATA_PORTS-1:0] rsp_ready;
  zf_data_rsp_t                  rsp       [DATA_PORTS];

  for (genvar port = 0; port < DATA_PORTS; port++) begin : g_port
    assign u_port[port].cmd_valid = cmd_valid[port];
    assign u_port[port].cmd = cmd[port];
    assign u_port[port].rsp_ready = rsp_ready[port];
    assign cmd_ready[port] = u_port[port].cmd_ready;
    assign rsp_valid[port] = u_port[port].rsp_valid;
    assign rsp[port] = u_port[port].rsp;
  end

  assign u_ctrl.cfg = '0;
  assign u_ctrl.cmd = '0;
  assign u_ctrl.errlog_ready = 1'b1;

  // Reference model
  logic         [255:0] model_data         [DATA_BANKS] [ROWS];
  word_state_e          model_state        [DATA_BANKS] [ROWS] [WORDS];
  bit                   model_written      [DATA_BANKS] [ROWS];

  // Driver and monitor state
  tb_cmd_t              send_q             [DATA_PORTS] [   $];
  tb_expect_t           expect_q           [DATA_PORTS] [   $];
  tb_cmd_t              current            [DATA_PORTS];
  bit                   active             [DATA_PORTS];
  int unsigned          waited             [DATA_PORTS];
  longint               head_since         [DATA_PORTS];
  int unsigned          issue_percent      [DATA_PORTS];
  int unsigned          ready_percent      [DATA_PORTS];
  zf_data_rsp_t         last_rsp           [DATA_PORTS];
  longint               last_latency       [DATA_PORTS];
  longint               last_accept        [DATA_PORTS];
  longint               first_accept       [DATA_PORTS];
  int unsigned          exp_access         [DATA_BANKS] [RING];

  bit                   random_mode;
  bit                   quiesce;
  bit                   checking;
  int unsigned          hot_bank;
  int unsigned          hot_banks;
  int unsigned          hot_share;
  int unsigned          poison_percent;
  logic         [  9:0] next_id;
  longint               cycle;

  // Results
  int unsigned          mismatches;
  int unsigned          enable_errors;
  int unsigned          max_waited;
  longint               max_latency;
  longint               corrected_seen;
  longint               corrected_counted;
  longint               reads_accepted;
  longint               reads_answered;
  longint               issued_pulses;
  longint               done_pulses;
  longint               commands_accepted;
  longint               masked_accepted;
  longint               injected_single;
  longint               injected_double;
  int unsigned          passed;
  int unsigned          failed;
  int unsigned          case_mismatches;
  int unsigned          case_enable_errors;

  // Random helpers
  function automatic logic [255:0] random_data();
    logic [255:0] value;
    for (int index = 0; index < 8; index++) value[index*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Command builders
  function automatic tb_cmd_t read_cmd(int unsigned bank, int unsigned row);
    tb_cmd_t value;
    value.write = 1'b0;
    value.bank = bank;
    value.row = row;
    value.mask = $urandom;
    value.poison = 4'($urandom);
    value.data = random_data();
    return value;
  endfunction

  function automatic tb_cmd_t write_cmd(int unsigned bank, int unsigned row, logic [255:0] data,
                                        logic [3:0] poison);
    tb_cmd_t value;
    value.write = 1'b1;
    value.bank = bank;
    value.row = row;
    value.mask = '1;
    value.poison = poison;
    value.data = data;
    return value;
  endfunction

  function automatic tb_cmd_t masked_cmd(int unsigned bank, int unsigned row, logic [31:0] mask,
                                         logic [255:0] data, logic [3:0] poison);
    tb_cmd_t value;
    value = write_cmd(bank, row, data, poison);
    value.mask = mask;
    return value;
  endfunction

  // Mask with whole, empty and partial words, never all ones
  function automatic logic [31:0] random_mask();
    logic [31:0] mask;
    for (int word = 0; word < WORDS; word++) begin
      case ($urandom_range(
          9
      ))
        0, 1:    mask[word*8+:8] = 8'hff;
        2:       mask[word*8+:8] = 8'h00;
        default: mask[word*8+:8] = 8'($urandom);
      endcase
    end
    if (mask == '1) mask[$urandom_range(31)] = 1'b0;
    return mask;
  endfunction

  // Random command for a port, reading only rows written before
  function automatic tb_cmd_t random_cmd();
    int unsigned bank;
    int unsigned row;
    int unsigned kind;
    logic [3:0] poison;
    if (chance(hot_share)) bank = (hot_bank + $urandom_range(hot_banks - 1)) % DATA_BANKS;
    else bank = $urandom_range(DATA_BANKS - 1);
    if (chance(70)) row = $urandom_range(HOT_ROWS - 1);
    else row = $urandom_range(ROWS - 1);
    poison = chance(poison_percent) ? 4'($urandom) : 4'b0;
    kind   = $urandom_range(99);
    if (!model_written[bank][row] || (kind >= 45 && kind < 70)) begin
      return write_cmd(bank, row, random_data(), poison);
    end else if (kind < 45) begin
      return read_cmd(bank, row);
    end
    return masked_cmd(bank, row, random_mask(), random_data(), poison);
  endfunction

  // Apply an accepted command to the model and return its expected response
  function automatic tb_expect_t apply(tb_cmd_t command);
    tb_expect_t expected;
    expected.write = command.write;
    expected.data = '0;
    expected.known = '1;
    expected.corrected = '0;
    expected.uncorrectable = '0;
    if (!command.write) begin
      expected.data = model_data[command.bank][command.row];
      for (int word = 0; word < WORDS; word++) begin
        case (model_state[command.bank][command.row][word])
          WORD_SINGLE: expected.corrected[word] = 1'b1;
          WORD_DAMAGED: begin
            expected.uncorrectable[word] = 1'b1;
            expected.known[word] = 1'b0;
          end
          default: ;
        endcase
      end
    end else begin
      for (int word = 0; word < WORDS; word++) begin
        bit whole;
        word_state_e stored;
        whole  = command.mask[word*8+:8] == 8'hff;
        stored = model_state[command.bank][command.row][word];
        if (!whole && stored == WORD_SINGLE) expected.corrected[word] = 1'b1;
        if (!whole && stored == WORD_DAMAGED) expected.uncorrectable[word] = 1'b1;
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          if (command.mask[word*8+byte_index]) begin
            model_data[command.bank][command.row][(word*8+byte_index)*8+:8] =
                command.data[(word*8+byte_index)*8+:8];
          end
        end
        if (command.poison[word] || (!whole && stored == WORD_DAMAGED)) begin
          model_state[command.bank][command.row][word] = WORD_DAMAGED;
        end else begin
          model_state[command.bank][command.row][word] = WORD_CLEAN;
        end
      end
      model_written[command.bank][command.row] = 1'b1;
    end
    return expected;
  endfunction

  function automatic void note(string text);
    mismatches++;
    if (mismatches <= REPORT_LIMIT) $display("data_array: mismatch at cycle %0d: %s", cycle, text);
  endfunction

  // Compare one response with the head of its port's queue
  function automatic void check_response(int port, zf_data_rsp_t answer);
    tb_expect_t expected;
    if (expect_q[port].size() == 0) begin
      note($sformatf("port %0d answered with nothing outstanding", port));
      return;
    end
    expected = expect_q[port].pop_front();
    last_rsp[port] = answer;
    last_latency[port] = head_since[port] - expected.accepted_at;
    if (last_latency[port] > max_latency) max_latency = last_latency[port];
    if (answer.id != expected.id || answer.write != expected.write) begin
      note($sformatf(
           "port %0d answered id %0d write %0d, expected id %0d write %0d",
           port,
           answer.id,
           answer.write,
           expected.id,
           expected.write
           ));
    end
    if (answer.corrected != expected.corrected
        || answer.uncorrectable != expected.uncorrectable) begin
      note($sformatf(
           "port %0d id %0d flags corrected %b uncorrectable %b, expected %b %b",
           port,
           answer.id,
           answer.corrected,
           answer.uncorrectable,
           expected.corrected,
           expected.uncorrectable
           ));
    end
    for (int word = 0; word < WORDS; word++) begin
      if (expected.known[word] && answer.data[word*64+:64] !== expected.data[word*64+:64]) begin
        note($sformatf(
             "port %0d id %0d word %0d data %h, expected %h",
             port,
             answer.id,
             word,
             answer.data[word*64+:64],
             expected.data[word*64+:64]
             ));
      end
    end
    if (!answer.write) reads_answered++;
    corrected_seen += longint'($countones(answer.corrected));
  endfunction

  // Driver and monitor, one pass per rising edge
  always @(posedge clk) begin
    logic [DATA_BANKS-1:0] banks_seen;
    cycle = cycle + 1;
    if (!rst_n) begin
      cmd_valid <= '0;
      rsp_ready <= '0;
      for (int port = 0; port < DATA_PORTS; port++) active[port] = 1'b0;
    end else begin
      // Responses
      for (int port = 0; port < DATA_PORTS; port++) begin
        if (rsp_valid[port] && head_since[port] == 0) head_since[port] = cycle;
        if (rsp_valid[port] && rsp_ready[port]) begin
          check_response(port, rsp[port]);
          head_since[port] = 0;
        end
      end

      // Fence and counter pulses
      issued_pulses += longint'($countones(u_fence.read_issued));
      done_pulses += longint'($countones(u_fence.read_done));
      corrected_counted += longint'(u_ctrl.count[CNT_CORRECTED_ERRORS]);

      // Command handshakes in port order; each bank takes one per cycle
      banks_seen = '0;
      for (int port = 0; port < DATA_PORTS; port++) begin
        if (cmd_valid[port] && cmd_ready[port]) begin
          tb_expect_t  expected;
          int unsigned bank;
          bank = current[port].bank;
          if (banks_seen[bank]) note($sformatf("bank %0d took two commands in one cycle", bank));
          banks_seen[bank] = 1'b1;
          expected = apply(current[port]);
          expected.id = cmd[port].id;
          expected.accepted_at = cycle;
          expect_q[port].push_back(expected);
          last_accept[port] = cycle;
          if (first_accept[port] == 0) first_accept[port] = cycle;
          commands_accepted++;
          if (!current[port].write) reads_accepted++;
          exp_access[bank][(cycle+1)%RING]++;
          if (current[port].write && current[port].mask != '1) begin
            masked_accepted++;
            exp_access[bank][(cycle+WRITE_BACK_DELAY)%RING]++;
          end
          for (int other = 0; other < DATA_PORTS; other++) begin
            if (other != port && active[other] && current[other].bank == bank) waited[other]++;
          end
          if (waited[port] > max_waited) max_waited = waited[port];
          active[port] = 1'b0;
        end
      end

      // Next commands and response back-pressure
      for (int port = 0; port < DATA_PORTS; port++) begin
        rsp_ready[port] <= chance(ready_percent[port]);
        if (!active[port]) begin
          if (send_q[port].size() == 0 && random_mode && !quiesce) begin
            send_q[port].push_back(random_cmd());
          end
          if (send_q[port].size() != 0 && chance(issue_percent[port])) begin
            zf_data_cmd_t value;
            current[port] = send_q[port].pop_front();
            active[port] = 1'b1;
            waited[port] = 0;
            value.write = current[port].write;
            value.ptr.row = BANK_ROW_W'(current[port].row);
            value.ptr.bank = BANK_W'(current[port].bank);
            value.mask = current[port].mask;
            value.poison = current[port].poison;
            value.data = current[port].data;
            value.id = next_id;
            next_id = next_id + 1;
            cmd[port] <= value;
            cmd_valid[port] <= 1'b1;
          end else begin
            cmd_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  // Macro enables per bank against the accepted commands
  always @(negedge clk) begin
    if (checking) begin
      for (int bank = 0; bank < DATA_BANKS; bank++) begin
        int unsigned expected;
        expected = exp_access[bank][cycle%RING] * TILE_COLS;
        exp_access[bank][cycle%RING] = 0;
        if (macro_enables[bank] != expected) begin
          enable_errors++;
          if (enable_errors <= REPORT_LIMIT) begin
            $display("data_array: bank %0d enabled %0d macros at cycle %0d, expected %0d", bank,
                     macro_enables[bank], cycle, expected);
          end
        end
        macro_enables[bank] = 0;
      end
    end
  end

  // Test steps

  task automatic tick(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_pressure(int unsigned issue, int unsigned ready);
    for (int port = 0; port < DATA_PORTS; port++) begin
      issue_percent[port] = issue;
      ready_percent[port] = ready;
    end
  endtask

  function automatic bit idle();
    for (int port = 0; port < DATA_PORTS; port++) begin
      if (active[port] || send_q[port].size() != 0 || expect_q[port].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until every command is answered and written back
  task automatic drain();
    int unsigned limit;
    limit = 0;
    while (!idle() && limit < 20000) begin
      tick(1);
      limit++;
    end
    if (!idle()) note("traffic did not drain");
    tick(WRITE_BACK_DELAY + 2);
  endtask

  task automatic send(int port, tb_cmd_t command);
    send_q[port].push_back(command);
  endtask

  // Flip one stored bit of a row through the macro probe
  task automatic flip(int unsigned bank, int unsigned row, int unsigned position);
    int unsigned tile_row;
    int unsigned tile_col;
    int unsigned flips;
    tile_row = row / MACRO_DEPTH;
    tile_col = position / MACRO_WIDTH;
    inject_prefix = $sformatf(
        "zf_data_array_tb.u_dut.g_bank[%0d].u_bank.u_ram.g_macros.g_row[%0d].g_col[%0d].",
        bank,
        tile_row,
        tile_col
    );
    inject_addr = row % MACRO_DEPTH;
    inject_bit = position % MACRO_WIDTH;
    flips = inject_count;
    inject_pending = 1'b1;
    tick(2);
    if (inject_pending || inject_count != flips + 1) begin
      inject_pending = 1'b0;
      note($sformatf("no macro took the bit flip at %s", inject_prefix));
    end
  endtask

  // Single error in a clean word: one flipped bit of its 72-bit code
  task automatic inject_single(int unsigned bank, int unsigned row, int unsigned word);
    flip(bank, row, word * CODE_W + $urandom_range(CODE_W - 1));
    model_state[bank][row][word] = WORD_SINGLE;
    injected_single++;
  endtask

  // Double error in a clean word: two distinct flipped bits
  task automatic inject_double(int unsigned bank, int unsigned row, int unsigned word);
    int unsigned first;
    int unsigned second;
    first  = $urandom_range(CODE_W - 1);
    second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
    flip(bank, row, word * CODE_W + first);
    flip(bank, row, word * CODE_W + second);
    model_state[bank][row][word] = WORD_DAMAGED;
    injected_double++;
  endtask

  task automatic begin_case(string name);
    $display("data_array: case %s", name);
    case_mismatches = mismatches;
    case_enable_errors = enable_errors;
  endtask

  // A case passes when its own checks hold and nothing mismatched meanwhile
  task automatic end_case(string name, bit ok);
    if (ok && mismatches == case_mismatches && enable_errors == case_enable_errors) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", name);
    end
  endtask

  task automatic expect_flags(int port, logic [3:0] corrected, logic [3:0] uncorrectable,
                              ref bit ok);
    if (last_rsp[port].corrected != corrected || last_rsp[port].uncorrectable != uncorrectable)
    begin
      ok = 1'b0;
      $display("data_array: port %0d flags %b %b, expected %b %b", port, last_rsp[port].corrected,
               last_rsp[port].uncorrectable, corrected, uncorrectable);
    end
  endtask

  // Cases

  task automatic case_latency();
    bit ok;
    begin_case("latency_no_conflict");
    ok = 1'b1;
    set_pressure(100, 100);
    for (int port = 0; port < DATA_PORTS; port++) begin
      send(port, write_cmd(port, 1, random_data(), 4'b0));
      drain();
      send(port, read_cmd(port, 1));
      drain();
      if (last_latency[port] != LATENCY) ok = 1'b0;
      send(port, masked_cmd(port, 1, random_mask(), random_data(), 4'b0));
      drain();
      if (last_latency[port] != LATENCY) ok = 1'b0;
      $display("data_array: port %0d latency %0d cycles", port, last_latency[port]);
    end
    end_case("latency_no_conflict", ok);
  endtask

  task automatic case_throughput();
    bit ok;
    begin_case("throughput_one_per_cycle");
    ok = 1'b1;
    set_pressure(100, 100);
    for (int port = 0; port < DATA_PORTS; port++) begin
      for (int row = 0; row < 64; row++) send(port, write_cmd(port + 4, row, random_data(), 4'b0));
    end
    drain();
    for (int port = 0; port < DATA_PORTS; port++) begin
      first_accept[port] = 0;
      for (int row = 0; row < 64; row++) send(port, read_cmd(port + 4, row));
    end
    drain();
    for (int port = 0; port < DATA_PORTS; port++) begin
      if (last_accept[port] - first_accept[port] != 63) begin
        ok = 1'b0;
        $display("data_array: port %0d took %0d cycles for 64 reads", port,
                 last_accept[port] - first_accept[port] + 1);
      end
    end
    end_case("throughput_one_per_cycle", ok);
  endtask

  // Back-to-back commands on one row from different ports
  task automatic case_same_row();
    bit ok;
    logic [255:0] data;
    logic [255:0] merged;
    logic [31:0] mask;
    begin_case("raw_same_row_across_ports");
    ok = 1'b1;
    set_pressure(100, 100);

    // Write, then read the next cycle
    data = random_data();
    send(PORT_INSTALL, write_cmd(2, 20, data, 4'b0));
    tick(1);
    send(PORT_HIT, read_cmd(2, 20));
    drain();
    if (last_rsp[PORT_HIT].data != data) ok = 1'b0;

    // Masked write, then read the next cycle
    mask   = random_mask();
    merged = data;
    data   = random_data();
    for (int index = 0; index < 32; index++) if (mask[index]) merged[index*8+:8] = data[index*8+:8];
    send(PORT_HIT, masked_cmd(2, 20, mask, data, 4'b0));
    tick(1);
    send(PORT_RECOMP, read_cmd(2, 20));
    drain();
    if (last_rsp[PORT_RECOMP].data != merged) ok = 1'b0;
    end_case("raw_same_row_across_ports", ok);

    // A full write right behind a masked write must not be undone by its write-back
    begin_case("masked_write_hazard");
    ok = 1'b1;
    send(PORT_INSTALL, write_cmd(2, 22, random_data(), 4'b0));
    drain();
    data = random_data();
    send(PORT_EVICT, masked_cmd(2, 22, random_mask(), random_data(), 4'b0));
    tick(1);
    send(PORT_INSTALL, write_cmd(2, 22, data, 4'b0));
    tick(1);
    send(PORT_RECOMP, read_cmd(2, 22));
    drain();
    if (last_rsp[PORT_RECOMP].data != data) ok = 1'b0;

    // Masked writes back to back from two ports
    send(PORT_HIT, masked_cmd(2, 22, 32'h0000_00ff, random_data(), 4'b0));
    send(PORT_INSTALL, masked_cmd(2, 22, 32'hff00_0f00, random_data(), 4'b0));
    send(PORT_EVICT, masked_cmd(2, 22, 32'h00ff_f000, random_data(), 4'b0));
    send(PORT_RECOMP, read_cmd(2, 22));
    tick(1);
    send(PORT_RECOMP, read_cmd(2, 22));
    drain();
    end_case("masked_write_hazard", ok);
  endtask

  task automatic case_errors();
    bit ok;
    logic [255:0] data;
    set_pressure(100, 100);

    begin_case("single_error_read");
    ok = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      send(PORT_INSTALL, write_cmd(3, 30 + word, random_data(), 4'b0));
      drain();
      inject_single(3, 30 + word, word);
      for (int port = 0; port < DATA_PORTS; port++) begin
        send(port, read_cmd(3, 30 + word));
        drain();
        expect_flags(port, 4'(1 << word), 4'b0, ok);
      end
    end
    end_case("single_error_read", ok);

    begin_case("single_error_masked_write");
    ok = 1'b1;
    send(PORT_INSTALL, write_cmd(3, 40, random_data(), 4'b0));
    drain();
    inject_single(3, 40, 0);
    inject_single(3, 40, 3);
    send(PORT_HIT, masked_cmd(3, 40, 32'hff00_000f, random_data(), 4'b0));
    drain();
    // Word 0 was merged and corrected, word 3 was overwritten whole
    expect_flags(PORT_HIT, 4'b0001, 4'b0000, ok);
    send(PORT_EVICT, read_cmd(3, 40));
    drain();
    expect_flags(PORT_EVICT, 4'b0000, 4'b0000, ok);
    end_case("single_error_masked_write", ok);

    begin_case("double_error_read");
    ok = 1'b1;
    for (int word = 0; word < WORDS; word++) begin
      send(PORT_INSTALL, write_cmd(4, 50 + word, random_data(), 4'b0));
      drain();
      inject_double(4, 50 + word, word);
      send(PORT_HIT + word % DATA_PORTS, read_cmd(4, 50 + word));
      drain();
      expect_flags(PORT_HIT + word % DATA_PORTS, 4'b0, 4'(1 << word), ok);
    end
    end_case("double_error_read", ok);

    begin_case("double_error_masked_write_poisoned");
    ok   = 1'b1;
    data = random_data();
    send(PORT_INSTALL, write_cmd(4, 60, data, 4'b0));
    drain();
    inject_double(4, 60, 1);
    inject_double(4, 60, 2);
    // Word 1 keeps stored bytes, word 2 is written whole, word 3 keeps stored bytes
    send(PORT_HIT, masked_cmd(4, 60, 32'h0fff_0f00, random_data(), 4'b0));
    drain();
    expect_flags(PORT_HIT, 4'b0000, 4'b0010, ok);
    for (int port = 0; port < DATA_PORTS; port++) begin
      send(port, read_cmd(4, 60));
      drain();
      expect_flags(port, 4'b0000, 4'b0010, ok);
    end
    // An empty mask rewrites the row and still keeps word 1 damaged
    send(PORT_RECOMP, masked_cmd(4, 60, 32'h0000_0000, random_data(), 4'b0));
    drain();
    expect_flags(PORT_RECOMP, 4'b0000, 4'b0010, ok);
    send(PORT_HIT, read_cmd(4, 60));
    drain();
    expect_flags(PORT_HIT, 4'b0000, 4'b0010, ok);
    // All strobes of word 1 repair it
    send(PORT_HIT, masked_cmd(4, 60, 32'h0000_ff00, random_data(), 4'b0));
    drain();
    expect_flags(PORT_HIT, 4'b0000, 4'b0000, ok);
    send(PORT_EVICT, read_cmd(4, 60));
    drain();
    expect_flags(PORT_EVICT, 4'b0000, 4'b0000, ok);
    end_case("double_error_masked_write_poisoned", ok);

    begin_case("command_poison");
    ok = 1'b1;
    send(PORT_INSTALL, write_cmd(5, 70, random_data(), 4'b0101));
    drain();
    send(PORT_HIT, read_cmd(5, 70));
    drain();
    expect_flags(PORT_HIT, 4'b0000, 4'b0101, ok);
    send(PORT_RECOMP, masked_cmd(5, 70, 32'h0f0f_0f0f, random_data(), 4'b1000));
    drain();
    expect_flags(PORT_RECOMP, 4'b0000, 4'b0101, ok);
    send(PORT_EVICT, read_cmd(5, 70));
    drain();
    expect_flags(PORT_EVICT, 4'b0000, 4'b1101, ok);
    end_case("command_poison", ok);
  endtask

  // Four ports on one bank at full load
  task automatic case_fairness();
    bit ok;
    begin_case("fairness_one_bank");
    set_pressure(100, 100);
    for (int row = 0; row < HOT_ROWS; row++)
      send(PORT_INSTALL, write_cmd(9, row, random_data(), 0));
    drain();
    max_waited = 0;
    for (int count = 0; count < 80; count++) begin
      for (int port = 0; port < DATA_PORTS; port++) begin
        int unsigned row;
        row = $urandom_range(HOT_ROWS - 1);
        case ($urandom_range(
            2
        ))
          0:       send(port, read_cmd(9, row));
          1:       send(port, write_cmd(9, row, random_data(), 4'b0));
          default: send(port, masked_cmd(9, row, random_mask(), random_data(), 4'b0));
        endcase
      end
    end
    drain();
    ok = max_waited <= DATA_PORTS - 1;
    $display("data_array: most grants to other ports while one waited: %0d", max_waited);
    end_case("fairness_one_bank", ok);
  endtask

  // Random traffic with back-pressure and injected errors
  task automatic case_random();
    int unsigned phases;
    begin_case("random_traffic");
    phases = 60;
    poison_percent = 3;
    for (int phase = 0; phase < phases; phase++) begin
      quiesce = 1'b1;
      drain();
      for (int count = 0; count < 3; count++) begin
        int unsigned bank;
        int unsigned row;
        int unsigned word;
        bank = $urandom_range(DATA_BANKS - 1);
        row  = $urandom_range(HOT_ROWS - 1);
        word = $urandom_range(WORDS - 1);
        if (model_written[bank][row] && model_state[bank][row][word] == WORD_CLEAN) begin
          if (chance(60)) inject_single(bank, row, word);
          else inject_double(bank, row, word);
        end
      end
      for (int port = 0; port < DATA_PORTS; port++) begin
        issue_percent[port] = 30 + $urandom_range(70);
        ready_percent[port] = 20 + $urandom_range(80);
      end
      hot_bank = $urandom_range(DATA_BANKS - 1);
      hot_banks = 1 + $urandom_range(3);
      hot_share = $urandom_range(100);
      quiesce = 1'b0;
      random_mode = 1'b1;
      tick(600);
    end
    random_mode = 1'b0;
    drain();
    $display("data_array: %0d commands, %0d masked, %0d single and %0d double errors injected",
             commands_accepted, masked_accepted, injected_single, injected_double);
    $display("data_array: longest command-to-response time %0d cycles", max_latency);
    end_case("random_traffic", injected_single > 0 && injected_double > 0);
  endtask

  task automatic case_idle();
    bit ok;
    zf_data_rsp_t held[DATA_PORTS];
    logic [CODE_ROW_W-1:0] raw_held;
    begin_case("idle_quiet");
    ok = 1'b1;
    drain();
    while (u_ctrl.count != '0) tick(1);
    tick(1);
    for (int port = 0; port < DATA_PORTS; port++) held[port] = rsp[port];
    raw_held = u_dut.g_lane[0].u_lane.chk_raw_q;
    for (int count = 0; count < 200; count++) begin
      tick(1);
      if (cmd_ready != '0 || rsp_valid != '0 || u_fence.read_issued != '0
          || u_fence.read_done != '0 || u_ctrl.count != '0 || !u_ctrl.status.drained) begin
        ok = 1'b0;
      end
      for (int port = 0; port < DATA_PORTS; port++) if (rsp[port] != held[port]) ok = 1'b0;
      if (u_dut.g_lane[0].u_lane.chk_raw_q != raw_held) ok = 1'b0;
    end
    end_case("idle_quiet", ok);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("data_array: seed %0d, %0d rows per bank, %0d macro columns per row", seed, ROWS,
             TILE_COLS);

    // Model starts empty, like a RAM never written
    for (int bank = 0; bank < DATA_BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        model_written[bank][row] = 1'b0;
        model_data[bank][row] = '0;
        for (int word = 0; word < WORDS; word++) model_state[bank][row][word] = WORD_CLEAN;
      end
      for (int slot = 0; slot < RING; slot++) exp_access[bank][slot] = 0;
    end
    for (int port = 0; port < DATA_PORTS; port++) begin
      head_since[port] = 0;
      waited[port] = 0;
      last_latency[port] = 0;
      last_accept[port] = 0;
      first_accept[port] = 0;
    end
    random_mode = 1'b0;
    quiesce = 1'b0;
    checking = 1'b0;
    hot_bank = 0;
    hot_banks = 1;
    hot_share = 50;
    poison_percent = 0;
    next_id = '0;
    cycle = 0;
    set_pressure(100, 100);

    // Reset
    rst_n = 1'b0;
    tick(5);
    rst_n <= 1'b1;
    tick(1);
    for (int bank = 0; bank < DATA_BANKS; bank++) macro_enables[bank] = 0;
    checking = 1'b1;

    case_latency();
    case_throughput();
    case_same_row();
    case_errors();
    case_fairness();
    case_random();
    case_idle();

    // Run-wide checks
    begin_case("bank_enable");
    end_case("bank_enable", enable_errors == 0);

    begin_case("corrected_count");
    $display("data_array: %0d corrected words answered, %0d counted", corrected_seen,
             corrected_counted);
    end_case("corrected_count", corrected_seen == corrected_counted && corrected_seen > 0);

    begin_case("fence_pulses");
    $display("data_array: %0d reads accepted, %0d issued pulses, %0d answered, %0d done pulses",
             reads_accepted, issued_pulses, reads_answered, done_pulses);
    end_case("fence_pulses",
             issued_pulses == reads_accepted && done_pulses == reads_answered
             && reads_answered == reads_accepted);

    $display("data_array: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "data_array: %0d cases failed", failed);
    $finish;
  end

endmodule
