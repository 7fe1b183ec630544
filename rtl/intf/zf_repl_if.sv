// Pool updates and victims, tag pipeline and replacement engine

interface zf_repl_if (
    input logic clk,
    input logic rst_n
);
  import zf_pkg::*;

  // References, inserts, removals, replaces, ticks and victim results
  logic        op_valid;
  logic        op_ready;
  zf_repl_op_t op;

  // Global victims to evict
  logic        victim_valid;
  logic        victim_ready;
  zf_victim_t  victim;

  // Pending-victim table
  zf_pending_t pending;

  // Busy query of the head that the victim search examines, answered in the same cycle.
  // The query is live in every cycle in which the search can take that head.
  zf_tag_id_t  busy_id;
  logic        busy_live;
  logic        busy;

  modport tag_pipe(
      output op_valid,
      input op_ready,
      output op,
      input victim_valid,
      output victim_ready,
      input victim,
      input pending,
      input busy_id,
      input busy_live,
      output busy
  );

  modport repl(
      input op_valid,
      output op_ready,
      input op,
      output victim_valid,
      input victim_ready,
      output victim,
      output pending,
      output busy_id,
      output busy_live,
      input busy
  );

  modport monitor(
      input clk,
      input rst_n,
      input op_valid,
      input op_ready,
      input op,
      input victim_valid,
      input victim_ready,
      input victim,
      input pending,
      input busy_id,
      input busy_live,
      input busy
  );

endinterface
