-f rtl/common.f
rtl/codec/zf_decompressor_rank.sv
rtl/codec/zf_decompressor_resolve.sv
rtl/codec/zf_decompressor.sv
rtl/intf/zf_lookup_if.sv
rtl/intf/zf_complete_if.sv
rtl/intf/zf_tag_miss_if.sv
rtl/intf/zf_alloc_if.sv
rtl/intf/zf_release_if.sv
rtl/intf/zf_node_if.sv
rtl/intf/zf_repl_if.sv
rtl/intf/zf_recomp_if.sv
rtl/intf/zf_data_port_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/tag_pipe/zf_tag_pipe_pkg.sv
rtl/tag_pipe/zf_tag_pipe_fifo_ram.sv
rtl/tag_pipe/zf_tag_pipe_fifo.sv
rtl/tag_pipe/zf_tag_pipe_set_ram.sv
rtl/tag_pipe/zf_tag_pipe_link_ram.sv
rtl/tag_pipe/zf_tag_pipe_ptr_ram.sv
rtl/tag_pipe/zf_tag_pipe_walker.sv
rtl/tag_pipe/zf_tag_pipe_search.sv
rtl/tag_pipe/zf_tag_pipe_write.sv
rtl/tag_pipe/zf_tag_pipe_data.sv
rtl/tag_pipe/zf_tag_pipe_issue.sv
rtl/tag_pipe/zf_tag_pipe_queues.sv
rtl/tag_pipe/zf_tag_pipe.sv
rtl/tag_pipe/zf_tag_pipe_checker.sv
rtl/tag_pipe/zf_tag_pipe_write_checker.sv
rtl/tag_pipe/zf_tag_pipe_data_checker.sv
rtl/tag_pipe/zf_tag_pipe_slot_checker.sv
rtl/tag_pipe/zf_tag_pipe_fifo_checker.sv
rtl/tag_pipe/zf_tag_pipe_binds.sv
