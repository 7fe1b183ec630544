// Places of one row in a free stack

module zf_alloc_stack_places
  import zf_pkg::*;
#(
    parameter  int unsigned ROWS        = 16,
    parameter  int unsigned CACHE_DEPTH = 4,
    localparam int unsigned SLOTS       = CACHE_DEPTH + 2,
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned LEVEL_W     = $clog2(ROWS + 1),
    localparam int unsigned CACHE_W     = $clog2(SLOTS + 2),
    localparam int unsigned CODE_W      = ROW_W + secded_chk_w(ROW_W),
    localparam int unsigned PLACES      = SLOTS + ROWS + 4
) (
    input logic [  ROW_W-1:0] cache      [SLOTS],
    input logic [CACHE_W-1:0] count,
    input logic [LEVEL_W-1:0] depth,
    input logic [LEVEL_W-1:0] fresh,
    input logic               refill,
    input logic [ CODE_W-1:0] refill_code,
    input logic               fetch,
    input logic [ CODE_W-1:0] fetch_code,
    input logic               spill,
    input logic [  ROW_W-1:0] spill_row,
    input logic [ CODE_W-1:0] mem        [ ROWS],
    input logic [  ROW_W-1:0] watch,

    output logic [PLACES-1:0] places
);

  // Mark cache entries below the count, stack rows below the depth, the row
  // on the RAM output and the row in the read-back register, the row waiting
  // for its spill write, and the rows the fill counter has not handed out yet.
  // The code is systematic, so a row's data bits are its low bits.
  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      places[i] = 32'(i) < 32'(count) && cache[i] == watch;
    end
    for (int unsigned r = 0; r < ROWS; r++) begin
      places[SLOTS+r] = 32'(r) < 32'(depth) && mem[r][ROW_W-1:0] == watch;
    end
    places[SLOTS+ROWS]   = refill && refill_code[ROW_W-1:0] == watch;
    places[SLOTS+ROWS+1] = LEVEL_W'(watch) >= fresh;
    places[SLOTS+ROWS+2] = spill && spill_row == watch;
    places[SLOTS+ROWS+3] = fetch && fetch_code[ROW_W-1:0] == watch;
  end

endmodule
