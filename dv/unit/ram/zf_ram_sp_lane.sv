// Random traffic on one single-port RAM shape

module zf_ram_sp_lane #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned CYCLES = 3000,
    parameter logic [63:0] SEED = 64'h1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output logic passed
);

  import zf_ram_tb_pkg::next_random;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_MACROS = DEPTH * WIDTH > zf_ram_pkg::FLOP_MAX_BITS;
  localparam zf_ram_pkg::zf_ram_macro_e MACRO = zf_ram_pkg::pick_macro(DEPTH, WIDTH, 1'b0);
  localparam int unsigned ROWS = USE_MACROS ? zf_ram_pkg::tile_rows(MACRO, DEPTH) : 1;
  localparam int unsigned COLS = USE_MACROS ? zf_ram_pkg::tile_cols(MACRO, WIDTH) : 0;
  localparam int unsigned ROW_DEPTH = USE_MACROS ? zf_ram_pkg::macro_depth(MACRO) : DEPTH;
  localparam int unsigned HOT = 8 + ROWS;
  localparam int unsigned RECENT = 16;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  zf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit known[DEPTH];
  int unsigned hot[HOT];
  int unsigned recent[RECENT];
  logic [63:0] rng;
  logic [WIDTH-1:0] expected;
  bit expected_valid;
  longint unsigned enables_expected;
  longint unsigned enables_seen;
  int unsigned checks;
  int unsigned errors;
  int unsigned enable_errors;
  string shape;

  // Draw a random word of WIDTH bits
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [63:0] chunk;
    chunk = '0;
    for (int unsigned index = 0; index < WIDTH; index++) begin
      if (index % 64 == 0) chunk = next_random(rng);
      word[index] = chunk[index%64];
    end
    return word;
  endfunction

  // Draw an address: hot, recently written or uniform
  function automatic int unsigned random_address();
    int unsigned pick;
    pick = 32'(next_random(rng) % 100);
    if (pick < 35) return hot[32'(next_random(rng)%HOT)];
    if (pick < 55) return recent[32'(next_random(rng)%RECENT)];
    return 32'(next_random(rng) % DEPTH);
  endfunction

  // Compare the read data and the macro enables of the last cycle
  task automatic check_cycle();
    longint unsigned enables_now;
    if (expected_valid) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("  %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end
    end
    enables_now = zf_ram_tb_pkg::macro_enables;
    if (enables_now - enables_seen != enables_expected) begin
      enable_errors++;
      if (enable_errors <= 5) begin
        $display("  %0dx%0d: %0d macro enables in one cycle, expected %0d (en %b)", DEPTH, WIDTH,
                 enables_now - enables_seen, enables_expected, en);
      end
    end
    enables_seen = enables_now;
  endtask

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    done = 1'b0;
    passed = 1'b0;
    rng = SEED;
    expected = '0;
    expected_valid = 1'b0;
    enables_expected = 0;
    checks = 0;
    errors = 0;
    enable_errors = 0;
    for (int unsigned index = 0; index < DEPTH; index++) known[index] = 1'b0;

    // Pick hot addresses, one in every row of tiles among them
    for (int unsigned index = 0; index < HOT; index++) begin
      hot[index] = 32'(next_random(rng) % DEPTH);
    end
    hot[0] = 0;
    hot[1] = DEPTH - 1;
    for (int unsigned row = 0; row < ROWS; row++) begin
      hot[8+row] = (row * ROW_DEPTH + 32'(next_random(rng) % ROW_DEPTH)) % DEPTH;
    end
    for (int unsigned index = 0; index < RECENT; index++) recent[index] = hot[index%HOT];

    wait (start);
    @(negedge clk);
    enables_seen = zf_ram_tb_pkg::macro_enables;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned op;
      int unsigned address;
      op = 32'(next_random(rng) % 100);
      address = random_address();
      en = op >= 10;
      we = op < 55;
      addr = ADDR_W'(address);
      wdata = random_word();
      enables_expected = en ? 64'(COLS) : 0;

      // Update the reference at issue
      if (en && we) begin
        ref_mem[address] = wdata;
        known[address] = 1'b1;
        recent[cycle%RECENT] = address;
      end else if (en) begin
        expected_valid = known[address];
        expected = ref_mem[address];
      end

      @(negedge clk);
      check_cycle();
    end

    // Idle cycles: read data holds, no macro runs
    en = 1'b0;
    enables_expected = 0;
    repeat (4) begin
      @(negedge clk);
      check_cycle();
    end

    passed = errors == 0 && enable_errors == 0 && checks >= CYCLES / 10;
    shape  = USE_MACROS ? $sformatf("%s %0d x %0d tiles", MACRO.name(), ROWS, COLS) : "flops";
    $display("%s: ram_sp_%0dx%0d (%s): %0d reads checked, %0d data errors, %0d enable errors",
             passed ? "PASS" : "FAIL", DEPTH, WIDTH, shape, checks, errors, enable_errors);
    done = 1'b1;
  end

endmodule
