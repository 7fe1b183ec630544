rtl/common/zf_ram_sp_checker.sv
rtl/common/zf_ram_1r1w_checker.sv
rtl/common/zf_common_bind.sv
rtl/codec/zf_compressor_checker.sv
rtl/codec/zf_decompressor_checker.sv
rtl/codec/zf_codec_bind.sv
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_lookup_if_checker.sv
rtl/intf/zf_complete_if_checker.sv
rtl/intf/zf_up_miss_if_checker.sv
rtl/intf/zf_tag_miss_if_checker.sv
rtl/intf/zf_alloc_if_checker.sv
rtl/intf/zf_release_if_checker.sv
rtl/intf/zf_node_if_checker.sv
rtl/intf/zf_fence_if_checker.sv
rtl/intf/zf_reclaim_if_checker.sv
rtl/intf/zf_repl_if_checker.sv
rtl/intf/zf_offer_if_checker.sv
rtl/intf/zf_recomp_if_checker.sv
rtl/intf/zf_comp_if_checker.sv
rtl/intf/zf_data_port_if_checker.sv
rtl/intf/zf_xfer_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
rtl/intf/zf_maint_if_checker.sv
rtl/up_port/zf_up_port_checker.sv
rtl/up_port/zf_up_port_binds.sv
rtl/up_port/zf_up_port_answer_checker.sv
rtl/up_port/zf_up_port_answer_binds.sv
rtl/tag_pipe/zf_tag_pipe_checker.sv
rtl/tag_pipe/zf_tag_pipe_write_checker.sv
rtl/tag_pipe/zf_tag_pipe_data_checker.sv
rtl/tag_pipe/zf_tag_pipe_slot_checker.sv
rtl/tag_pipe/zf_tag_pipe_fifo_checker.sv
rtl/tag_pipe/zf_tag_pipe_binds.sv
rtl/alloc/zf_alloc_checker.sv
rtl/alloc/zf_alloc_stack_checker.sv
rtl/alloc/zf_alloc_binds.sv
rtl/repl/zf_repl_checker.sv
rtl/repl/zf_repl_lists_checker.sv
rtl/repl/zf_repl_ram_group_checker.sv
rtl/repl/zf_repl_tags_checker.sv
rtl/repl/zf_repl_binds.sv
rtl/repl/zf_repl_member_checker.sv
rtl/repl/zf_repl_member_binds.sv
rtl/recomp/zf_recomp_checker.sv
rtl/recomp/zf_recomp_binds.sv
rtl/miss/zf_miss_checker.sv
rtl/miss/zf_miss_binds.sv
rtl/miss/zf_miss_open_checker.sv
rtl/miss/zf_miss_open_binds.sv
rtl/miss/zf_miss_gather_checker.sv
rtl/miss/zf_miss_gather_binds.sv
rtl/data_array/zf_data_array_checker.sv
rtl/data_array/zf_data_array_bank_checker.sv
rtl/data_array/zf_data_array_lane_checker.sv
rtl/data_array/zf_data_array_binds.sv
rtl/ctrl/zf_ctrl_checker.sv
rtl/ctrl/zf_ctrl_maint_checker.sv
rtl/ctrl/zf_ctrl_binds.sv
rtl/mem_store/zf_mem_store_checker.sv
rtl/mem_store/zf_mem_store_pipe_checker.sv
rtl/mem_store/zf_mem_store_miss_checker.sv
rtl/mem_store/zf_mem_store_binds.sv
rtl/top/zf_slice_checker.sv
rtl/top/zf_slice_binds.sv
