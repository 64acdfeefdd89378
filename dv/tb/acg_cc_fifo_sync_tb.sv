// acg_cc_fifo_sync_tb: test wrapper of acg_fifo_sync and acg_skid on one clock.
// Function: flat ports for cocotb; the FIFO (WIDTH-bit data, DEPTH entries) and the skid
//   buffer are independent and driven by separate stimulus.
// Latency: that of each cell.
// Handshakes: valid/ready, as the cells.
module acg_cc_fifo_sync_tb #(
    parameter  int unsigned WIDTH = 16,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    // Clock and reset
    input  logic             clk,
    input  logic             rst_n,
    // FIFO
    input  logic             fifo_flush,
    input  logic             fifo_in_valid,
    output logic             fifo_in_ready,
    input  logic [WIDTH-1:0] fifo_in_data,
    output logic             fifo_out_valid,
    input  logic             fifo_out_ready,
    output logic [WIDTH-1:0] fifo_out_data,
    output logic [CNT_W-1:0] fifo_count,
    // Skid buffer
    input  logic             skid_in_valid,
    output logic             skid_in_ready,
    input  logic [WIDTH-1:0] skid_in_data,
    output logic             skid_out_valid,
    input  logic             skid_out_ready,
    output logic [WIDTH-1:0] skid_out_data
);

  // The design sees each clock only from the clock's first falling edge that the test
  // drives (acg_tb_clk_rst: the random initial state may start a clock input high, a
  // rising edge at time 0 with random inputs); the resets pass straight.
  logic clk_g;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_rst (
      .arm_i (1'b1),
      .clk_i (clk),
      .rst_ni(rst_n),
      .clk_o (clk_g),
      .rst_no()
  );

  typedef logic [WIDTH-1:0] data_t;

  acg_fifo_sync #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk_i      (clk_g),
      .rst_ni     (rst_n),
      .flush_i    (fifo_flush),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in_data),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out_data),
      .count_o    (fifo_count)
  );

  acg_skid #(
      .data_t(data_t)
  ) u_skid (
      .clk_i      (clk_g),
      .rst_ni     (rst_n),
      .in_valid_i (skid_in_valid),
      .in_ready_o (skid_in_ready),
      .in_data_i  (skid_in_data),
      .out_valid_o(skid_out_valid),
      .out_ready_i(skid_out_ready),
      .out_data_o (skid_out_data)
  );

endmodule
