// Probes on every macro model

bind fakeram7_256x256 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_64x256 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_2048x39 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_256x32 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_256x34 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_128x64 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_64x21 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_64x25 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram7_64x28 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram_256x128 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram_256x64 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram_512x8 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram_32x46 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram_64x20 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeram_64x22 zf_ram_probe u_probe (
    .clk   (clk),
    .enable(ce_in)
);

bind fakeregfile_128x64 zf_ram_probe u_write_probe (
    .clk   (wclk),
    .enable(wen_in)
);

bind fakeregfile_128x64 zf_ram_probe u_read_probe (
    .clk   (rclk),
    .enable(ren_in)
);

bind fakeregfile_64x64 zf_ram_probe u_write_probe (
    .clk   (wclk),
    .enable(wen_in)
);

bind fakeregfile_64x64 zf_ram_probe u_read_probe (
    .clk   (rclk),
    .enable(ren_in)
);

bind fakeregfile_32x46 zf_ram_probe u_write_probe (
    .clk   (wclk),
    .enable(wen_in)
);

bind fakeregfile_32x46 zf_ram_probe u_read_probe (
    .clk   (rclk),
    .enable(ren_in)
);
