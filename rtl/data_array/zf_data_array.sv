// Data array

module zf_data_array
  import zf_pkg::*;
#(
    parameter  int unsigned RSP_DEPTH      = 5,
    localparam int unsigned CODE_ROW_W     = ECC_WORDS_PER_SEG * (ECC_WORD_W + DATA_CHK_W),
    localparam int unsigned COUNT_W        = $clog2(RSP_DEPTH + 1),
    localparam int unsigned FLAG_SUM_W     = $clog2(ECC_WORDS_PER_SEG + 1),
    localparam int unsigned BACKLOG_W      = 10,
    localparam int unsigned COUNT_STEP_MAX = 2 ** COUNT_STEP_W - 1
) (
    input logic clk,
    input logic rst_n,

    zf_data_port_if.data_array hit_port,
    zf_data_port_if.data_array install_port,
    zf_data_port_if.data_array recomp_port,
    zf_data_port_if.data_array evict_port,

    zf_fence_if.data_array fence,
    zf_ctrl_if.unit        ctrl
);

  // Port channels as arrays, indexed by zf_data_port_e
  logic          [  DATA_PORTS-1:0]                 cmd_valid;
  logic          [  DATA_PORTS-1:0]                 cmd_ready;
  zf_data_cmd_t  [  DATA_PORTS-1:0]                 cmd;
  logic          [  DATA_PORTS-1:0]                 rsp_valid;
  logic          [  DATA_PORTS-1:0]                 rsp_ready;
  zf_data_rsp_t  [  DATA_PORTS-1:0]                 rsp;

  // Lane outputs
  logic          [  DATA_PORTS-1:0]                 lane_request;
  logic          [  DATA_PORTS-1:0]                 lane_write;
  logic          [  DATA_PORTS-1:0]                 lane_merge;
  zf_seg_data_t  [  DATA_PORTS-1:0]                 lane_data;
  zf_ecc_flags_t [  DATA_PORTS-1:0]                 lane_poison;
  logic          [  DATA_PORTS-1:0]                 lane_merge_valid;
  logic          [  DATA_PORTS-1:0][    BANK_W-1:0] lane_merge_bank;
  zf_seg_data_t  [  DATA_PORTS-1:0]                 lane_merge_data;
  zf_ecc_flags_t [  DATA_PORTS-1:0]                 lane_merge_poison;
  logic          [  DATA_PORTS-1:0]                 lane_corrected_valid;
  logic          [  DATA_PORTS-1:0][FLAG_SUM_W-1:0] lane_corrected_count;
  logic          [  DATA_PORTS-1:0][   COUNT_W-1:0] lane_credit;
  logic          [  DATA_PORTS-1:0]                 lane_busy;

  // Bank view
  logic          [  DATA_BANKS-1:0][DATA_PORTS-1:0] bank_request;
  logic          [  DATA_BANKS-1:0][DATA_PORTS-1:0] bank_grant;
  logic          [  DATA_BANKS-1:0][DATA_PORTS-1:0] bank_merge_valid;
  logic          [  DATA_PORTS-1:0][BANK_ROW_W-1:0] port_row;
  logic          [  DATA_BANKS-1:0]                 bank_locked;
  logic          [  DATA_BANKS-1:0]                 bank_access;
  logic          [  DATA_BANKS-1:0]                 bank_write_back;
  logic          [  DATA_BANKS-1:0][CODE_ROW_W-1:0] bank_rdata;

  // Corrected-error count
  logic          [   BACKLOG_W-1:0]                 backlog_q;
  logic          [   BACKLOG_W-1:0]                 backlog_in;
  logic          [     BACKLOG_W:0]                 backlog_sum;
  logic          [COUNT_STEP_W-1:0]                 count_step;
  logic                                             init_done_q;

  // Gather the four ports
  assign cmd_valid[PORT_HIT] = hit_port.cmd_valid;
  assign cmd_valid[PORT_INSTALL] = install_port.cmd_valid;
  assign cmd_valid[PORT_RECOMP] = recomp_port.cmd_valid;
  assign cmd_valid[PORT_EVICT] = evict_port.cmd_valid;

  assign cmd[PORT_HIT] = hit_port.cmd;
  assign cmd[PORT_INSTALL] = install_port.cmd;
  assign cmd[PORT_RECOMP] = recomp_port.cmd;
  assign cmd[PORT_EVICT] = evict_port.cmd;

  assign rsp_ready[PORT_HIT] = hit_port.rsp_ready;
  assign rsp_ready[PORT_INSTALL] = install_port.rsp_ready;
  assign rsp_ready[PORT_RECOMP] = recomp_port.rsp_ready;
  assign rsp_ready[PORT_EVICT] = evict_port.rsp_ready;

  assign hit_port.cmd_ready = cmd_ready[PORT_HIT];
  assign install_port.cmd_ready = cmd_ready[PORT_INSTALL];
  assign recomp_port.cmd_ready = cmd_ready[PORT_RECOMP];
  assign evict_port.cmd_ready = cmd_ready[PORT_EVICT];

  assign hit_port.rsp_valid = rsp_valid[PORT_HIT];
  assign install_port.rsp_valid = rsp_valid[PORT_INSTALL];
  assign recomp_port.rsp_valid = rsp_valid[PORT_RECOMP];
  assign evict_port.rsp_valid = rsp_valid[PORT_EVICT];

  assign hit_port.rsp = rsp[PORT_HIT];
  assign install_port.rsp = rsp[PORT_INSTALL];
  assign recomp_port.rsp = rsp[PORT_RECOMP];
  assign evict_port.rsp = rsp[PORT_EVICT];

  // Build one lane per port
  for (genvar port = 0; port < DATA_PORTS; port++) begin : g_lane
    zf_data_array_lane #(
        .RSP_DEPTH(RSP_DEPTH)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .cmd_valid      (cmd_valid[port]),
        .cmd            (cmd[port]),
        .accepted       (cmd_ready[port]),
        .request        (lane_request[port]),
        .request_write  (lane_write[port]),
        .request_merge  (lane_merge[port]),
        .request_data   (lane_data[port]),
        .request_poison (lane_poison[port]),
        .bank_rdata     (bank_rdata),
        .merge_valid    (lane_merge_valid[port]),
        .merge_bank     (lane_merge_bank[port]),
        .merge_data     (lane_merge_data[port]),
        .merge_poison   (lane_merge_poison[port]),
        .rsp_valid      (rsp_valid[port]),
        .rsp_ready      (rsp_ready[port]),
        .rsp            (rsp[port]),
        .read_issued    (fence.read_issued[port]),
        .read_done      (fence.read_done[port]),
        .corrected_valid(lane_corrected_valid[port]),
        .corrected_count(lane_corrected_count[port]),
        .credit         (lane_credit[port]),
        .busy           (lane_busy[port])
    );

    assign port_row[port] = cmd[port].ptr.row;
  end

  // Accept a command when the bank it addresses grants it
  always_comb begin
    cmd_ready = '0;
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) cmd_ready |= bank_grant[bank];
  end

  // Route requests and merged rows to their banks
  always_comb begin
    for (int unsigned bank = 0; bank < DATA_BANKS; bank++) begin
      for (int unsigned port = 0; port < DATA_PORTS; port++) begin
        bank_request[bank][port] = lane_request[port] && (cmd[port].ptr.bank == BANK_W'(bank));
        bank_merge_valid[bank][port] = lane_merge_valid[port]
            && (lane_merge_bank[port] == BANK_W'(bank));
      end
    end
  end

  // Build the banks
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_bank
    zf_data_array_bank #(
        .ROWS(BANK_ROWS)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .request       (bank_request[bank]),
        .request_write (lane_write),
        .request_merge (lane_merge),
        .request_row   (port_row),
        .request_data  (lane_data),
        .request_poison(lane_poison),
        .grant         (bank_grant[bank]),
        .merge_valid   (bank_merge_valid[bank]),
        .merge_data    (lane_merge_data),
        .merge_poison  (lane_merge_poison),
        .locked        (bank_locked[bank]),
        .access        (bank_access[bank]),
        .write_back    (bank_write_back[bank]),
        .rdata         (bank_rdata[bank])
    );
  end

  // Add up the corrected words of the four lanes
  always_comb begin
    backlog_in = '0;
    for (int unsigned port = 0; port < DATA_PORTS; port++) begin
      if (lane_corrected_valid[port]) backlog_in += BACKLOG_W'(lane_corrected_count[port]);
    end
  end

  // Pass up to seven corrected words per cycle and keep the rest. The backlog saturates,
  // which happens only when almost every word read has an error.
  assign count_step = (backlog_q > BACKLOG_W'(COUNT_STEP_MAX)) ? COUNT_STEP_W'(COUNT_STEP_MAX) :
      COUNT_STEP_W'(backlog_q);
  assign backlog_sum = {1'b0, backlog_q - BACKLOG_W'(count_step)} + {1'b0, backlog_in};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_q   <= '0;
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
      if (backlog_q != '0 || lane_corrected_valid != '0) begin
        backlog_q <= backlog_sum[BACKLOG_W] ? '1 : backlog_sum[BACKLOG_W-1:0];
      end
    end
  end

  // Report status and the counter step
  always_comb begin
    ctrl.count = '0;
    ctrl.count[CNT_CORRECTED_ERRORS] = count_step;
  end

  always_comb begin
    ctrl.status = '0;
    ctrl.status.init_done = init_done_q;
    ctrl.status.drained = lane_busy == '0;
  end

  // Leave the error log to the clients, which know the block address
  assign ctrl.errlog_valid = 1'b0;
  assign ctrl.errlog = '0;

endmodule
