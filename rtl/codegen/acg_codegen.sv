// acg_codegen: lane code generator (doc/units/codegen.rst).
// Function: two context banks (acg_code_ctx: active and next registers) and the three-cycle
//   replica pipeline of lane stage 1, whose logic the banks share. C0: code NCO
//   (acg_code_nco) of the word's bank (boundary, advance, state after the word). C1: window
//   advance by c' chips (acg_code_lfsr_adv or the bank's memory reader), the chip of each of
//   the 16 delay-line positions at each sample, secondary chip and BOC(1,1) subcarrier. C2:
//   finger combiner (acg_code_comb). The channel start of the bank being prepared runs its
//   LFSR from code index 0 through one shared acg_code_lfsr_ffwd, up to 8 chips a cycle,
//   beside the active bank's words. The banks share one memory-code RAM client port, the
//   active bank first.
// Latency: a word entering with adv_i in cycle t leaves on rep_o with rep_valid_o in t + 3;
//   wb_code_o in that cycle holds the state after it (after r samples for a boundary word)
//   and keeps it until the next word leaves. No stall.
// Handshakes: nxt_valid_i presents a context; the generator takes it (registers it) in the
//   first cycle in which a bank is free and no other next context is held, and raises
//   nxt_ready_o when the context is prepared; nxt_ready_o stays high until swap_i. The
//   lane holds the context until nxt_ready_o, and nxt_valid_i is low in the cycle after
//   swap_i unless a new context is presented. swap_i only with nxt_ready_o; adv_i only
//   with an active context or with swap_i. The RAM client holds a request until granted.
module acg_codegen
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG      = acg_pkg::ACG_CFG_MAIN,
    parameter  type               state_t  = acg_pkg::acg_lane_state_t,
    parameter  type               cfg_t    = acg_pkg::acg_lane_cfg_t,
    parameter  type               finger_t = acg_pkg::acg_finger_t,
    parameter  type               wb_t     = acg_codegen_pkg::acg_cg_wb_t,
    localparam int unsigned       L        = CFG.lane_smp,
    localparam int unsigned       F        = CFG.num_fingers,
    localparam int unsigned       ADDR_W   = $clog2(CFG.code_slots * CFG.code_chips / MEM_WORD_W)
) (
    // Clock and reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Next context (from the lane's context assembly)
    input  logic                                           nxt_valid_i,
    output logic                                           nxt_ready_o,
    input  state_t                                         nxt_state_i,
    input  cfg_t                                           nxt_cfg_i,
    // Word stream (lockstep with the lane)
    input  logic                                           swap_i,
    input  logic                                           adv_i,
    // Replica output, 3 cycles after adv_i
    output logic                                           rep_valid_o,
    output logic signed [         F-1:0][L-1:0][REP_W-1:0] rep_o,
    output logic        [         L-1:0]                   mask_o,
    output logic                                           close_o,
    output logic        [    STEP_W-1:0]                   bpos_o,
    // End-of-slot state, with rep_valid_o
    output wb_t                                            wb_code_o,
    // Memory-code RAM client
    output logic                                           mem_req_o,
    output logic        [    ADDR_W-1:0]                   mem_addr_o,
    input  logic                                           mem_gnt_i,
    input  logic                                           mem_rvalid_i,
    input  logic        [MEM_WORD_W-1:0]                   mem_rdata_i
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG) || (L > MAX_STEP)) begin : g_cfg_check
    $error("acg_codegen: invalid configuration");
  end
  if ((CFG.code_chips % MEM_WORD_W) != 0) begin : g_chips_check
    $error("acg_codegen: code_chips must be a multiple of 64");
  end

  localparam int unsigned CIW = CODE_IDX_W;
  localparam int unsigned SIW = SEC_IDX_W;
  localparam int unsigned EPW = EPCHIP_W;
  localparam int unsigned NW = NCO_W;
  localparam int unsigned MW = NW + 3;  // n * CODE_STEP, n <= L <= 8
  localparam int unsigned JW = 6;  // window index arithmetic, signed (assertion)
  localparam int unsigned VIEW_W = WIN_PROMPT + POS_PROMPT + 2;  // W[j + c[n]], j = 0 .. 17

  // Offset of position k at spacing s, (8 - k) * 2^(5 - s) = 32 q + r: q (-7 .. 8) and r.
  function automatic int ofs_quo(int k, int s);
    return (int'(POS_PROMPT) - k) >>> s;
  endfunction

  function automatic int ofs_rem(int k, int s);
    return ((int'(POS_PROMPT) - k) & ((1 << s) - 1)) << (SPC_MAX + 1 - s);
  endfunction

  typedef logic [STEP_W-1:0] step_t;

  // ------------------------------------------------------------------------------------------
  // Banks
  // ------------------------------------------------------------------------------------------
  acg_cg_bank_e [1:0] bank;
  logic [1:0] take;
  logic [1:0] swap_in;
  logic [1:0] swap_out;
  logic [1:0] c0_adv;
  logic [1:0] c1_adv;
  logic [1:0][CIW-1:0] b_code_len;
  logic [1:0][EPW-1:0] b_epoch_chips;
  logic [1:0][SIW-1:0] b_sec_len;
  logic [1:0][SEC_CODE_W-1:0] b_sec_code;
  logic [1:0] b_sec_en;
  logic [1:0] b_code_src;
  acg_lfsr_cfg_t [1:0][1:0] b_lfsr_cfg;
  logic [1:0][NW-1:0] b_cp_frac;
  logic [1:0][CIW-1:0] b_cp_idx;
  logic [1:0][SIW-1:0] b_sec_idx;
  logic [1:0][EPW-1:0] b_ep_chip;
  logic [1:0][EPW-1:0] b_rem;
  logic [1:0][CIW-1:0] b_to_wrap;
  logic [1:0][L:1][MW-1:0] b_mul;
  logic [1:0][1:0][L-1:0][LFSR_W-1:0] b_rows;
  logic [1:0][1:0][L-1:0] b_init_fb;
  logic [1:0][1:0][L-1:0] b_mult;
  logic [1:0][CIW-1:0] b_to_end;
  logic [1:0][L-1:0] b_mem_chips;
  logic [1:0][WIN_W-1:0] b_win;
  logic [1:0][1:0][LFSR_W-1:0] b_lfsr_state;
  logic [1:0][1:0][LFSR_W-1:0] b_lfsr_cnt;
  logic [1:0][2:0] b_spacing;
  logic [1:0] b_boc_en;
  finger_t [1:0][F-1:0] b_finger;
  logic [1:0] b_cfg_err;
  logic [1:0] b_mem_req;
  logic [1:0][ADDR_W-1:0] b_mem_addr;
  logic [1:0] b_mem_gnt;
  logic [1:0] b_mem_rvalid;
  logic [1:0] b_ffwd;
  logic [1:0][CIW:0] b_run;

  logic act_q;  // bank of the active context
  logic act_valid_q;
  logic rdy_idx;
  logic [1:0] rdy;
  logic holding;  // a next context is held
  logic take_idx;
  logic take_ok;
  logic sel0;  // bank of the word in C0
  logic mem_pick;
  logic mem_rd_bank_q;

  // Shared C0 (code NCO) and C1 (LFSR advance, window) results
  logic [L-1:0][STEP_W-1:0] c0_chip_adv;
  logic [L-1:0][FRAC_TOP_W-1:0] c0_frac_top;
  logic [L-1:0] c0_sec_chip;
  logic c0_bnd;
  step_t c0_m;
  step_t c0_cadv;
  logic [NW-1:0] c0_cp_frac;
  logic [CIW-1:0] c0_cp_idx;
  logic [SIW-1:0] c0_sec_idx;
  logic [EPW-1:0] c0_ep_chip;
  logic [EPW-1:0] c0_rem;
  logic [CIW-1:0] c0_to_wrap;
  logic [L-1:0] c1_lfsr_chips;
  logic [L-1:0] c1_src_chips;
  logic [1:0][LFSR_W-1:0] c1_lfsr_state;
  logic [1:0][LFSR_W-1:0] c1_lfsr_cnt;
  logic [CIW-1:0] c1_to_end;
  logic [WIN_W-1:0] c1_win_d;

  // Tap rows and short-cycle pattern of the presented context, for the bank that takes it
  logic [1:0][L-1:0][LFSR_W-1:0] take_rows;
  logic [1:0][L-1:0] take_mult;

  // Shared start run (acg_code_lfsr_ffwd) of the bank being prepared
  logic ff_bank;
  step_t ff_steps;
  logic [1:0][LFSR_W-1:0] ff_state;
  logic [1:0][LFSR_W-1:0] ff_cnt;
  logic [CIW-1:0] ff_to_end;
  logic [WIN_W-1:0] ff_win;

  // ------------------------------------------------------------------------------------------
  // Pipeline registers
  // ------------------------------------------------------------------------------------------
  logic c1_valid_q;
  logic c1_bank_q;
  logic [L-1:0][STEP_W-1:0] c1_chip_adv_q;
  logic [L-1:0][FRAC_TOP_W-1:0] c1_frac_top_q;
  logic [L-1:0] c1_sec_chip_q;
  logic c1_bnd_q;
  step_t c1_m_q;
  step_t c1_cadv_q;
  logic [NW-1:0] c1_cp_frac_q;
  logic [CIW-1:0] c1_cp_idx_q;
  logic [SIW-1:0] c1_sec_idx_q;
  logic [EPW-1:0] c1_ep_chip_q;

  logic [L-1:0][NUM_POS-1:0] c1_pos;  // r[k][n] at [n][k]
  logic [L-1:0][NUM_POS-1:0] c1_half;  // h of position k at sample n
  logic [L-1:0] c1_mask;
  logic [NUM_POS-1:0][FRAC_TOP_W-1:0] pos_r;  // r of each delay-line position

  logic c2_valid_q;
  logic c2_bank_q;
  logic [L-1:0][NUM_POS-1:0] c2_pos_q;
  logic [L-1:0] c2_mask_q;
  logic c2_bnd_q;
  step_t c2_m_q;
  logic [NW-1:0] c2_cp_frac_q;
  logic [CIW-1:0] c2_cp_idx_q;
  logic [SIW-1:0] c2_sec_idx_q;
  logic [EPW-1:0] c2_ep_chip_q;
  logic signed [F-1:0][L-1:0][REP_W-1:0] c2_rep;
  wb_t c2_wb;

  logic out_valid_q;
  logic signed [F-1:0][L-1:0][REP_W-1:0] rep_q;
  logic [L-1:0] mask_q;
  logic close_q;
  step_t bpos_q;
  wb_t wb_q;

  // ------------------------------------------------------------------------------------------
  // Bank control: take, ready, swap
  // ------------------------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank_state
    assign rdy[b] = (bank[b] == BANK_READY);
  end

  assign holding  = (bank[0] inside {BANK_PREP, BANK_FFWD, BANK_FILL, BANK_MFILL, BANK_READY}) ||
      (bank[1] inside {BANK_PREP, BANK_FFWD, BANK_FILL, BANK_MFILL, BANK_READY});
  assign take_idx = (bank[0] == BANK_FREE) ? 1'b0 : 1'b1;
  assign take_ok = nxt_valid_i && !holding && ((bank[0] == BANK_FREE) || (bank[1] == BANK_FREE));
  assign rdy_idx = rdy[1];
  assign nxt_ready_o = |rdy;
  assign sel0 = swap_i ? rdy_idx : act_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank_ctl
    assign take[b]     = take_ok && (take_idx == 1'(b));
    assign swap_in[b]  = swap_i && rdy[b];
    assign swap_out[b] = swap_i && (bank[b] == BANK_ACTIVE);
    assign c0_adv[b]   = adv_i && (sel0 == 1'(b));
    assign c1_adv[b]   = c1_valid_q && (c1_bank_q == 1'(b));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q       <= 1'b0;
      act_valid_q <= 1'b0;
    end else if (swap_i) begin
      act_q       <= rdy_idx;
      act_valid_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Memory-code RAM client: the active bank's reader first. A granted read returns its word
  // in the next cycle to the reader that was granted.
  // ------------------------------------------------------------------------------------------
  assign mem_pick   = b_mem_req[act_q] ? act_q : !act_q;
  assign mem_req_o  = |b_mem_req;
  assign mem_addr_o = b_mem_addr[mem_pick];

  for (genvar b = 0; b < 2; b++) begin : g_mem
    assign b_mem_gnt[b]    = mem_gnt_i && (mem_pick == 1'(b));
    assign b_mem_rvalid[b] = mem_rvalid_i && (mem_rd_bank_q == 1'(b));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_rd_bank_q <= 1'b0;
    end else if (mem_req_o && mem_gnt_i) begin
      mem_rd_bank_q <= mem_pick;
    end
  end

  // ------------------------------------------------------------------------------------------
  // LFSR tap rows and short-cycle pattern of the presented context: one copy of this logic
  // for both banks, registered by the bank that takes the context (one take a cycle).
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < 2; r++) begin : g_take_terms
    logic [MAX_STEP-1:0][LFSR_W-1:0] rows8;
    logic [MAX_STEP-1:0]             mult8;

    assign rows8        = lfsr_tap_rows((r == 0) ? nxt_cfg_i.l1_fb : nxt_cfg_i.l2_fb);
    assign mult8        = short_multiples((r == 0) ? nxt_cfg_i.l1_short : nxt_cfg_i.l2_short);
    assign take_rows[r] = rows8[L-1:0];
    assign take_mult[r] = mult8[L-1:0];
    // Rows and multiples past L belong to longer advances.
    if (L < MAX_STEP) begin : g_unused_terms
      logic unused_terms;
      assign unused_terms = ^{rows8[MAX_STEP-1:L], mult8[MAX_STEP-1:L]};
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_ctx
    acg_code_ctx #(
        .CFG     (CFG),
        .state_t (state_t),
        .cfg_t   (cfg_t),
        .finger_t(finger_t)
    ) u_ctx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .take_i         (take[b]),
        .state_i        (nxt_state_i),
        .cfg_i          (nxt_cfg_i),
        .rows_i         (take_rows),
        .mult_i         (take_mult),
        .swap_in_i      (swap_in[b]),
        .swap_out_i     (swap_out[b]),
        .bank_o         (bank[b]),
        .code_len_o     (b_code_len[b]),
        .epoch_chips_o  (b_epoch_chips[b]),
        .sec_len_o      (b_sec_len[b]),
        .sec_code_o     (b_sec_code[b]),
        .sec_en_o       (b_sec_en[b]),
        .code_src_o     (b_code_src[b]),
        .lfsr_cfg_o     (b_lfsr_cfg[b]),
        .spacing_o      (b_spacing[b]),
        .boc_en_o       (b_boc_en[b]),
        .finger_o       (b_finger[b]),
        .cfg_err_o      (b_cfg_err[b]),
        .cp_frac_o      (b_cp_frac[b]),
        .cp_idx_o       (b_cp_idx[b]),
        .sec_idx_o      (b_sec_idx[b]),
        .ep_chip_o      (b_ep_chip[b]),
        .rem_o          (b_rem[b]),
        .to_wrap_o      (b_to_wrap[b]),
        .mul_o          (b_mul[b]),
        .c0_adv_i       (c0_adv[b]),
        .c0_cp_frac_i   (c0_cp_frac),
        .c0_cp_idx_i    (c0_cp_idx),
        .c0_sec_idx_i   (c0_sec_idx),
        .c0_ep_chip_i   (c0_ep_chip),
        .c0_rem_i       (c0_rem),
        .c0_to_wrap_i   (c0_to_wrap),
        .rows_o         (b_rows[b]),
        .init_fb_o      (b_init_fb[b]),
        .mult_o         (b_mult[b]),
        .lfsr_state_o   (b_lfsr_state[b]),
        .lfsr_cnt_o     (b_lfsr_cnt[b]),
        .to_end_o       (b_to_end[b]),
        .win_o          (b_win[b]),
        .mem_chips_o    (b_mem_chips[b]),
        .c1_adv_i       (c1_adv[b]),
        .c1_steps_i     (c1_cadv_q),
        .c1_lfsr_state_i(c1_lfsr_state),
        .c1_lfsr_cnt_i  (c1_lfsr_cnt),
        .c1_to_end_i    (c1_to_end),
        .c1_win_i       (c1_win_d),
        .ffwd_o         (b_ffwd[b]),
        .run_o          (b_run[b]),
        .ff_steps_i     (ff_steps),
        .ff_state_i     (ff_state),
        .ff_cnt_i       (ff_cnt),
        .ff_to_end_i    (ff_to_end),
        .ff_win_i       (ff_win),
        .mem_req_o      (b_mem_req[b]),
        .mem_addr_o     (b_mem_addr[b]),
        .mem_gnt_i      (b_mem_gnt[b]),
        .mem_rvalid_i   (b_mem_rvalid[b]),
        .mem_rdata_i    (mem_rdata_i)
    );
  end

  // ------------------------------------------------------------------------------------------
  // Channel start: one start run for both banks. Only one bank is prepared at a time (a
  // context is taken only while no other next context is held), so the bank in BANK_FFWD
  // selects the inputs, and only that bank loads the results.
  // ------------------------------------------------------------------------------------------
  assign ff_bank = b_ffwd[1];

  acg_code_lfsr_ffwd #(
      .STEPS(L)
  ) u_lfsr_ffwd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (b_lfsr_cfg[ff_bank]),
      .code_len_i(b_code_len[ff_bank]),
      .rows_i    (b_rows[ff_bank]),
      .adv_i     (|b_ffwd),
      .state_i   (b_lfsr_state[ff_bank]),
      .cnt_i     (b_lfsr_cnt[ff_bank]),
      .to_end_i  (b_to_end[ff_bank]),
      .win_i     (b_win[ff_bank]),
      .run_i     (b_run[ff_bank]),
      .steps_o   (ff_steps),
      .state_d_o (ff_state),
      .cnt_d_o   (ff_cnt),
      .to_end_d_o(ff_to_end),
      .win_d_o   (ff_win)
  );

  // ------------------------------------------------------------------------------------------
  // C0: one code NCO for both banks. sel0 (swap_i selects the ready bank for the first word
  // of a slot) chooses the bank registers at the NCO's inputs: one 2:1 multiplexer ahead of
  // the phase adders; the bank of the word loads the state after it at the clock edge.
  // ------------------------------------------------------------------------------------------
  acg_code_nco #(
      .CFG(CFG)
  ) u_nco (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cp_frac_i    (b_cp_frac[sel0]),
      .cp_idx_i     (b_cp_idx[sel0]),
      .sec_idx_i    (b_sec_idx[sel0]),
      .ep_chip_i    (b_ep_chip[sel0]),
      .rem_i        (b_rem[sel0]),
      .to_wrap_i    (b_to_wrap[sel0]),
      .mul_i        (b_mul[sel0]),
      .code_len_i   (b_code_len[sel0]),
      .epoch_chips_i(b_epoch_chips[sel0]),
      .sec_len_i    (b_sec_len[sel0]),
      .sec_code_i   (b_sec_code[sel0]),
      .sec_en_i     (b_sec_en[sel0]),
      .adv_i        (adv_i),
      .chip_adv_o   (c0_chip_adv),
      .frac_top_o   (c0_frac_top),
      .sec_chip_o   (c0_sec_chip),
      .bnd_o        (c0_bnd),
      .m_o          (c0_m),
      .cadv_o       (c0_cadv),
      .nxt_cp_frac_o(c0_cp_frac),
      .nxt_cp_idx_o (c0_cp_idx),
      .nxt_sec_idx_o(c0_sec_idx),
      .nxt_ep_chip_o(c0_ep_chip),
      .nxt_rem_o    (c0_rem),
      .nxt_to_wrap_o(c0_to_wrap)
  );

  // ------------------------------------------------------------------------------------------
  // C0 -> C1
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= adv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      c1_bank_q     <= sel0;
      c1_chip_adv_q <= c0_chip_adv;
      c1_frac_top_q <= c0_frac_top;
      c1_sec_chip_q <= c0_sec_chip;
      c1_bnd_q      <= c0_bnd;
      c1_m_q        <= c0_m;
      c1_cadv_q     <= c0_cadv;
      c1_cp_frac_q  <= c0_cp_frac;
      c1_cp_idx_q   <= c0_cp_idx;
      c1_sec_idx_q  <= c0_sec_idx;
      c1_ep_chip_q  <= c0_ep_chip;
    end
  end

  // ------------------------------------------------------------------------------------------
  // C1: delay-line positions. B / 2^27 = frac[31:27] + (8 - k) * 2^(5 - SPACING);
  // o = B >>> 32 and h = B[31]; the chip is W[8 + c[n] + o] (below).
  // ------------------------------------------------------------------------------------------
  logic [WIN_W-1:0] c1_win;
  logic [      2:0] c1_spacing;
  logic             c1_boc_en;

  assign c1_win     = b_win[c1_bank_q];
  assign c1_spacing = b_spacing[c1_bank_q];
  assign c1_boc_en  = b_boc_en[c1_bank_q];

  // One LFSR advance for both banks: the bank of the word in C1 (a register) selects its
  // LFSR registers and prepared terms, and loads the state after the word at the clock edge.
  acg_code_lfsr_adv #(
      .STEPS(L)
  ) u_lfsr_adv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (b_lfsr_cfg[c1_bank_q]),
      .code_len_i(b_code_len[c1_bank_q]),
      .rows_i    (b_rows[c1_bank_q]),
      .init_fb_i (b_init_fb[c1_bank_q]),
      .mult_i    (b_mult[c1_bank_q]),
      .state_i   (b_lfsr_state[c1_bank_q]),
      .cnt_i     (b_lfsr_cnt[c1_bank_q]),
      .to_end_i  (b_to_end[c1_bank_q]),
      .adv_i     (c1_valid_q && !b_code_src[c1_bank_q]),
      .steps_i   (c1_cadv_q),
      .chips_o   (c1_lfsr_chips),
      .state_d_o (c1_lfsr_state),
      .cnt_d_o   (c1_lfsr_cnt),
      .to_end_d_o(c1_to_end)
  );

  // Window after the word: the c' new chips enter at the top, W'[j] = W[j + c'].
  assign c1_src_chips = b_code_src[c1_bank_q] ? b_mem_chips[c1_bank_q] : c1_lfsr_chips;
  assign c1_win_d     = WIN_W'({c1_src_chips, c1_win} >> c1_cadv_q);

  // Position k at spacing s: (8 - k) * 2^(5 - s) = 32 q + r with 0 <= r < 32, so
  // B / 2^27 = 32 q + (frac[31:27] + r): o = q + carry and h = bit 4 of frac[31:27] + r. The
  // chip W[8 + c[n] + o] is taken from the sample's view of the window, W[j + c[n]], at
  // index 8 + q or 9 + q (q a constant of k and s), so no index adder is needed.
  for (genvar k = 0; k < NUM_POS; k++) begin : g_pos_r
    always_comb begin
      pos_r[k] = FRAC_TOP_W'(ofs_rem(k, 0));
      for (int s = 1; s <= SPC_MAX; s++) begin
        if (c1_spacing == 3'(s)) begin
          pos_r[k] = FRAC_TOP_W'(ofs_rem(k, s));
        end
      end
    end
  end

  for (genvar n = 0; n < L; n++) begin : g_smp
    logic [VIEW_W-1:0] view;  // view[j] = W[j + c[n]]; c[n] <= n

    always_comb begin
      view = c1_win[VIEW_W-1:0];
      for (int c = 1; c <= n; c++) begin
        if (c1_chip_adv_q[n] == STEP_W'(c)) begin
          view = c1_win[c+:VIEW_W];
        end
      end
    end

    for (genvar k = 0; k < NUM_POS; k++) begin : g_pos
      logic [FRAC_TOP_W:0] tsum;  // frac[31:27] + r
      logic                lo;  // chip at o = q
      logic                hi;  // chip at o = q + 1
      logic                carry;
      logic                half;

      always_comb begin
        lo = view[WIN_PROMPT+ofs_quo(k, 0)];
        hi = view[WIN_PROMPT+ofs_quo(k, 0)+1];
        for (int s = 1; s <= SPC_MAX; s++) begin
          if (c1_spacing == 3'(s)) begin
            lo = view[WIN_PROMPT+ofs_quo(k, s)];
            hi = view[WIN_PROMPT+ofs_quo(k, s)+1];
          end
        end
      end

      assign tsum          = {1'b0, c1_frac_top_q[n]} + {1'b0, pos_r[k]};
      assign carry         = tsum[FRAC_TOP_W];
      assign half          = tsum[FRAC_TOP_W-1];
      assign c1_half[n][k] = half;
      assign c1_pos[n][k]  = (carry ? hi : lo) ^ c1_sec_chip_q[n] ^ (c1_boc_en && half);

`ifndef SYNTHESIS
      logic signed [JW-1:0] widx;
      always_comb begin
        widx = JW'(WIN_PROMPT) + $signed({2'b00, c1_chip_adv_q[n]}) + JW'(carry);
        for (int s = 0; s <= SPC_MAX; s++) begin
          if (c1_spacing == 3'(s)) begin
            widx = widx + JW'(ofs_quo(k, s));
          end
        end
      end

      a_win_index :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          c1_valid_q |-> ((widx >= JW'(1)) && (widx <= JW'(WIN_HEAD))))
      else $error("acg_codegen: window index outside 1 .. 24");
`endif
    end
  end

  // Samples before the boundary sample belong to the closing epoch.
  for (genvar n = 0; n < L; n++) begin : g_mask
    assign c1_mask[n] = (step_t'(n) < c1_m_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_bank_q    <= c1_bank_q;
      c2_pos_q     <= c1_pos;
      c2_mask_q    <= c1_mask;
      c2_bnd_q     <= c1_bnd_q;
      c2_m_q       <= c1_m_q;
      c2_cp_frac_q <= c1_cp_frac_q;
      c2_cp_idx_q  <= c1_cp_idx_q;
      c2_sec_idx_q <= c1_sec_idx_q;
      c2_ep_chip_q <= c1_ep_chip_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // C2: finger combiner and end-of-word state. The bank's window and LFSR registers hold
  // the state after this word: its C1 advance was applied at the last edge, and the next
  // word's advance applies at the coming one.
  // ------------------------------------------------------------------------------------------
  acg_code_comb #(
      .CFG     (CFG),
      .finger_t(finger_t)
  ) u_comb (
      .pos_i   (c2_pos_q),
      .finger_i(b_finger[c2_bank_q]),
      .rep_o   (c2_rep)
  );

  always_comb begin
    c2_wb           = '0;
    c2_wb.cp_frac   = c2_cp_frac_q;
    c2_wb.cp_idx    = c2_cp_idx_q;
    c2_wb.sec_idx   = c2_sec_idx_q;
    c2_wb.ep_chip   = c2_ep_chip_q;
    c2_wb.chip_win  = b_win[c2_bank_q];
    c2_wb.lfsr1     = b_lfsr_state[c2_bank_q][0];
    c2_wb.lfsr2     = b_lfsr_state[c2_bank_q][1];
    c2_wb.lfsr1_cnt = b_lfsr_cnt[c2_bank_q][0];
    c2_wb.lfsr2_cnt = b_lfsr_cnt[c2_bank_q][1];
    c2_wb.cfg_err   = b_cfg_err[c2_bank_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= c2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      rep_q   <= c2_rep;
      mask_q  <= c2_mask_q;
      close_q <= c2_bnd_q;
      bpos_q  <= c2_m_q;
      wb_q    <= c2_wb;
    end
  end

  assign rep_valid_o = out_valid_q;
  assign rep_o       = rep_q;
  assign mask_o      = mask_q;
  assign close_o     = close_q && out_valid_q;
  assign bpos_o      = bpos_q;
  assign wb_code_o   = wb_q;

  // Assertions
`ifndef SYNTHESIS
  a_swap_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_i |-> nxt_ready_o)
  else $error("acg_codegen: swap_i without a next context taken and ready");

  a_adv_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adv_i |-> (swap_i || (act_valid_q && (bank[act_q] == BANK_ACTIVE))))
  else $error("acg_codegen: adv_i without an active context");

  a_one_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rdy[0] && rdy[1]))
  else $error("acg_codegen: two next contexts ready");

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(b_ffwd[0] && b_ffwd[1]))
  else $error("acg_codegen: two context starts at once");

  a_one_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((bank[0] == BANK_ACTIVE) && (bank[1] == BANK_ACTIVE)))
  else $error("acg_codegen: two active contexts");

  // Cover points
  for (genvar n = 0; n < L; n++) begin : g_cp_roll
    cp_epoch_rollover_pos :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        c1_valid_q && c1_bnd_q && (c1_m_q == step_t'(n + 1)));
  end

  for (genvar s = 0; s <= SPC_MAX; s++) begin : g_cp_spacing
    cp_spacing :
    cover property (@(posedge clk_i) disable iff (!rst_ni) c1_valid_q && (c1_spacing == 3'(s)));
  end

  logic cp_half_early;
  logic cp_half_late;
  always_comb begin
    cp_half_early = 1'b0;
    cp_half_late  = 1'b0;
    for (int n = 0; n < L; n++) begin
      cp_half_early |= |c1_half[n][POS_PROMPT-1:0];
      cp_half_late |= |c1_half[n][NUM_POS-1:POS_PROMPT+1];
    end
  end

  cp_boc_half_chip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      c1_valid_q && c1_boc_en && cp_half_early && cp_half_late);

  a_mem_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_gnt_i |-> mem_req_o)
  else $error("acg_codegen: memory grant without a request");
`endif

endmodule
