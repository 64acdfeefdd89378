// acg_code_lfsr_prep: prepared terms of a dual LFSR for a multi-step advance of STEPS chips.
// Function: the tap rows of both registers (acg_codegen_pkg::lfsr_tap_rows, rows 0 ..
//   STEPS - 1), the feedback bits of steps 1 .. STEPS from INIT, and the short-cycle
//   pattern mult_o[r][v] (v = 0 .. STEPS - 1 is a multiple of SHORT). These registers are
//   what acg_code_lfsr_adv needs beside the state (doc/units/codegen.rst, LFSR multi-step).
// Latency: prep_i in cycle P0 registers the tap rows, P1 the INIT feedback bits and the
//   short-cycle pattern; done_o is high from P2 until the next prep_i.
// Handshakes: none. The configuration is stable from prep_i until the context is released.
module acg_code_lfsr_prep
  import acg_codegen_pkg::*;
#(
    parameter type         lfsr_cfg_t = acg_codegen_pkg::acg_lfsr_cfg_t,
    parameter int unsigned STEPS      = MAX_STEP
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Configuration of both registers
    input  lfsr_cfg_t [1:0]                        cfg_i,
    // Preparation
    input  logic                                   prep_i,
    output logic                                   done_o,
    // Prepared terms
    output logic      [1:0][STEPS-1:0][LFSR_W-1:0] rows_o,
    output logic      [1:0][STEPS-1:0]             init_fb_o,
    output logic      [1:0][STEPS-1:0]             mult_o
);

  if ((STEPS < 1) || (STEPS > MAX_STEP)) begin : g_par_check
    $error("acg_code_lfsr_prep: STEPS must be 1 .. 8");
  end

  logic [1:0][STEPS-1:0][LFSR_W-1:0] rows_q;
  logic [1:0][STEPS-1:0]             init_fb_q;  // feedback bits of steps 1 .. STEPS from INIT
  logic [1:0][STEPS-1:0]             mult_q;  // mult_q[v]: v is a multiple of SHORT
  logic                              ph1_q;
  logic                              done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ph1_q  <= 1'b0;
      done_q <= 1'b0;
    end else begin
      ph1_q <= prep_i;
      if (prep_i) begin
        done_q <= 1'b0;
      end else if (ph1_q) begin
        done_q <= 1'b1;
      end
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_prep
    logic [MAX_STEP-1:0][LFSR_W-1:0] rows_d;
    logic [   STEPS-1:0]             init_fb_d;
    logic [   STEPS-1:0]             mult_d;

    assign rows_d = lfsr_tap_rows(cfg_i[r].fb);
    // Rows past STEPS belong to longer advances.
    if (STEPS < MAX_STEP) begin : g_unused_rows
      logic unused_rows;
      assign unused_rows = ^rows_d[MAX_STEP-1:STEPS];
    end

    always_comb begin
      for (int unsigned t = 0; t < STEPS; t++) begin
        init_fb_d[t] = ^(rows_q[r][t] & cfg_i[r].init);
      end
    end

    // v (1 .. STEPS - 1) is a multiple of SHORT when SHORT is one of the divisors of v.
    assign mult_d[0] = 1'b1;
    for (genvar v = 1; v < STEPS; v++) begin : g_mult
      logic [v:1] is_div;
      for (genvar d = 1; d <= v; d++) begin : g_div
        if ((v % d) == 0) begin : g_yes
          assign is_div[d] = (cfg_i[r].short_len == LFSR_W'(d));
        end else begin : g_no
          assign is_div[d] = 1'b0;
        end
      end
      assign mult_d[v] = |is_div;
    end

    always_ff @(posedge clk_i) begin
      if (prep_i) begin
        rows_q[r] <= rows_d[STEPS-1:0];
      end
      if (ph1_q) begin
        init_fb_q[r] <= init_fb_d;
        mult_q[r]    <= mult_d;
      end
    end
  end

  assign done_o    = done_q;
  assign rows_o    = rows_q;
  assign init_fb_o = init_fb_q;
  assign mult_o    = mult_q;

endmodule
