// acg_cc_arb_rr_tb: test wrapper of acg_arb_rr with N requesters.
// Function: flat ports for cocotb; no logic.
// Latency: that of acg_arb_rr (grant combinational from the requests).
// Handshakes: ack marks the current grant as taken.
module acg_cc_arb_rr_tb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic             clk,
    input  logic             rst_n,
    // Arbiter
    input  logic [    N-1:0] req,
    input  logic             ack,
    output logic [    N-1:0] gnt,
    output logic [IDX_W-1:0] gnt_idx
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

  acg_arb_rr #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_g),
      .rst_ni   (rst_n),
      .req_i    (req),
      .ack_i    (ack),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

endmodule
