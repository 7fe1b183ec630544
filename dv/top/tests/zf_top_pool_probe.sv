// Pool movement probe

module zf_top_pool_probe (
    input logic        clk,
    input logic        valid,
    input logic [ 2:0] kind,
    input logic [15:0] tag_id,
    input logic [ 2:0] pool_from,
    input logic [ 2:0] pool_to
);

  import "DPI-C" function void zf_top_pool_move(
    input int unsigned kind,
    input int unsigned tag_id,
    input int unsigned pool_from,
    input int unsigned pool_to
  );

  // Report each movement in its cycle
  always @(posedge clk) begin
    if (valid) begin
      zf_top_pool_move({29'd0, kind}, {16'd0, tag_id}, {29'd0, pool_from}, {29'd0, pool_to});
    end
  end

endmodule
