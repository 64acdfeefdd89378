// acg_cc_fifo_async_tb: test wrapper of acg_fifo_async with a WIDTH-bit vector as data_t.
// Function: flat ports for cocotb; no logic.
// Latency: that of acg_fifo_async.
// Handshakes: valid/ready on both sides, as acg_fifo_async.
module acg_cc_fifo_async_tb #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 8
) (
    // Write domain
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    // Read domain
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  // The design sees each clock only from the clock's first falling edge that the test
  // drives (acg_tb_clk_rst: the random initial state may start a clock input high, a
  // rising edge at time 0 with random inputs); the resets pass straight.
  logic wr_clk_g;
  logic rd_clk_g;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_wr_clk_rst (
      .arm_i (1'b1),
      .clk_i (wr_clk),
      .rst_ni(wr_rst_n),
      .clk_o (wr_clk_g),
      .rst_no()
  );

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_rd_clk_rst (
      .arm_i (1'b1),
      .clk_i (rd_clk),
      .rst_ni(rd_rst_n),
      .clk_o (rd_clk_g),
      .rst_no()
  );

  typedef logic [WIDTH-1:0] data_t;

  acg_fifo_async #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .wr_clk_i  (wr_clk_g),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (rd_clk_g),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

endmodule
