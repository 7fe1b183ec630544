// Miss engine fill arrivals

module zf_miss_fill
  import zf_pkg::*;
#(
    localparam int unsigned FILL_ADDR_W = MSHR_W + SEG_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Read answers from the memory side
    input  logic           rdata_valid,
    output logic           rdata_ready,
    input  zf_xfer_rdata_t rdata,

    // Critical sector of every MSHR
    input logic [MSHRS-1:0] crit_sector,

    // Fill buffer write
    output logic                           fb_wr_req,
    output logic         [FILL_ADDR_W-1:0] fb_wr_addr,
    output zf_seg_data_t                   fb_wr_data,
    input  logic                           fb_wr_grant,

    // MSHR events
    output logic         fill_beat_valid,
    output zf_mshr_idx_t fill_beat_mshr,
    output logic         fill_beat_last,
    output logic         fill_beat_error,
    output logic         fill_fail_valid,
    output zf_mshr_idx_t fill_fail_mshr
);

  logic         rdata_error;
  zf_mshr_idx_t rdata_mshr;

  assign rdata_error = rdata.resp[1];
  assign rdata_mshr  = zf_mshr_idx_t'(rdata.id);

  if (VARIANT == VARIANT_C) begin : g_raw
    // Raw beats go straight into the fill buffer
    assign fb_wr_req = rdata_valid;
    assign fb_wr_addr = {rdata_mshr, rdata.seg};
    assign fb_wr_data = rdata.data;
    assign rdata_ready = fb_wr_grant;
    assign fill_beat_valid = rdata_valid && fb_wr_grant;
    assign fill_beat_mshr = rdata_mshr;
    assign fill_beat_last = rdata.last;
    assign fill_beat_error = rdata_error;
    assign fill_fail_valid = 1'b0;
    assign fill_fail_mshr = '0;

    // Only raw blocks arrive, and the MSHR keeps no critical sector
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused = ^{crit_sector, rdata.size, rdata.id, clk, rst_n};
  end else begin : g_compressed
    logic         raw;
    logic         raw_take;
    logic         cmd_valid;
    logic         cmd_ready;
    zf_size_t     cmd_size;
    zf_mshr_idx_t cmd_mshr;
    logic         seg_valid;
    logic         seg_ready;
    zf_seg_data_t seg_data;
    logic         out_valid;
    logic         out_ready;
    zf_seg_data_t out_data;
    zf_seg_idx_t  out_index;
    logic         out_last;
    logic         out_error;
    zf_mshr_idx_t out_tag;

    // A raw answer has nothing to decompress, so its beats go straight into
    // the fill buffer at one per cycle. They wait while the decompressor
    // writes, which keeps the compressed blocks behind them moving.
    assign raw = rdata.size >= SIZE_RAW;
    assign raw_take = rdata_valid && raw && fb_wr_grant && !out_valid;

    // Compressed beats are taken as they come and gathered per MSHR, because
    // the memory may interleave the beats of different IDs. The gather
    // streams a block that starts with nothing ahead of it and queues the
    // others until their last beat is in. Qualify ready with valid, because
    // the path choice reads the answer's size, which is undefined between
    // answers.
    assign rdata_ready = rdata_valid && (!raw || (fb_wr_grant && !out_valid));

    zf_miss_gather u_gather (
        .clk       (clk),
        .rst_n     (rst_n),
        .beat_valid(rdata_valid && !raw),
        .beat_mshr (rdata_mshr),
        .beat_size (rdata.size),
        .beat_seg  (rdata.seg),
        .beat_last (rdata.last),
        .beat_data (rdata.data),
        .cmd_valid (cmd_valid),
        .cmd_ready (cmd_ready),
        .cmd_size  (cmd_size),
        .cmd_mshr  (cmd_mshr),
        .seg_valid (seg_valid),
        .seg_ready (seg_ready),
        .seg_data  (seg_data)
    );

    zf_decompressor #(
        .TAG_W(MSHR_W)
    ) u_fill_decompressor (
        .clk       (clk),
        .rst_n     (rst_n),
        .cmd_valid (cmd_valid),
        .cmd_ready (cmd_ready),
        .cmd_size  (cmd_size),
        .cmd_sector(crit_sector[cmd_mshr]),
        .cmd_tag   (cmd_mshr),
        .seg_valid (seg_valid),
        .seg_ready (seg_ready),
        .seg_data  (seg_data),
        .out_valid (out_valid),
        .out_ready (out_ready),
        .out_data  (out_data),
        .out_index (out_index),
        .out_last  (out_last),
        .out_error (out_error),
        .out_tag   (out_tag)
    );

    // Decompressed segments first, then raw beats
    assign out_ready = fb_wr_grant;
    assign fb_wr_req = out_valid || (rdata_valid && raw);
    assign fb_wr_addr = out_valid ? {out_tag, out_index} : {rdata_mshr, rdata.seg};
    assign fb_wr_data = out_valid ? out_data : rdata.data;
    assign fill_beat_valid = (out_valid && fb_wr_grant) || raw_take;
    assign fill_beat_mshr = out_valid ? out_tag : rdata_mshr;
    assign fill_beat_last = out_valid ? out_last : rdata.last;
    assign fill_beat_error = out_valid ? out_error : rdata_error;
    assign fill_fail_valid = rdata_valid && !raw && rdata_error;
    assign fill_fail_mshr = rdata_mshr;

    // Block read IDs carry the MSHR index in their low bits
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused = ^{rdata.id};
  end

endmodule
