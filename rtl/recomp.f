-f rtl/codec.f
rtl/intf/zf_offer_if.sv
rtl/intf/zf_recomp_if.sv
rtl/intf/zf_data_port_if.sv
rtl/intf/zf_alloc_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/recomp/zf_recomp_queue.sv
rtl/recomp/zf_recomp_jobs.sv
rtl/recomp/zf_recomp_feed.sv
rtl/recomp/zf_recomp_result.sv
rtl/recomp/zf_recomp.sv
rtl/recomp/zf_recomp_checker.sv
rtl/recomp/zf_recomp_binds.sv
