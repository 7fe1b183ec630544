// Maintenance steps, control unit to the unit that runs them

interface zf_maint_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // Step and its answer
  logic           maint_valid;
  logic           maint_ready;
  zf_maint_cmd_t  maint;
  logic           maint_done_valid;
  logic           maint_done_ready;
  zf_maint_done_t maint_done;

  modport ctrl(
      output maint_valid,
      input maint_ready,
      output maint,
      input maint_done_valid,
      output maint_done_ready,
      input maint_done
  );

  modport unit(
      input maint_valid,
      output maint_ready,
      input maint,
      output maint_done_valid,
      input maint_done_ready,
      output maint_done
  );

  modport monitor(
      input clk,
      input rst_n,
      input maint_valid,
      input maint_ready,
      input maint,
      input maint_done_valid,
      input maint_done_ready,
      input maint_done
  );

endinterface
