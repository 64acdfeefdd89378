// acg_tb_clk_rst: clock hold and reset arm of one clock domain of a testbench wrapper.
// Function: the simulator's random initial state may start clk_i high, which it takes as a
//   rising edge at time 0 with random inputs, and leaves asynchronously reset flops random
//   until their reset acts. CLK_HOLD = 1: clk_o is clk_i held low until the first falling
//   edge of clk_i with arm_i high; CLK_HOLD = 0: clk_o is clk_i. rst_no is rst_ni gated by
//   arm_i: RST_EDGE_ON_ARM = 0 holds it low (asserted) until arm_i rises (rst_ni & arm_i);
//   RST_EDGE_ON_ARM = 1 holds it high until arm_i rises (rst_ni | ~arm_i), so that arming
//   with rst_ni low gives the asynchronous reset a falling edge. Without a reset arm the
//   wrapper ties arm_i to 1: rst_no is then rst_ni and the clock runs from the first falling
//   edge. An output that the parameters make a copy of its input may be left open.
// Latency: none (clk_o and rst_no are combinational from clk_i, rst_ni and arm_i).
// Handshakes: none. arm_i is a variable of the wrapper (rst_arm, written by the test): 0
//   from time 0 by its declaration initializer, set once the test has driven the resets low,
//   never cleared; a later reset (reset under traffic) comes from rst_ni alone.
module acg_tb_clk_rst #(
    // Hold clk_o low until the first falling edge of clk_i with arm_i high
    parameter bit CLK_HOLD        = 1'b1,
    // Reset released (1) or asserted (0) until arm_i rises
    parameter bit RST_EDGE_ON_ARM = 1'b0
) (
    // Reset arm from the test
    input  logic arm_i,
    // Clock and reset driven by the test
    input  logic clk_i,
    input  logic rst_ni,
    // Clock and reset of the units
    output logic clk_o,
    output logic rst_no
);

  if (CLK_HOLD) begin : g_hold
    // Set on a falling edge (clk_i low), so that the first rising edge of clk_o is a rising
    // edge of clk_i driven by the test after the arm.
    logic clk_run;
    initial clk_run = 1'b0;
    always @(negedge clk_i) begin
      if (arm_i) begin
        clk_run <= 1'b1;
      end
    end
    assign clk_o = clk_i & clk_run;
  end else begin : g_pass
    assign clk_o = clk_i;
  end

  if (RST_EDGE_ON_ARM) begin : g_rst_edge
    assign rst_no = rst_ni | ~arm_i;
  end else begin : g_rst_hold
    assign rst_no = rst_ni & arm_i;
  end

  // The test arms the gate once, with the reset driven low (asserted), and never clears it
  // (a tied arm_i has no edge).
  always @(posedge arm_i) begin
    a_arm_in_reset :
    assert (!rst_ni)
    else $error("acg_tb_clk_rst: rst_arm set with rst_ni high");
  end
  always @(negedge arm_i) begin
    a_arm_held :
    assert (arm_i)
    else $error("acg_tb_clk_rst: rst_arm cleared");
  end

endmodule
