// Tag pipeline lint top with plain ports

module zf_tag_pipe_lint_top
  import zf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          lookup_valid,
    output logic          lookup_ready,
    input  zf_lookup_t    lookup,
    input  logic          lookup_whole,
    input  logic          lookup_critical,
    output logic          wbuf_req_valid,
    input  logic          wbuf_req_ready,
    output zf_wbuf_req_t  wbuf_req,
    input  logic          wbuf_data_valid,
    output logic          wbuf_data_ready,
    input  zf_wbuf_data_t wbuf_data,

    output logic          complete_valid,
    input  logic          complete_ready,
    output zf_complete_t  complete,
    output logic          hit_data_valid,
    input  logic          hit_data_ready,
    output zf_rbuf_beat_t hit_data,

    output logic               query_valid,
    output zf_mshr_query_t     query,
    input  logic               query_resp_valid,
    input  zf_mshr_match_t     query_resp,
    output logic               open_valid,
    input  logic               open_ready,
    output zf_mshr_open_t      open,
    input  logic               open_resp_valid,
    output logic               open_resp_ready,
    input  zf_mshr_open_resp_t open_resp,
    output logic               block_data_valid,
    input  logic               block_data_ready,
    output zf_fill_beat_t      block_data,
    input  logic               install_valid,
    output logic               install_ready,
    input  zf_install_t        install,
    output logic               install_resp_valid,
    input  logic               install_resp_ready,
    output zf_install_resp_t   install_resp,
    output logic               install_wake,
    input  logic               mshr_free_valid,
    input  zf_mshr_idx_t       mshr_free,

    output logic         free_valid,
    input  logic         free_ready,
    output zf_seg_free_t free,

    output logic                           node_req_valid,
    input  logic                           node_req_ready,
    output zf_node_req_t                   node_req,
    input  logic                           node_grant_valid,
    output logic                           node_grant_ready,
    input  zf_node_grant_t                 node_grant,
    output logic                           node_free_valid,
    input  logic                           node_free_ready,
    output zf_node_free_t                  node_free,
    input  logic           [TAG_BANKS-1:0] node_avail,

    output logic        op_valid,
    input  logic        op_ready,
    output zf_repl_op_t op,
    input  logic        victim_valid,
    output logic        victim_ready,
    input  zf_victim_t  victim,
    input  zf_pending_t pending,
    input  zf_tag_id_t  busy_id,
    output logic        busy,

    input  logic               start_valid,
    output logic               start_ready,
    input  zf_recomp_start_t   start,
    output logic               start_resp_valid,
    input  logic               start_resp_ready,
    output zf_recomp_started_t start_resp,
    input  logic               commit_valid,
    output logic               commit_ready,
    input  zf_recomp_commit_t  commit,
    output logic               commit_resp_valid,
    input  logic               commit_resp_ready,
    output zf_recomp_done_t    commit_resp,

    output logic         cmd_valid,
    input  logic         cmd_ready,
    output zf_data_cmd_t cmd,
    input  logic         rsp_valid,
    output logic         rsp_ready,
    input  zf_data_rsp_t rsp,

    input  zf_cfg_t         cfg,
    input  zf_ctrl_cmd_t    ctrl_cmd,
    output zf_unit_status_t status,
    output zf_count_steps_t count,
    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog
);

  zf_lookup_if u_lookup (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_complete_if u_complete (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_tag_miss_if u_miss (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_release_if u_alloc (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_node_if u_node (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_repl_if u_repl (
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

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Lookup
  assign u_lookup.lookup_valid = lookup_valid;
  assign lookup_ready = u_lookup.lookup_ready;
  assign u_lookup.lookup = lookup;
  assign u_lookup.lookup_whole = lookup_whole;
  assign u_lookup.lookup_critical = lookup_critical;
  assign wbuf_req_valid = u_lookup.wbuf_req_valid;
  assign u_lookup.wbuf_req_ready = wbuf_req_ready;
  assign wbuf_req = u_lookup.wbuf_req;
  assign u_lookup.wbuf_data_valid = wbuf_data_valid;
  assign wbuf_data_ready = u_lookup.wbuf_data_ready;
  assign u_lookup.wbuf_data = wbuf_data;

  // Completion
  assign complete_valid = u_complete.complete_valid;
  assign u_complete.complete_ready = complete_ready;
  assign complete = u_complete.complete;
  assign hit_data_valid = u_complete.hit_data_valid;
  assign u_complete.hit_data_ready = hit_data_ready;
  assign hit_data = u_complete.hit_data;

  // Miss engine
  assign query_valid = u_miss.query_valid;
  assign query = u_miss.query;
  assign u_miss.query_resp_valid = query_resp_valid;
  assign u_miss.query_resp = query_resp;
  assign open_valid = u_miss.open_valid;
  assign u_miss.open_ready = open_ready;
  assign open = u_miss.open;
  assign u_miss.open_resp_valid = open_resp_valid;
  assign open_resp_ready = u_miss.open_resp_ready;
  assign u_miss.open_resp = open_resp;
  assign block_data_valid = u_miss.block_data_valid;
  assign u_miss.block_data_ready = block_data_ready;
  assign block_data = u_miss.block_data;
  assign u_miss.install_valid = install_valid;
  assign install_ready = u_miss.install_ready;
  assign u_miss.install = install;
  assign install_resp_valid = u_miss.install_resp_valid;
  assign u_miss.install_resp_ready = install_resp_ready;
  assign install_resp = u_miss.install_resp;
  assign install_wake = u_miss.install_wake;
  assign u_miss.mshr_free_valid = mshr_free_valid;
  assign u_miss.mshr_free = mshr_free;

  // Allocator
  assign free_valid = u_alloc.free_valid;
  assign u_alloc.free_ready = free_ready;
  assign free = u_alloc.free;

  // Node stacks
  assign node_req_valid = u_node.node_req_valid;
  assign u_node.node_req_ready = node_req_ready;
  assign node_req = u_node.node_req;
  assign u_node.node_grant_valid = node_grant_valid;
  assign node_grant_ready = u_node.node_grant_ready;
  assign u_node.node_grant = node_grant;
  assign node_free_valid = u_node.node_free_valid;
  assign u_node.node_free_ready = node_free_ready;
  assign node_free = u_node.node_free;
  assign u_node.node_avail = node_avail;

  // Replacement engine
  assign op_valid = u_repl.op_valid;
  assign u_repl.op_ready = op_ready;
  assign op = u_repl.op;
  assign u_repl.victim_valid = victim_valid;
  assign victim_ready = u_repl.victim_ready;
  assign u_repl.victim = victim;
  assign u_repl.pending = pending;
  assign u_repl.busy_id = busy_id;
  assign u_repl.busy_live = 1'b1;
  assign busy = u_repl.busy;

  // Recompression controller
  assign u_recomp.start_valid = start_valid;
  assign start_ready = u_recomp.start_ready;
  assign u_recomp.start = start;
  assign start_resp_valid = u_recomp.start_resp_valid;
  assign u_recomp.start_resp_ready = start_resp_ready;
  assign start_resp = u_recomp.start_resp;
  assign u_recomp.commit_valid = commit_valid;
  assign commit_ready = u_recomp.commit_ready;
  assign u_recomp.commit = commit;
  assign commit_resp_valid = u_recomp.commit_resp_valid;
  assign u_recomp.commit_resp_ready = commit_resp_ready;
  assign commit_resp = u_recomp.commit_resp;

  // Data port A
  assign cmd_valid = u_data.cmd_valid;
  assign u_data.cmd_ready = cmd_ready;
  assign cmd = u_data.cmd;
  assign u_data.rsp_valid = rsp_valid;
  assign rsp_ready = u_data.rsp_ready;
  assign u_data.rsp = rsp;

  // Control
  assign u_ctrl.cfg = cfg;
  assign u_ctrl.cmd = ctrl_cmd;
  assign status = u_ctrl.status;
  assign count = u_ctrl.count;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign u_ctrl.errlog_ready = errlog_ready;
  assign errlog = u_ctrl.errlog;

  // Interface checks
  zf_lookup_if_checker u_lookup_checker (.bus(u_lookup));

  zf_complete_if_checker u_complete_checker (.bus(u_complete));

  zf_tag_miss_if_checker u_miss_checker (.bus(u_miss));

  zf_release_if_checker u_alloc_checker (.bus(u_alloc));

  zf_node_if_checker u_node_checker (.bus(u_node));

  zf_repl_if_checker u_repl_checker (.bus(u_repl));

  zf_recomp_if_checker u_recomp_checker (.bus(u_recomp));

  zf_data_port_if_checker u_data_checker (.bus(u_data));

  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_tag_pipe u_tag_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (u_lookup),
      .complete       (u_complete),
      .miss           (u_miss),
      .alloc          (u_alloc),
      .node           (u_node),
      .repl           (u_repl),
      .recomp         (u_recomp),
      .data           (u_data),
      .ctrl           (u_ctrl)
  );

endmodule
