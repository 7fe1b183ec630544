// Single-port RAM

module zf_ram_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam bit USE_MACROS = DEPTH * WIDTH > zf_ram_pkg::FLOP_MAX_BITS;
  localparam zf_ram_pkg::zf_ram_macro_e MACRO = zf_ram_pkg::pick_macro(DEPTH, WIDTH, 1'b0);
  localparam int unsigned MACRO_DEPTH = zf_ram_pkg::macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = zf_ram_pkg::macro_width(MACRO);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = USE_MACROS ? zf_ram_pkg::tile_rows(MACRO, DEPTH) : 1;
  localparam int unsigned COLS = zf_ram_pkg::tile_cols(MACRO, WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILED_W = COLS * MACRO_WIDTH;

  if (DEPTH < 1 || WIDTH < 1) begin : g_shape_check
    $error("zf_ram_sp needs DEPTH and WIDTH of at least 1");
  end

  // Row enables of the tiles, also seen by the checker
  logic [ROWS-1:0] row_en;

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    assign row_en = en;

    always_ff @(posedge clk) begin
      if (row_en[0] && we) mem[addr] <= wdata;
      if (row_en[0] && !we) rdata <= mem[addr];
    end

  end else begin : g_macros
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [     TILED_W-1:0] wdata_tiled;
    logic [        ROWS-1:0] read_row_q;
    logic [     TILED_W-1:0] rdata_tiled;
    // Macro read bits above WIDTH are left open
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     TILED_W-1:0] row_rdata   [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into row of tiles and macro address
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
    end

    // Enable only the addressed row
    for (genvar index = 0; index < ROWS; index++) begin : g_row_en
      assign row_en[index] = en && (row == ROW_W'(index));
    end

    // Tie the write bits above WIDTH low
    assign wdata_tiled = TILED_W'(wdata);

    // Place the tiles
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar col_index = 0; col_index < COLS; col_index++) begin : g_col
        zf_ram_sp_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk  (clk),
            .ce   (row_en[row_index]),
            .we   (we),
            .addr (macro_addr),
            .wdata(wdata_tiled[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(row_rdata[row_index][col_index*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember which row the last read came from
    always_ff @(posedge clk) begin
      if (en && !we) read_row_q <= row_en;
    end

    // Select the read row, one-hot
    always_comb begin
      rdata_tiled = '0;
      for (int unsigned index = 0; index < ROWS; index++) begin
        rdata_tiled |= row_rdata[index] & {TILED_W{read_row_q[index]}};
      end
    end

    assign rdata = rdata_tiled[WIDTH-1:0];
  end

endmodule
