// RAM wrapper checker binding

bind zf_ram_sp zf_ram_sp_checker #(
    .DEPTH(DEPTH),
    .ROWS (ROWS)
) u_checker (
    .clk   (clk),
    .en    (en),
    .addr  (addr),
    .row_en(row_en)
);

bind zf_ram_1r1w zf_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .ROWS (ROWS)
) u_checker (
    .clk      (clk),
    .wr_en    (wr_en),
    .wr_addr  (wr_addr),
    .rd_en    (rd_en),
    .rd_addr  (rd_addr),
    .row_wr_en(row_wr_en),
    .row_rd_en(row_rd_en)
);
