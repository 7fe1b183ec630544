// Free stack facts for induction

module zf_alloc_stack_facts
  import zf_pkg::*;
#(
    parameter  int unsigned ROWS        = 16,
    parameter  int unsigned CACHE_DEPTH = 4,
    localparam int unsigned SLOTS       = CACHE_DEPTH + 2,
    localparam int unsigned ROW_W       = $clog2(ROWS),
    localparam int unsigned LEVEL_W     = $clog2(ROWS + 1),
    localparam int unsigned CACHE_W     = $clog2(SLOTS + 2),
    localparam int unsigned CODE_W      = ROW_W + secded_chk_w(ROW_W)
) (
    input logic               rst_n,
    input logic [CACHE_W-1:0] count,
    input logic [LEVEL_W-1:0] depth,
    input logic [LEVEL_W-1:0] fresh,
    input logic [LEVEL_W-1:0] free,
    input logic               refill,
    input logic               fetch,
    input logic               spill,
    input logic [ CODE_W-1:0] rdata,
    input logic [ CODE_W-1:0] fetch_code,
    input logic [ CODE_W-1:0] mem       [ROWS]
);

  // Encode every stacked row and the rows being read back again
  logic [CODE_W-1:0] mem_code         [ROWS];
  logic [CODE_W-1:0] rdata_code;
  logic [CODE_W-1:0] fetch_code_clean;
  logic              codes_clean;

  for (genvar r = 0; r < ROWS; r++) begin : g_row_code
    zf_secded_enc #(
        .DATA_W(ROW_W)
    ) u_enc (
        .data_i(mem[r][ROW_W-1:0]),
        .code_o(mem_code[r])
    );
  end

  zf_secded_enc #(
      .DATA_W(ROW_W)
  ) u_enc_rdata (
      .data_i(rdata[ROW_W-1:0]),
      .code_o(rdata_code)
  );

  zf_secded_enc #(
      .DATA_W(ROW_W)
  ) u_enc_fetch (
      .data_i(fetch_code[ROW_W-1:0]),
      .code_o(fetch_code_clean)
  );

  always_comb begin
    codes_clean = (!refill || rdata == rdata_code) && (!fetch || fetch_code == fetch_code_clean);
    for (int unsigned r = 0; r < ROWS; r++) begin
      if (32'(r) < 32'(depth) && mem[r] != mem_code[r]) codes_clean = 1'b0;
    end
  end

  // Bounds, the free count, the read-back register, the spill register and
  // clean code words
  always_comb begin
    if (rst_n) begin
      cache_bound : assert (32'(count) + 32'(refill) + 32'(fetch) <= SLOTS);
      stack_bound :
      assert (32'(depth) + 32'(refill) + 32'(fetch) + 32'(spill) <= ROWS && 32'(fresh) <= ROWS);
      free_counted :
      assert (32'(free) == 32'(count) + 32'(depth) + 32'(refill) + 32'(fetch) + 32'(spill)
          + ROWS - 32'(fresh));
      spill_alone : assert (!(spill && refill));
      spill_full : assert (!spill || 32'(count) >= CACHE_DEPTH);
      read_back : assert (!refill || rdata == mem[depth[ROW_W-1:0]]);
      fetched : assert (!fetch || fetch_code == mem[ROW_W'(depth+LEVEL_W'(refill))]);
      codes_kept : assert (codes_clean);
    end
  end

endmodule
