// Recompression controller lint top with plain ports

module zf_recomp_lint_top
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      offer_valid,
    output logic      offer_ready,
    input  zf_offer_t offer,

    output logic               start_valid,
    input  logic               start_ready,
    output zf_recomp_start_t   start,
    input  logic               start_resp_valid,
    output logic               start_resp_ready,
    input  zf_recomp_started_t start_resp,
    output logic               commit_valid,
    input  logic               commit_ready,
    output zf_recomp_commit_t  commit,
    input  logic               commit_resp_valid,
    output logic               commit_resp_ready,
    input  zf_recomp_done_t    commit_resp,

    output logic         cmd_valid,
    input  logic         cmd_ready,
    output zf_data_cmd_t cmd,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  zf_data_rsp_t rsp,

    output logic         reserve_valid,
    input  logic         reserve_ready,
    output zf_reserve_t  reserve,
    input  logic         grant_valid,
    output logic         grant_ready,
    input  zf_grant_t    grant,
    output logic         free_valid,
    input  logic         free_ready,
    output zf_seg_free_t free,

    input  zf_cfg_t         cfg,
    input  zf_ctrl_cmd_t    ctrl_cmd,
    output zf_unit_status_t status,
    output zf_count_steps_t count,
    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog
);

  zf_offer_if u_offer (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_recomp_if u_recomp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_data_port_if u_data (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_alloc_if u_alloc (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the plain ports to the interfaces
  assign u_offer.offer_valid = offer_valid;
  assign u_offer.offer = offer;
  assign offer_ready = u_offer.offer_ready;

  assign start_valid = u_recomp.start_valid;
  assign start = u_recomp.start;
  assign u_recomp.start_ready = start_ready;
  assign u_recomp.start_resp_valid = start_resp_valid;
  assign u_recomp.start_resp = start_resp;
  assign start_resp_ready = u_recomp.start_resp_ready;
  assign commit_valid = u_recomp.commit_valid;
  assign commit = u_recomp.commit;
  assign u_recomp.commit_ready = commit_ready;
  assign u_recomp.commit_resp_valid = commit_resp_valid;
  assign u_recomp.commit_resp = commit_resp;
  assign commit_resp_ready = u_recomp.commit_resp_ready;

  assign cmd_valid = u_data.cmd_valid;
  assign cmd = u_data.cmd;
  assign u_data.cmd_ready = cmd_ready;
  assign u_data.rsp_valid = rsp_valid;
  assign u_data.rsp = rsp;
  assign rsp_ready = u_data.rsp_ready;

  assign reserve_valid = u_alloc.reserve_valid;
  assign reserve = u_alloc.reserve;
  assign u_alloc.reserve_ready = reserve_ready;
  assign u_alloc.grant_valid = grant_valid;
  assign u_alloc.grant = grant;
  assign grant_ready = u_alloc.grant_ready;
  assign free_valid = u_alloc.free_valid;
  assign free = u_alloc.free;
  assign u_alloc.free_ready = free_ready;

  assign u_ctrl.cfg = cfg;
  assign u_ctrl.cmd = ctrl_cmd;
  assign u_ctrl.errlog_ready = errlog_ready;
  assign status = u_ctrl.status;
  assign count = u_ctrl.count;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign errlog = u_ctrl.errlog;

  // Interface checks, which also read the interface clocks
  zf_offer_if_checker u_offer_checker (.bus(u_offer));

  zf_recomp_if_checker u_recomp_checker (.bus(u_recomp));

  zf_data_port_if_checker u_data_checker (.bus(u_data));

  zf_alloc_if_checker u_alloc_checker (.bus(u_alloc));

  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_recomp u_recomp_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .offer (u_offer),
      .recomp(u_recomp),
      .data  (u_data),
      .alloc (u_alloc),
      .ctrl  (u_ctrl)
  );

endmodule
