// Allocator lint top with plain ports

module zf_alloc_lint_top
  import zf_pkg::*;
#(
    parameter  int unsigned RESERVE_CLIENTS = 2,
    parameter  int unsigned RELEASE_CLIENTS = 1,
    localparam int unsigned CLIENTS         = RESERVE_CLIENTS + RELEASE_CLIENTS
) (
    input logic clk,
    input logic rst_n,

    input  logic         [RESERVE_CLIENTS-1:0] reserve_valid,
    output logic         [RESERVE_CLIENTS-1:0] reserve_ready,
    input  zf_reserve_t  [RESERVE_CLIENTS-1:0] reserve,
    output logic         [RESERVE_CLIENTS-1:0] grant_valid,
    input  logic         [RESERVE_CLIENTS-1:0] grant_ready,
    output zf_grant_t    [RESERVE_CLIENTS-1:0] grant,
    input  logic         [        CLIENTS-1:0] free_valid,
    output logic         [        CLIENTS-1:0] free_ready,
    input  zf_seg_free_t [        CLIENTS-1:0] free,

    input  logic                           node_req_valid,
    output logic                           node_req_ready,
    input  zf_node_req_t                   node_req,
    output logic                           node_grant_valid,
    input  logic                           node_grant_ready,
    output zf_node_grant_t                 node_grant,
    input  logic                           node_free_valid,
    output logic                           node_free_ready,
    input  zf_node_free_t                  node_free,
    output logic           [TAG_BANKS-1:0] node_avail,

    input logic [DATA_PORTS-1:0] read_issued,
    input logic [DATA_PORTS-1:0] read_done,

    output logic        reclaim_valid,
    input  logic        reclaim_ready,
    output zf_reclaim_t reclaim,

    input  zf_cfg_t         cfg,
    input  zf_ctrl_cmd_t    ctrl_cmd,
    output zf_unit_status_t status,
    output zf_count_steps_t count,
    output logic            errlog_valid,
    input  logic            errlog_ready,
    output zf_err_event_t   errlog
);

  zf_alloc_if u_client[RESERVE_CLIENTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_release_if u_release[RELEASE_CLIENTS] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_node_if u_node (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_fence_if u_fence (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_reclaim_if u_reclaim (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zf_ctrl_if u_ctrl (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Connect the plain ports to the interfaces
  for (genvar index = 0; index < RESERVE_CLIENTS; index++) begin : g_client
    assign u_client[index].reserve_valid = reserve_valid[index];
    assign u_client[index].reserve = reserve[index];
    assign u_client[index].grant_ready = grant_ready[index];
    assign u_client[index].free_valid = free_valid[index];
    assign u_client[index].free = free[index];
    assign reserve_ready[index] = u_client[index].reserve_ready;
    assign grant_valid[index] = u_client[index].grant_valid;
    assign grant[index] = u_client[index].grant;
    assign free_ready[index] = u_client[index].free_ready;
  end

  for (genvar index = 0; index < RELEASE_CLIENTS; index++) begin : g_release
    assign u_release[index].free_valid = free_valid[RESERVE_CLIENTS+index];
    assign u_release[index].free = free[RESERVE_CLIENTS+index];
    assign free_ready[RESERVE_CLIENTS+index] = u_release[index].free_ready;
  end

  assign u_node.node_req_valid = node_req_valid;
  assign u_node.node_req = node_req;
  assign u_node.node_grant_ready = node_grant_ready;
  assign u_node.node_free_valid = node_free_valid;
  assign u_node.node_free = node_free;
  assign node_req_ready = u_node.node_req_ready;
  assign node_grant_valid = u_node.node_grant_valid;
  assign node_grant = u_node.node_grant;
  assign node_free_ready = u_node.node_free_ready;
  assign node_avail = u_node.node_avail;

  assign u_fence.read_issued = read_issued;
  assign u_fence.read_done = read_done;

  assign reclaim_valid = u_reclaim.reclaim_valid;
  assign reclaim = u_reclaim.reclaim;
  assign u_reclaim.reclaim_ready = reclaim_ready;

  assign u_ctrl.cfg = cfg;
  assign u_ctrl.cmd = ctrl_cmd;
  assign u_ctrl.errlog_ready = errlog_ready;
  assign status = u_ctrl.status;
  assign count = u_ctrl.count;
  assign errlog_valid = u_ctrl.errlog_valid;
  assign errlog = u_ctrl.errlog;

  // Interface checks, which also read the interface clocks
  for (genvar index = 0; index < RESERVE_CLIENTS; index++) begin : g_client_checker
    zf_alloc_if_checker u_checker (.bus(u_client[index]));
  end

  for (genvar index = 0; index < RELEASE_CLIENTS; index++) begin : g_release_checker
    zf_release_if_checker u_checker (.bus(u_release[index]));
  end

  zf_node_if_checker u_node_checker (.bus(u_node));

  zf_fence_if_checker u_fence_checker (.bus(u_fence));

  zf_reclaim_if_checker u_reclaim_checker (.bus(u_reclaim));

  zf_ctrl_if_checker u_ctrl_checker (.bus(u_ctrl));

  zf_alloc #(
      .RESERVE_CLIENTS(RESERVE_CLIENTS),
      .RELEASE_CLIENTS(RELEASE_CLIENTS)
  ) u_alloc (
      .clk     (clk),
      .rst_n   (rst_n),
      .client  (u_client),
      .releaser(u_release),
      .node    (u_node),
      .fence   (u_fence),
      .reclaim (u_reclaim),
      .ctrl    (u_ctrl)
  );

endmodule
