// Control and status, control unit and one unit

interface zf_ctrl_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Configuration and requests from control
  zf_cfg_t         cfg;
  zf_ctrl_cmd_t    cmd;

  // Status and counter steps from the unit
  zf_unit_status_t status;
  zf_count_steps_t count;

  // Error-log events
  logic            errlog_valid;
  logic            errlog_ready;
  zf_err_event_t   errlog;

  modport ctrl(
      output cfg,
      output cmd,
      input status,
      input count,
      input errlog_valid,
      output errlog_ready,
      input errlog
  );

  modport unit(
      input cfg,
      input cmd,
      output status,
      output count,
      output errlog_valid,
      input errlog_ready,
      output errlog
  );

  modport monitor(
      input clk,
      input rst_n,
      input cfg,
      input cmd,
      input status,
      input count,
      input errlog_valid,
      input errlog_ready,
      input errlog
  );

endinterface
