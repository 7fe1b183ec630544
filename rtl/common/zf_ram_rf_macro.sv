// Register-file macro by catalogue entry

module zf_ram_rf_macro #(
    parameter zf_ram_pkg::zf_ram_macro_e MACRO = zf_ram_pkg::FAKEREGFILE_128X64,
    localparam int unsigned DEPTH = zf_ram_pkg::macro_depth(MACRO),
    localparam int unsigned WIDTH = zf_ram_pkg::macro_width(MACRO),
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Write every bit, the mask is not used
  localparam logic [WIDTH-1:0] FULL_MASK = '1;

  case (MACRO)
    zf_ram_pkg::FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (FULL_MASK),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
    zf_ram_pkg::FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (FULL_MASK),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
    zf_ram_pkg::FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (FULL_MASK),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
    default:
    begin : g_unknown
      $error("catalogue entry %0d is not a register file", MACRO);
    end
  endcase

endmodule
