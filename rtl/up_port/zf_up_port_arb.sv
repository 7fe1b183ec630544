// Round-robin pick over the request table

module zf_up_port_arb #(
    parameter  int unsigned N = 64,
    localparam int unsigned W = $clog2(N),
    localparam int unsigned LEAVES = 2 ** W
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic         grant_valid,
    output logic [W-1:0] grant
);

  logic [W-1:0] pointer_q;
  logic [N-1:0] above;
  logic [N-1:0] masked;
  logic [W-1:0] masked_first;
  logic [W-1:0] any_first;

  // Lowest set bit, as a balanced tree; 0 when no bit is set
  function automatic logic [W-1:0] first_set(logic [N-1:0] bits);
    logic [LEAVES-1:0] found;
    logic [LEAVES-1:0][W-1:0] index;
    found = LEAVES'(bits);
    index = '0;
    for (int level = 0; level < W; level++) begin
      for (int node = 0; node < (LEAVES >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | W'(1 << level));
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return found[0] ? index[0] : '0;
  endfunction

  // Requests at or after the pointer go first
  always_comb begin
    for (int unsigned i = 0; i < N; i++) above[i] = W'(i) >= pointer_q;
  end

  assign masked = request & above;
  assign masked_first = first_set(masked);
  assign any_first = first_set(request);
  assign grant_valid = |request;
  assign grant = (|masked) ? masked_first : any_first;

  // Move past the granted request
  always_ff @(posedge clk) begin
    if (!rst_n) pointer_q <= '0;
    else if (advance && grant_valid) pointer_q <= grant + 1'b1;
  end

endmodule
