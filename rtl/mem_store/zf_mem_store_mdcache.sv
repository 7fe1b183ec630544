// Metadata cache, 32 sets of 4 SMT lines

module zf_mem_store_mdcache
  import zf_pkg::*;
  import zf_mem_store_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    init_done,
           zf_mem_store_md_if.cache md
);

  localparam int unsigned DATA_ROW_W = ENTRIES_PER_LINE * MD_ENTRY_CODE_W;
  localparam int unsigned PLRU_W = 3;

  // Tag RAM clear after reset
  logic       init_q;
  zf_md_set_t init_set_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == MD_SET_W'(MD_SETS - 1)) init_q <= 1'b0;
    end
  end

  assign init_done = !init_q;

  // Way state
  logic [MD_WAYS-1:0] valid_q[MD_SETS];
  logic [MD_WAYS-1:0] dirty_q[MD_SETS];
  logic [ PLRU_W-1:0] plru_q [MD_SETS];

  // Tag RAMs, one per way so an install writes one tag
  logic [MD_TAG_CODE_W-1:0] tag_encoded;
  logic [MD_TAG_CODE_W-1:0] tag_rdata   [MD_WAYS];

  zf_secded_enc #(
      .DATA_W(MD_TAG_W)
  ) u_tag_enc (
      .data_i(md.install_tag),
      .code_o(tag_encoded)
  );

  for (genvar way = 0; way < MD_WAYS; way++) begin : g_tag_ram
    logic       tag_en;
    logic       tag_we;
    zf_md_set_t tag_addr;

    always_comb begin
      tag_en   = 1'b0;
      tag_we   = 1'b0;
      tag_addr = md.lookup_line[MD_SET_W-1:0];
      if (init_q) begin
        tag_en   = 1'b1;
        tag_we   = 1'b1;
        tag_addr = init_set_q;
      end else if (md.install_valid && md.install_loc.way == MD_WAY_W'(way)) begin
        tag_en   = 1'b1;
        tag_we   = 1'b1;
        tag_addr = md.install_loc.set;
      end else if (md.lookup_valid) begin
        tag_en = 1'b1;
      end
    end

    zf_ram_sp #(
        .DEPTH(MD_SETS),
        .WIDTH(MD_TAG_CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (tag_en),
        .we   (tag_we),
        .addr (tag_addr),
        .wdata(init_q ? '0 : tag_encoded),
        .rdata(tag_rdata[way])
    );
  end

  // Data RAM, one line per word
  logic                              data_en;
  logic                              data_we;
  logic         [MD_LINE_ADDR_W-1:0] data_addr;
  logic         [    DATA_ROW_W-1:0] data_wdata;
  logic         [    DATA_ROW_W-1:0] data_rdata;
  zf_smt_line_t                      write_line;

  assign write_line = md.install_valid ? md.install_line : md.update_line;

  for (genvar entry = 0; entry < ENTRIES_PER_LINE; entry++) begin : g_data_enc
    zf_secded_enc #(
        .DATA_W(SMT_ENTRY_W)
    ) u_enc (
        .data_i(write_line[entry]),
        .code_o(data_wdata[entry*MD_ENTRY_CODE_W+:MD_ENTRY_CODE_W])
    );
  end

  always_comb begin
    data_en   = 1'b0;
    data_we   = 1'b0;
    data_addr = md.data_loc;
    if (md.install_valid) begin
      data_en   = 1'b1;
      data_we   = 1'b1;
      data_addr = md.install_loc;
    end else if (md.update_valid) begin
      data_en   = 1'b1;
      data_we   = 1'b1;
      data_addr = md.update_loc;
    end else if (md.data_read) begin
      data_en = 1'b1;
    end
  end

  zf_ram_sp #(
      .DEPTH(MD_LINES),
      .WIDTH(DATA_ROW_W)
  ) u_data_ram (
      .clk  (clk),
      .en   (data_en),
      .we   (data_we),
      .addr (data_addr),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  // Lookup stage 1: RAM read
  logic         stage1_q;
  zf_line_num_t line1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stage1_q <= 1'b0;
    else stage1_q <= md.lookup_valid && !md.install_valid && !init_q;
  end

  always_ff @(posedge clk) begin
    if (md.lookup_valid) line1_q <= md.lookup_line;
  end

  // Lookup stage 2: correct every way
  zf_md_row_t               row_decoded;
  logic       [MD_WAYS-1:0] row_single;
  logic       [MD_WAYS-1:0] row_double;

  for (genvar way = 0; way < MD_WAYS; way++) begin : g_tag_dec
    zf_secded_dec #(
        .DATA_W(MD_TAG_W)
    ) u_dec (
        .code_i        (tag_rdata[way]),
        .data_o        (row_decoded[way]),
        .single_error_o(row_single[way]),
        .double_error_o(row_double[way])
    );
  end

  logic                       stage2_q;
  zf_line_num_t               line2_q;
  zf_md_row_t                 row2_q;
  logic         [MD_WAYS-1:0] single2_q;
  logic         [MD_WAYS-1:0] double2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stage2_q <= 1'b0;
    else stage2_q <= stage1_q;
  end

  always_ff @(posedge clk) begin
    if (stage1_q) begin
      line2_q   <= line1_q;
      row2_q    <= row_decoded;
      single2_q <= row_single;
      double2_q <= row_double;
    end
  end

  // Lookup stage 3: compare the valid ways, pick the victim. A way whose tag
  // is damaged counts as invalid and is dropped below.
  logic       [MD_WAYS-1:0] way_live;
  logic       [MD_WAYS-1:0] way_hit;
  zf_md_way_t               hit_way;
  zf_md_way_t               victim_way;
  logic       [ PLRU_W-1:0] plru_bits;
  zf_md_set_t               set2;

  assign set2 = line2_q[MD_SET_W-1:0];

  always_comb begin
    plru_bits = plru_q[set2];
    hit_way = '0;
    victim_way = plru_bits[0] ? (plru_bits[2] ? 2'd3 : 2'd2) : (plru_bits[1] ? 2'd1 : 2'd0);
    for (int unsigned way = 0; way < MD_WAYS; way++) begin
      way_live[way] = valid_q[set2][way] && !double2_q[way];
      way_hit[way]  = way_live[way] && row2_q[way] == line2_q[LINE_NUM_W-1:MD_SET_W];
    end
    for (int way = MD_WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = MD_WAY_W'(way);
      if (!way_live[way]) victim_way = MD_WAY_W'(way);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) md.result_valid <= 1'b0;
    else md.result_valid <= stage2_q;
  end

  always_ff @(posedge clk) begin
    if (stage2_q) begin
      md.result_hit <= |way_hit;
      md.result_way <= hit_way;
      md.result_victim <= victim_way;
      md.result_victim_dirty <= way_live[victim_way] && dirty_q[set2][victim_way];
      md.result_row <= row2_q;
      md.result_valid_ways <= way_live;
      md.result_dirty_ways <= dirty_q[set2] & way_live;
      md.result_corrected <= |(single2_q & valid_q[set2]);
      md.result_damaged <= |(double2_q & valid_q[set2]);
    end
  end

  for (genvar set = 0; set < MD_SETS; set++) begin : g_dirty_out
    assign md.dirty_ways[set*MD_WAYS+:MD_WAYS] = dirty_q[set];
  end

  // Way state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned set = 0; set < MD_SETS; set++) begin
        valid_q[set] <= '0;
        dirty_q[set] <= '0;
        plru_q[set]  <= '0;
      end
    end else begin
      if (stage2_q) begin
        for (int unsigned way = 0; way < MD_WAYS; way++) begin
          if (double2_q[way]) valid_q[set2][way] <= 1'b0;
        end
      end
      if (md.update_valid) dirty_q[md.update_loc.set][md.update_loc.way] <= 1'b1;
      if (md.clean_valid) dirty_q[md.clean_loc.set][md.clean_loc.way] <= 1'b0;
      if (md.drop_valid) begin
        valid_q[md.drop_loc.set][md.drop_loc.way] <= 1'b0;
        dirty_q[md.drop_loc.set][md.drop_loc.way] <= 1'b0;
      end
      if (md.install_valid) begin
        valid_q[md.install_loc.set][md.install_loc.way] <= 1'b1;
        dirty_q[md.install_loc.set][md.install_loc.way] <= 1'b0;
      end
      if (md.touch_valid) begin
        unique case (md.touch_loc.way)
          2'd0: plru_q[md.touch_loc.set] <= {plru_q[md.touch_loc.set][2], 2'b11};
          2'd1: plru_q[md.touch_loc.set] <= {plru_q[md.touch_loc.set][2], 2'b01};
          2'd2: plru_q[md.touch_loc.set] <= {1'b1, plru_q[md.touch_loc.set][1], 1'b0};
          default: plru_q[md.touch_loc.set] <= {1'b0, plru_q[md.touch_loc.set][1], 1'b0};
        endcase
      end
    end
  end

  // Line read: correct every entry
  logic                                data1_q;
  zf_smt_line_t                        line_decoded;
  logic         [ENTRIES_PER_LINE-1:0] entry_single;
  logic         [ENTRIES_PER_LINE-1:0] entry_double;

  for (genvar entry = 0; entry < ENTRIES_PER_LINE; entry++) begin : g_data_dec
    zf_secded_dec #(
        .DATA_W(SMT_ENTRY_W)
    ) u_dec (
        .code_i        (data_rdata[entry*MD_ENTRY_CODE_W+:MD_ENTRY_CODE_W]),
        .data_o        (line_decoded[entry]),
        .single_error_o(entry_single[entry]),
        .double_error_o(entry_double[entry])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data1_q <= 1'b0;
      md.data_valid <= 1'b0;
    end else begin
      data1_q <= md.data_read && !md.install_valid && !md.update_valid;
      md.data_valid <= data1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data1_q) begin
      md.data_line <= line_decoded;
      md.data_corrected <= |entry_single;
      md.data_damaged_entries <= entry_double;
    end
  end

endmodule
