// acg_fml_fifo_async: formal harness of acg_fifo_async (dv/formal/fifo_async.sby).
// Function: two free clocks (each step of the solver may raise or lower either clock, so
//   every ratio and phase is covered), free stream inputs, and one reset for both sides (the
//   cell needs overlapping resets), low in the first step and free after it. The
//   synchronizers are modelled as two ideal flops. The properties are the assertions of
//   acg_fifo_async: occupancy 0 to DEPTH, gray pointers one bit a step and equal to their
//   binary pointers, no write when full, no read when empty, read word held, and the
//   tracked-word scoreboard (no loss, no duplication, order, value).
// Latency: none (harness).
// Handshakes: none; every input is free (the cell accepts any valid/ready behavior).
module acg_fml_fifo_async #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 4
) (
    // Clocks and the common reset
    input logic             wr_clk_i,
    input logic             rd_clk_i,
    input logic             rst_ni,
    // Free stream inputs
    input logic             wr_valid_i,
    input logic [WIDTH-1:0] wr_data_i,
    input logic             rd_ready_i
);

  typedef logic [WIDTH-1:0] data_t;

  // In reset until the first write clock edge.
  acg_fml_reset_first u_reset_first (
      .clk_i (wr_clk_i),
      .rst_ni(rst_ni)
  );

  acg_fifo_async #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rst_ni),
      .rd_valid_o(),
      .rd_ready_i(rd_ready_i),
      .rd_data_o ()
  );

endmodule
