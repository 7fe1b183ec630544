// Probes on every macro model

bind zf_sim_fakeram zf_data_array_tb_probe #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tb_probe (
    .clk  (clk),
    .ce_in(ce_in)
);
