// Replacement link or state RAM, four banks by tag ID

module zf_repl_ram_group
  import zf_pkg::*;
  import zf_repl_pkg::*;
#(
    parameter  int unsigned READS  = 1,
    parameter  int unsigned DATA_W = TAG_ID_W,
    // Writes that can still arrive once the room flag has fallen, beyond the
    // gated writes of two cycles
    parameter  int unsigned SPARE  = 0,
    localparam int unsigned WRITES = CHANGES,
    localparam int unsigned DEPTH  = 8 + SPARE,
    localparam int unsigned FILL_W = $clog2(DEPTH + 1),
    localparam int unsigned CHK_W  = secded_chk_w(DATA_W),
    localparam int unsigned CODE_W = DATA_W + CHK_W,
    localparam int unsigned ROWS   = NUM_TAG_IDS / TAG_BANKS,
    localparam int unsigned ROW_W  = $clog2(ROWS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    // Writes, in program order by port
    input  logic       [WRITES-1:0]             wr_valid,
    input  zf_tag_id_t [WRITES-1:0]             wr_id,
    input  logic       [WRITES-1:0][DATA_W-1:0] wr_data,
    output logic                                wr_space,
    output logic                                wr_empty,
    // Reads, lower port first on a bank conflict
    input  logic       [ READS-1:0]             rd_valid,
    input  zf_tag_id_t [ READS-1:0]             rd_id,
    output logic       [ READS-1:0]             rd_grant,
    // Read results, two cycles after the grant
    output logic       [ READS-1:0]             rsp_valid,
    output logic       [ READS-1:0][DATA_W-1:0] rsp_data,
    output logic       [ READS-1:0]             rsp_single,
    output logic       [ READS-1:0]             rsp_double
);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [TAG_BANK_W-1:0] bank_t;

  // Write stage and per-bank write queues
  logic       [   WRITES-1:0]                         stage_valid_q;
  zf_tag_id_t [   WRITES-1:0]                         stage_id_q;
  logic       [   WRITES-1:0][DATA_W-1:0]             stage_data_q;
  row_t       [TAG_BANKS-1:0][ DEPTH-1:0]             queue_row_q;
  logic       [TAG_BANKS-1:0][ DEPTH-1:0][DATA_W-1:0] queue_data_q;
  logic       [TAG_BANKS-1:0][FILL_W-1:0]             fill_q;
  logic                                               space_q;

  // Bank ports
  logic       [TAG_BANKS-1:0]                         bank_en;
  logic       [TAG_BANKS-1:0]                         bank_we;
  row_t       [TAG_BANKS-1:0]                         bank_addr;
  logic       [TAG_BANKS-1:0][DATA_W-1:0]             bank_data;
  logic       [TAG_BANKS-1:0][CODE_W-1:0]             bank_code;
  logic       [TAG_BANKS-1:0][CODE_W-1:0]             bank_rdata;
  logic       [TAG_BANKS-1:0]                         bank_read;
  logic       [TAG_BANKS-1:0]                         drain;
  logic                                               data_enable;
  logic                                               data_clk;
  logic                                               stage_clk;

  logic       [    READS-1:0]                         rd_blocked;
  logic       [    READS-1:0]                         yield_q;
  logic       [    READS-1:0]                         rd_asking;
  logic       [TAG_BANKS-1:0][FILL_W-1:0]             staged_fill;
  logic       [TAG_BANKS-1:0]                         space_kept;
  logic       [TAG_BANKS-1:0]                         space_drained;
  logic       [    READS-1:0]                         read_q;
  bank_t      [    READS-1:0]                         read_bank_q;
  logic       [    READS-1:0][DATA_W-1:0]             decoded;
  logic       [    READS-1:0]                         single;
  logic       [    READS-1:0]                         double;

  // Hold a read back while an older write to its word waits. Every queued
  // row is compared and the bank picks the results, because the read IDs
  // come late from the lists.
  always_comb begin
    for (int unsigned port = 0; port < READS; port++) begin
      rd_blocked[port] = 1'b0;
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        for (int unsigned entry = 0; entry < DEPTH; entry++) begin
          if (rd_id[port][TAG_BANK_W-1:0] == bank_t'(bank) && FILL_W'(entry) < fill_q[bank] &&
              queue_row_q[bank][entry] == rd_id[port][TAG_ID_W-1:TAG_BANK_W]) begin
            rd_blocked[port] = 1'b1;
          end
        end
      end
      for (int unsigned write = 0; write < WRITES; write++) begin
        if (stage_valid_q[write] && stage_id_q[write] == rd_id[port]) rd_blocked[port] = 1'b1;
      end
    end
  end

  // Grant a read unless a lower port asks for its bank, and drain the oldest
  // queued write of every bank that no port asks for. A read keeps its bank
  // from the drain whether it is blocked or not, because the block compare
  // is too late for the queue shift. A read that was blocked in the cycle
  // before yields its bank instead, so the writes ahead of it drain.
  always_comb begin
    for (int unsigned port = 0; port < READS; port++) begin
      rd_asking[port] = rd_valid[port] && !rd_blocked[port] && !yield_q[port];
    end
    bank_read = '0;
    bank_addr = '0;
    for (int unsigned port = 0; port < READS; port++) begin
      rd_grant[port] = rd_asking[port];
      for (int unsigned lower = 0; lower < port; lower++) begin
        if (rd_asking[lower] && rd_id[lower][TAG_BANK_W-1:0] == rd_id[port][TAG_BANK_W-1:0]) begin
          rd_grant[port] = 1'b0;
        end
      end
      if (rd_valid[port] && !yield_q[port]) bank_read[rd_id[port][TAG_BANK_W-1:0]] = 1'b1;
      if (rd_grant[port])
        bank_addr[rd_id[port][TAG_BANK_W-1:0]] = rd_id[port][TAG_ID_W-1:TAG_BANK_W];
    end
    for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
      drain[bank] = !bank_read[bank] && fill_q[bank] != '0;
      bank_en[bank] = bank_read[bank] || drain[bank];
      bank_we[bank] = drain[bank];
      bank_data[bank] = queue_data_q[bank][0];
      if (drain[bank]) bank_addr[bank] = queue_row_q[bank][0];
    end
  end

  // Count the staged writes of each bank ahead of the late drains
  always_comb begin
    for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
      staged_fill[bank] = fill_q[bank];
      for (int unsigned write = 0; write < WRITES; write++) begin
        if (stage_valid_q[write] && stage_id_q[write][TAG_BANK_W-1:0] == bank_t'(bank)) begin
          staged_fill[bank] = staged_fill[bank] + 1'b1;
        end
      end
      space_kept[bank] = staged_fill[bank] <= FILL_W'(DEPTH - SPARE - 2 * WRITES);
      space_drained[bank] = staged_fill[bank] <= FILL_W'(DEPTH - SPARE - 2 * WRITES + 1);
    end
  end

  // Count the queued writes
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid_q <= '0;
      fill_q <= '0;
      space_q <= 1'b1;
      yield_q <= '0;
    end else begin
      stage_valid_q <= wr_valid;
      yield_q <= rd_valid & rd_blocked;
      space_q <= 1'b1;
      for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
        fill_q[bank] <= staged_fill[bank] - FILL_W'(drain[bank]);
        if (!(drain[bank] ? space_drained[bank] : space_kept[bank])) space_q <= 1'b0;
      end
    end
  end

  // Clock the queues only while they take or drain writes. The stage has a
  // gate of its own, so the late write requests reach only the stage.
  assign data_enable = stage_valid_q != '0 || drain != '0;

  zf_clock_gate u_data_gate (
      .clk_i        (clk),
      .enable_i     (data_enable),
      .test_enable_i(1'b0),
      .clk_o        (data_clk)
  );

  // Move the stage into the queues behind the drained entries
  always_ff @(posedge data_clk) begin
    logic [TAG_BANKS-1:0][FILL_W-1:0] fill;
    fill = fill_q;
    for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
      if (drain[bank]) begin
        for (int unsigned entry = 0; entry + 1 < DEPTH; entry++) begin
          queue_row_q[bank][entry]  <= queue_row_q[bank][entry+1];
          queue_data_q[bank][entry] <= queue_data_q[bank][entry+1];
        end
        fill[bank] = fill[bank] - 1'b1;
      end
    end
    for (int unsigned write = 0; write < WRITES; write++) begin
      if (stage_valid_q[write]) begin
        queue_row_q[stage_id_q[write][TAG_BANK_W-1:0]][fill[stage_id_q[write][TAG_BANK_W-1:0]]] <=
            stage_id_q[write][TAG_ID_W-1:TAG_BANK_W];
        queue_data_q[stage_id_q[write][TAG_BANK_W-1:0]][fill[stage_id_q[write][TAG_BANK_W-1:0]]] <=
            stage_data_q[write];
        fill[stage_id_q[write][TAG_BANK_W-1:0]] = fill[stage_id_q[write][TAG_BANK_W-1:0]] + 1'b1;
      end
    end
  end

  zf_clock_gate u_stage_gate (
      .clk_i        (clk),
      .enable_i     (wr_valid != '0),
      .test_enable_i(1'b0),
      .clk_o        (stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    stage_id_q   <= wr_id;
    stage_data_q <= wr_data;
  end

  // Leave room for the stage, one more cycle of writes and the spare writes.
  // The room is judged on the next fill and registered, because it gates
  // every list change of the engine.
  assign wr_space = space_q;

  always_comb begin
    wr_empty = stage_valid_q == '0;
    for (int unsigned bank = 0; bank < TAG_BANKS; bank++) begin
      if (fill_q[bank] != '0) wr_empty = 1'b0;
    end
  end

  // Place the banks
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    zf_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i(bank_data[bank]),
        .code_o(bank_code[bank])
    );

    zf_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_code[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // Track the reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_q <= '0;
    end else begin
      read_q <= rd_grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < READS; port++) begin
      read_bank_q[port] <= rd_id[port][TAG_BANK_W-1:0];
    end
  end

  // Decode the returned words
  for (genvar port = 0; port < READS; port++) begin : g_dec
    zf_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code_i        (bank_rdata[read_bank_q[port]]),
        .data_o        (decoded[port]),
        .single_error_o(single[port]),
        .double_error_o(double[port])
    );
  end

  // Register the results
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rsp_valid <= '0;
    end else begin
      rsp_valid <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < READS; port++) begin
      if (read_q[port]) begin
        rsp_data[port]   <= decoded[port];
        rsp_single[port] <= single[port];
        rsp_double[port] <= double[port];
      end
    end
  end

endmodule
