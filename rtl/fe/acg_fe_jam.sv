// acg_fe_jam: wideband jamming indicator of one front-end port (front-end chapter, section
//   Wideband jamming indicator).
// Function: at each completed output-histogram window, E = sum of count * level**2 over the
//   16 bins of the read bank (stored levels 2m'+1; with 2-bit stored codes the four bins of
//   magnitude codes 0 and 4, the others being 0); the first window of a stream sets the
//   reference REF = E; each later window is over when 16 * E > REF * RATIO (jamming event,
//   REF kept), else REF += (E - REF) >>> TC.
// Latency: E two cycles after the window's count changes, the decision in the third.
// Handshakes: none; windows complete at least four cycles apart (one output every D >= 4
//   samples), more than the three cycles of the computation (asserted).
module acg_fe_jam #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN
) (
    // Clock and reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Control
    input  logic                                               run_i,
    input  logic                                               en_i,
    input  logic                 [acg_fe_pkg::JAM_RATIO_W-1:0] ratio_i,
    input  logic                 [   acg_fe_pkg::JAM_TC_W-1:0] tc_i,
    // Output histogram read bank and window counter
    input  acg_fe_pkg::fe_bins_t                               bins_i,
    input  logic                 [      acg_fe_pkg::CNT_W-1:0] wcnt_i,
    // Results
    output logic                 [    acg_fe_pkg::JAM_E_W-1:0] e_o,
    output logic                 [    acg_fe_pkg::JAM_E_W-1:0] ref_o,
    output logic                                               now_o,
    output logic                                               jam_evt_o
);

  import acg_fe_pkg::*;

  localparam int unsigned HALF = AGC_BINS / 2;  // bins of one component
  localparam int unsigned PE_W = JAM_E_W - 1;  // one component's energy, < 2**24
  localparam int unsigned CMP_W = JAM_E_W + JAM_RATIO_W + 1;
  localparam bit STORED2 = (CFG.smp_bits == 2);

  logic        [  CNT_W-1:0] wcnt_q;
  logic                      win_done;
  logic                      start;
  logic                      run_q;
  logic                      s1_q;
  logic                      s2_q;
  logic        [   PE_W-1:0] pe_i_q;
  logic        [   PE_W-1:0] pe_q_q;
  logic        [JAM_E_W-1:0] e_q;
  logic        [JAM_E_W-1:0] ref_q;
  logic                      first_q;
  logic                      now_q;
  logic                      evt_q;
  logic        [  CMP_W-1:0] lhs;
  logic        [  CMP_W-1:0] rhs;
  logic                      over;
  logic signed [  JAM_E_W:0] diff;
  logic signed [  JAM_E_W:0] ref_step;

  // Level squared of a stored magnitude code m: (2m+1)**2, or with the 2-bit code m' = m >> 2.
  function automatic logic [7:0] lvl_sq(int unsigned m);
    int unsigned mm;
    mm = STORED2 ? (m >> 2) : m;
    return 8'((2 * mm + 1) * (2 * mm + 1));
  endfunction

  // With the 2-bit stored code only magnitude codes 0 and 4 occur (the requantizer's codes
  // have mag[1:0] = 0, asserted there), so the other bins of the histogram are 0 and are
  // left out of the sum.
  function automatic logic [PE_W-1:0] comp_energy(fe_bins_t b, int unsigned c);
    logic [PE_W-1:0] acc;
    acc = '0;
    for (int unsigned m = 0; m < HALF; m++) begin
      if (!STORED2 || ((m % 4) == 0)) begin
        acc = acc + PE_W'(b[HALF*c+m]) * PE_W'(lvl_sq(m));
      end
    end
    return acc;
  endfunction

  // A window completes when the counter steps by one (the histogram clears it to 0 in the
  // first cycle of a stream, which is not a window).
  assign win_done = run_i && en_i && (wcnt_i == wcnt_q + CNT_W'(1));
  assign start    = run_i && !run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wcnt_q <= '0;
      run_q  <= 1'b0;
      s1_q   <= 1'b0;
      s2_q   <= 1'b0;
    end else begin
      wcnt_q <= wcnt_i;
      run_q  <= run_i;
      s1_q   <= win_done;
      s2_q   <= s1_q & run_i;
    end
  end

  // Stage 1: per-component energies; stage 2: E; stage 3: comparison and reference.
  always_ff @(posedge clk_i) begin
    if (win_done) begin
      pe_i_q <= comp_energy(bins_i, 0);
      pe_q_q <= comp_energy(bins_i, 1);
    end
  end

  assign lhs      = CMP_W'(e_q) << 4;
  assign rhs      = CMP_W'(ref_q) * CMP_W'(ratio_i);
  assign over     = lhs > rhs;
  assign diff     = $signed({1'b0, e_q}) - $signed({1'b0, ref_q});
  assign ref_step = diff >>> tc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_q     <= '0;
      ref_q   <= '0;
      first_q <= 1'b1;
      now_q   <= 1'b0;
      evt_q   <= 1'b0;
    end else if (start) begin
      // Stream start; the values of the last stream stay readable while disabled.
      e_q     <= '0;
      ref_q   <= '0;
      first_q <= 1'b1;
      now_q   <= 1'b0;
      evt_q   <= 1'b0;
    end else begin
      evt_q <= 1'b0;
      if (s1_q) begin
        e_q <= JAM_E_W'(pe_i_q) + JAM_E_W'(pe_q_q);
      end
      if (s2_q) begin
        first_q <= 1'b0;
        if (first_q) begin
          ref_q <= e_q;
          now_q <= 1'b0;
        end else if (over) begin
          now_q <= 1'b1;
          evt_q <= 1'b1;
        end else begin
          now_q <= 1'b0;
          ref_q <= JAM_E_W'($signed({1'b0, ref_q}) + ref_step);
        end
      end
    end
  end

  assign e_o       = e_q;
  assign ref_o     = ref_q;
  assign now_o     = now_q;
  assign jam_evt_o = evt_q;

  // Assertions
`ifndef SYNTHESIS
  a_window_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_done |-> !(s1_q || s2_q))
  else $error("acg_fe_jam: output windows closer than the energy computation");

  // The bins left out of the 2-bit sum are 0.
  if (STORED2) begin : g_stored2_chk
    a_stored2_bins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        win_done |-> (bins_i[1] == '0) && (bins_i[2] == '0) && (bins_i[3] == '0) &&
        (bins_i[5] == '0) && (bins_i[6] == '0) && (bins_i[7] == '0) && (bins_i[9] == '0) &&
        (bins_i[10] == '0) && (bins_i[11] == '0) && (bins_i[13] == '0) && (bins_i[14] == '0) &&
        (bins_i[15] == '0))
    else $error("acg_fe_jam: 2-bit stored code with a magnitude bin other than 0 and 4");
  end

  a_energy_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_q |-> (((JAM_E_W + 1)'(pe_i_q) + (JAM_E_W + 1)'(pe_q_q)) < (1 << JAM_E_W)))
  else $error("acg_fe_jam: window energy beyond 2**25");
`endif

endmodule
