// Tag pipeline link RAM bank

module zf_tag_pipe_link_ram
  import zf_pkg::*;
  import zf_tag_pipe_pkg::*;
(
    input logic clk,

    // One access per cycle, the caller picks it
    input logic                           en,
    input logic                           we,
    input logic          [LINK_ROW_W-1:0] addr,
    input zf_link_node_t                  wdata,

    output zf_link_node_t                      rdata,
    output logic          [SLOTS_PER_NODE-1:0] entry_single,
    output logic          [SLOTS_PER_NODE-1:0] entry_double,
    output logic                               link_single,
    output logic                               link_double
);

  logic        [NODE_CODE_W-1:0] wr_code;
  logic        [NODE_CODE_W-1:0] rd_code;
  zf_tp_link_t                   wr_link;
  zf_tp_link_t                   rd_link;

  assign wr_link.set  = wdata.set;
  assign wr_link.next = wdata.next;

  for (genvar s = 0; s < SLOTS_PER_NODE; s++) begin : g_entry
    zf_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_enc (
        .data_i(wdata.entry[s]),
        .code_o(wr_code[LINK_CODE_W+s*ENTRY_CODE_W+:ENTRY_CODE_W])
    );

    zf_secded_dec #(
        .DATA_W(TAG_ENTRY_W)
    ) u_dec (
        .code_i        (rd_code[LINK_CODE_W+s*ENTRY_CODE_W+:ENTRY_CODE_W]),
        .data_o        (rdata.entry[s]),
        .single_error_o(entry_single[s]),
        .double_error_o(entry_double[s])
    );
  end

  zf_secded_enc #(
      .DATA_W(LINK_W)
  ) u_enc_link (
      .data_i(wr_link),
      .code_o(wr_code[LINK_CODE_W-1:0])
  );

  zf_secded_dec #(
      .DATA_W(LINK_W)
  ) u_dec_link (
      .code_i        (rd_code[LINK_CODE_W-1:0]),
      .data_o        (rd_link),
      .single_error_o(link_single),
      .double_error_o(link_double)
  );

  assign rdata.set  = rd_link.set;
  assign rdata.next = rd_link.next;

  zf_ram_sp #(
      .DEPTH(NODES_PER_BANK),
      .WIDTH(NODE_CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wr_code),
      .rdata(rd_code)
  );

endmodule
