// acg_acq_peak_best: section bests of a search pass and the group bests of the job (formats
//   chapter, Acquisition engine: cell key and order, group bests).
// Function: for each used half of a word (S / 2 sections of B cells, from the scan) the best
//   cell of each pair of bins (stage 0, from the read port), of each section's word (stage 1;
//   lower b on equal MAG), then a strictly larger MAG replaces the section's best of the pass
//   (stage 2; earlier steps have the lower phase). The fold (one section a cycle, after the
//   pass's drain) puts section s's best into BEST[s >> GROUP] and the job's best entry with the
//   full key compare (the earlier pass wins a tie).
// Latency: a used half is in the section bests 3 cycles later (busy_o until then); a fold
//   cycle's section is in the group best and the job best at the next edge.
// Handshakes: load_i (a half is presented: stage 0 takes it, a flop enable), used_i (that half
//   is used in this cycle); pass_clr_i clears the section bests, job_clr_i the group bests.
module acg_acq_peak_best #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S     = CFG.acq_sections,
    localparam int unsigned       B     = CFG.acq_bins,
    localparam int unsigned       HS    = S / 2,
    localparam int unsigned       SEC_W = $clog2(S),
    localparam int unsigned       NC_W  = acg_acq_pkg::NC_W,
    localparam int unsigned       PH_W  = acg_pkg::ACQ_PH_W,
    localparam int unsigned       G_W   = acg_acq_pkg::ENT_G_W
) (
    // Clock and reset
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Control
    input  logic                                                   pass_clr_i,
    input  logic                                                   job_clr_i,
    input  logic                                                   abort_i,
    input  logic                   [      7:0]                     pass_i,
    input  logic                   [      7:0]                     dpass_i,
    input  logic                   [    S-1:0][ G_W-1:0]           grp_i,
    // Presented half from the scan
    input  logic                                                   load_i,
    input  logic                                                   used_i,
    input  logic                                                   half_i,
    input  logic                   [   HS-1:0][   B-1:0][NC_W-1:0] mag_i,
    input  logic                   [   HS-1:0][PH_W-1:0]           ph_i,
    input  logic                   [   HS-1:0]                     lv_i,
    // Fold, one section a cycle
    input  logic                                                   fold_i,
    input  logic                   [SEC_W-1:0]                     fold_sec_i,
    // Results
    output acg_pkg::acg_acq_peak_t [    S-1:0]                     gbest_o,
    output acg_pkg::acg_acq_peak_t                                 best_o,
    output logic                                                   busy_o
);

  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned HB = B / 2;  // bin pairs of a section
  localparam int unsigned X_W = 8 + LOG2B;  // absolute bin x = {d, b}

  if (!acg_pkg::cfg_ok(
          CFG
      ) || !acg_pkg::is_pow2(
          B
      ) || (B < 4) || !acg_pkg::is_pow2(
          S
      ) || (S < 2)) begin : g_cfg_check
    $error("acg_acq_peak_best: sections and bins must be powers of two, at least 2 and 4");
  end

  // An entry (group best, job best): acg_acq_ent_t, key order and result form in
  // acg_acq_pkg, shared with the inserter.
  typedef acg_acq_pkg::acg_acq_ent_t ent_t;

  logic s0_v_q;
  logic s1_v_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_v_q <= 1'b0;
      s1_v_q <= 1'b0;
    end else begin
      s0_v_q <= used_i && !abort_i;
      s1_v_q <= s0_v_q && !abort_i;
    end
  end

  // Stage 0 from the read port: one compare between the port and a register.
  logic [HS-1:0][  HB-1:0][NC_W-1:0] pb_mag_q;
  logic [HS-1:0][  HB-1:0]           pb_odd_q;  // the odd bin of the pair is the best
  logic [HS-1:0][PH_W-1:0]           pb_ph_q;
  logic [HS-1:0]                     pb_lv_q;
  logic                              pb_half_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int s = 0; s < HS; s++) begin
        for (int k = 0; k < HB; k++) begin
          if (mag_i[s][2*k+1] > mag_i[s][2*k]) begin
            pb_mag_q[s][k] <= mag_i[s][2*k+1];
            pb_odd_q[s][k] <= 1'b1;
          end else begin
            pb_mag_q[s][k] <= mag_i[s][2*k];
            pb_odd_q[s][k] <= 1'b0;
          end
        end
      end
      pb_ph_q   <= ph_i;
      pb_lv_q   <= lv_i;
      pb_half_q <= half_i;
    end
  end

  // Stage 1: the word's best of each section, a balanced tree of the pairs (the right operand
  // wins only when strictly larger, so equal MAG keeps the lower b).
  logic [HS-1:0][ NC_W-1:0] wb_mag_q;
  logic [HS-1:0][LOG2B-1:0] wb_b_q;
  logic [HS-1:0][ PH_W-1:0] wb_ph_q;
  logic [HS-1:0]            wb_lv_q;
  logic                     wb_half_q;

  always_ff @(posedge clk_i) begin
    if (s0_v_q) begin
      for (int s = 0; s < HS; s++) begin
        logic [HB-1:0][ NC_W-1:0] m;
        logic [HB-1:0][LOG2B-1:0] bb;
        for (int k = 0; k < HB; k++) begin
          m[k]  = pb_mag_q[s][k];
          bb[k] = LOG2B'(2 * k) | LOG2B'(pb_odd_q[s][k]);
        end
        for (int d = 1; d < HB; d = 2 * d) begin
          for (int k = 0; k + d < HB; k = k + 2 * d) begin
            if (m[k+d] > m[k]) begin
              m[k]  = m[k+d];
              bb[k] = bb[k+d];
            end
          end
        end
        wb_mag_q[s] <= m[0];
        wb_b_q[s]   <= bb[0];
      end
      wb_ph_q   <= pb_ph_q;
      wb_lv_q   <= pb_lv_q;
      wb_half_q <= pb_half_q;
    end
  end

  // Stage 2: the section's best of the pass (sections of the half in wb_half_q).
  logic [S-1:0]            sb_v_q;
  logic [S-1:0][ NC_W-1:0] sb_mag_q;
  logic [S-1:0][LOG2B-1:0] sb_b_q;
  logic [S-1:0][ PH_W-1:0] sb_ph_q;
  logic [S-1:0]            sb_upd;

  for (genvar s = 0; s < S; s++) begin : g_sb
    localparam int unsigned HSEC = s % HS;  // section within its half
    localparam bit HALF = (s >= HS);
    assign sb_upd[s] = s1_v_q && (wb_half_q == HALF) && wb_lv_q[HSEC] &&
        (!sb_v_q[s] || (wb_mag_q[HSEC] > sb_mag_q[s]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sb_v_q[s] <= 1'b0;
      end else if (pass_clr_i) begin
        sb_v_q[s] <= 1'b0;
      end else if (sb_upd[s]) begin
        sb_v_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (sb_upd[s]) begin
        sb_mag_q[s] <= wb_mag_q[HSEC];
        sb_b_q[s]   <= wb_b_q[HSEC];
        sb_ph_q[s]  <= wb_ph_q[HSEC];
      end
    end
  end

  assign busy_o = s0_v_q || s1_v_q;

  // ------------------------------------------------------------------------------------------
  // Fold: section i's best of the pass against BEST[i >> group] and the job's best entry.
  // ------------------------------------------------------------------------------------------
  logic [  S-1:0] gb_v_q;
  ent_t [  S-1:0] gb_q;
  logic           jb_v_q;
  ent_t           jb_q;
  ent_t           fd_ent;
  logic [G_W-1:0] fd_g;
  logic           fd_v;
  logic [X_W-1:0] dpx;  // d B of the pass

  assign dpx = {dpass_i, LOG2B'(0)};

  always_comb begin
    fd_g        = grp_i[fold_sec_i];
    fd_v        = fold_i && sb_v_q[fold_sec_i];
    fd_ent.mag  = sb_mag_q[fold_sec_i];
    fd_ent.pass = pass_i;
    fd_ent.grp  = fd_g;
    fd_ent.ph   = sb_ph_q[fold_sec_i];
    fd_ent.x    = acg_acq_pkg::ENT_X_W'(dpx | X_W'(sb_b_q[fold_sec_i]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gb_v_q <= '0;
      jb_v_q <= 1'b0;
    end else if (job_clr_i) begin
      gb_v_q <= '0;
      jb_v_q <= 1'b0;
    end else if (fd_v) begin
      gb_v_q[SEC_W'(fd_g)] <= 1'b1;
      jb_v_q               <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fd_v) begin
      if (!gb_v_q[SEC_W'(fd_g)] || acg_acq_pkg::ent_key_gt(fd_ent, gb_q[SEC_W'(fd_g)])) begin
        gb_q[SEC_W'(fd_g)] <= fd_ent;
      end
      if (!jb_v_q || acg_acq_pkg::ent_key_gt(fd_ent, jb_q)) begin
        jb_q <= fd_ent;
      end
    end
  end

  for (genvar g = 0; g < S; g++) begin : g_gbest
    assign gbest_o[g] = acg_acq_pkg::ent_to_peak(gb_q[g], gb_v_q[g], B);
  end
  assign best_o = acg_acq_pkg::ent_to_peak(jb_q, jb_v_q, B);

  // Assertions
`ifndef SYNTHESIS
  a_used_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_i |-> load_i)
  else $error("acg_acq_peak_best: half used without being presented");

  a_fold_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fold_i |-> !(s0_v_q || s1_v_q))
  else $error("acg_acq_peak_best: fold while section bests are pending");

  a_group_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fd_v |-> (32'(fd_g) < S))
  else $error("acg_acq_peak_best: code group beyond the sections");
`endif

endmodule
