-f rtl/common.f
rtl/codec/zf_compressor.sv
rtl/codec/zf_decompressor_rank.sv
rtl/codec/zf_decompressor_resolve.sv
rtl/codec/zf_decompressor.sv
rtl/intf/zf_tag_miss_if.sv
rtl/intf/zf_up_miss_if.sv
rtl/intf/zf_alloc_if.sv
rtl/intf/zf_data_port_if.sv
rtl/intf/zf_xfer_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/miss/zf_miss_cam.sv
rtl/miss/zf_miss_mshr.sv
rtl/miss/zf_miss_walk.sv
rtl/miss/zf_miss_finish.sv
rtl/miss/zf_miss_install.sv
rtl/miss/zf_miss_gather.sv
rtl/miss/zf_miss_fill.sv
rtl/miss/zf_miss_wb_codec.sv
rtl/miss/zf_miss_wb.sv
rtl/miss/zf_miss_down_c.sv
rtl/miss/zf_miss.sv
rtl/miss/zf_miss_checker.sv
rtl/miss/zf_miss_binds.sv
rtl/miss/zf_miss_gather_checker.sv
rtl/miss/zf_miss_gather_binds.sv
