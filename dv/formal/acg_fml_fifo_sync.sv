// acg_fml_fifo_sync: formal harness of acg_fifo_sync (dv/formal/fifo_sync_*.sby).
// Function: free stream inputs, flush and reset on one clock; reset in the first step and
//   free after it. The properties are the assertions of acg_fifo_sync: no write when full, no
//   read when empty, flags and count agree with each other and with the pointers, and the
//   tracked-word scoreboard (no loss, no duplication, order, value).
// Latency: none (harness).
// Handshakes: none; every input is free (the cell accepts any valid/ready behavior).
module acg_fml_fifo_sync #(
    parameter int unsigned WIDTH     = 4,
    parameter int unsigned DEPTH     = 3,
    parameter bit          RAM       = 1'b0,
    parameter int unsigned RAM_WORDS = DEPTH
) (
    // Clock and reset
    input logic             clk_i,
    input logic             rst_ni,
    // Free stream inputs
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i
);

  typedef logic [WIDTH-1:0] data_t;

  // The first step is in reset.
  acg_fml_reset_first u_reset_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  acg_fifo_sync #(
      .data_t   (data_t),
      .DEPTH    (DEPTH),
      .RAM      (RAM),
      .RAM_WORDS(RAM_WORDS)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (),
      .in_data_i  (in_data_i),
      .out_valid_o(),
      .out_ready_i(out_ready_i),
      .out_data_o (),
      .count_o    ()
  );

endmodule
