// acg_ram_1r1w_asap7_tile: one ASAP7 fakeregfile macro, selected by SHAPE.
// Function: instantiates the macro of acg_asap7_pkg::RF[SHAPE] and connects
//   its pins (wclk, wen_in, waddr_in, wdata_in, wmask_in; rclk, ren_in, raddr_in,
//   rdata_out), all active high; both clock pins take clk_i.
// Latency: rdata_out one cycle after a read (ren_in high); undefined after a cycle without
//   a read.
// Handshakes: none.
module acg_ram_1r1w_asap7_tile #(
    parameter  int unsigned SHAPE    = 0,
    localparam int unsigned M_WORDS  = acg_asap7_pkg::RF[SHAPE].words,
    localparam int unsigned M_BITS   = acg_asap7_pkg::RF[SHAPE].bits,
    localparam int unsigned M_ADDR_W = $clog2(M_WORDS)
) (
    // Clock
    input  logic                clk_i,
    // Write port
    input  logic                wr_en_i,
    input  logic [M_ADDR_W-1:0] wr_addr_i,
    input  logic [  M_BITS-1:0] wr_data_i,
    input  logic [  M_BITS-1:0] wr_mask_i,
    // Read port
    input  logic                rd_en_i,
    input  logic [M_ADDR_W-1:0] rd_addr_i,
    output logic [  M_BITS-1:0] rd_data_o
);

  case (SHAPE)
    0: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (wr_mask_i),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (wr_mask_i),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    2: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (wr_mask_i),
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o)
      );
    end
    default:
    begin : g_bad_shape
      $error("acg_ram_1r1w_asap7_tile: SHAPE out of range");
    end
  endcase

endmodule
