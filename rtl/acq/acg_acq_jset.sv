// acg_acq_jset: job set-up of the acquisition control (acg_acq_ctl), formats chapter, section
//   Acquisition engine.
// Function: in the cycle check_i the job checks on single fields and the derived sizes LC,
//   DS = CODE_STEP << LOG2_SPC, G N and NW = ceil(PHASE_COUNT / (G N)) (a shift) are
//   registered; in the cycle check2_i the pass count NW x DOP_PASSES is formed and err_o
//   gives the job's STATUS 7 decision (any check, or more than 255 search passes, so that
//   every pass number, the verification pass included, fits 8 bits). While mod_i: N mod LC
//   and G N mod LC by restoring subtraction of LC 2^k (LC >= 32, one k a cycle); then
//   MP mod LC, N mod LC added once per data block of a pass (COH x NONCOH blocks) with a
//   conditional subtraction, one block a cycle. stop_i (no job) ends the MP count.
//   Secondary code, per code group g: SL_g (SEC_LEN, 1 without SEC_EN) and SEC_START_g (group
//   0 from the descriptor, g >= 1 from the job's latched ACQ_SEC_CFG g), the check SEC_START_g
//   >= SL_g for g < NG (STATUS 7), the quotients N div LC and G N div LC modulo SL_g from the
//   restoring steps' quotient bits (Horner: q = 2 q + bit, one conditional subtraction of
//   SL_g a step), and floor(MP / LC) mod SL_g beside MP mod LC (S small reductions each).
// Latency: err_o in the cycle after check_i; mod_last_o MOD_STEPS cycles into mod_i (7 main,
//   3 smallest); mp_busy_o falls COH x NONCOH cycles after that.
// Handshakes: none; the control raises check_i, check2_i and mod_i in consecutive states.
module acg_acq_jset #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t  = acg_pkg::acg_acq_job_t,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       NP     = CFG.num_ports,
    localparam int unsigned       LOG2S  = (S > 1) ? $clog2(S) : 0,
    localparam int unsigned       LOG2N  = $clog2(CFG.acq_taps),
    localparam int unsigned       LC_W   = 16,
    localparam int unsigned       GN_W   = LOG2S + LOG2N + 1,
    localparam int unsigned       NW_W   = 17,
    localparam int unsigned       PASS_W = 9
) (
    // Clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Job (stable from the cycle after its acceptance)
    input  job_t                   job_i,
    input  logic                   check_i,
    input  logic                   check2_i,
    input  logic                   mod_i,
    input  logic                   stop_i,
    // Latched ACQ_SEC_CFG g of code groups g >= 1 ([0] unused: group 0 uses the descriptor)
    input  logic [     S-1:0][6:0] sec_len_i,
    input  logic [     S-1:0][6:0] sec_start_i,
    // Checks and derived sizes
    output logic                   err_o,
    output logic [  LC_W-1:0]      lc_o,
    output logic [      31:0]      ds_o,
    output logic [  NW_W-1:0]      nw_o,
    output logic [  GN_W-1:0]      gn_o,
    output logic [       3:0]      rmask_o,
    output logic [PASS_W-1:0]      npass_o,
    // Modulo set-up and MP mod LC
    output logic                   mod_last_o,
    output logic [  LC_W-1:0]      nmod_o,
    output logic [  LC_W-1:0]      gnmod_o,
    output logic [  LC_W-1:0]      mp_o,
    output logic                   mp_busy_o,
    // Secondary code per code group: SL, SEC_START and the quotients modulo SL
    output logic [     S-1:0][7:0] sl_o,
    output logic [     S-1:0][6:0] sstart_o,
    output logic [     S-1:0][6:0] nq_o,
    output logic [     S-1:0][6:0] gnq_o,
    output logic [     S-1:0][6:0] mpq_o
);

  import acg_pkg::*;

  localparam int unsigned N = CFG.acq_taps;
  localparam int unsigned MAX_PASSES = 255;
  localparam int unsigned MOD_STEPS = (GN_W > 5) ? GN_W - 5 : 1;  // LC >= 32 = 2^5
  localparam int unsigned MOD_W = LC_W + MOD_STEPS;
  localparam int unsigned MOD_CNT_W = $clog2(MOD_STEPS + 1);

  typedef logic [LC_W-1:0] ph_t;
  typedef logic [PASS_W-1:0] pcnt_t;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_jset: invalid configuration");
  end

  ph_t                   lc_q;
  logic  [    31:0]      ds_q;
  logic  [NW_W-1:0]      nw_q;
  logic  [GN_W-1:0]      gn_q;
  logic  [     3:0]      rmask_q;
  logic                  err0_q;
  pcnt_t                 npass_q;
  logic  [   S-1:0][7:0] sl_q;
  logic  [   S-1:0][7:0] sl;
  logic  [   S-1:0][6:0] sstart;
  logic  [   S-1:0][6:0] sstart_q;
  logic  [   S-1:0]      sec_bad;

  // ------------------------------------------------------------------------------------------
  // Job checks (formats chapter) and derived sizes. check_i registers the single-field checks,
  // LC, DS, NW and G N; check2_i the pass count NW x DOP_PASSES (at most MAX_PASSES, so that
  // every pass number including the verification pass fits the 8-bit PASS field).
  // ------------------------------------------------------------------------------------------
  logic  [     3:0]      log2gn;
  logic  [GN_W-1:0]      gn;
  ph_t                   lc;
  logic                  step_ovf;
  logic  [     6:0]      last_slot;
  logic                  err0;
  logic  [    17:0]      nw_sum;
  logic  [NW_W+7:0]      npass_full;

  assign log2gn = 4'(job_i.group) + 4'(LOG2N);
  assign gn = GN_W'(1) << log2gn;
  assign lc = ph_t'(job_i.code_len) << job_i.log2_spc[0] << (2 * job_i.log2_spc[1]);
  assign step_ovf = ((job_i.log2_spc == 2'd1) && job_i.code_step[31]) ||
      ((job_i.log2_spc == 2'd2) && (job_i.code_step[31:30] != 2'b00));
  assign last_slot = 7'(job_i.mem_slot) + 7'(S >> job_i.group) - 7'd1;
  assign nw_sum = 18'(job_i.phase_count) + 18'(gn) - 18'd1;
  // SEC_LEN code 0 means 128. A group's SEC_START is checked only for the job's groups g < NG.
  for (genvar g = 0; g < S; g++) begin : g_sl
    logic [6:0] len_code;

    assign len_code   = (g == 0) ? job_i.sec_len : sec_len_i[g];
    assign sstart[g]  = (g == 0) ? job_i.sec_start : sec_start_i[g];
    assign sl[g]      = !job_i.sec_en ? 8'd1 : ((len_code == '0) ? 8'd128 : 8'(len_code));
    assign sec_bad[g] = (32'(g) < (S >> job_i.group)) && (8'(sstart[g]) >= sl[g]);
  end

  always_comb begin
    err0 = (job_i.log2_spc == 2'd3) || (32'(job_i.group) > LOG2S) || (job_i.coh == '0) ||
        (job_i.noncoh == '0) || (job_i.dop_passes == '0) || (job_i.phase_count == '0);
    err0 |= (job_i.phase_start >= lc) || (job_i.phase_count > lc) || (job_i.code_len < 14'd32);
    err0 |= step_ovf || (32'(job_i.band) >= NP);
    err0 |= job_i.sec_en && (sec_bad != '0);
    err0 |= job_i.code_src &&
        ((32'(job_i.code_len) > CFG.code_chips) || (32'(last_slot) >= CFG.code_slots));
  end

  always_ff @(posedge clk_i) begin
    if (check_i) begin
      err0_q  <= err0;
      lc_q    <= lc;
      ds_q    <= job_i.code_step << job_i.log2_spc[0] << (2 * job_i.log2_spc[1]);
      nw_q    <= NW_W'(nw_sum >> log2gn);
      gn_q    <= gn;
      rmask_q <= 4'((5'd1 << job_i.group) - 5'd1);
      sl_q    <= sl;
      for (int unsigned g = 0; g < S; g++) begin
        sstart_q[g] <= job_i.sec_en ? sstart[g] : '0;
      end
    end
  end

  assign npass_full = (NW_W + 8)'(nw_q) * (NW_W + 8)'(job_i.dop_passes);

  always_ff @(posedge clk_i) begin
    if (check2_i) begin
      npass_q <= pcnt_t'(npass_full);
    end
  end

  // ------------------------------------------------------------------------------------------
  // N mod LC and G N mod LC by restoring subtraction of LC 2^k, k = MOD_STEPS - 1 .. 0
  // ------------------------------------------------------------------------------------------
  logic [    MOD_W-1:0] mod_n_q;
  logic [    MOD_W-1:0] mod_gn_q;
  logic [MOD_CNT_W-1:0] mod_k_q;
  logic [    MOD_W-1:0] mod_lcs;
  logic                 mod_last;

  assign mod_lcs  = MOD_W'(lc_q) << mod_k_q;
  assign mod_last = (mod_k_q == '0);

  // Quotient bits of this step, and the quotients so far modulo SL (below SL, so 2 q + bit
  // stays below 2 SL).
  logic              nbit;
  logic              gnbit;
  logic [S-1:0][6:0] nq_q;
  logic [S-1:0][6:0] gnq_q;

  assign nbit  = (mod_n_q >= mod_lcs);
  assign gnbit = (mod_gn_q >= mod_lcs);

  always_ff @(posedge clk_i) begin
    if (check2_i) begin
      mod_n_q  <= MOD_W'(N);
      mod_gn_q <= MOD_W'(gn_q);
      mod_k_q  <= MOD_CNT_W'(MOD_STEPS - 1);
    end else if (mod_i) begin
      if (nbit) begin
        mod_n_q <= mod_n_q - mod_lcs;
      end
      if (gnbit) begin
        mod_gn_q <= mod_gn_q - mod_lcs;
      end
      mod_k_q <= mod_k_q - 1'b1;
    end
  end

  for (genvar g = 0; g < S; g++) begin : g_q
    logic [7:0] nq_2;
    logic [7:0] gnq_2;

    assign nq_2  = {nq_q[g], nbit};
    assign gnq_2 = {gnq_q[g], gnbit};

    always_ff @(posedge clk_i) begin
      if (check2_i) begin
        nq_q[g]  <= '0;
        gnq_q[g] <= '0;
      end else if (mod_i) begin
        nq_q[g]  <= (nq_2 >= sl_q[g]) ? 7'(nq_2 - sl_q[g]) : 7'(nq_2);
        gnq_q[g] <= (gnq_2 >= sl_q[g]) ? 7'(gnq_2 - sl_q[g]) : 7'(gnq_2);
      end
    end
  end

  assign nmod_o     = LC_W'(mod_n_q);
  assign gnmod_o    = LC_W'(mod_gn_q);
  assign mod_last_o = mod_last;

  // ------------------------------------------------------------------------------------------
  // MP mod LC: N mod LC added once per data block of a pass (COH x NONCOH blocks), one block a
  // cycle from the end of the modulo set-up; a pass takes at least N cycles a block, so the
  // count is done long before the first pass ends. The verification waits for it all the same.
  // ------------------------------------------------------------------------------------------
  logic [LC_W-1:0]      mp_q;
  logic                 mp_busy_q;
  logic [     7:0]      mp_coh_q;
  logic [    15:0]      mp_nc_q;
  logic [  LC_W:0]      mp_sum;
  logic                 mp_wrap;
  logic [   S-1:0][6:0] mpq_q;

  assign mp_sum  = (LC_W + 1)'(mp_q) + (LC_W + 1)'(nmod_o);
  assign mp_wrap = (mp_sum >= (LC_W + 1)'(lc_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mp_busy_q <= 1'b0;
    end else if (mod_i && mod_last) begin
      mp_busy_q <= 1'b1;
    end else if (stop_i || ((mp_coh_q == 8'd1) && (mp_nc_q == 16'd1))) begin
      mp_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mod_i && mod_last) begin
      mp_q     <= '0;
      mp_coh_q <= job_i.coh;
      mp_nc_q  <= job_i.noncoh;
    end else if (mp_busy_q) begin
      mp_q <= mp_wrap ? LC_W'(mp_sum - (LC_W + 1)'(lc_q)) : LC_W'(mp_sum);
      if (mp_coh_q == 8'd1) begin
        mp_coh_q <= job_i.coh;
        mp_nc_q  <= mp_nc_q - 16'd1;
      end else begin
        mp_coh_q <= mp_coh_q - 8'd1;
      end
    end
  end

  // floor(MP / LC) mod SL_g: (N div LC) mod SL_g plus the wrap of MP mod LC per block.
  for (genvar g = 0; g < S; g++) begin : g_mpq
    logic [7:0] mpq_sum;

    assign mpq_sum = 8'(mpq_q[g]) + 8'(nq_q[g]) + 8'(mp_wrap);

    always_ff @(posedge clk_i) begin
      if (mod_i && mod_last) begin
        mpq_q[g] <= '0;
      end else if (mp_busy_q) begin
        mpq_q[g] <= (mpq_sum >= sl_q[g]) ? 7'(mpq_sum - sl_q[g]) : 7'(mpq_sum);
      end
    end
  end

  assign err_o     = err0_q || (npass_full > (NW_W + 8)'(MAX_PASSES));
  assign lc_o      = lc_q;
  assign ds_o      = ds_q;
  assign nw_o      = nw_q;
  assign gn_o      = gn_q;
  assign rmask_o   = rmask_q;
  assign npass_o   = npass_q;
  assign mp_o      = mp_q;
  assign mp_busy_o = mp_busy_q;
  assign sl_o      = sl_q;
  assign sstart_o  = sstart_q;
  assign nq_o      = nq_q;
  assign gnq_o     = gnq_q;
  assign mpq_o     = mpq_q;

  // The set-up reads only the size and code fields of the descriptor.
  logic unused_job;
  assign unused_job = ^{job_i, sec_len_i[0], sec_start_i[0]};

  // Assertions
`ifndef SYNTHESIS
  a_mod_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mod_i && mod_last) |=> ((nmod_o < lc_q) && (gnmod_o < lc_q)))
  else $error("acg_acq_jset: modulo set-up result not below LC");

  for (genvar g = 0; g < S; g++) begin : g_chk_q
    a_q_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (mod_i && mod_last) |=> ((8'(nq_q[g]) < sl_q[g]) && (8'(gnq_q[g]) < sl_q[g])))
    else $error("acg_acq_jset: quotient modulo SL not below SL");

    a_mpq_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mp_busy_q |-> (8'(mpq_q[g]) < sl_q[g]))
    else $error("acg_acq_jset: MP quotient count not below SL");

    a_sl_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mp_busy_q |-> ((sl_q[g] >= 8'd1) && (sl_q[g] <= 8'd128)))
    else $error("acg_acq_jset: SL out of 1 .. 128");
  end

  a_mp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mp_busy_q |-> (mp_q < lc_q))
  else $error("acg_acq_jset: MP count not below LC");

  a_phases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(check_i && (check2_i || mod_i)))
  else $error("acg_acq_jset: set-up steps overlap");
`endif

endmodule
