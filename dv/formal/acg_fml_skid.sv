// acg_fml_skid: formal harness of acg_skid (dv/formal/skid.sby).
// Function: free stream inputs and reset on one clock; reset in the first step and free
//   after it. The properties are the assertions of acg_skid: skid register only behind a full
//   main register, output held until taken, no load conflict, input refused only after an
//   output stall, and the tracked-word scoreboard (no loss, no duplication, order, value).
// Latency: none (harness).
// Handshakes: none; every input is free (the cell accepts any valid/ready behavior).
module acg_fml_skid #(
    parameter int unsigned WIDTH = 4
) (
    // Clock and reset
    input logic             clk_i,
    input logic             rst_ni,
    // Free stream inputs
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

  acg_skid #(
      .data_t(data_t)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (),
      .in_data_i  (in_data_i),
      .out_valid_o(),
      .out_ready_i(out_ready_i),
      .out_data_o ()
  );

endmodule
