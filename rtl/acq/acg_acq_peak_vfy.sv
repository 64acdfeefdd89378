// acg_acq_peak_vfy: winner of the verification search (formats chapter, Acquisition engine:
//   verification dwell).
// Function: the candidates are the cells of section 0 with j 0 .. 2 and beta -1 .. 1; in scan
//   order (j, then b ascending) a strictly larger MAG replaces the kept one, so equal MAG keeps
//   the lower j, then the lower beta. The three candidates of a word are compared with each
//   other and with the kept best at once: of m0, m1, m2 (beta -1, 0, 1) m2 wins when larger
//   than the winner of m0 and m1, m1 when larger than m0 and not beaten by m2, m0 otherwise.
// Latency: a used word is in vbest_o 2 cycles after the cycle it is used (busy_o until then).
// Handshakes: load_i (the word is presented: its three cells are taken, a flop enable),
//   used_i (the word is used in this cycle); clr_i (a verification search is accepted) clears
//   the kept best.
module acg_acq_peak_vfy #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N    = CFG.acq_taps,
    localparam int unsigned       B    = CFG.acq_bins,
    localparam int unsigned       J_W  = $clog2(N),
    localparam int unsigned       NC_W = acg_acq_pkg::NC_W,
    localparam int unsigned       PH_W = acg_pkg::ACQ_PH_W
) (
    // Clock and reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Control
    input  logic                                        clr_i,
    input  logic                                        abort_i,
    input  logic                                        verify_i,
    input  logic                   [     7:0]           pass_i,
    input  logic                   [PH_W-1:0]           win_i,
    // Presented word: section 0's cells of beta -1 .. 1
    input  logic                                        load_i,
    input  logic                                        used_i,
    input  logic                   [ J_W-1:0]           j_i,
    input  logic                   [     2:0][NC_W-1:0] mag_i,
    // Result
    output acg_pkg::acg_acq_peak_t                      vbest_o,
    output logic                                        busy_o
);

  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned VB_LO = B / 2 - 1;  // bins of beta -1 .. 1 from here

  if (!acg_pkg::cfg_ok(CFG) || (B < 4)) begin : g_cfg_check
    $error("acg_acq_peak_vfy: needs at least 4 bins");
  end

  logic [    2:0][NC_W-1:0] vm_q;  // the three candidates of the presented word
  logic [J_W-1:0]           vj_q;
  logic                     uv_v_q;  // they are used

  always_ff @(posedge clk_i) begin
    if (load_i && verify_i) begin
      vm_q <= mag_i;
      vj_q <= j_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uv_v_q <= 1'b0;
    end else begin
      uv_v_q <= used_i && !abort_i;
    end
  end

  logic             vb_v_q;
  logic [ NC_W-1:0] vb_mag_q;
  logic [ PH_W-1:0] vb_ph_q;
  logic [      7:0] vb_bin_q;
  logic [      7:0] vb_pass_q;
  logic [ NC_W-1:0] vw_mag;
  logic [LOG2B-1:0] vw_b;
  logic             vw_up;
  logic             vb_upd;
  logic [      2:0] w_sel;  // winner among beta -1, 0, 1

  always_comb begin
    logic [NC_W-1:0] m0;
    logic [NC_W-1:0] m1;
    logic [NC_W-1:0] m2;
    logic            g10;
    logic            g20;
    logic            g21;
    m0 = vm_q[0];
    m1 = vm_q[1];
    m2 = vm_q[2];
    g10 = (m1 > m0);
    g20 = (m2 > m0);
    g21 = (m2 > m1);
    w_sel[2] = g10 ? g21 : g20;
    w_sel[1] = g10 && !g21;
    w_sel[0] = !g10 && !g20;
    vw_mag = ({NC_W{w_sel[0]}} & m0) | ({NC_W{w_sel[1]}} & m1) | ({NC_W{w_sel[2]}} & m2);
    vw_b = LOG2B'(VB_LO) + LOG2B'(w_sel[2:1]);
    vw_up  = (w_sel[0] && (m0 > vb_mag_q)) || (w_sel[1] && (m1 > vb_mag_q)) ||
        (w_sel[2] && (m2 > vb_mag_q));
  end

  assign vb_upd = uv_v_q && (!vb_v_q || vw_up);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_v_q <= 1'b0;
    end else if (clr_i) begin
      vb_v_q <= 1'b0;
    end else if (vb_upd) begin
      vb_v_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vb_upd) begin
      vb_mag_q  <= vw_mag;
      vb_ph_q   <= win_i + PH_W'(vj_q);
      vb_bin_q  <= 8'(vw_b) - 8'(B / 2);
      vb_pass_q <= pass_i;
    end
  end

  always_comb begin
    vbest_o         = '0;
    vbest_o.phase   = vb_ph_q;
    vbest_o.bin     = vb_bin_q;
    vbest_o.section = '0;
    vbest_o.pass    = vb_pass_q;
    vbest_o.mag     = vb_mag_q;
  end

  assign busy_o = uv_v_q;

  // Assertions
`ifndef SYNTHESIS
  a_used_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_i |-> (load_i && verify_i))
  else $error("acg_acq_peak_vfy: verification word used without being presented");

  a_winner_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uv_v_q |-> $onehot(w_sel))
  else $error("acg_acq_peak_vfy: not exactly one winner among the three candidates");
`endif

endmodule
