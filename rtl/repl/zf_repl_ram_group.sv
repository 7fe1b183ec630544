// Replacement link or state RAM, four banks by tag ID

module zf_repl_ram_group
  import zf_pkg::*;
#(
    parameter  int unsigned SLOTS  = 2,
    parameter  int unsigned DATA_W = TAG_ID_W,
    localparam int unsigned CHK_W  = secded_chk_w(DATA_W),
    localparam int unsigned CODE_W = DATA_W + CHK_W,
    localparam int unsigned ROWS   = NUM_TAG_IDS / TAG_BANKS,
    localparam int unsigned ROW_W  = $clog2(ROWS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Access slots, lower slot first on a bank conflict
    input  logic       [SLOTS-1:0]             req_valid,
    input  logic       [SLOTS-1:0]             req_write,
    input  zf_tag_id_t [SLOTS-1:0]             req_id,
    input  logic       [SLOTS-1:0][DATA_W-1:0] req_data,
    output logic       [SLOTS-1:0]             grant,
    // Read results, two cycles after the grant
    output logic       [SLOTS-1:0]             rsp_valid,
    output logic       [SLOTS-1:0][DATA_W-1:0] rsp_data,
    output logic       [SLOTS-1:0]             rsp_single,
    output logic       [SLOTS-1:0]             rsp_double
);

  logic [TAG_BANKS-1:0]                 bank_en;
  logic [TAG_BANKS-1:0]                 bank_we;
  logic [TAG_BANKS-1:0][     ROW_W-1:0] bank_addr;
  logic [TAG_BANKS-1:0][    CODE_W-1:0] bank_wdata;
  logic [TAG_BANKS-1:0][    CODE_W-1:0] bank_rdata;

  logic [    SLOTS-1:0][TAG_BANK_W-1:0] slot_bank;
  logic [    SLOTS-1:0][    CODE_W-1:0] slot_code;
  logic [    SLOTS-1:0]                 read_q;
  logic [    SLOTS-1:0][TAG_BANK_W-1:0] read_bank_q;
  logic [    SLOTS-1:0][    DATA_W-1:0] decoded;
  logic [    SLOTS-1:0]                 single;
  logic [    SLOTS-1:0]                 double;

  // Encode every slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_bank[slot] = req_id[slot][TAG_BANK_W-1:0];

    zf_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i(req_data[slot]),
        .code_o(slot_code[slot])
    );
  end

  // Grant a slot unless a lower valid slot wants the same bank
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      grant[slot] = req_valid[slot];
      for (int unsigned lower = 0; lower < slot; lower++) begin
        if (req_valid[lower] && slot_bank[lower] == slot_bank[slot]) grant[slot] = 1'b0;
      end
    end
  end

  // Steer the granted slots to their banks
  always_comb begin
    bank_en = '0;
    bank_we = '0;
    bank_addr = '0;
    bank_wdata = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (grant[slot]) begin
        bank_en[slot_bank[slot]] = 1'b1;
        bank_we[slot_bank[slot]] = req_write[slot];
        bank_addr[slot_bank[slot]] = req_id[slot][TAG_ID_W-1:TAG_BANK_W];
        bank_wdata[slot_bank[slot]] = slot_code[slot];
      end
    end
  end

  // Place the banks
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    zf_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // Track the reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= '0;
      read_bank_q <= '0;
    end else begin
      read_q <= grant & ~req_write;
      read_bank_q <= slot_bank;
    end
  end

  // Decode the returned words
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_dec
    zf_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code_i        (bank_rdata[read_bank_q[slot]]),
        .data_o        (decoded[slot]),
        .single_error_o(single[slot]),
        .double_error_o(double[slot])
    );
  end

  // Register the results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
    end else begin
      rsp_valid <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (read_q[slot]) begin
        rsp_data[slot]   <= decoded[slot];
        rsp_single[slot] <= single[slot];
        rsp_double[slot] <= double[slot];
      end
    end
  end

endmodule
