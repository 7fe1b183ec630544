-f rtl/recomp.f
-f rtl/codec_checkers.f
rtl/intf/zf_handshake_checker.sv
rtl/intf/zf_offer_if_checker.sv
rtl/intf/zf_recomp_if_checker.sv
rtl/intf/zf_data_port_if_checker.sv
rtl/intf/zf_alloc_if_checker.sv
rtl/intf/zf_ctrl_if_checker.sv
dv/unit/recomp/zf_recomp_tb.sv
