-f rtl/common.f
rtl/intf/zf_xfer_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/intf/zf_maint_if.sv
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
rtl/mem_store/zf_mem_store_checker.sv
rtl/mem_store/zf_mem_store_pipe_checker.sv
rtl/mem_store/zf_mem_store_miss_checker.sv
rtl/mem_store/zf_mem_store_binds.sv
