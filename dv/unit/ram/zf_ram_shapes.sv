// Every RAM shape of the slice, for lint at each size

module zf_ram_shapes (
    input  logic clk,
    input  logic stimulus_i,
    output logic parity_o
);

  import zf_pkg::NUM_SETS;
  import zf_pkg::NUM_NODES;
  import zf_pkg::NUM_TAG_IDS;
  import zf_pkg::BANK_ROWS;
  import zf_pkg::BANK_ROW_W;
  import zf_pkg::SEG_PTR_W;
  import zf_pkg::LINK_ROW_W;
  import zf_pkg::WAYS;
  import zf_pkg::TAG_ENTRY_W;
  import zf_pkg::secded_chk_w;

  // Stored widths with their codes
  localparam int unsigned ENTRY_CODE_W = TAG_ENTRY_W + secded_chk_w(TAG_ENTRY_W);
  localparam int unsigned SET_REST_W = $bits(zf_pkg::zf_set_row_t) - WAYS * TAG_ENTRY_W;
  localparam int unsigned SET_CODE_W = WAYS * ENTRY_CODE_W + SET_REST_W + secded_chk_w(SET_REST_W);
  localparam int unsigned LINK_REST_W = $bits(zf_pkg::zf_link_node_t) - 2 * TAG_ENTRY_W;
  localparam int unsigned LINK_CODE_W = 2 * ENTRY_CODE_W + LINK_REST_W + secded_chk_w(LINK_REST_W);
  localparam int unsigned PTR_CODE_W = SEG_PTR_W + secded_chk_w(SEG_PTR_W);
  localparam int unsigned FREE_CODE_W = BANK_ROW_W + secded_chk_w(BANK_ROW_W);
  localparam int unsigned NODE_CODE_W = LINK_ROW_W + secded_chk_w(LINK_ROW_W);

  // Single-port shapes
  localparam int unsigned SP_SHAPES = 9;
  localparam int unsigned SP_DEPTH[SP_SHAPES] = '{
      BANK_ROWS,
      NUM_SETS / 4,
      NUM_NODES / 4,
      NUM_TAG_IDS,
      NUM_TAG_IDS / 4,
      BANK_ROWS,
      NUM_NODES / 4,
      128,
      32
  };
  localparam int unsigned SP_WIDTH[SP_SHAPES] = '{
      288,
      SET_CODE_W,
      LINK_CODE_W,
      4 * PTR_CODE_W,
      21,
      FREE_CODE_W,
      NODE_CODE_W,
      288,
      64
  };

  // Two-port shapes
  localparam int unsigned TP_SHAPES = 4;
  localparam int unsigned TP_DEPTH[TP_SHAPES] = '{128, 128, 128, 32};
  localparam int unsigned TP_WIDTH[TP_SHAPES] = '{256, 288, 256, 256};

  // Codes
  localparam int unsigned CODES = 4;
  localparam int unsigned CODE_DATA_W[CODES] = '{64, TAG_ENTRY_W, SEG_PTR_W, BANK_ROW_W};

  localparam int unsigned STATE_W = 1024;

  logic [STATE_W-1:0] state;
  logic [SP_SHAPES-1:0] sp_parity;
  logic [TP_SHAPES-1:0] tp_parity;
  logic [CODES-1:0] code_parity;

  // Shift stimulus through a wide register
  always_ff @(posedge clk) begin
    state <= {state[STATE_W-2:0], state[STATE_W-1] ^ stimulus_i};
  end

  for (genvar index = 0; index < SP_SHAPES; index++) begin : g_sp
    localparam int unsigned DEPTH = SP_DEPTH[index];
    localparam int unsigned WIDTH = SP_WIDTH[index];
    localparam int unsigned SHAPE_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    logic [WIDTH-1:0] rdata;

    zf_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (state[index]),
        .we   (state[index+16]),
        .addr (state[32+:SHAPE_ADDR_W]),
        .wdata(state[64+:WIDTH]),
        .rdata(rdata)
    );

    assign sp_parity[index] = ^rdata;
  end

  for (genvar index = 0; index < TP_SHAPES; index++) begin : g_tp
    localparam int unsigned DEPTH = TP_DEPTH[index];
    localparam int unsigned WIDTH = TP_WIDTH[index];
    localparam int unsigned SHAPE_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    logic [WIDTH-1:0] rd_data;

    zf_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (state[index]),
        .wr_addr(state[32+:SHAPE_ADDR_W]),
        .wr_data(state[64+:WIDTH]),
        .rd_en  (state[index+16]),
        .rd_addr(state[48+:SHAPE_ADDR_W]),
        .rd_data(rd_data)
    );

    assign tp_parity[index] = ^rd_data;
  end

  for (genvar index = 0; index < CODES; index++) begin : g_code
    localparam int unsigned DATA_W = CODE_DATA_W[index];
    localparam int unsigned CODE_W = DATA_W + secded_chk_w(DATA_W);
    logic [CODE_W-1:0] code;
    logic [DATA_W-1:0] data;
    logic              single_error;
    logic              double_error;

    zf_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i(state[index*64+:DATA_W]),
        .code_o(code)
    );

    zf_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code_i        (code ^ state[512+:CODE_W]),
        .data_o        (data),
        .single_error_o(single_error),
        .double_error_o(double_error)
    );

    assign code_parity[index] = ^{data, single_error, double_error};
  end

  assign parity_o = ^{sp_parity, tp_parity, code_parity};

endmodule
