// Replacement engine lint top with plain ports

module zf_repl_lint_top
  import zf_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            op_valid,
    output logic            op_ready,
    input  zf_repl_op_t     op,
    output logic            victim_valid,
    input  logic            victim_ready,
    output zf_victim_t      victim,
    output zf_pending_t     pending,
    output zf_tag_id_t      busy_id,
    output logic            busy_live,
    input  logic            busy,
    input  logic            reclaim_valid,
    output logic            reclaim_ready,
    input  zf_reclaim_t     reclaim,
    output logic            offer_valid,
    input  logic            offer_ready,
    output zf_offer_t       offer,
    input  zf_cfg_t         cfg,
    input  zf_ctrl_cmd_t    cmd,
    output zf_unit_status_t status,
    output zf_count_steps_t count,
    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog
);

  zf_repl_if u_repl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_reclaim_if u_reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_offer_if u_offer (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the plain ports to the interfaces
  assign u_repl.op_valid = op_valid;
  assign u_repl.op = op;
  assign u_repl.victim_ready = victim_ready;
  assign op_ready = u_repl.op_ready;
  assign victim_valid = u_repl.victim_valid;
  assign victim = u_repl.victim;
  assign pending = u_repl.pending;
  assign busy_id = u_repl.busy_id;
  assign busy_live = u_repl.busy_live;
  assign u_repl.busy = busy;

  assign u_reclaim.reclaim_valid = reclaim_valid;
  assign u_reclaim.reclaim = reclaim;
  assign reclaim_ready = u_reclaim.reclaim_ready;

  assign u_offer.offer_ready = offer_ready;
  assign offer_valid = u_offer.offer_valid;
  assign offer = u_offer.offer;

  assign u_ctrl.cfg = cfg;
  assign u_ctrl.cmd = cmd;
  assign u_ctrl.errlog_ready = errlog_ready;
  assign status = u_ctrl.status;
  assign count = u_ctrl.count;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign errlog = u_ctrl.errlog;

  // Interface checks, which also read the interface clocks
  zf_repl_if_checker u_repl_checker (.bus(u_repl));

  zf_reclaim_if_checker u_reclaim_checker (.bus(u_reclaim));

  zf_offer_if_checker u_offer_checker (.bus(u_offer));

  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_repl u_repl_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .repl   (u_repl),
      .reclaim(u_reclaim),
      .offer  (u_offer),
      .ctrl   (u_ctrl)
  );

endmodule
