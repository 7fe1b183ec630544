// Register-file macro model for the proofs

module zf_ram_rf_macro #(
    parameter zf_ram_pkg::zf_ram_macro_e MACRO = zf_ram_pkg::FAKEREGFILE_128X64,
    localparam int unsigned DEPTH = zf_ram_pkg::macro_depth(MACRO),
    localparam int unsigned WIDTH = zf_ram_pkg::macro_width(MACRO),
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Hold the words in one array, because the macro models carry simulation
  // checks that the proof front end does not read
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) rd_data <= mem[rd_addr];
  end

endmodule
