rtl/pkg/zf_pkg.sv
rtl/common/zf_secded_pkg.sv
rtl/common/zf_ram_pkg.sv
rtl/common/zf_secded_enc.sv
rtl/common/zf_secded_dec.sv
rtl/common/zf_ram_sp_macro.sv
rtl/common/zf_ram_rf_macro.sv
rtl/common/zf_ram_sp.sv
rtl/common/zf_ram_1r1w.sv
rtl/common/zf_clock_gate_cell.sv
rtl/common/zf_clock_gate.sv
rtl/intf/zf_lookup_if.sv
rtl/intf/zf_complete_if.sv
rtl/intf/zf_up_miss_if.sv
rtl/intf/zf_tag_miss_if.sv
rtl/intf/zf_alloc_if.sv
rtl/intf/zf_release_if.sv
rtl/intf/zf_node_if.sv
rtl/intf/zf_fence_if.sv
rtl/intf/zf_reclaim_if.sv
rtl/intf/zf_repl_if.sv
rtl/intf/zf_offer_if.sv
rtl/intf/zf_recomp_if.sv
rtl/intf/zf_comp_if.sv
rtl/intf/zf_data_port_if.sv
rtl/intf/zf_xfer_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/intf/zf_maint_if.sv
rtl/codec/zf_compressor.sv
rtl/codec/zf_decompressor_rank.sv
rtl/codec/zf_decompressor_resolve.sv
rtl/codec/zf_decompressor.sv
rtl/up_port/zf_up_port_pkg.sv
rtl/up_port/zf_up_port_arb.sv
rtl/up_port/zf_up_port_table.sv
rtl/up_port/zf_up_port_wdata.sv
rtl/up_port/zf_up_port_rdata.sv
rtl/up_port/zf_up_port.sv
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
rtl/alloc/zf_alloc_stack.sv
rtl/alloc/zf_alloc_fence.sv
rtl/alloc/zf_alloc_segs.sv
rtl/alloc/zf_alloc_nodes.sv
rtl/alloc/zf_alloc_resv.sv
rtl/alloc/zf_alloc_errlog.sv
rtl/alloc/zf_alloc.sv
rtl/repl/zf_repl_pkg.sv
rtl/repl/zf_repl_ram_group.sv
rtl/repl/zf_repl_lists.sv
rtl/repl/zf_repl_search.sv
rtl/repl/zf_repl_pending.sv
rtl/repl/zf_repl_tags.sv
rtl/repl/zf_repl_seq.sv
rtl/repl/zf_repl.sv
rtl/recomp/zf_recomp_queue.sv
rtl/recomp/zf_recomp_jobs.sv
rtl/recomp/zf_recomp_feed.sv
rtl/recomp/zf_recomp_result.sv
rtl/recomp/zf_recomp.sv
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
rtl/data_array/zf_data_array_rsp_fifo.sv
rtl/data_array/zf_data_array_lane.sv
rtl/data_array/zf_data_array_bank.sv
rtl/data_array/zf_data_array.sv
rtl/ctrl/zf_ctrl_pkg.sv
rtl/ctrl/zf_ctrl_apb.sv
rtl/ctrl/zf_ctrl_regs.sv
rtl/ctrl/zf_ctrl_irq.sv
rtl/ctrl/zf_ctrl_counters.sv
rtl/ctrl/zf_ctrl_errlog.sv
rtl/ctrl/zf_ctrl_seq.sv
rtl/ctrl/zf_ctrl_maint.sv
rtl/ctrl/zf_ctrl.sv
rtl/mem_store/zf_mem_store_pkg.sv
rtl/mem_store/zf_mem_store_md_if.sv
rtl/mem_store/zf_mem_store_down_if.sv
rtl/mem_store/zf_mem_store_hq_if.sv
rtl/mem_store/zf_mem_store_slot_if.sv
rtl/mem_store/zf_mem_store_mdcache.sv
rtl/mem_store/zf_mem_store_runs.sv
rtl/mem_store/zf_mem_store_axi.sv
rtl/mem_store/zf_mem_store_clear.sv
rtl/mem_store/zf_mem_store_slots.sv
rtl/mem_store/zf_mem_store_heapq.sv
rtl/mem_store/zf_mem_store_ops.sv
rtl/mem_store/zf_mem_store_miss.sv
rtl/mem_store/zf_mem_store_stream.sv
rtl/mem_store/zf_mem_store_lines.sv
rtl/mem_store/zf_mem_store_lookup.sv
rtl/mem_store/zf_mem_store_lineq.sv
rtl/mem_store/zf_mem_store_decide.sv
rtl/mem_store/zf_mem_store_pipe.sv
rtl/mem_store/zf_mem_store_events.sv
rtl/mem_store/zf_mem_store.sv
rtl/top/zf_slice_down.sv
rtl/top/zf_slice.sv
