// Data-array lint top with plain ports

module zf_data_array_lint_top
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         [DATA_PORTS-1:0] cmd_valid,
    output logic         [DATA_PORTS-1:0] cmd_ready,
    input  zf_data_cmd_t [DATA_PORTS-1:0] cmd,
    output logic         [DATA_PORTS-1:0] rsp_valid,
    input  logic         [DATA_PORTS-1:0] rsp_ready,
    output zf_data_rsp_t [DATA_PORTS-1:0] rsp,

    output logic [DATA_PORTS-1:0] read_issued,
    output logic [DATA_PORTS-1:0] read_done,

    input  zf_cfg_t         cfg,
    input  zf_ctrl_cmd_t    ctrl_cmd,
    output zf_unit_status_t status,
    output zf_count_steps_t count,
    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog
);

  zf_data_port_if u_port[DATA_PORTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_fence_if u_fence (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the plain ports to the interfaces
  for (genvar port = 0; port < DATA_PORTS; port++) begin : g_port
    assign u_port[port].cmd_valid = cmd_valid[port];
    assign u_port[port].cmd = cmd[port];
    assign u_port[port].rsp_ready = rsp_ready[port];
    assign cmd_ready[port] = u_port[port].cmd_ready;
    assign rsp_valid[port] = u_port[port].rsp_valid;
    assign rsp[port] = u_port[port].rsp;
  end

  assign read_issued = u_fence.read_issued;
  assign read_done = u_fence.read_done;

  assign u_ctrl.cfg = cfg;
  assign u_ctrl.cmd = ctrl_cmd;
  assign u_ctrl.errlog_ready = errlog_ready;
  assign status = u_ctrl.status;
  assign count = u_ctrl.count;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign errlog = u_ctrl.errlog;

  // Interface checks, which also read the interface clocks
  for (genvar port = 0; port < DATA_PORTS; port++) begin : g_port_checker
    zf_data_port_if_checker u_checker (.bus(u_port[port]));
  end

  zf_fence_if_checker u_fence_checker (.bus(u_fence));

  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_data_array u_data_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .hit_port    (u_port[PORT_HIT]),
      .install_port(u_port[PORT_INSTALL]),
      .recomp_port (u_port[PORT_RECOMP]),
      .evict_port  (u_port[PORT_EVICT]),
      .fence       (u_fence),
      .ctrl        (u_ctrl)
  );

endmodule
