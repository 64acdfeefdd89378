// acg_acq_fin: final computations of the acquisition control (formats, Acquisition engine).
// Function: one step at a time, each started by its go input:
//   noise:  NOISE = trunc(SUM / CNT), saturated to 32 bits (acg_div_iter, one unit).
//   ratio:  RATIO = trunc(MAG * 256 / NOISE), saturated (2^32 - 1 for NOISE = 0), of the best
//           entry; beside it the entry's carrier word FW(p) + BIN * DOP_STEP, with
//           FW(p) = DOP_CENTRE + d B DOP_STEP and d = p div NW found by subtracting NW (d
//           cycles) and BIN * DOP_STEP by |BIN| additions.
//   vprep:  verification start phase U0 = (PHASE_START + ph - 1 + MP) mod LC and the three
//           candidate phases U_i = (U0 + i) mod LC at the verification's first sample:
//           V = (U_i << (32 - LOG2_SPC)) + ((RES_v + DS) >> LOG2_SPC), CF = V mod 2^32 and
//           CI = V >> 32 (at most CODE_LEN; the trackers reduce it). Beside U0 its
//           secondary index (SSTART + floor((PHASE_START + ph - 1 + MP) / LC)) mod SL from
//           floor(MP / LC) mod SL and the two wraps (one conditional correction each).
//   vratio: RATIO of the verification winner; its carrier word FW_v + beta_v DOP_STEP.
//   step:   HO_STEP = CODE_STEP + (((CAR_FW - DOP_CENTRE) * CAR_AID) >>> 28), shift and add.
//   MAG * 256 >= DET * NOISE exactly when RATIO >= DET, so the control compares the ratios.
// Latency: noise, ratio, vratio 35 cycles (divider); vprep 4; step 26.
// Handshakes: a go only while done_o; done_o falls the cycle after a go and rises when the
//   step's outputs are valid; flush_i stops a step, even at its go; busy_o: the divider runs.
module acg_acq_fin #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t = acg_pkg::acg_acq_job_t,
    localparam int unsigned       LC_W  = 16,
    localparam int unsigned       NW_W  = 17
) (
    // Clock and reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Job and its derived sizes (stable during the job)
    input  job_t                                    job_i,
    input  logic                   [LC_W-1:0]       lc_i,
    input  logic                   [    31:0]       ds_i,
    input  logic                   [NW_W-1:0]       nw_i,
    input  logic                   [LC_W-1:0]       mp_i,
    input  logic                   [    31:0]       resv_i,
    input  logic                   [    23:0]       car_aid_i,
    input  logic                   [     7:0]       sl_i,
    input  logic                   [     6:0]       sstart_i,
    input  logic                   [     6:0]       mpq_i,
    // Steps
    input  logic                                    noise_go_i,
    input  logic                   [    63:0]       sum_i,
    input  logic                   [    31:0]       cnt_i,
    input  logic                                    ratio_go_i,
    input  acg_pkg::acg_acq_peak_t                  best_i,
    input  logic                                    vprep_go_i,
    input  logic                                    vratio_go_i,
    input  acg_pkg::acg_acq_peak_t                  vbest_i,
    input  logic                                    step_go_i,
    input  logic                                    flush_i,
    output logic                                    busy_o,
    output logic                                    done_o,
    // Results
    output logic                   [    31:0]       noise_o,
    output logic                   [    31:0]       ratio_o,
    output logic                   [    31:0]       fw_best_o,
    output logic                   [LC_W-1:0]       u0_o,
    output logic                   [     6:0]       u0_sec_o,
    output logic                   [     2:0][13:0] ho_ci_o,
    output logic                   [     2:0][31:0] ho_cf_o,
    output logic                   [    31:0]       ratio_v_o,
    output logic                   [    31:0]       car_fw_v_o,
    output logic                   [    31:0]       ho_step_o
);

  import acg_pkg::*;

  localparam int unsigned B = CFG.acq_bins;
  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned DIV_NUM_W = 65;  // SUM (64 bits) as a non-negative signed number
  localparam int unsigned DIV_Q_W = 33;  // quotients saturate at 2^32 - 1
  localparam int unsigned DIV_LAT = DIV_Q_W + 2;
  localparam int unsigned PEND_W = $clog2(DIV_LAT + 1);
  localparam int unsigned MUL_STEPS = 24;  // CAR_AID bits
  localparam int unsigned MUL_W = 56;  // signed 32-bit difference times 24-bit CAR_AID
  localparam int unsigned AID_SH = 28;  // CAR_AID unit 2^-28

  typedef logic [LC_W-1:0] ph_t;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_fin: invalid configuration");
  end

  typedef enum logic [1:0] {
    DT_NOISE  = 2'd0,
    DT_RATIO  = 2'd1,
    DT_RATIOV = 2'd2
  } div_tag_e;

  // ------------------------------------------------------------------------------------------
  // Divider: NOISE and the two ratios (one operation at a time)
  // ------------------------------------------------------------------------------------------
  logic                        div_go;
  logic signed [DIV_NUM_W-1:0] div_num;
  logic        [         31:0] div_den;
  div_tag_e                    div_tag;
  logic                        div_valid;
  logic signed [  DIV_Q_W-1:0] div_quo;
  logic                        div_sat;
  logic                        div_dz;
  div_tag_e                    div_tag_out;
  logic        [   PEND_W-1:0] div_pend_q;
  logic        [         31:0] noise_q;
  logic        [         31:0] ratio_q;
  logic        [         31:0] ratio_v_q;
  logic                        unused_div;

  // An abort or overrun in the cycle of a go starts no division (the drain would wait for it).
  assign div_go = (noise_go_i || ratio_go_i || vratio_go_i) && !flush_i;

  always_comb begin
    div_num = '0;
    div_den = noise_q;
    div_tag = DT_RATIO;
    if (noise_go_i) begin
      div_num = DIV_NUM_W'({1'b0, sum_i});
      div_den = cnt_i;
      div_tag = DT_NOISE;
    end else if (ratio_go_i) begin
      div_num = DIV_NUM_W'({best_i.mag, 8'd0});
    end else begin
      div_num = DIV_NUM_W'({vbest_i.mag, 8'd0});
      div_tag = DT_RATIOV;
    end
  end

  // The steps run one at a time (a go only while done_o), so the divisions start at least
  // DIV_LAT cycles apart: one iterative unit (II = Q_W + 1).
  acg_div_iter #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(32),
      .Q_W  (DIV_Q_W),
      .FRAC (0),
      .II   (DIV_Q_W + 1),
      .tag_t(div_tag_e)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (div_go),
      .num_i        (div_num),
      .den_i        (div_den),
      .tag_i        (div_tag),
      .valid_o      (div_valid),
      .quo_o        (div_quo),
      .sat_o        (div_sat),
      .div_by_zero_o(div_dz),
      .tag_o        (div_tag_out)
  );

  // The quotients are non-negative: saturation gives 2^32 - 1 (also for a zero divisor).
  assign unused_div = ^{div_quo[DIV_Q_W-1], div_sat, div_dz};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_pend_q <= '0;
    end else if (div_go && !div_valid) begin
      div_pend_q <= div_pend_q + 1'b1;
    end else if (!div_go && div_valid) begin
      div_pend_q <= div_pend_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_valid) begin
      unique case (div_tag_out)
        DT_NOISE:  noise_q <= div_quo[31:0];
        DT_RATIO:  ratio_q <= div_quo[31:0];
        DT_RATIOV: ratio_v_q <= div_quo[31:0];
        default:   ;
      endcase
    end
  end

  assign noise_o   = noise_q;
  assign ratio_o   = ratio_q;
  assign ratio_v_o = ratio_v_q;

  // ------------------------------------------------------------------------------------------
  // Carrier word of the best entry: FW(p) + BIN * DOP_STEP
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FL_IDLE = 2'd0,
    FL_PASS = 2'd1,  // d = p div NW: one subtraction of NW a cycle, FW += B DOP_STEP
    FL_BIN  = 2'd2   // |BIN| additions of +-DOP_STEP
  } fl_e;

  fl_e         fl_q;
  logic [ 7:0] fl_p_q;
  logic [ 7:0] fl_bin_q;
  logic        fl_neg_q;
  logic [31:0] fl_fw_q;
  logic [31:0] bstep;

  assign bstep = job_i.dop_step << LOG2B;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_q <= FL_IDLE;
    end else if (flush_i) begin
      fl_q <= FL_IDLE;
    end else begin
      unique case (fl_q)
        FL_IDLE: fl_q <= ratio_go_i ? FL_PASS : FL_IDLE;
        FL_PASS: fl_q <= (NW_W'(fl_p_q) >= nw_i) ? FL_PASS : FL_BIN;
        FL_BIN:  fl_q <= (fl_bin_q > 8'd1) ? FL_BIN : FL_IDLE;
        default: fl_q <= FL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((fl_q == FL_IDLE) && ratio_go_i) begin
      fl_p_q   <= best_i.pass;
      fl_neg_q <= best_i.bin[7];
      fl_bin_q <= best_i.bin[7] ? 8'(-best_i.bin) : best_i.bin;
      fl_fw_q  <= job_i.dop_centre;
    end else if (fl_q == FL_PASS) begin
      if (NW_W'(fl_p_q) >= nw_i) begin
        fl_p_q  <= fl_p_q - 8'(nw_i);
        fl_fw_q <= fl_fw_q + bstep;
      end
    end else if (fl_q == FL_BIN) begin
      if (fl_bin_q != '0) begin
        fl_bin_q <= fl_bin_q - 8'd1;
        fl_fw_q  <= fl_neg_q ? fl_fw_q - job_i.dop_step : fl_fw_q + job_i.dop_step;
      end
    end
  end

  assign fw_best_o = fl_fw_q;

  // ------------------------------------------------------------------------------------------
  // Verification start phases
  // ------------------------------------------------------------------------------------------
  logic        [   2:0] vp_q;  // one-hot steps 1 .. 3 after vprep_go_i
  logic signed [  17:0] vs_t;
  ph_t                  vs_q;
  ph_t                  u0_q;
  ph_t         [   2:0] uc_q;
  logic        [LC_W:0] u0_sum;
  logic        [LC_W:0] u1_sum;
  logic        [LC_W:0] u2_sum;
  logic        [  32:0] frac_sum;
  logic        [  13:0] ci_q                                           [3];
  logic        [  31:0] cf_q                                           [3];

  assign vs_t = 18'(job_i.phase_start) + 18'(best_i.phase) - 18'sd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vp_q <= '0;
    end else if (flush_i) begin
      vp_q <= '0;
    end else begin
      vp_q <= {vp_q[1:0], vprep_go_i};
    end
  end

  assign u0_sum   = (LC_W + 1)'(vs_q) + (LC_W + 1)'(mp_i);
  assign u1_sum   = (LC_W + 1)'(u0_q) + (LC_W + 1)'(1);
  assign u2_sum   = (LC_W + 1)'(u0_q) + (LC_W + 1)'(2);
  assign frac_sum = 33'(resv_i) + 33'(ds_i);

  function automatic ph_t mod_lc(logic [LC_W:0] x, ph_t lc);
    return (x >= (LC_W + 1)'(lc)) ? LC_W'(x - (LC_W + 1)'(lc)) : LC_W'(x);
  endfunction

  // Secondary index of U0: SSTART - 1, SSTART or SSTART + 1 (the period of PHASE_START + ph - 1),
  // then plus floor(MP / LC) mod SL and the wrap of the sum U0: every term below SL.
  logic [6:0] vss_q;
  logic [6:0] u0_sec_q;
  logic [7:0] vss_up;
  logic [7:0] u0_sec_sum;

  logic [6:0] u0_sec_nowrap;
  logic [6:0] u0_sec_wrap;

  assign vss_up = 8'(sstart_i) + 8'd1;
  // Both sums reduced beside the U0 addition; its wrap selects.
  assign u0_sec_sum = 8'(vss_q) + 8'(mpq_i);
  assign u0_sec_nowrap = (u0_sec_sum >= sl_i) ? 7'(u0_sec_sum - sl_i) : 7'(u0_sec_sum);
  assign u0_sec_wrap   = (u0_sec_sum + 8'd1 >= sl_i) ? 7'(u0_sec_sum + 8'd1 - sl_i) :
      7'(u0_sec_sum + 8'd1);

  always_ff @(posedge clk_i) begin
    if (vprep_go_i) begin
      // PHASE_START + ph - 1 lies in -1 .. 2 LC - 2.
      if (vs_t < 0) begin
        vs_q  <= LC_W'(vs_t + 18'(lc_i));
        vss_q <= (sstart_i == '0) ? 7'(sl_i - 8'd1) : sstart_i - 7'd1;
      end else if (vs_t >= 18'(lc_i)) begin
        vs_q  <= LC_W'(vs_t - 18'(lc_i));
        vss_q <= (vss_up == sl_i) ? '0 : 7'(vss_up);
      end else begin
        vs_q  <= LC_W'(vs_t);
        vss_q <= sstart_i;
      end
    end
    if (vp_q[0]) begin
      u0_q     <= mod_lc(u0_sum, lc_i);
      u0_sec_q <= (u0_sum >= (LC_W + 1)'(lc_i)) ? u0_sec_wrap : u0_sec_nowrap;
    end
    if (vp_q[1]) begin
      uc_q[0] <= u0_q;
      uc_q[1] <= mod_lc(u1_sum, lc_i);
      uc_q[2] <= mod_lc(u2_sum, lc_i);
    end
  end

  for (genvar i = 0; i < 3; i++) begin : g_cand
    logic [48:0] v_full;
    logic [48:0] v;

    assign v_full = {1'b0, uc_q[i], 32'd0} + 49'(frac_sum);
    assign v      = v_full >> job_i.log2_spc;

    always_ff @(posedge clk_i) begin
      if (vp_q[2]) begin
        ci_q[i] <= v[45:32];
        cf_q[i] <= v[31:0];
      end
    end

    assign ho_ci_o[i] = ci_q[i];
    assign ho_cf_o[i] = cf_q[i];

`ifndef SYNTHESIS
    a_ci_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vp_q[2] |-> (v[48:32] <= 17'(job_i.code_len)))
    else $error("acg_acq_fin: candidate chip index above CODE_LEN");
`endif
  end

  assign u0_o     = u0_q;
  assign u0_sec_o = u0_sec_q;

  // ------------------------------------------------------------------------------------------
  // Carrier word of the verification winner
  // ------------------------------------------------------------------------------------------
  logic [31:0] car_fw_v_q;

  always_ff @(posedge clk_i) begin
    if (vratio_go_i) begin
      if (vbest_i.bin == 8'hFF) begin
        car_fw_v_q <= fl_fw_q - job_i.dop_step;
      end else if (vbest_i.bin == 8'h01) begin
        car_fw_v_q <= fl_fw_q + job_i.dop_step;
      end else begin
        car_fw_v_q <= fl_fw_q;
      end
    end
  end

  assign car_fw_v_o = car_fw_v_q;

  // ------------------------------------------------------------------------------------------
  // HO_STEP: shift-and-add product of the signed carrier offset and CAR_AID
  // ------------------------------------------------------------------------------------------
  logic        [          4:0] mul_cnt_q;
  logic                        mul_busy_q;
  logic signed [    MUL_W-1:0] mcand_q;
  logic        [MUL_STEPS-1:0] mplier_q;
  logic signed [    MUL_W-1:0] acc_q;
  logic signed [         31:0] fw_diff;
  logic        [         31:0] step_ofs;

  assign fw_diff = $signed(car_fw_v_q - job_i.dop_centre);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_busy_q <= 1'b0;
    end else if (flush_i) begin
      mul_busy_q <= 1'b0;
    end else if (step_go_i) begin
      mul_busy_q <= 1'b1;
    end else if (mul_cnt_q == 5'd1) begin
      mul_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_go_i) begin
      mcand_q   <= MUL_W'(fw_diff);
      mplier_q  <= car_aid_i;
      acc_q     <= '0;
      mul_cnt_q <= 5'(MUL_STEPS);
    end else if (mul_busy_q) begin
      if (mplier_q[0]) begin
        acc_q <= acc_q + mcand_q;
      end
      mcand_q   <= mcand_q <<< 1;
      mplier_q  <= mplier_q >> 1;
      mul_cnt_q <= mul_cnt_q - 5'd1;
    end
  end

  assign step_ofs = 32'($signed(acc_q[MUL_W-1:AID_SH]));

  // Registered once the product is complete (busy covers the cycle after the last step).
  logic [31:0] ho_step_q;
  logic        step_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_sum_q <= 1'b0;
    end else begin
      step_sum_q <= mul_busy_q && (mul_cnt_q == 5'd1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_sum_q) begin
      ho_step_q <= job_i.code_step + step_ofs;
    end
  end

  assign ho_step_o = ho_step_q;

  // ------------------------------------------------------------------------------------------
  // Busy
  // ------------------------------------------------------------------------------------------
  logic go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= 1'b0;
    end else begin
      go_q <= div_go || vprep_go_i || step_go_i;
    end
  end

  assign busy_o = go_q || (div_pend_q != '0) || (fl_q != FL_IDLE) || (vp_q != '0) ||
      mul_busy_q || step_sum_q;
  assign done_o = !busy_o;

  // The command and the computations use only some descriptor fields.
  logic unused_job;
  assign unused_job = ^{job_i, best_i.section, vbest_i.phase, vbest_i.pass, vbest_i.section};

  // Assertions
`ifndef SYNTHESIS
  a_go_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (noise_go_i || ratio_go_i || vprep_go_i || vratio_go_i || step_go_i) |-> done_o)
  else $error("acg_acq_fin: step started while another one runs");

  a_go_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {noise_go_i, ratio_go_i, vprep_go_i, vratio_go_i, step_go_i}
  ))
  else $error("acg_acq_fin: two steps started together");

  a_div_pend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_pend_q <= PEND_W'(DIV_LAT))
  else $error("acg_acq_fin: divider occupancy out of range");

  a_vbin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vratio_go_i |-> (vbest_i.bin inside {8'hFF, 8'h00, 8'h01}))
  else $error("acg_acq_fin: verification bin outside -1 .. 1");
`endif

endmodule
