// Interrupt causes and line

module zf_ctrl_irq
  import zf_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic [IRQ_BITS-1:0] cause,
    input  logic [IRQ_BITS-1:0] clear,
    input  logic [IRQ_BITS-1:0] enable,
    output logic [IRQ_BITS-1:0] status,
    output logic                irq
);

  logic [IRQ_BITS-1:0] status_q;
  logic                irq_q;

  // Clear on write 1; a cause in the same cycle keeps its bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= (status_q & ~clear) | cause;
      irq_q <= |(status_q & enable);
    end
  end

  assign status = status_q;
  assign irq = irq_q;

endmodule
