// RAM with one read and one write port

module zf_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam bit USE_MACROS = DEPTH * WIDTH > zf_ram_pkg::FLOP_MAX_BITS;
  localparam zf_ram_pkg::zf_ram_macro_e MACRO = zf_ram_pkg::pick_macro(DEPTH, WIDTH, 1'b1);
  localparam int unsigned MACRO_DEPTH = zf_ram_pkg::macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = zf_ram_pkg::macro_width(MACRO);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = USE_MACROS ? zf_ram_pkg::tile_rows(MACRO, DEPTH) : 1;
  localparam int unsigned COLS = zf_ram_pkg::tile_cols(MACRO, WIDTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILED_W = COLS * MACRO_WIDTH;

  if (DEPTH < 1 || WIDTH < 1) begin : g_shape_check
    $error("zf_ram_1r1w needs DEPTH and WIDTH of at least 1");
  end

  // Row enables of the tiles, also seen by the checker
  logic [ROWS-1:0] row_wr_en;
  logic [ROWS-1:0] row_rd_en;

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    assign row_wr_en = wr_en;
    assign row_rd_en = rd_en;

    // Read before write, so a collision returns the old data
    always_ff @(posedge clk) begin
      if (row_wr_en[0]) mem[wr_addr] <= wr_data;
      if (row_rd_en[0]) rd_data <= mem[rd_addr];
    end

  end else begin : g_macros
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [     TILED_W-1:0] wr_data_tiled;
    logic [        ROWS-1:0] read_row_q;
    logic [     TILED_W-1:0] rd_data_tiled;
    // Macro read bits above WIDTH are left open
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     TILED_W-1:0] row_rd_data   [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the addresses into row of tiles and macro address
    if (ROWS > 1) begin : g_rows
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Enable only the addressed rows
    for (genvar index = 0; index < ROWS; index++) begin : g_row_en
      assign row_wr_en[index] = wr_en && (wr_row == ROW_W'(index));
      assign row_rd_en[index] = rd_en && (rd_row == ROW_W'(index));
    end

    // Tie the write bits above WIDTH low
    assign wr_data_tiled = TILED_W'(wr_data);

    // Place the tiles
    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      for (genvar col_index = 0; col_index < COLS; col_index++) begin : g_col
        zf_ram_rf_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk    (clk),
            .wr_en  (row_wr_en[row_index]),
            .wr_addr(macro_wr_addr),
            .wr_data(wr_data_tiled[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_en  (row_rd_en[row_index]),
            .rd_addr(macro_rd_addr),
            .rd_data(row_rd_data[row_index][col_index*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Remember which row the last read came from
    always_ff @(posedge clk) begin
      if (rd_en) read_row_q <= row_rd_en;
    end

    // Select the read row, one-hot
    always_comb begin
      rd_data_tiled = '0;
      for (int unsigned index = 0; index < ROWS; index++) begin
        rd_data_tiled |= row_rd_data[index] & {TILED_W{read_row_q[index]}};
      end
    end

    assign rd_data = rd_data_tiled[WIDTH-1:0];
  end

endmodule
