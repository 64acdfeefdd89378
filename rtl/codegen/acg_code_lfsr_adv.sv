// acg_code_lfsr_adv: multi-step advance of a dual Fibonacci LFSR by 0 .. STEPS chips.
// Function: p[i] = out_1(S_1(i)) XOR out_2(S_2(i)) (doc/formats.rst, Primary code chips).
//   From the present state, counters and chips to the code end, and the prepared terms of
//   acg_code_lfsr_prep: the chips of code index head + u (u = 0 .. STEPS - 1) and the state,
//   counters and chips to the code end after steps_i steps. Both registers restart from INIT
//   when the chip index reaches CODE_LEN; a register with SHORT != 0 also restarts when its
//   counter (chips since its last restart) reaches SHORT. Every step's feedback is one
//   parity of at most 14 bits over the present state (tap rows); restarts select states of
//   the INIT sequence.
// Latency: combinational; the owner of the state registers loads the results.
// Handshakes: none (clk_i, rst_ni and adv_i serve the assertions and cover points only).
module acg_code_lfsr_adv
  import acg_codegen_pkg::*;
#(
    parameter  type         lfsr_cfg_t = acg_codegen_pkg::acg_lfsr_cfg_t,
    parameter  int unsigned STEPS      = MAX_STEP,
    localparam int unsigned CIW        = acg_pkg::CODE_IDX_W
) (
    // Clock and reset (assertions)
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Configuration: both registers and the code length
    input  lfsr_cfg_t [       1:0]                         cfg_i,
    input  logic      [   CIW-1:0]                         code_len_i,
    // Prepared terms (acg_code_lfsr_prep)
    input  logic      [       1:0][ STEPS-1:0][LFSR_W-1:0] rows_i,
    input  logic      [       1:0][ STEPS-1:0]             init_fb_i,
    input  logic      [       1:0][ STEPS-1:0]             mult_i,
    // Present state at the head
    input  logic      [       1:0][LFSR_W-1:0]             state_i,
    input  logic      [       1:0][LFSR_W-1:0]             cnt_i,
    input  logic      [   CIW-1:0]                         to_end_i,    // CODE_LEN - head index
    // Advance
    input  logic                                           adv_i,
    input  logic      [STEP_W-1:0]                         steps_i,
    // Chips at the head: chips_o[u] is the chip of code index head + u
    output logic      [ STEPS-1:0]                         chips_o,
    // State after steps_i steps
    output logic      [       1:0][LFSR_W-1:0]             state_d_o,
    output logic      [       1:0][LFSR_W-1:0]             cnt_d_o,
    output logic      [   CIW-1:0]                         to_end_d_o
);

  localparam int unsigned IW = (STEPS > 1) ? $clog2(STEPS) : 1;  // 0 .. STEPS - 1

  if ((STEPS < 1) || (STEPS > MAX_STEP)) begin : g_par_check
    $error("acg_code_lfsr_adv: STEPS must be 1 .. 8");
  end

  typedef logic [LFSR_W-1:0] vec_t;
  typedef logic [STEP_W-1:0] step_t;

  // State after t steps from s when the feedback bits of steps 1 .. t are fbits[0 .. t-1]:
  // stage b + 1 holds fbits[t - 1 - b] for b < t and s[b - t] otherwise.
  function automatic vec_t shifted(vec_t s, logic [STEPS-1:0] fbits, int unsigned t);
    vec_t v;
    for (int unsigned b = 0; b < LFSR_W; b++) begin
      v[b] = (b < t) ? fbits[t-1-b] : s[b-t];
    end
    return v;
  endfunction

  logic  [1:0][STEPS-1:0] fbit;  // feedback bits of steps 1 .. STEPS
  vec_t  [1:0][  STEPS:0] seq_state;  // state after t steps, t = 0 .. STEPS
  vec_t  [1:0][  STEPS:0] seq_cnt;
  logic  [1:0][  STEPS:1] restart;  // step t restarts the register
  step_t [1:0][  STEPS:0] last_rst;  // last restarting step <= t, 0 = none
  logic                   code_near;  // the code restart is within STEPS steps
  step_t                  code_step;  // step of the code restart
  logic  [1:0]            short_near;
  step_t [1:0]            short_step;  // first short-cycle restart
  vec_t  [1:0]            short_dist;
  vec_t  [1:0][  STEPS:0] init_seq;  // state t steps after a restart

  // ------------------------------------------------------------------------------------------
  // Restart steps: the code restart at step to_end (both registers), short-cycle restarts at
  // SHORT - cnt and every SHORT steps after it, and after a code restart every SHORT steps.
  // ------------------------------------------------------------------------------------------
  assign code_near = (to_end_i <= CIW'(STEPS));
  assign code_step = step_t'(to_end_i);

  for (genvar r = 0; r < 2; r++) begin : g_restart
    assign short_dist[r] = cfg_i[r].short_len - cnt_i[r];
    assign short_near[r] = (cfg_i[r].short_len != '0) && (short_dist[r] <= LFSR_W'(STEPS));
    assign short_step[r] = step_t'(short_dist[r]);

    always_comb begin
      for (int unsigned t = 1; t <= STEPS; t++) begin
        if (code_near && (step_t'(t) >= code_step)) begin
          restart[r][t] = mult_i[r][IW'(step_t'(t)-code_step)];
        end else begin
          restart[r][t] = short_near[r] && (step_t'(t) >= short_step[r]) &&
              mult_i[r][IW'(step_t'(t)-short_step[r])];
        end
      end
    end

    always_comb begin
      last_rst[r][0] = '0;
      for (int unsigned t = 1; t <= STEPS; t++) begin
        last_rst[r][t] = restart[r][t] ? step_t'(t) : last_rst[r][t-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // States after 0 .. STEPS steps
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < 2; r++) begin : g_seq
    always_comb begin
      for (int unsigned t = 0; t < STEPS; t++) begin
        fbit[r][t] = ^(rows_i[r][t] & state_i[r]);
      end
    end

    always_comb begin
      for (int unsigned u = 0; u <= STEPS; u++) begin
        init_seq[r][u] = shifted(cfg_i[r].init, init_fb_i[r], u);
      end
    end

    always_comb begin
      for (int unsigned t = 0; t <= STEPS; t++) begin
        if (last_rst[r][t] != '0) begin
          seq_state[r][t] = init_seq[r][step_t'(t)-last_rst[r][t]];
          seq_cnt[r][t]   = LFSR_W'(step_t'(t) - last_rst[r][t]);
        end else begin
          seq_state[r][t] = shifted(state_i[r], fbit[r], t);
          seq_cnt[r][t]   = cnt_i[r] + LFSR_W'(t);
        end
      end
    end
  end

  // Chip u comes from the state after u steps.
  always_comb begin
    for (int unsigned u = 0; u < STEPS; u++) begin
      chips_o[u] = (^(seq_state[0][u] & cfg_i[0].out)) ^ (^(seq_state[1][u] & cfg_i[1].out));
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_out
    assign state_d_o[r] = seq_state[r][steps_i];
    assign cnt_d_o[r]   = seq_cnt[r][steps_i];
  end

  assign to_end_d_o = (code_near && (steps_i >= code_step)) ?
      code_len_i - CIW'(steps_i - code_step) : to_end_i - CIW'(steps_i);

  // Assertions
`ifndef SYNTHESIS
  a_steps_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (steps_i <= STEP_W'(STEPS)))
  else $error("acg_code_lfsr_adv: more steps than STEPS in one cycle");

  a_to_end_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (to_end_i != '0))
  else $error("acg_code_lfsr_adv: head index past CODE_LEN");

  // Cover points
  cp_lfsr_short_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i && short_near[0] && (short_step[0] <= steps_i) &&
      !(code_near && (code_step <= short_step[0])));

  cp_lfsr_code_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i && code_near && (code_step <= steps_i) && (steps_i > 1));
`endif

endmodule
