// acg_cc_sync_pulse_tb: test wrapper of acg_sync_pulse.
// Function: flat ports for cocotb; no logic.
// Latency: that of acg_sync_pulse.
// Handshakes: none (one-cycle events).
module acg_cc_sync_pulse_tb (
    // Source domain
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse,
    // Destination domain
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse
);

  // The design sees each clock only from the clock's first falling edge that the test
  // drives (acg_tb_clk_rst: the random initial state may start a clock input high, a
  // rising edge at time 0 with random inputs); the resets pass straight.
  logic src_clk_g;
  logic dst_clk_g;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_src_clk_rst (
      .arm_i (1'b1),
      .clk_i (src_clk),
      .rst_ni(src_rst_n),
      .clk_o (src_clk_g),
      .rst_no()
  );

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_dst_clk_rst (
      .arm_i (1'b1),
      .clk_i (dst_clk),
      .rst_ni(dst_rst_n),
      .clk_o (dst_clk_g),
      .rst_no()
  );

  acg_sync_pulse u_dut (
      .src_clk_i  (src_clk_g),
      .src_rst_ni (src_rst_n),
      .src_pulse_i(src_pulse),
      .dst_clk_i  (dst_clk_g),
      .dst_rst_ni (dst_rst_n),
      .dst_pulse_o(dst_pulse)
  );

endmodule
