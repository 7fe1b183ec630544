-f rtl/common.f
rtl/intf/zf_data_port_if.sv
rtl/intf/zf_fence_if.sv
rtl/intf/zf_ctrl_if.sv
rtl/data_array/zf_data_array_rsp_fifo.sv
rtl/data_array/zf_data_array_lane.sv
rtl/data_array/zf_data_array_bank.sv
rtl/data_array/zf_data_array.sv
rtl/data_array/zf_data_array_checker.sv
rtl/data_array/zf_data_array_bank_checker.sv
rtl/data_array/zf_data_array_lane_checker.sv
rtl/data_array/zf_data_array_binds.sv
