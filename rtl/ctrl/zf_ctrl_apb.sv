// APB4 slave front end

module zf_ctrl_apb
  import zf_pkg::*;
  import zf_ctrl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    // Byte offset bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [APB_DATA_W-1:0] pwdata,
    input  logic        [APB_STRB_W-1:0] pstrb,
    output logic                         pready,
    output logic        [APB_DATA_W-1:0] prdata,
    output logic                         pslverr,
    output zf_reg_sel_e                  sel,
    output logic        [ REG_SUB_W-1:0] sub,
    output logic        [APB_DATA_W-1:0] wdata,
    output logic        [APB_STRB_W-1:0] strb,
    input  logic        [APB_DATA_W-1:0] rdata,
    input  logic                         refuse,
    output logic                         refused,
    output logic                         commit
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_CHECK,
    APB_DONE
  } apb_state_e;

  localparam int unsigned LAYOUT_FIRST = 32'(REG_SMT_BASE_LO) >> 2;
  localparam int unsigned COUNTER_FIRST = 32'(REG_COUNTER_BASE) >> 2;

  apb_state_e                   state_q;
  logic        [REG_WORD_W-1:0] word_q;
  zf_reg_req_t                  req_q;
  logic        [APB_DATA_W-1:0] prdata_q;
  logic                         pslverr_q;
  zf_reg_sel_e                  sel_d;
  logic        [ REG_SUB_W-1:0] sub_d;
  logic                         read_only_d;
  logic                         done;

  // Decode the word offset
  always_comb begin
    sel_d = SEL_NONE;
    sub_d = '0;
    read_only_d = 1'b0;
    if (word_q >= REG_WORD_W'(LAYOUT_FIRST) && word_q < REG_WORD_W'(LAYOUT_FIRST + LAYOUT_REGS)) begin
      if (VARIANT == VARIANT_U) begin
        sel_d = SEL_LAYOUT;
        sub_d = REG_SUB_W'(word_q - REG_WORD_W'(LAYOUT_FIRST));
      end
    end else if (word_q >= REG_WORD_W'(COUNTER_FIRST)
                 && word_q < REG_WORD_W'(COUNTER_FIRST + NUM_COUNTERS)) begin
      sel_d = SEL_COUNTER;
      sub_d = REG_SUB_W'(word_q - REG_WORD_W'(COUNTER_FIRST));
      read_only_d = 1'b1;
    end else begin
      unique case ({
        word_q, 2'b00
      })
        REG_ID: begin
          sel_d = SEL_ID;
          read_only_d = 1'b1;
        end
        REG_CONFIG: begin
          sel_d = SEL_CONFIG;
          read_only_d = 1'b1;
        end
        REG_CTRL: sel_d = SEL_CTRL;
        REG_STATUS: begin
          sel_d = SEL_STATUS;
          read_only_d = 1'b1;
        end
        REG_IRQ_STATUS: sel_d = SEL_IRQ_STATUS;
        REG_IRQ_ENABLE: sel_d = SEL_IRQ_ENABLE;
        REG_MAINT_CTRL: sel_d = SEL_MAINT_CTRL;
        REG_MAINT_ADDR_LO: sel_d = SEL_MAINT_ADDR_LO;
        REG_MAINT_ADDR_HI: sel_d = SEL_MAINT_ADDR_HI;
        REG_ERRLOG_STATUS: begin
          sel_d = SEL_ERRLOG_STATUS;
          read_only_d = 1'b1;
        end
        REG_ERRLOG_INFO: begin
          sel_d = SEL_ERRLOG_INFO;
          read_only_d = 1'b1;
        end
        REG_ERRLOG_ADDR_LO: begin
          sel_d = SEL_ERRLOG_ADDR_LO;
          read_only_d = 1'b1;
        end
        REG_ERRLOG_ADDR_HI: begin
          sel_d = SEL_ERRLOG_ADDR_HI;
          read_only_d = 1'b1;
        end
        REG_ERRLOG_POP: sel_d = SEL_ERRLOG_POP;
        default: sel_d = SEL_NONE;
      endcase
    end
  end

  // Transfer phases: capture, decode, check and answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= APB_IDLE;
      word_q <= '0;
      req_q <= '0;
      prdata_q <= '0;
      pslverr_q <= 1'b0;
    end else begin
      unique case (state_q)
        APB_IDLE: begin
          if (psel) begin
            state_q <= APB_DECODE;
            word_q <= paddr[APB_ADDR_W-1:2];
            req_q.write <= pwrite;
            req_q.wdata <= pwdata;
            req_q.strb <= pwrite ? pstrb : '0;
          end
        end
        APB_DECODE: begin
          state_q <= APB_CHECK;
          req_q.sel <= sel_d;
          req_q.sub <= sub_d;
          req_q.read_only <= read_only_d;
        end
        APB_CHECK: begin
          state_q   <= APB_DONE;
          prdata_q  <= req_q.write ? '0 : rdata;
          pslverr_q <= req_q.sel == SEL_NONE || (req_q.write && (req_q.read_only || refuse));
        end
        default: begin
          state_q   <= APB_IDLE;
          req_q.sel <= SEL_NONE;
        end
      endcase
    end
  end

  // Answer and its effect
  assign pready = state_q == APB_DONE;
  assign prdata = prdata_q;
  assign pslverr = pready && pslverr_q;
  assign sel = req_q.sel;
  assign sub = req_q.sub;
  assign wdata = req_q.wdata;
  assign strb = req_q.strb;
  assign done = pready && psel && penable;
  assign commit = done && req_q.write && !pslverr_q;
  assign refused = done && req_q.write && pslverr_q;

endmodule
