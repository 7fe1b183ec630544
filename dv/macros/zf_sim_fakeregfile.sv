// Behavioural register-file macro

module zf_sim_fakeregfile #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Flag an access with unknown controls, which would corrupt a real macro
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}))
  else $error("%m: waddr_in or wmask_in unknown on a write");

  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("%m: raddr_in unknown on a read");

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read the word as it was before a write in the same cycle
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
