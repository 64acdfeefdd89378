// acg_cc_ram_tb: test wrapper of acg_ram_sp and acg_ram_1r1w, one shape each.
// Function: flat ports for cocotb; the two RAMs are independent. With ACG_ASAP7 defined the
//   wrappers map arrays above 4,096 bits onto the macro models.
// Latency: read data one cycle after the read request, as the cells.
// Handshakes: none.
module acg_cc_ram_tb #(
    parameter  int unsigned SP_WORDS  = 2048,
    parameter  int unsigned SP_WIDTH  = 64,
    parameter  int unsigned TP_WORDS  = 256,
    parameter  int unsigned TP_WIDTH  = 128,
    localparam int unsigned SP_ADDR_W = $clog2(SP_WORDS),
    localparam int unsigned TP_ADDR_W = $clog2(TP_WORDS)
) (
    // Clock
    input  logic                 clk,
    // Single-port RAM
    input  logic                 sp_req,
    input  logic                 sp_we,
    input  logic [SP_ADDR_W-1:0] sp_addr,
    input  logic [ SP_WIDTH-1:0] sp_wdata,
    output logic [ SP_WIDTH-1:0] sp_rdata,
    // One-write one-read RAM
    input  logic                 tp_wr_en,
    input  logic [TP_ADDR_W-1:0] tp_wr_addr,
    input  logic [ TP_WIDTH-1:0] tp_wr_data,
    input  logic                 tp_rd_en,
    input  logic [TP_ADDR_W-1:0] tp_rd_addr,
    output logic [ TP_WIDTH-1:0] tp_rd_data
);

  // The design sees each clock only from the clock's first falling edge that the test
  // drives (acg_tb_clk_rst: the random initial state may start a clock input high, a
  // rising edge at time 0 with random inputs).
  logic clk_g;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_rst (
      .arm_i (1'b1),
      .clk_i (clk),
      .rst_ni(1'b1),
      .clk_o (clk_g),
      .rst_no()
  );

  acg_ram_sp #(
      .WORDS(SP_WORDS),
      .WIDTH(SP_WIDTH)
  ) u_sp (
      .clk_i  (clk_g),
      .req_i  (sp_req),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  acg_ram_1r1w #(
      .WORDS(TP_WORDS),
      .WIDTH(TP_WIDTH)
  ) u_tp (
      .clk_i    (clk_g),
      .wr_en_i  (tp_wr_en),
      .wr_addr_i(tp_wr_addr),
      .wr_data_i(tp_wr_data),
      .rd_en_i  (tp_rd_en),
      .rd_addr_i(tp_rd_addr),
      .rd_data_o(tp_rd_data)
  );

endmodule
