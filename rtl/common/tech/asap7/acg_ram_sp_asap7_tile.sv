// acg_ram_sp_asap7_tile: one ASAP7 single-port macro (fakeram7_*, fakeram_*), selected by
//   SHAPE.
// Function: instantiates the macro of acg_asap7_pkg::SP[SHAPE] and connects
//   its pins (clk, ce_in, we_in, addr_in, wd_in, rd_out), all active high.
// Latency: rd_out one cycle after a read (ce_in high, we_in low); undefined after a write or
//   an idle cycle.
// Handshakes: none.
module acg_ram_sp_asap7_tile #(
    parameter  int unsigned SHAPE    = 0,
    localparam int unsigned M_WORDS  = acg_asap7_pkg::SP[SHAPE].words,
    localparam int unsigned M_BITS   = acg_asap7_pkg::SP[SHAPE].bits,
    localparam int unsigned M_ADDR_W = $clog2(M_WORDS)
) (
    // Clock
    input  logic                clk_i,
    // Macro enable and write enable
    input  logic                ce_i,
    input  logic                we_i,
    // Address and data
    input  logic [M_ADDR_W-1:0] addr_i,
    input  logic [  M_BITS-1:0] wdata_i,
    output logic [  M_BITS-1:0] rdata_o
);

  case (SHAPE)
    0: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    7: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    8: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    9: begin : g_fr_256x128
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    10: begin : g_fr_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    11: begin : g_fr_32x46
      fakeram_32x46 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    12: begin : g_fr_512x8
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    13: begin : g_fr_64x20
      fakeram_64x20 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    14: begin : g_fr_64x22
      fakeram_64x22 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_bad_shape
      $error("acg_ram_sp_asap7_tile: SHAPE out of range");
    end
  endcase

endmodule
