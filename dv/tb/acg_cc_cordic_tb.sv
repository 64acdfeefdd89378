// acg_cc_cordic_tb: test wrapper of acg_cordic_vec with a 16-bit tag.
// Function: flat ports for cocotb; no logic.
// Latency: that of acg_cordic_vec (ITER + 1 cycles).
// Handshakes: valid only.
module acg_cc_cordic_tb #(
    parameter  int unsigned IN_W  = 16,
    parameter  int unsigned ITER  = 16,
    parameter  int unsigned PH_W  = 16,
    parameter  int unsigned GUARD = 2,
    localparam int unsigned MAG_W = IN_W + 2
) (
    // Clock and reset
    input  logic                    clk,
    input  logic                    rst_n,
    // Input vector
    input  logic                    in_valid,
    input  logic signed [ IN_W-1:0] x,
    input  logic signed [ IN_W-1:0] y,
    input  logic        [     15:0] in_tag,
    // Result
    output logic                    out_valid,
    output logic        [MAG_W-1:0] mag,
    output logic signed [ PH_W-1:0] phase,
    output logic        [     15:0] out_tag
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

  typedef logic [15:0] tag_t;

  acg_cordic_vec #(
      .IN_W (IN_W),
      .ITER (ITER),
      .PH_W (PH_W),
      .GUARD(GUARD),
      .tag_t(tag_t)
  ) u_dut (
      .clk_i  (clk_g),
      .rst_ni (rst_n),
      .valid_i(in_valid),
      .x_i    (x),
      .y_i    (y),
      .tag_i  (in_tag),
      .valid_o(out_valid),
      .mag_o  (mag),
      .phase_o(phase),
      .tag_o  (out_tag)
  );

endmodule
