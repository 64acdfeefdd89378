// acg_code_lfsr: dual Fibonacci LFSR with a multi-step advance of 0 .. 8 chips a cycle (the
//   acquisition code feeder's source).
// Function: p[i] = out_1(S_1(i)) XOR out_2(S_2(i)) (doc/formats.rst, Primary code chips).
//   The state registers, the prepared terms (acg_code_lfsr_prep: tap rows, INIT feedback
//   bits, short-cycle pattern) and the advance (acg_code_lfsr_adv: restarts at CODE_LEN and
//   at SHORT, state after steps_i steps).
// Latency: prep_i in cycle P0 registers the tap rows, P1 the INIT sequence and the
//   short-cycle pattern; prep_done_o is high from P2 until the next prep_i. Loads and adv_i
//   act at the clock edge; chips_o and the state outputs are combinational from registers.
// Handshakes: none. adv_i only with prep_done_o; the configuration is stable from prep_i
//   until the context is released.
module acg_code_lfsr
  import acg_codegen_pkg::*;
#(
    parameter  type         lfsr_cfg_t = acg_codegen_pkg::acg_lfsr_cfg_t,
    localparam int unsigned CIW        = acg_pkg::CODE_IDX_W
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Configuration: both registers and the code length
    input  lfsr_cfg_t [         1:0]             cfg_i,
    input  logic      [     CIW-1:0]             code_len_i,
    // Preparation of the tap rows
    input  logic                                 prep_i,
    output logic                                 prep_done_o,
    // State load from the context (states and counters at the head)
    input  logic                                 ld_ctx_i,
    input  logic      [         1:0][LFSR_W-1:0] ld_state_i,
    input  logic      [         1:0][LFSR_W-1:0] ld_cnt_i,
    // Head position: code index ld_head_i, or with ld_init_i a restart at code index 0
    input  logic                                 ld_pos_i,
    input  logic                                 ld_init_i,
    input  logic      [     CIW-1:0]             ld_head_i,
    // Advance by steps_i chips (0 .. 8)
    input  logic                                 adv_i,
    input  logic      [  STEP_W-1:0]             steps_i,
    // Chips at the head: chips_o[u] is the chip of code index head + u
    output logic      [MAX_STEP-1:0]             chips_o,
    // Present state at the head
    output logic      [         1:0][LFSR_W-1:0] state_o,
    output logic      [         1:0][LFSR_W-1:0] cnt_o
);

  typedef logic [LFSR_W-1:0] vec_t;

  vec_t [    1:0][MAX_STEP-1:0] rows;
  logic [    1:0][MAX_STEP-1:0] init_fb;
  logic [    1:0][MAX_STEP-1:0] mult;
  vec_t [    1:0]               state_q;
  vec_t [    1:0]               cnt_q;
  logic [CIW-1:0]               to_end_q;  // CODE_LEN - head index, 1 .. CODE_LEN
  vec_t [    1:0]               state_d;
  vec_t [    1:0]               cnt_d;
  logic [CIW-1:0]               to_end_d;

  acg_code_lfsr_prep #(
      .lfsr_cfg_t(lfsr_cfg_t),
      .STEPS     (MAX_STEP)
  ) u_prep (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_i    (cfg_i),
      .prep_i   (prep_i),
      .done_o   (prep_done_o),
      .rows_o   (rows),
      .init_fb_o(init_fb),
      .mult_o   (mult)
  );

  acg_code_lfsr_adv #(
      .lfsr_cfg_t(lfsr_cfg_t),
      .STEPS     (MAX_STEP)
  ) u_adv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .code_len_i(code_len_i),
      .rows_i    (rows),
      .init_fb_i (init_fb),
      .mult_i    (mult),
      .state_i   (state_q),
      .cnt_i     (cnt_q),
      .to_end_i  (to_end_q),
      .adv_i     (adv_i),
      .steps_i   (steps_i),
      .chips_o   (chips_o),
      .state_d_o (state_d),
      .cnt_d_o   (cnt_d),
      .to_end_d_o(to_end_d)
  );

  // ------------------------------------------------------------------------------------------
  // State registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (ld_ctx_i) begin
      state_q <= ld_state_i;
      cnt_q   <= ld_cnt_i;
    end else if (ld_pos_i) begin
      if (ld_init_i) begin
        for (int unsigned r = 0; r < 2; r++) begin
          state_q[r] <= cfg_i[r].init;
          cnt_q[r]   <= '0;
        end
      end
      to_end_q <= ld_init_i ? code_len_i : code_len_i - ld_head_i;
    end else if (adv_i) begin
      state_q  <= state_d;
      cnt_q    <= cnt_d;
      to_end_q <= to_end_d;
    end
  end

  assign state_o = state_q;
  assign cnt_o   = cnt_q;

  // Assertions
`ifndef SYNTHESIS
  a_adv_prepared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i |-> (prep_done_o && !ld_ctx_i && !ld_pos_i))
  else $error("acg_code_lfsr: advance before preparation or during a load");
`endif

endmodule
