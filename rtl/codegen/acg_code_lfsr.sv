// acg_code_lfsr: dual Fibonacci LFSR with a multi-step advance of 0 .. 8 chips a cycle.
// Function: p[i] = out_1(S_1(i)) XOR out_2(S_2(i)) (doc/formats.rst, Primary code chips).
//   Both registers restart from INIT when the chip index reaches CODE_LEN; a register with
//   SHORT != 0 also restarts when its counter (chips since its last restart) reaches SHORT.
//   The state after t = 1 .. 8 steps is not a serial chain: at preparation the tap rows
//   (the feedback bit of step t as a parity over the present state) and the first eight
//   feedback bits from INIT are computed and registered; at run time every step's feedback
//   is one parity of at most 14 bits, restarts select the INIT sequence, and the state
//   after steps_i steps is selected.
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
  typedef logic [STEP_W-1:0] step_t;

  // Tap rows: row t - 1 holds the coefficients, over the present state, of the feedback bit
  // produced by step t: f_1 = FB; f_(t+1) = (FB >> t) XOR the rows f_(t-b) of the stages
  // b < t that FB selects (stage b + 1 holds f_(t-b) after t steps).
  function automatic vec_t [MAX_STEP-1:0] tap_rows(vec_t fb);
    vec_t [MAX_STEP-1:0] rows;
    rows[0] = fb;
    for (int unsigned t = 1; t < MAX_STEP; t++) begin
      rows[t] = fb >> t;
      for (int unsigned b = 0; b < t; b++) begin
        if (fb[b]) begin
          rows[t] = rows[t] ^ rows[t-1-b];
        end
      end
    end
    return rows;
  endfunction

  // State after t steps from s when the feedback bits of steps 1 .. t are fbits[0 .. t-1]:
  // stage b + 1 holds fbits[t - 1 - b] for b < t and s[b - t] otherwise.
  function automatic vec_t shifted(vec_t s, logic [MAX_STEP-1:0] fbits, int unsigned t);
    vec_t v;
    for (int unsigned b = 0; b < LFSR_W; b++) begin
      v[b] = (b < t) ? fbits[t-1-b] : s[b-t];
    end
    return v;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Preparation registers
  // ------------------------------------------------------------------------------------------
  vec_t  [    1:0][MAX_STEP-1:0] rows_q;
  logic  [    1:0][MAX_STEP-1:0] init_fb_q;  // feedback bits of steps 1 .. 8 from INIT
  logic  [    1:0][MAX_STEP-1:0] mult_q;  // mult_q[v]: v is a multiple of SHORT
  logic                          ph1_q;
  logic                          done_q;

  // ------------------------------------------------------------------------------------------
  // Run-time state and next-state signals
  // ------------------------------------------------------------------------------------------
  vec_t  [    1:0]               state_q;
  vec_t  [    1:0]               cnt_q;
  logic  [CIW-1:0]               to_end_q;  // CODE_LEN - head index, 1 .. CODE_LEN

  logic  [    1:0][MAX_STEP-1:0] fbit;  // feedback bits of steps 1 .. 8
  vec_t  [    1:0][  MAX_STEP:0] seq_state;  // state after t steps, t = 0 .. 8
  vec_t  [    1:0][  MAX_STEP:0] seq_cnt;
  logic  [    1:0][  MAX_STEP:1] restart;  // step t restarts the register
  step_t [    1:0][  MAX_STEP:0] last_rst;  // last restarting step <= t, 0 = none
  logic                          code_near;  // the code restart is within 8 steps
  step_t                         code_step;  // step of the code restart
  logic  [    1:0]               short_near;
  step_t [    1:0]               short_step;  // first short-cycle restart
  vec_t  [    1:0]               short_dist;
  logic  [CIW-1:0]               to_end_d;
  vec_t  [    1:0][  MAX_STEP:0] init_seq;  // state t steps after a restart

  // ------------------------------------------------------------------------------------------
  // Preparation (P0: tap rows; P1: INIT sequence and short-cycle pattern)
  // ------------------------------------------------------------------------------------------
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
    logic [MAX_STEP-1:0] init_fb_d;
    logic [MAX_STEP-1:0] mult_d;

    always_comb begin
      for (int unsigned t = 0; t < MAX_STEP; t++) begin
        init_fb_d[t] = ^(rows_q[r][t] & cfg_i[r].init);
      end
    end

    // v (1 .. 7) is a multiple of SHORT when SHORT is one of the divisors of v.
    assign mult_d[0] = 1'b1;
    for (genvar v = 1; v < MAX_STEP; v++) begin : g_mult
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
        rows_q[r] <= tap_rows(cfg_i[r].fb);
      end
      if (ph1_q) begin
        init_fb_q[r] <= init_fb_d;
        mult_q[r]    <= mult_d;
      end
    end
  end

  assign prep_done_o = done_q;

  // ------------------------------------------------------------------------------------------
  // Restart steps: the code restart at step to_end (both registers), short-cycle restarts at
  // SHORT - cnt and every SHORT steps after it, and after a code restart every SHORT steps.
  // ------------------------------------------------------------------------------------------
  assign code_near   = (to_end_q <= CIW'(MAX_STEP));
  assign code_step   = step_t'(to_end_q);

  for (genvar r = 0; r < 2; r++) begin : g_restart
    assign short_dist[r] = cfg_i[r].short_len - cnt_q[r];
    assign short_near[r] = (cfg_i[r].short_len != '0) && (short_dist[r] <= LFSR_W'(MAX_STEP));
    assign short_step[r] = step_t'(short_dist[r]);

    always_comb begin
      for (int unsigned t = 1; t <= MAX_STEP; t++) begin
        if (code_near && (step_t'(t) >= code_step)) begin
          restart[r][t] = mult_q[r][3'(step_t'(t)-code_step)];
        end else begin
          restart[r][t] = short_near[r] && (step_t'(t) >= short_step[r]) &&
              mult_q[r][3'(step_t'(t)-short_step[r])];
        end
      end
    end

    always_comb begin
      last_rst[r][0] = '0;
      for (int unsigned t = 1; t <= MAX_STEP; t++) begin
        last_rst[r][t] = restart[r][t] ? step_t'(t) : last_rst[r][t-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // States after 0 .. 8 steps
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < 2; r++) begin : g_seq
    always_comb begin
      for (int unsigned t = 0; t < MAX_STEP; t++) begin
        fbit[r][t] = ^(rows_q[r][t] & state_q[r]);
      end
    end

    always_comb begin
      for (int unsigned u = 0; u <= MAX_STEP; u++) begin
        init_seq[r][u] = shifted(cfg_i[r].init, init_fb_q[r], u);
      end
    end

    always_comb begin
      for (int unsigned t = 0; t <= MAX_STEP; t++) begin
        if (last_rst[r][t] != '0) begin
          seq_state[r][t] = init_seq[r][4'(step_t'(t)-last_rst[r][t])];
          seq_cnt[r][t]   = LFSR_W'(step_t'(t) - last_rst[r][t]);
        end else begin
          seq_state[r][t] = shifted(state_q[r], fbit[r], t);
          seq_cnt[r][t]   = cnt_q[r] + LFSR_W'(t);
        end
      end
    end
  end

  // Chip u comes from the state after u steps.
  always_comb begin
    for (int unsigned u = 0; u < MAX_STEP; u++) begin
      chips_o[u] = (^(seq_state[0][u] & cfg_i[0].out)) ^ (^(seq_state[1][u] & cfg_i[1].out));
    end
  end

  assign to_end_d = (code_near && (steps_i >= code_step)) ?
      code_len_i - CIW'(steps_i - code_step) : to_end_q - CIW'(steps_i);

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
      for (int unsigned r = 0; r < 2; r++) begin
        state_q[r] <= seq_state[r][steps_i];
        cnt_q[r]   <= seq_cnt[r][steps_i];
      end
      to_end_q <= to_end_d;
    end
  end

  assign state_o = state_q;
  assign cnt_o   = cnt_q;

  // Assertions
`ifndef SYNTHESIS
  a_steps_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (steps_i <= STEP_W'(MAX_STEP)))
  else $error("acg_code_lfsr: more than 8 steps in one cycle");

  a_adv_prepared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i |-> (done_q && !ld_ctx_i && !ld_pos_i))
  else $error("acg_code_lfsr: advance before preparation or during a load");

  // Cover points
  cp_lfsr_short_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i && short_near[0] && (short_step[0] <= steps_i) &&
      !(code_near && (code_step <= short_step[0])));

  cp_lfsr_code_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i && code_near && (code_step <= steps_i) && (steps_i > 1));

  a_to_end_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adv_i |-> (to_end_q != '0))
  else $error("acg_code_lfsr: head index past CODE_LEN");
`endif

endmodule
