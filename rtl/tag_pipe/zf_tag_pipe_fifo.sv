// Tag pipeline queue with several pushes per cycle

module zf_tag_pipe_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PUSHES = 1,
    parameter bit BYPASS = 1'b0,
    parameter logic [PUSHES-1:0] BYPASS_PORTS = '1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [PUSHES-1:0] push,
    input T     [PUSHES-1:0] push_data,

    output logic pop_valid,
    input  logic pop_ready,
    output T     pop_data,

    output logic [COUNT_W-1:0] space
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WIDTH = $bits(T);
  localparam bit USE_RAM = DEPTH * WIDTH > zf_ram_pkg::FLOP_MAX_BITS;

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] pushed;
  logic               pop;
  T                   first_push;

  assign pop = pop_valid && pop_ready;
  assign space = COUNT_W'(DEPTH) - count_q;

  // Pick the first push in port order for the bypass. The last bypass port is the default, since
  // the output is not valid unless some bypass port pushes, so that its own late push does not
  // steer the data.
  always_comb begin
    first_push = push_data[0];
    for (int p = 0; p < PUSHES; p++) begin
      if (BYPASS_PORTS[p]) first_push = push_data[p];
    end
    for (int p = PUSHES - 1; p >= 0; p--) begin
      if (push[p] && BYPASS_PORTS[p]) first_push = push_data[p];
    end
  end

  always_comb begin
    pushed = '0;
    for (int unsigned p = 0; p < PUSHES; p++) pushed += COUNT_W'(push[p]);
  end

  // Pick the new count by the number of pushes, which come late in the cycle, from sums that
  // start from flops
  always_comb begin
    logic [COUNT_W-1:0] base;
    base = count_q - COUNT_W'(pop);
    count_d = base;
    for (int unsigned k = 1; k <= PUSHES; k++) begin
      if (pushed == COUNT_W'(k)) count_d = base + COUNT_W'(k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) count_q <= '0;
    else count_q <= count_d;
  end

  if (!USE_RAM) begin : g_flops
    T                 mem           [DEPTH];
    T                 head_data_q;
    T                 arrival;
    logic             arrival_found;
    logic             head_load;
    logic [PTR_W-1:0] head_next_q;
    logic [PTR_W-1:0] tail_q;

    // Keep the head entry in its own register, loaded one cycle ahead from the entry behind it or
    // from the first push written, so that the head leaves the queue from a flop and not through
    // the read mux of the whole array.
    always_comb begin
      logic skip;
      skip = count_q == '0 && pop;
      arrival = push_data[0];
      arrival_found = 1'b0;
      for (int unsigned p = 0; p < PUSHES; p++) begin
        if (push[p] && !arrival_found) begin
          if (skip) begin
            skip = 1'b0;
          end else begin
            arrival = push_data[p];
            arrival_found = 1'b1;
          end
        end
      end
    end

    assign head_load = (count_q > COUNT_W'(pop)) ? pop : arrival_found;

    always_ff @(posedge clk) begin
      if (head_load) head_data_q <= (count_q > COUNT_W'(pop)) ? mem[head_next_q] : arrival;
    end

    // An empty queue with bypass hands over the first push in its own cycle. It is still written
    // and counted, so the pop below moves the head past it as usual. Ports left out of the bypass
    // must come after the others, so that a bypassed push is always the one written first.
    if (BYPASS) begin : g_bypass
      assign pop_valid = count_q != '0 || (push & BYPASS_PORTS) != '0;
      assign pop_data  = (count_q != '0) ? head_data_q : first_push;
    end else begin : g_plain
      assign pop_valid = count_q != '0;
      assign pop_data  = head_data_q;
      logic unused;
      assign unused = ^first_push;
    end

    // Write the pushes in port order
    always_ff @(posedge clk) begin
      logic [PTR_W-1:0] slot;
      slot = tail_q;
      for (int unsigned p = 0; p < PUSHES; p++) begin
        if (push[p]) begin
          mem[slot] <= push_data[p];
          slot = PTR_W'((32'(slot) + 1) % DEPTH);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        head_next_q <= PTR_W'(1 % DEPTH);
        tail_q      <= '0;
      end else begin
        tail_q <= PTR_W'((32'(tail_q) + 32'(pushed)) % DEPTH);
        if (pop) head_next_q <= PTR_W'((32'(head_next_q) + 1) % DEPTH);
      end
    end

  end else begin : g_ram
    zf_tag_pipe_fifo_ram #(
        .T           (T),
        .DEPTH       (DEPTH),
        .PUSHES      (PUSHES),
        .BYPASS      (BYPASS),
        .BYPASS_PORTS(BYPASS_PORTS)
    ) u_ram_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .push      (push),
        .push_data (push_data),
        .first_push(first_push),
        .empty     (count_q == '0),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data)
    );
  end

endmodule
