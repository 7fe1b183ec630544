// Data-array segment bank

module zf_data_array_bank
  import zf_pkg::*;
#(
    parameter  int unsigned ROWS       = BANK_ROWS,
    localparam int unsigned ROW_W      = $clog2(ROWS),
    localparam int unsigned CODE_W     = ECC_WORD_W + DATA_CHK_W,
    localparam int unsigned CODE_ROW_W = ECC_WORDS_PER_SEG * CODE_W,
    localparam int unsigned PORT_W     = $clog2(DATA_PORTS)
) (
    input logic clk,
    input logic rst_n,

    // Requests of the ports that address this bank
    input  logic          [DATA_PORTS-1:0]            request,
    input  logic          [DATA_PORTS-1:0]            request_write,
    input  logic          [DATA_PORTS-1:0]            request_merge,
    input  logic          [DATA_PORTS-1:0][ROW_W-1:0] request_row,
    input  zf_seg_data_t  [DATA_PORTS-1:0]            request_data,
    input  zf_ecc_flags_t [DATA_PORTS-1:0]            request_poison,
    output logic          [DATA_PORTS-1:0]            grant,

    // Merged rows of masked writes
    input logic          [DATA_PORTS-1:0] merge_valid,
    input zf_seg_data_t  [DATA_PORTS-1:0] merge_data,
    input zf_ecc_flags_t [DATA_PORTS-1:0] merge_poison,

    output logic                  locked,
    output logic                  access,
    output logic                  write_back,
    output logic [CODE_ROW_W-1:0] rdata
);

  localparam logic [CODE_W-1:0] POISON_MASK = CODE_W'(2'b11) << ECC_WORD_W;

  logic                                           access_clk;
  logic                                           locked_q;
  logic          [    PORT_W-1:0]                 lock_port_q;
  logic          [    PORT_W-1:0]                 priority_q;
  logic                                           access_q;
  logic                                           write_q;
  logic          [     ROW_W-1:0]                 row_q;
  zf_seg_data_t                                   wdata_q;
  zf_ecc_flags_t                                  poison_q;
  logic          [CODE_ROW_W-1:0]                 wcode;

  logic          [DATA_PORTS-1:0]                 eligible;
  logic                                           granted;
  logic          [    PORT_W-1:0]                 grant_port;
  logic                                           grant_write;
  logic                                           grant_merge;
  logic          [     ROW_W-1:0]                 grant_row;
  zf_seg_data_t                                   grant_data;
  zf_ecc_flags_t                                  grant_poison;
  logic          [DATA_PORTS-1:0][DATA_PORTS-1:0] ahead;

  // Hold off every port while a masked write waits for its write-back
  assign eligible = request & {DATA_PORTS{!locked_q}};

  // Rank the ports from the rotating priority
  always_comb begin
    for (int unsigned port = 0; port < DATA_PORTS; port++) begin
      for (int unsigned other = 0; other < DATA_PORTS; other++) begin
        ahead[port][other] = PORT_W'(other - priority_q) < PORT_W'(port - priority_q);
      end
    end
  end

  // Grant the eligible port with no eligible port ahead of it. The ranks come
  // from the priority register alone, so a request reaches its grant through
  // two gate levels and not through a priority chain.
  always_comb begin
    for (int unsigned port = 0; port < DATA_PORTS; port++) begin
      grant[port] = eligible[port] && (eligible & ahead[port]) == '0;
    end
  end

  assign granted = |grant;

  // Select the granted command
  always_comb begin
    grant_port = '0;
    grant_write = 1'b0;
    grant_merge = 1'b0;
    grant_row = '0;
    grant_data = '0;
    grant_poison = '0;
    for (int unsigned port = 0; port < DATA_PORTS; port++) begin
      grant_port |= PORT_W'(port) & {PORT_W{grant[port]}};
      grant_write |= grant[port] & request_write[port];
      grant_merge |= grant[port] & request_merge[port];
      grant_row |= request_row[port] & {ROW_W{grant[port]}};
      grant_data |= request_data[port] & {SEG_W{grant[port]}};
      grant_poison |= request_poison[port] & {ECC_WORDS_PER_SEG{grant[port]}};
    end
  end

  // Take the merged row back from the lock owner
  assign write_back = locked_q && merge_valid[lock_port_q];

  // Update the lock and the priority
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q   <= 1'b0;
      priority_q <= '0;
      access_q   <= 1'b0;
    end else begin
      access_q <= granted || write_back;
      if (granted) priority_q <= grant_port + PORT_W'(1);
      if (granted && grant_merge) locked_q <= 1'b1;
      else if (write_back) locked_q <= 1'b0;
    end
  end

  // Gate the access and write data registers, which load only for a grant or
  // a write-back. The gate opens for any request to the bank, so that its
  // enable does not wait for the arbitration.
  zf_clock_gate u_access_gate (
      .clk_i        (clk),
      .enable_i     (request != '0 || write_back),
      .test_enable_i(1'b0),
      .clk_o        (access_clk)
  );

  // Load the access register only for an access
  always_ff @(posedge access_clk) begin
    if (granted) begin
      row_q   <= grant_row;
      write_q <= grant_write && !grant_merge;
    end else if (write_back) begin
      write_q <= 1'b1;
    end
    if (granted && grant_merge) lock_port_q <= grant_port;
  end

  // Load write data only for a full write or a write-back. The write-back reuses the row
  // held since its read, because no grant can replace it while the bank is locked.
  always_ff @(posedge access_clk) begin
    if (granted && grant_write && !grant_merge) begin
      wdata_q  <= grant_data;
      poison_q <= grant_poison;
    end else if (write_back) begin
      wdata_q  <= merge_data[lock_port_q];
      poison_q <= merge_poison[lock_port_q];
    end
  end

  // Encode the write data. Check bits 0 and 1 inverted keep a poisoned word
  // uncorrectable.
  for (genvar word = 0; word < ECC_WORDS_PER_SEG; word++) begin : g_code
    logic [CODE_W-1:0] code;

    zf_secded_enc #(
        .DATA_W(ECC_WORD_W)
    ) u_enc (
        .data_i(wdata_q[word*ECC_WORD_W+:ECC_WORD_W]),
        .code_o(code)
    );

    assign wcode[word*CODE_W+:CODE_W] = code ^ (POISON_MASK & {CODE_W{poison_q[word]}});
  end

  assign locked = locked_q;
  assign access = access_q;

  zf_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(CODE_ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (access_q),
      .we   (write_q),
      .addr (row_q),
      .wdata(wcode),
      .rdata(rdata)
  );

endmodule
