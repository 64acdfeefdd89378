// acg_code_lfsr_ffwd: channel-start run of a dual Fibonacci LFSR, up to 8 chips a cycle.
// Function: one step of the start run of the context bank that is being prepared (the
//   generator has one, shared by its two banks: one context is prepared at a time). From the
//   bank's state, counters, chips to the code end, window and chips still to run, it gives
//   the chips advanced this cycle, d = min(8, chips to run, chips to the code end, chips to
//   each register's short-cycle restart), and the state, counters, chips to the code end and
//   window after d steps, the d new chips entering the window at the top. A restart (code
//   end: both registers, SHORT: one register) thus falls on the last step of a cycle, where
//   it loads INIT. The feedback bits come from the bank's tap rows of STEPS steps, applied
//   MAX_STEP / STEPS times in a chain.
// Latency: combinational; the bank loads the results at the clock edge.
// Handshakes: none (clk_i, rst_ni and adv_i serve the assertions only).
module acg_code_lfsr_ffwd
  import acg_codegen_pkg::*;
#(
    parameter  type         lfsr_cfg_t = acg_codegen_pkg::acg_lfsr_cfg_t,
    parameter  int unsigned STEPS      = MAX_STEP,
    localparam int unsigned CIW        = acg_pkg::CODE_IDX_W,
    localparam int unsigned RUN_W      = CIW + 1
) (
    // Clock and reset (assertions)
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Configuration of the bank being prepared
    input  lfsr_cfg_t [       1:0]                         cfg_i,
    input  logic      [   CIW-1:0]                         code_len_i,
    input  logic      [       1:0][ STEPS-1:0][LFSR_W-1:0] rows_i,
    // Present state of the bank
    input  logic                                           adv_i,
    input  logic      [       1:0][LFSR_W-1:0]             state_i,
    input  logic      [       1:0][LFSR_W-1:0]             cnt_i,
    input  logic      [   CIW-1:0]                         to_end_i,    // CODE_LEN - head index
    input  logic      [ WIN_W-1:0]                         win_i,
    input  logic      [ RUN_W-1:0]                         run_i,       // chips still to run
    // State after this cycle's steps
    output logic      [STEP_W-1:0]                         steps_o,
    output logic      [       1:0][LFSR_W-1:0]             state_d_o,
    output logic      [       1:0][LFSR_W-1:0]             cnt_d_o,
    output logic      [   CIW-1:0]                         to_end_d_o,
    output logic      [ WIN_W-1:0]                         win_d_o
);

  localparam int unsigned NST = MAX_STEP / STEPS;  // stages of STEPS steps

  if ((STEPS < 1) || ((MAX_STEP % STEPS) != 0)) begin : g_par_check
    $error("acg_code_lfsr_ffwd: STEPS must divide 8");
  end

  typedef logic [LFSR_W-1:0] vec_t;
  typedef logic [STEP_W-1:0] step_t;

  // State after t steps from s when the feedback bits of steps 1 .. t are fbits[0 .. t-1].
  function automatic vec_t shifted(vec_t s, logic [STEPS-1:0] fbits, int unsigned t);
    vec_t v;
    for (int unsigned b = 0; b < LFSR_W; b++) begin
      v[b] = (b < t) ? fbits[t-1-b] : s[b-t];
    end
    return v;
  endfunction

  vec_t  [         1:0][     NST:0]            stage_state;  // state after s * STEPS steps
  logic  [         1:0][   NST-1:0][STEPS-1:0] fbit;  // feedback bits of stage s
  vec_t  [         1:0][MAX_STEP:0]            seq_state;  // state after t steps, no restart
  logic  [MAX_STEP-1:0]                        chips;  // chip of code index head + u
  logic                                        end_near;
  logic  [         1:0]                        short_near;
  vec_t  [         1:0]                        short_dist;
  logic                                        run_near;
  step_t                                       steps;
  logic                                        code_rst;
  logic  [         1:0]                        reg_rst;

  // ------------------------------------------------------------------------------------------
  // Steps this cycle: 8, or fewer to end the run or to stop at the next restart.
  // ------------------------------------------------------------------------------------------
  assign run_near = (run_i <= RUN_W'(MAX_STEP));
  assign end_near = (to_end_i <= CIW'(MAX_STEP));
  for (genvar r = 0; r < 2; r++) begin : g_short
    assign short_dist[r] = cfg_i[r].short_len - cnt_i[r];
    assign short_near[r] = (cfg_i[r].short_len != '0) && (short_dist[r] != '0) &&
        (short_dist[r] <= LFSR_W'(MAX_STEP));
  end

  always_comb begin
    steps = step_t'(MAX_STEP);
    if (run_near && (step_t'(run_i) < steps)) begin
      steps = step_t'(run_i);
    end
    if (end_near && (step_t'(to_end_i) < steps)) begin
      steps = step_t'(to_end_i);
    end
    for (int unsigned r = 0; r < 2; r++) begin
      if (short_near[r] && (step_t'(short_dist[r]) < steps)) begin
        steps = step_t'(short_dist[r]);
      end
    end
  end

  assign code_rst = end_near && (steps == step_t'(to_end_i));
  for (genvar r = 0; r < 2; r++) begin : g_rst
    assign reg_rst[r] = code_rst || (short_near[r] && (steps == step_t'(short_dist[r])));
  end

  // ------------------------------------------------------------------------------------------
  // States after 0 .. 8 steps without a restart: NST stages of STEPS feedback bits, each a
  // parity of the stage's starting state with a tap row.
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < 2; r++) begin : g_seq
    assign stage_state[r][0] = state_i[r];
    for (genvar s = 0; s < NST; s++) begin : g_stage
      always_comb begin
        for (int unsigned t = 0; t < STEPS; t++) begin
          fbit[r][s][t] = ^(rows_i[r][t] & stage_state[r][s]);
        end
      end
      assign stage_state[r][s+1] = shifted(stage_state[r][s], fbit[r][s], STEPS);
    end

    always_comb begin
      for (int unsigned t = 0; t <= MAX_STEP; t++) begin
        if (t == MAX_STEP) begin
          seq_state[r][t] = stage_state[r][NST];
        end else begin
          seq_state[r][t] = shifted(stage_state[r][t/STEPS], fbit[r][t/STEPS], t % STEPS);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < MAX_STEP; u++) begin
      chips[u] = (^(seq_state[0][u] & cfg_i[0].out)) ^ (^(seq_state[1][u] & cfg_i[1].out));
    end
  end

  // ------------------------------------------------------------------------------------------
  // State after the steps
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < 2; r++) begin : g_out
    assign state_d_o[r] = reg_rst[r] ? cfg_i[r].init : seq_state[r][steps];
    assign cnt_d_o[r]   = reg_rst[r] ? '0 : cnt_i[r] + LFSR_W'(steps);
  end

  assign to_end_d_o = code_rst ? code_len_i : to_end_i - CIW'(steps);
  assign win_d_o    = WIN_W'({chips, win_i} >> steps);
  assign steps_o    = steps;

  // Assertions
`ifndef SYNTHESIS
  a_run_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (run_i != '0))
  else $error("acg_code_lfsr_ffwd: start run with no chips left");

  a_to_end_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (to_end_i != '0))
  else $error("acg_code_lfsr_ffwd: head index past CODE_LEN");

  a_steps_made :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (steps != '0))
  else $error("acg_code_lfsr_ffwd: start run made no step");
`endif

endmodule
