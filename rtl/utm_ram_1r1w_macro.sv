// ============================================================================
// utm_ram_1r1w_macro.sv
// One one-read one-write macro chosen by kind
// ============================================================================

module utm_ram_1r1w_macro
  import utm_ram_pkg::*;
#(
    parameter  int unsigned KIND      = 0,
    localparam int unsigned WIDTH     = ram_1r1w_width(KIND),
    localparam int unsigned ADDR_BITS = $clog2(ram_1r1w_depth(KIND))
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [ADDR_BITS-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [ADDR_BITS-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data
);

  // The write mask is tied off: every write covers the whole word
  case (KIND)
    0: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
    default:
    begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
  endcase

endmodule
