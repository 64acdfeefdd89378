// acg_sched_elig: eligibility refresh sweep of the channel scheduler.
// Function: refreshes E = min(8, NCH) channels a cycle in round robin (all channels every
//   NCH / E cycles), reading their START, epoch start ESTART and EPS from acg_sched_store
//   (BEST = ESTART + EPS): from the band's write index W computes avail = W - START, the
//   boundary test W >= BEST + 8 (1 + BND_MARGIN), the overrun test avail > 8 (N - OVR_MARGIN),
//   the eligibility, the slot-length limit and the deadline key
//   KEY = ((BEST * DECIM[band] + T0[band]) >> KEY_SHIFT) mod 2^KEY_W, the deadline in units
//   of 2^KEY_SHIFT sample-clock cycles. ELIG, OVR and KEY are per-channel flops (the
//   comparator tree's leaves); START, BEST and the limit go to the grant store.
//   A channel whose scheduling registers change (mod_i) loses its eligibility at once and a
//   refresh that was in flight during the change is discarded (dirty bit), so a registered
//   ELIG, key or grant-store entry always belongs to the channel's current state.
// Latency: three stages (group address and store read; subtracts and key products; compares
//   and key add); a refreshed value is at most NCH / E + 3 cycles old.
// Handshakes: none.
module acg_sched_elig #(
    parameter  acg_pkg::acg_cfg_t CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  int unsigned       E         = 8,
    parameter  type               wstat_t   = acg_pkg::acg_sbuf_wstat_t,
    parameter  int unsigned       KEY_W     = 16,
    parameter  int unsigned       KEY_SHIFT = 8,
    localparam int unsigned       NCH       = CFG.num_chan,
    localparam int unsigned       NP        = CFG.num_ports,
    localparam int unsigned       NG        = NCH / E,
    localparam int unsigned       GRPW      = (NG > 1) ? $clog2(NG) : 1,
    localparam int unsigned       SW        = acg_pkg::SIDX_W,
    localparam int unsigned       EW        = acg_pkg::EPSMP_W,
    localparam int unsigned       PW        = acg_pkg::PORT_ID_W,
    localparam int unsigned       LIMW      = acg_pkg::SBUF_LEN_W
) (
    // Clock and reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Writer status of each band
    input  wstat_t [  NP-1:0]            wstat_i,
    // Per-channel scheduling flags (from acg_sched)
    input  logic   [ NCH-1:0]            ready_i,
    input  logic   [ NCH-1:0][   PW-1:0] band_i,
    input  logic   [ NCH-1:0]            mod_i,
    // Store read: group in cycle L, values in L + 1
    output logic   [GRPW-1:0]            sw_grp_o,
    input  logic   [   E-1:0][   SW-1:0] sw_start_i,
    input  logic   [   E-1:0][   SW-1:0] sw_estart_i,
    input  logic   [   E-1:0][   EW-1:0] sw_eps_i,
    // Settings (registers)
    input  logic   [    15:0]            slot_min_i,
    input  logic   [    15:0]            ovr_margin_i,
    input  logic   [     3:0]            bnd_margin_i,
    input  logic   [  NP-1:0][      5:0] decim_i,
    input  logic   [  NP-1:0][     31:0] t0_i,
    // Refreshed per-channel results
    output logic   [ NCH-1:0]            elig_o,
    output logic   [ NCH-1:0]            ovr_o,
    output logic   [ NCH-1:0][KEY_W-1:0] key_o,
    // Grant store writes (clean refreshes)
    output logic   [   E-1:0]            gs_wr_o,
    output logic   [GRPW-1:0]            gs_grp_o,
    output logic   [   E-1:0][   SW-1:0] gs_start_o,
    output logic   [   E-1:0][   SW-1:0] gs_best_o,
    output logic   [   E-1:0][ LIMW-1:0] gs_lim_o
);

  import acg_pkg::*;

  localparam int unsigned DW = SW + 1;  // signed differences
  localparam int unsigned TW = KEY_W + KEY_SHIFT;  // deadline bits that reach the key

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sched_elig: invalid configuration");
  end
  if ((KEY_W < 2) || (TW > 32)) begin : g_key_check
    $error("acg_sched_elig: key of 2 or more bits from at most the 32 low deadline bits");
  end
  if ((E < 1) || (E > 8) || ((NCH % E) != 0)) begin : g_grp_check
    $error("acg_sched_elig: refresh width of 1 to 8 dividing num_chan");
  end

  // Stage 0: group pointer
  logic        [GRPW-1:0]            grp_q;
  logic        [GRPW-1:0]            s1_grp_q;
  logic        [GRPW-1:0]            s2_grp_q;
  logic                              s1_vld_q;
  logic                              s2_vld_q;
  // Stage 1: flags of the group, band write indices
  logic        [   E-1:0]            s1_ready_q;
  logic        [   E-1:0][   PW-1:0] s1_band_q;
  logic        [  NP-1:0][   SW-1:0] w_q;
  // Stage 2: differences and key products
  logic        [   E-1:0]            s2_ready_q;
  logic        [   E-1:0][   PW-1:0] s2_band_q;
  logic        [   E-1:0][   DW-1:0] s2_avail_q;
  logic        [   E-1:0][   DW-1:0] s2_bnd_q;
  logic        [   E-1:0][   DW-1:0] s2_bw_q;
  logic        [   E-1:0][   TW-1:0] s2_prod_a_q;
  logic        [   E-1:0][   TW-1:0] s2_prod_b_q;
  logic        [   E-1:0][   SW-1:0] s2_start_q;
  logic        [   E-1:0][   SW-1:0] s2_best_q;
  // Settings registered once (constant between writes)
  logic signed [  DW-1:0]            ovr_lim_q;
  logic        [  DW-1:0]            bnd_ofs_q;
  logic        [     3:0]            bnd_margin_q;
  logic        [  DW-1:0]            min_smp_q;
  // Per-channel results
  logic        [ NCH-1:0]            dirty_q;
  logic        [ NCH-1:0]            elig_q;
  logic        [ NCH-1:0]            ovr_q;
  logic        [ NCH-1:0][KEY_W-1:0] key_q;
  logic        [ NCH-1:0]            launch;
  logic        [ NCH-1:0]            wr_en;
  logic        [   E-1:0]            s2_clean;
  logic        [   E-1:0]            s2_elig;
  logic        [   E-1:0]            s2_ovr;
  logic        [   E-1:0][ LIMW-1:0] s2_lim;
  logic        [   E-1:0][   TW-1:0] s2_sum;
  logic        [   E-1:0][KEY_W-1:0] s2_key;

  // ------------------------------------------------------------------------------------------
  // Group pointer
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_q    <= '0;
      s1_grp_q <= '0;
      s2_grp_q <= '0;
      s1_vld_q <= 1'b0;
      s2_vld_q <= 1'b0;
    end else begin
      grp_q    <= (NG > 1) ? GRPW'(grp_q + GRPW'(1)) : '0;
      s1_grp_q <= grp_q;
      s2_grp_q <= s1_grp_q;
      s1_vld_q <= 1'b1;
      s2_vld_q <= s1_vld_q;
    end
  end

  assign sw_grp_o = grp_q;

  always_comb begin
    launch = '0;
    wr_en  = '0;
    for (int unsigned e = 0; e < E; e++) begin
      launch[32'(grp_q)*E+e]   = 1'b1;
      wr_en[32'(s2_grp_q)*E+e] = s2_vld_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Settings: limits in samples
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_lim_q    <= '0;
      bnd_ofs_q    <= '0;
      bnd_margin_q <= '0;
      min_smp_q    <= '0;
    end else begin
      ovr_lim_q    <= signed'((DW'(CFG.sbuf_words) - DW'(ovr_margin_i)) << 3);
      bnd_ofs_q    <= DW'({1'b0, 5'(bnd_margin_i) + 5'd1}) << 3;
      bnd_margin_q <= bnd_margin_i;
      min_smp_q    <= DW'(slot_min_i) << 3;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 0 -> 1: flags of the group (the store reads START, ESTART and EPS in this cycle) and
  // the band write indices of this cycle.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < E; e++) begin
      s1_ready_q[e] <= ready_i[32'(grp_q)*E+e];
      s1_band_q[e]  <= band_i[32'(grp_q)*E+e];
    end
    for (int unsigned b = 0; b < NP; b++) begin
      w_q[b] <= wstat_i[b].wr_sidx;
    end
  end

  // Stage 1 -> 2: differences (signed, one bit wider than a sample index) and the two key
  // products (BEST * DECIM = ESTART * DECIM + EPS * DECIM, mod 2^TW: only the TW low bits of
  // the deadline reach the key), so that no add precedes a multiply in one stage.
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < E; e++) begin
      logic [SW-1:0] w;
      logic [   5:0] decim;
      w     = w_q[s1_band_q[e]];
      decim = decim_i[s1_band_q[e]];
      s2_ready_q[e]  <= s1_ready_q[e];
      s2_band_q[e]   <= s1_band_q[e];
      s2_avail_q[e]  <= DW'(w) - DW'(sw_start_i[e]);
      s2_bnd_q[e]    <= DW'(w) - DW'(sw_estart_i[e]) - DW'(sw_eps_i[e]) - bnd_ofs_q;
      s2_bw_q[e]     <= DW'(sw_estart_i[e]) + DW'(sw_eps_i[e]) - DW'(sw_start_i[e]);
      s2_prod_a_q[e] <= sw_estart_i[e][TW-1:0] * TW'(decim);
      s2_prod_b_q[e] <= TW'(sw_eps_i[e]) * TW'(decim);
      s2_start_q[e]  <= sw_start_i[e];
      s2_best_q[e]   <= sw_estart_i[e] + SW'(sw_eps_i[e]);
    end
  end

  // Stage 2: compares, slot-length limit and key.
  //   avail < 0 (start ahead of the writer) is neither eligible nor overrun.
  //   lim = min(whole words available, boundary in buffer ? words to the boundary plus the
  //   margin (at least 1) : no bound); ELIG needs at least one whole word.
  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      logic            av_neg;
      logic            bnd_in;
      logic            bw_neg;
      logic [LIMW-1:0] wa;
      logic [LIMW-1:0] wb;
      logic [  DW-1:0] wa_full;
      logic [  DW-1:0] wb_full;
      logic [  LIMW:0] wb17;
      av_neg  = s2_avail_q[e][DW-1];
      bnd_in  = !s2_bnd_q[e][DW-1];
      bw_neg  = s2_bw_q[e][DW-1];
      wa_full = s2_avail_q[e] >> 3;
      wb_full = s2_bw_q[e] >> 3;
      wa      = (wa_full[DW-1:LIMW] != '0) ? '1 : wa_full[LIMW-1:0];
      wb17    = {1'b0, ((wb_full[DW-1:LIMW] != '0) ? {LIMW{1'b1}} : wb_full[LIMW-1:0])};
      wb17    = wb17 + (LIMW + 1)'(bnd_margin_q) + (LIMW + 1)'(1);
      wb      = wb17[LIMW] ? '1 : wb17[LIMW-1:0];
      if (bw_neg || !bnd_in) begin
        wb = '1;
      end
      s2_ovr[e] = s2_ready_q[e] && !av_neg && (signed'(s2_avail_q[e]) > ovr_lim_q);
      s2_elig[e] = s2_ready_q[e] && !av_neg && !s2_ovr[e] && (wa != '0) &&
          ((s2_avail_q[e] >= min_smp_q) || bnd_in);
      s2_lim[e] = (wa < wb) ? wa : wb;
      s2_sum[e] = s2_prod_a_q[e] + s2_prod_b_q[e] + t0_i[s2_band_q[e]][TW-1:0];
      s2_key[e] = s2_sum[e][TW-1:KEY_SHIFT];
      s2_clean[e] = s2_vld_q && !dirty_q[32'(s2_grp_q)*E+e];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-channel results. A change of the channel (mod_i) clears ELIG and OVR at once and marks
  // the channel dirty until its next launch; a write-back of a refresh launched before the
  // change is discarded (results, key and grant-store entry).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '1;
      elig_q  <= '0;
      ovr_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NCH; c++) begin
        dirty_q[c] <= mod_i[c] || (dirty_q[c] && !launch[c]);
        if (mod_i[c]) begin
          elig_q[c] <= 1'b0;
          ovr_q[c]  <= 1'b0;
        end else if (wr_en[c]) begin
          elig_q[c] <= s2_elig[c%E] && !dirty_q[c];
          ovr_q[c]  <= s2_ovr[c%E] && !dirty_q[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NCH; c++) begin
      if (wr_en[c] && !dirty_q[c]) begin
        key_q[c] <= s2_key[c%E];
      end
    end
  end

  // T0 bits above the key's deadline bits do not change the key.
  logic unused_t0_hi;
  always_comb begin
    unused_t0_hi = 1'b0;
    for (int unsigned b = 0; b < NP; b++) begin
      unused_t0_hi = unused_t0_hi ^ (^(t0_i[b] >> TW));
    end
  end

  assign elig_o     = elig_q;
  assign ovr_o      = ovr_q;
  assign key_o      = key_q;
  assign gs_wr_o    = s2_clean;
  assign gs_grp_o   = s2_grp_q;
  assign gs_start_o = s2_start_q;
  assign gs_best_o  = s2_best_q;
  assign gs_lim_o   = s2_lim;

  // Assertions
`ifndef SYNTHESIS
  a_elig_ovr_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (elig_q & ovr_q) == '0)
  else $error("acg_sched_elig: a channel is both eligible and overrun");

  a_grp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(grp_q) < NG)
  else $error("acg_sched_elig: refresh index out of range");

  // Every channel is refreshed every NG cycles: the group pointer advances by one a cycle.
  if (NG > 1) begin : g_grp_step
    a_grp_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_vld_q |-> (GRPW'(s1_grp_q + GRPW'(1)) == grp_q))
    else $error("acg_sched_elig: refresh index skipped a group");
  end

  for (genvar e = 0; e < E; e++) begin : g_lim_chk
    a_elig_lim :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (s2_clean[e] && s2_elig[e]) |-> (s2_lim[e] != '0))
    else $error("acg_sched_elig: eligible channel with an empty slot limit");
  end
`endif

endmodule
