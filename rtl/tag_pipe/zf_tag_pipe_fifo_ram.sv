// Tag pipeline queue held in RAM banks

module zf_tag_pipe_fifo_ram #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned PUSHES = 1,
    parameter bit BYPASS = 1'b0,
    parameter logic [PUSHES-1:0] BYPASS_PORTS = '1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [PUSHES-1:0] push,
    input T     [PUSHES-1:0] push_data,
    input T                  first_push,
    input logic              empty,

    output logic pop_valid,
    input  logic pop_ready,
    output T     pop_data
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned BANKS = (PUSHES > 1) ? 2 ** $clog2(PUSHES) : 1;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned ROWS = DEPTH / BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OUT_SLOTS = 2;
  localparam int unsigned OUT_COUNT_W = 2;
  localparam int unsigned OUT_INDEX_W = 1;

  if (DEPTH % BANKS != 0 || ROWS < 2) begin : g_shape_check
    $error("zf_tag_pipe_fifo_ram needs a depth of at least two rows of %0d banks", BANKS);
  end

  // Head entries in flops, the rest in the banks
  T                         out_q           [OUT_SLOTS];
  logic [  OUT_COUNT_W-1:0] out_count_q;
  logic [      COUNT_W-1:0] ram_count_q;
  logic [        PTR_W-1:0] ram_head_q;
  logic [        PTR_W-1:0] ram_tail_q;
  logic                     read_q;
  logic [       BANK_W-1:0] read_bank_q;

  // Bank ports
  logic [        BANKS-1:0] bank_wr_en;
  logic [        ROW_W-1:0] bank_wr_row     [BANKS];
  T                         bank_wr_data    [BANKS];
  logic [        BANKS-1:0] bank_rd_en;
  logic [        ROW_W-1:0] bank_rd_row;
  logic [        WIDTH-1:0] bank_rd_data    [BANKS];

  logic [       PUSHES-1:0] steer_push;
  T     [       PUSHES-1:0] steer_data;
  logic                     pop_out;
  logic                     bypass_taken;
  logic                     read_issue;
  logic [  OUT_COUNT_W-1:0] direct_room;
  logic [  OUT_COUNT_W-1:0] direct_count;
  logic [      COUNT_W-1:0] stored_count;
  logic [  OUT_COUNT_W-1:0] kept;
  T                         out_next        [OUT_SLOTS];
  logic [    OUT_SLOTS-1:0] out_load;

  // The row bits of a slot do not pick the bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] slot_bank(logic [PTR_W-1:0] slot);
    return (BANKS > 1) ? BANK_W'(slot) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [ROW_W-1:0] slot_row(logic [PTR_W-1:0] slot);
    return (BANKS > 1) ? ROW_W'(slot >> BANK_W) : ROW_W'(slot);
  endfunction

  function automatic logic [PTR_W-1:0] slot_add(logic [PTR_W-1:0] slot, logic [COUNT_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(slot) + (PTR_W + 1)'(step);
    if (32'(sum) >= DEPTH) sum = sum - (PTR_W + 1)'(DEPTH);
    return PTR_W'(sum);
  endfunction

  // Register the pushes of a queue without bypass before they are steered, because they are
  // decided late in the write stage. Each entry still counts from its push on.
  if (BYPASS) begin : g_direct
    assign steer_push = push;
    assign steer_data = push_data;
  end else begin : g_staged
    logic [PUSHES-1:0] push_q;
    T     [PUSHES-1:0] push_data_q;

    always_ff @(posedge clk) begin
      if (!rst_n || flush) push_q <= '0;
      else push_q <= push;
    end

    always_ff @(posedge clk) begin
      for (int unsigned p = 0; p < PUSHES; p++) begin
        if (push[p]) push_data_q[p] <= push_data[p];
      end
    end

    assign steer_push = push_q;
    assign steer_data = push_data_q;
  end

  // Pop from the head flops, or hand over the first push to an empty queue
  assign pop_out = pop_ready && out_count_q != '0;
  if (BYPASS) begin : g_bypass
    logic bypass_push;
    assign bypass_push  = empty && (push & BYPASS_PORTS) != '0;
    assign pop_valid    = out_count_q != '0 || bypass_push;
    assign pop_data     = (out_count_q != '0) ? out_q[0] : first_push;
    assign bypass_taken = pop_ready && out_count_q == '0 && bypass_push;
  end else begin : g_plain
    assign pop_valid = out_count_q != '0;
    assign pop_data = out_q[0];
    assign bypass_taken = 1'b0;
    logic unused;
    assign unused = ^{first_push, empty};
  end

  // Read the next bank entry when the head flops have room for it on arrival
  assign kept = out_count_q - OUT_COUNT_W'(pop_out);
  assign read_issue = ram_count_q != '0 && 32'(kept) + 32'(read_q) <= OUT_SLOTS - 1;
  assign bank_rd_row = slot_row(ram_head_q);
  always_comb begin
    bank_rd_en = '0;
    bank_rd_en[slot_bank(ram_head_q)] = read_issue;
  end

  // Pushes fill the head flops while the banks are empty, the rest go to the banks in order
  assign direct_room = (ram_count_q == '0 && !read_q) ? OUT_COUNT_W'(OUT_SLOTS) - out_count_q : '0;

  always_comb begin
    logic skip;
    logic [PTR_W-1:0] slot;
    logic [OUT_COUNT_W-1:0] position;

    // Shift out the popped entry
    for (int unsigned i = 0; i < OUT_SLOTS; i++) begin
      out_next[i] = (pop_out && i + 1 < OUT_SLOTS) ? out_q[i+1] : out_q[i];
    end
    out_load = pop_out ? '1 : '0;
    position = kept;

    // Place the arriving bank entry
    if (read_q) begin
      out_next[OUT_INDEX_W'(position)] = T'(bank_rd_data[read_bank_q]);
      out_load[OUT_INDEX_W'(position)] = 1'b1;
      position = position + 1'b1;
    end

    // Steer the pushes
    skip = bypass_taken;
    slot = ram_tail_q;
    direct_count = '0;
    stored_count = '0;
    bank_wr_en = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_wr_row[b]  = '0;
      bank_wr_data[b] = steer_data[0];
    end
    for (int unsigned p = 0; p < PUSHES; p++) begin
      if (steer_push[p]) begin
        if (skip && BYPASS_PORTS[p]) begin
          skip = 1'b0;
        end else if (direct_count < direct_room) begin
          out_next[OUT_INDEX_W'(position)] = steer_data[p];
          out_load[OUT_INDEX_W'(position)] = 1'b1;
          position = position + 1'b1;
          direct_count = direct_count + 1'b1;
        end else begin
          slot = slot_add(ram_tail_q, stored_count);
          bank_wr_en[slot_bank(slot)] = 1'b1;
          bank_wr_row[slot_bank(slot)] = slot_row(slot);
          bank_wr_data[slot_bank(slot)] = steer_data[p];
          stored_count = stored_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_count_q <= '0;
      ram_count_q <= '0;
      ram_head_q  <= '0;
      ram_tail_q  <= '0;
      read_q      <= 1'b0;
    end else begin
      out_count_q <= kept + OUT_COUNT_W'(read_q) + direct_count;
      ram_count_q <= ram_count_q + stored_count - COUNT_W'(read_issue);
      ram_tail_q  <= slot_add(ram_tail_q, stored_count);
      if (read_issue) ram_head_q <= slot_add(ram_head_q, COUNT_W'(1));
      read_q <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) read_bank_q <= slot_bank(ram_head_q);
    for (int unsigned i = 0; i < OUT_SLOTS; i++) begin
      if (out_load[i]) out_q[i] <= out_next[i];
    end
  end

  // One bank per slot modulo the bank count, so consecutive pushes never share a write port
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    zf_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk    (clk),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_row[b]),
        .wr_data(bank_wr_data[b]),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_row),
        .rd_data(bank_rd_data[b])
    );
  end

endmodule
