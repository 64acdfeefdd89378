// acg_cc_div_tb: test wrapper of acg_div (II = 0) or acg_div_iter (II >= 1) with a 16-bit tag.
// Function: flat ports for cocotb; no logic.
// Latency: that of the divider (Q_W + 2 cycles).
// Handshakes: valid only; with II >= 1 at most one input per II cycles.
module acg_cc_div_tb #(
    parameter int unsigned NUM_W = 32,
    parameter int unsigned DEN_W = 32,
    parameter int unsigned Q_W   = 32,
    parameter int unsigned FRAC  = 16,
    parameter int unsigned II    = 0
) (
    // Clock and reset
    input  logic                    clk,
    input  logic                    rst_n,
    // Operands
    input  logic                    in_valid,
    input  logic signed [NUM_W-1:0] num,
    input  logic        [DEN_W-1:0] den,
    input  logic        [     15:0] in_tag,
    // Result
    output logic                    out_valid,
    output logic signed [  Q_W-1:0] quo,
    output logic                    sat,
    output logic                    div_by_zero,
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

  if (II == 0) begin : g_pipe
    acg_div #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .Q_W  (Q_W),
        .FRAC (FRAC),
        .tag_t(tag_t)
    ) u_dut (
        .clk_i        (clk_g),
        .rst_ni       (rst_n),
        .valid_i      (in_valid),
        .num_i        (num),
        .den_i        (den),
        .tag_i        (in_tag),
        .valid_o      (out_valid),
        .quo_o        (quo),
        .sat_o        (sat),
        .div_by_zero_o(div_by_zero),
        .tag_o        (out_tag)
    );
  end else begin : g_iter
    acg_div_iter #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .Q_W  (Q_W),
        .FRAC (FRAC),
        .II   (II),
        .tag_t(tag_t)
    ) u_dut (
        .clk_i        (clk_g),
        .rst_ni       (rst_n),
        .valid_i      (in_valid),
        .num_i        (num),
        .den_i        (den),
        .tag_i        (in_tag),
        .valid_o      (out_valid),
        .quo_o        (quo),
        .sat_o        (sat),
        .div_by_zero_o(div_by_zero),
        .tag_o        (out_tag)
    );
  end

endmodule
