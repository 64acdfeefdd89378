// acg_fe_nctl: notch control of one front-end port (block state of the notch cascade).
// Function: counts the 32-sample notch blocks at the cascade input; per notch holds the
//   state of the current block (engaged, TH, mode, tracking, hysteresis counters, K, STEP)
//   and computes the state of the next block after each boundary: the tracking step of the
//   block before (its gradient sign times 2**STEP), the host update taken by CMD.APPLY (at
//   block floor(n0 / 32) + 2), the monitor's automatic engage and release decision
//   (hysteresis), then starts each notch's CORDIC for the next block's coefficient. While
//   the port is disabled the next-block state follows the host registers (stream start
//   state), the current-block state (the status) keeps the stopped stream's last block, and
//   the coefficients are recomputed whenever the host frequency or K change; from the stream
//   start to block 0 the status shows the stream start state.
// Latency: the next state is computed NN + 2 or more cycles after a boundary (once every
//   notch has reported its block sign), its coefficients 10 cycles later, in any case
//   before the next boundary (a block lasts at least 32 cycles).
// Handshakes: valid only; dec_trig_i in the cycle of a block boundary (asserted).
module acg_fe_nctl #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       NN  = CFG.fe_notches,
    localparam int unsigned       NM  = (NN > 0) ? NN : 1,
    localparam int unsigned       L   = $clog2(CFG.fe_mon_points)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Control
    input logic run_i,
    input acg_fe_pkg::fe_ncfg_t host_ncfg_i,
    input acg_fe_pkg::fe_nhost_arr_t host_notch_i,
    input acg_fe_pkg::fe_ncfg_t snap_ncfg_i,
    input acg_fe_pkg::fe_nhost_arr_t snap_notch_i,
    output logic start_ready_o,
    output logic apply_done_o,
    // Cascade input (BLK stage)
    input logic blk_valid_i,
    input logic blk_apply_i,
    output logic [acg_fe_pkg::NBLK_W-1:0] blk_pos_o,
    // Notches
    output logic [NM-1:0] cs_start_o,
    output logic [NM-1:0][acg_fe_pkg::PHASE_W-1:0] cs_theta_o,
    output logic [acg_fe_pkg::NK_W-1:0] cs_k_o,
    output logic [NM-1:0] eng_next_o,
    input logic [NM-1:0] cs_busy_i,
    input logic [NM-1:0] d_valid_i,
    input logic [NM-1:0][1:0] d_i,
    // Monitor decision (entries of the group, valid from dec_trig_i to the next group)
    input logic dec_trig_i,
    input logic [2:0] dec_num_i,
    input logic [3:0][9:0] dec_bin_i,
    input logic [3:0][acg_fe_pkg::RATIO_W-1:0] dec_ratio_i,
    // Status
    output logic [NM-1:0] eng_o,
    output logic [NM-1:0][acg_fe_pkg::PHASE_W-1:0] theta_o,
    output logic [NM-1:0][1:0] mode_o,
    output logic [NM-1:0][acg_fe_pkg::NHC_W-1:0] engc_o,
    output logic [NM-1:0][acg_fe_pkg::NHC_W-1:0] relc_o,
    output logic [NM-1:0][9:0] bin_o,
    // Interference events (one-cycle pulses)
    output logic engage_evt_o,
    output logic release_evt_o
);

  import acg_fe_pkg::*;

  localparam int unsigned N = CFG.fe_mon_points;
  localparam int unsigned NENT = 4;  // reported monitor entries
  localparam int unsigned WAIT_W = 3;

  if ((NN > NOTCH_MAX) || (L < 4) || (L > 10)) begin : g_cfg_check
    $error("acg_fe_nctl: at most four notches and 16 .. 1024 monitor points");
  end

  typedef enum logic [1:0] {
    NC_IDLE,  // waiting for a block boundary
    NC_WAIT,  // waiting for every notch's block sign
    NC_CALC   // next-block state computed in this cycle
  } nc_state_e;

  // Per-notch block state
  typedef struct packed {
    logic               e;      // engaged
    logic [PHASE_W-1:0] th;     // frequency word
    logic [1:0]         mode;   // mode in effect
    logic [PHASE_W-1:0] freq;   // host frequency in effect (FORCE reload test)
    logic               track;  // tracking enabled
    logic               kill;   // a load, release or OFF at this block: no step from before
    logic [NHC_W-1:0]   engc;   // engage hysteresis count
    logic [NHC_W-1:0]   relc;   // release hysteresis count
  } nst_t;

  nc_state_e                            state_q;
  logic                                 first_calc_q;
  logic      [ NBLK_W-1:0]              pos_q;
  logic                                 boundary;
  logic                                 first_blk_q;
  logic      [ WAIT_W-1:0]              wait_q;
  nst_t      [     NM-1:0]              cur_q;
  nst_t      [     NM-1:0]              next_q;
  nst_t      [     NM-1:0]              prev_q;
  nst_t      [     NM-1:0]              calc;
  fe_ncfg_t                             ncfg_cur_q;
  fe_ncfg_t                             ncfg_next_q;
  logic      [NSTEP_W-1:0]              step_prev_q;
  fe_ncfg_t                             ncfg_calc;
  logic      [     NM-1:0]              d_have_q;
  logic      [     NM-1:0][        1:0] d_q;
  logic                                 h_wait_q;
  logic                                 h_calc_q;
  logic                                 h_done_q;
  logic                                 dec_calc_q;
  logic                                 calc_go;
  logic                                 eng_evt;
  logic                                 rel_evt;
  // While disabled: the frequency and K of the last coefficient computation per notch, and
  // whether that computation (not a running one since) holds the next-block coefficients
  logic      [     NM-1:0][PHASE_W-1:0] cs_freq_q;
  logic      [   NK_W-1:0]              cs_k_q;
  logic                                 cs_host_q;
  logic      [     NM-1:0]              cs_stale;
  logic                                 cs_idle_start;

  function automatic logic [9:0] bin_of(logic [PHASE_W-1:0] th);
    logic [PHASE_W-1:0] r;
    r = th + PHASE_W'(1 << (31 - L));
    return 10'(r >> (32 - L));
  endfunction

  function automatic logic near(logic [9:0] bin, logic [9:0] b);
    logic [9:0] dlt;
    dlt = (bin - b) & 10'(N - 1);
    return (dlt == '0) || (dlt == 10'd1) || (dlt == 10'(N - 1));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Block position and boundaries at the cascade input
  // ------------------------------------------------------------------------------------------
  assign boundary = run_i & blk_valid_i & (pos_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q       <= '0;
      first_blk_q <= 1'b1;
    end else if (!run_i) begin
      pos_q       <= '0;
      first_blk_q <= 1'b1;
    end else if (blk_valid_i) begin
      pos_q       <= pos_q + NBLK_W'(1);
      first_blk_q <= 1'b0;
    end
  end

  assign blk_pos_o = pos_q;

  // ------------------------------------------------------------------------------------------
  // Sequencer: boundary -> wait for the block signs (at least NN + 1 cycles, so that every
  // notch has taken the next-block values before they are replaced) -> compute.
  // ------------------------------------------------------------------------------------------
  assign calc_go = (state_q == NC_WAIT) && (wait_q >= WAIT_W'(NN + 1)) &&
      (&(d_have_q | {NM{first_calc_q | (NN == 0)}}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= NC_IDLE;
      wait_q  <= '0;
    end else if (!run_i) begin
      state_q <= NC_IDLE;
      wait_q  <= '0;
    end else if (boundary) begin
      state_q <= NC_WAIT;
      wait_q  <= '0;
    end else begin
      unique case (state_q)
        NC_WAIT: begin
          if (wait_q != '1) wait_q <= wait_q + WAIT_W'(1);
          if (calc_go) state_q <= NC_CALC;
        end
        NC_CALC: state_q <= NC_IDLE;
        default: state_q <= NC_IDLE;
      endcase
    end
  end

  // The first block of a stream has no block before it: its signs are not waited for.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_calc_q <= 1'b0;
    end else if (!run_i) begin
      first_calc_q <= 1'b0;
    end else if (boundary) begin
      first_calc_q <= first_blk_q;
    end
  end

  // Block signs: kept from their arrival (before or after the boundary) until consumed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_have_q <= '0;
      d_q      <= '0;
    end else if (!run_i) begin
      d_have_q <= '0;
      d_q      <= '0;
    end else begin
      for (int unsigned j = 0; j < NM; j++) begin
        if (d_valid_i[j]) begin
          d_have_q[j] <= 1'b1;
          d_q[j]      <= d_i[j];
        end else if ((state_q == NC_CALC) && !first_calc_q) begin
          d_have_q[j] <= 1'b0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Host update and monitor decision scheduling
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_wait_q   <= 1'b0;
      h_calc_q   <= 1'b0;
      h_done_q   <= 1'b0;
      dec_calc_q <= 1'b0;
    end else if (!run_i) begin
      h_wait_q   <= 1'b0;
      h_calc_q   <= 1'b0;
      h_done_q   <= 1'b0;
      dec_calc_q <= 1'b0;
    end else begin
      if (boundary) begin
        h_calc_q   <= h_wait_q;
        h_done_q   <= 1'b0;
        dec_calc_q <= dec_trig_i;
        h_wait_q   <= blk_apply_i;
      end else begin
        if (blk_valid_i && blk_apply_i) h_wait_q <= 1'b1;
        if (state_q == NC_CALC) begin
          h_done_q   <= h_calc_q;
          h_calc_q   <= 1'b0;
          dec_calc_q <= 1'b0;
        end
      end
    end
  end

  // The update's notch block has started when the boundary after its computation arrives.
  assign apply_done_o = boundary & h_done_q;

  // ------------------------------------------------------------------------------------------
  // Next-block state (NC_CALC): tracking step, host effects, monitor decision.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    logic [     NM-1:0][PHASE_W-1:0] pend;
    logic [     NM-1:0]              released;
    logic [   NENT-1:0]              claimed;
    logic [   NENT-1:0]              taken;
    logic [     NM-1:0][        9:0] bn;
    logic [RATIO_W-1:0]              rj;
    logic                            found;
    logic [        1:0]              cand;
    calc      = cur_q;
    ncfg_calc = ncfg_cur_q;
    eng_evt   = 1'b0;
    rel_evt   = 1'b0;
    released  = '0;
    claimed   = '0;
    taken     = '0;
    // 1. Tracking: TH' = TH + PEND, PEND from the block before unless this block loaded.
    for (int unsigned j = 0; j < NM; j++) begin
      pend[j] = '0;
      if (!cur_q[j].kill && prev_q[j].e && prev_q[j].track && !first_calc_q) begin
        pend[j] = PHASE_W'(signed'(d_q[j])) << step_prev_q;
      end
      calc[j].th   = cur_q[j].th + pend[j];
      calc[j].kill = 1'b0;
    end
    // 2. Host effects of an applied update.
    if (h_calc_q) begin
      ncfg_calc = snap_ncfg_i;
      for (int unsigned j = 0; j < NM; j++) begin
        calc[j].mode  = snap_notch_i[j].mode;
        calc[j].freq  = snap_notch_i[j].freq;
        calc[j].track = snap_notch_i[j].track;
        unique case (snap_notch_i[j].mode)
          NMODE_FORCE: begin
            if ((cur_q[j].mode != NMODE_FORCE) || (snap_notch_i[j].freq != cur_q[j].freq)) begin
              calc[j].e    = 1'b1;
              calc[j].th   = snap_notch_i[j].freq;
              calc[j].kill = 1'b1;
            end
          end
          NMODE_AUTO: begin
            if (cur_q[j].mode != NMODE_AUTO) begin
              calc[j].e    = 1'b0;
              calc[j].kill = 1'b1;
            end
          end
          default: begin
            calc[j].e    = 1'b0;
            calc[j].kill = 1'b1;
          end
        endcase
        if (snap_notch_i[j].mode != cur_q[j].mode) begin
          calc[j].engc = '0;
          calc[j].relc = '0;
        end
      end
    end
    // 3. Monitor decision: release, then engage on unclaimed detected entries.
    for (int unsigned j = 0; j < NM; j++) begin
      bn[j] = bin_of(calc[j].th);
    end
    if (dec_calc_q) begin
      for (int unsigned j = 0; j < NM; j++) begin
        if ((calc[j].mode == NMODE_AUTO) && calc[j].e) begin
          rj    = '0;
          found = 1'b0;
          for (int unsigned i = 0; i < NENT; i++) begin
            if (!found && (3'(i) < dec_num_i) && near(dec_bin_i[i], bn[j])) begin
              rj    = dec_ratio_i[i];
              found = 1'b1;
            end
          end
          if (rj < ncfg_calc.rel_ratio) begin
            calc[j].relc = (calc[j].relc == '1) ? calc[j].relc : calc[j].relc + NHC_W'(1);
          end else begin
            calc[j].relc = '0;
          end
          if (calc[j].relc >= ncfg_calc.rel_cnt) begin
            calc[j].e    = 1'b0;
            calc[j].kill = 1'b1;
            calc[j].relc = '0;
            calc[j].engc = '0;
            released[j]  = 1'b1;
            rel_evt      = 1'b1;
          end
        end
      end
      for (int unsigned i = 0; i < NENT; i++) begin
        for (int unsigned j = 0; j < NM; j++) begin
          if (calc[j].e && (3'(i) < dec_num_i) && near(dec_bin_i[i], bn[j])) begin
            claimed[i] = 1'b1;
          end
        end
      end
      for (int unsigned j = 0; j < NM; j++) begin
        if ((calc[j].mode == NMODE_AUTO) && !calc[j].e && !released[j]) begin
          found = 1'b0;
          cand  = '0;
          for (int unsigned i = 0; i < NENT; i++) begin
            if (!found && (3'(i) < dec_num_i) && (dec_ratio_i[i] >= ncfg_calc.eng_ratio) &&
                !claimed[i] && !taken[i]) begin
              found = 1'b1;
              cand  = 2'(i);
            end
          end
          if (found) begin
            taken[cand]  = 1'b1;
            calc[j].engc = (calc[j].engc == '1) ? calc[j].engc : calc[j].engc + NHC_W'(1);
            if (calc[j].engc >= ncfg_calc.eng_cnt) begin
              calc[j].e    = 1'b1;
              calc[j].th   = PHASE_W'(dec_bin_i[cand]) << (32 - L);
              calc[j].kill = 1'b1;
              calc[j].engc = '0;
              calc[j].relc = '0;
              eng_evt      = 1'b1;
            end
          end else begin
            calc[j].engc = '0;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // State registers
  // ------------------------------------------------------------------------------------------
  // Stream start state from the host registers (followed while disabled).
  function automatic nst_t start_state(fe_nhost_t h);
    nst_t s;
    s.e     = (h.mode == NMODE_FORCE);
    s.th    = h.freq;
    s.mode  = h.mode;
    s.freq  = h.freq;
    s.track = h.track;
    s.kill  = 1'b1;
    s.engc  = '0;
    s.relc  = '0;
    return s;
  endfunction

  // The current-block state is the status: held while disabled (the stopped stream's last
  // block), loaded with the stream start state from the stream start until the first
  // boundary (no computation runs before it, so next_q still holds that state there).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q       <= '0;
      next_q      <= '0;
      prev_q      <= '0;
      ncfg_cur_q  <= '0;
      ncfg_next_q <= '0;
      step_prev_q <= '0;
    end else if (!run_i) begin
      for (int unsigned j = 0; j < NM; j++) begin
        next_q[j] <= start_state(host_notch_i[j]);
      end
      ncfg_next_q <= host_ncfg_i;
    end else if (boundary) begin
      cur_q       <= next_q;
      prev_q      <= cur_q;
      ncfg_cur_q  <= ncfg_next_q;
      step_prev_q <= ncfg_cur_q.step;
    end else if (state_q == NC_CALC) begin
      next_q      <= calc;
      ncfg_next_q <= ncfg_calc;
    end else if (first_blk_q) begin
      cur_q <= next_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Coefficient requests: after each computation while running; while disabled whenever the
  // host frequency or K differ from those of the last computation, or a stream has run since
  // it (a stream's computations replace the next-block coefficients with those of a tracked
  // TH, so the next stream's block 0 needs CS(FREQ) again even with unchanged registers).
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < NM; j++) begin
      cs_stale[j] = !cs_host_q || (cs_freq_q[j] != host_notch_i[j].freq) ||
          (cs_k_q != host_ncfg_i.k);
    end
  end

  assign cs_idle_start = !run_i && (|cs_stale) && !(|cs_busy_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_freq_q <= '0;
      cs_k_q    <= '0;
    end else if (cs_idle_start) begin
      for (int unsigned j = 0; j < NM; j++) begin
        cs_freq_q[j] <= host_notch_i[j].freq;
      end
      cs_k_q <= host_ncfg_i.k;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cs_host_q <= 1'b0;
    end else if (run_i) begin
      cs_host_q <= 1'b0;
    end else if (cs_idle_start) begin
      cs_host_q <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NM; j++) begin
      cs_start_o[j] = (NN > 0) && (cs_idle_start || (state_q == NC_CALC));
      cs_theta_o[j] = run_i ? calc[j].th : host_notch_i[j].freq;
      eng_next_o[j] = next_q[j].e;
    end
    cs_k_o = run_i ? ncfg_calc.k : host_ncfg_i.k;
  end

  // The stream may start once the coefficients of the host values are computed.
  assign start_ready_o = (NN == 0) || (!(|cs_stale) && !(|cs_busy_i));

  // ------------------------------------------------------------------------------------------
  // Status and events
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned j = 0; j < NM; j++) begin
      eng_o[j]   = (NN > 0) && cur_q[j].e;
      theta_o[j] = cur_q[j].th;
      mode_o[j]  = cur_q[j].mode;
      engc_o[j]  = cur_q[j].engc;
      relc_o[j]  = cur_q[j].relc;
      bin_o[j]   = bin_of(cur_q[j].th);
    end
  end

  assign engage_evt_o  = (state_q == NC_CALC) & eng_evt & (NN > 0);
  assign release_evt_o = (state_q == NC_CALC) & rel_evt & (NN > 0);

  // Assertions
`ifndef SYNTHESIS
  a_dec_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (run_i && dec_trig_i) |-> boundary)
  else $error("acg_fe_nctl: monitor decision outside a block boundary");

  a_calc_before_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (boundary && !first_blk_q) |-> (state_q == NC_IDLE))
  else $error("acg_fe_nctl: block boundary before the next-block state was computed");

  // A stream starts with the next-block coefficients of the host values (block 0: CS(FREQ)).
  a_start_host_coef :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(run_i) |-> (cs_host_q || (NN == 0)))
  else $error("acg_fe_nctl: stream started without the coefficients of the host values");

  // The status (the current-block state) changes only at a block boundary and, from the
  // stream start to block 0, to the stream start state.
  a_status_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!boundary && !(run_i && first_blk_q)) |=> $stable(
      cur_q
  ))
  else $error("acg_fe_nctl: notch status changed inside a block or while disabled");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("acg_fe_nctl: unknown sequencer state");
`endif

endmodule
