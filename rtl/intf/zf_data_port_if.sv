// Data-array port, one segment per transfer

interface zf_data_port_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Segment commands
  logic         cmd_valid;
  logic         cmd_ready;
  zf_data_cmd_t cmd;

  // Responses in command order
  logic         rsp_valid;
  logic         rsp_ready;
  zf_data_rsp_t rsp;

  modport client(
      output cmd_valid,
      input cmd_ready,
      output cmd,
      input rsp_valid,
      output rsp_ready,
      input rsp
  );

  modport data_array(
      input cmd_valid,
      output cmd_ready,
      input cmd,
      output rsp_valid,
      input rsp_ready,
      output rsp
  );

  modport monitor(
      input clk,
      input rst_n,
      input cmd_valid,
      input cmd_ready,
      input cmd,
      input rsp_valid,
      input rsp_ready,
      input rsp
  );

endinterface
