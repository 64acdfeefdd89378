// acg_code_ctx: one context bank of a lane code generator (active or next context).
// Function: holds a channel's code configuration, its code NCO (acg_code_nco), dual LFSR
//   (acg_code_lfsr), memory reader (acg_code_memrd) and 32-chip window, and makes a taken
//   context ready: P0 step multiples, remainders, LFSR tap rows and start indices; P1 the
//   LFSR position and the memory-reader start; then, for INIT_PENDING, the LFSR
//   fast-forward from code index 0 to (P - 8) mod CODE_LEN at 8 chips a cycle and the 32
//   window chips (LFSR or memory reader), and for a memory code the chip FIFO prefill.
//   While active, the word in C1 advances the window by c' chips from the selected source.
// Latency: take_i in cycle T; ready in T + 3 for an LFSR context, T + 3 + ceil(X / 8) + 4
//   (X = (P - 8) mod CODE_LEN) with INIT_PENDING, and after the FIFO holds more than 64
//   chips for a memory code. A swapped-out bank drains for 2 cycles before it is free.
// Handshakes: take_i only while free; swap_in_i only while ready; swap_out_i only while
//   active; c1_adv_i only while active.
module acg_code_ctx
  import acg_codegen_pkg::*;
#(
    parameter  acg_pkg::acg_cfg_t CFG      = acg_pkg::ACG_CFG_MAIN,
    parameter  type               state_t  = acg_pkg::acg_lane_state_t,
    parameter  type               cfg_t    = acg_pkg::acg_lane_cfg_t,
    parameter  type               finger_t = acg_pkg::acg_finger_t,
    localparam int unsigned       L        = CFG.lane_smp,
    localparam int unsigned       F        = CFG.num_fingers,
    localparam int unsigned       ADDR_W   = $clog2(CFG.code_slots * CFG.code_chips / MEM_WORD_W),
    localparam int unsigned       CIW      = acg_pkg::CODE_IDX_W,
    localparam int unsigned       SIW      = acg_pkg::SEC_IDX_W,
    localparam int unsigned       EPW      = acg_pkg::EPCHIP_W,
    localparam int unsigned       NW       = acg_pkg::NCO_W
) (
    // Clock and reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Next context to take (held stable by the lane)
    input  logic                                          take_i,
    input  state_t                                        state_i,
    input  cfg_t                                          cfg_i,
    // Bank control
    input  logic                                          swap_in_i,
    input  logic                                          swap_out_i,
    output acg_cg_bank_e                                  bank_o,
    // C0: the word entering now belongs to this context
    input  logic                                          c0_adv_i,
    output logic         [         L-1:0][    STEP_W-1:0] c0_chip_adv_o,
    output logic         [         L-1:0][FRAC_TOP_W-1:0] c0_frac_top_o,
    output logic         [         L-1:0]                 c0_sec_chip_o,
    output logic                                          c0_bnd_o,
    output logic         [    STEP_W-1:0]                 c0_m_o,
    output logic         [    STEP_W-1:0]                 c0_cadv_o,
    output logic         [        NW-1:0]                 c0_cp_frac_o,
    output logic         [       CIW-1:0]                 c0_cp_idx_o,
    output logic         [       SIW-1:0]                 c0_sec_idx_o,
    output logic         [       EPW-1:0]                 c0_ep_chip_o,
    // C1: the word in C1 belongs to this context and advances the window by c1_steps_i
    input  logic                                          c1_adv_i,
    input  logic         [    STEP_W-1:0]                 c1_steps_i,
    // Window, LFSR state and configuration used in C1 and C2
    output logic         [     WIN_W-1:0]                 win_o,
    output logic         [           1:0][    LFSR_W-1:0] lfsr_state_o,
    output logic         [           1:0][    LFSR_W-1:0] lfsr_cnt_o,
    output logic         [           2:0]                 spacing_o,      // clamped to 0 .. 4
    output logic                                          boc_en_o,
    output finger_t      [         F-1:0]                 finger_o,
    output logic                                          cfg_err_o,
    // Memory-code RAM client of this context's reader
    output logic                                          mem_req_o,
    output logic         [    ADDR_W-1:0]                 mem_addr_o,
    input  logic                                          mem_gnt_i,
    input  logic                                          mem_rvalid_i,
    input  logic         [MEM_WORD_W-1:0]                 mem_rdata_i
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_code_ctx: invalid configuration");
  end

  localparam int unsigned FILL_WORDS = WIN_W / MAX_STEP;  // window fill: 4 cycles of 8

  typedef logic [STEP_W-1:0] step_t;

  // Configuration registers (loaded at take_i)
  logic          [       CIW-1:0] code_len_q;
  logic          [       EPW-1:0] epoch_chips_q;
  logic          [       SIW-1:0] sec_len_q;
  logic          [SEC_CODE_W-1:0] sec_code_q;
  logic                           sec_en_q;
  logic                           boc_en_q;
  logic          [           2:0] spacing_q;
  logic                           code_src_q;  // 0 dual LFSR, 1 memory code
  logic          [MEM_SLOT_W-1:0] mem_slot_q;
  acg_lfsr_cfg_t [           1:0] lfsr_cfg_q;
  finger_t       [         F-1:0] finger_q;
  logic                           cfg_err_q;
  logic                           init_q;  // INIT_PENDING

  // Control state
  acg_cg_bank_e                   bank_q;
  acg_cg_bank_e                   bank_d;
  logic                           p1_q;  // second preparation cycle
  logic          [           1:0] sub_q;  // window fill words, drain cycles
  logic          [       CIW-1:0] head_q;  // (CP_IDX + 24) mod CODE_LEN
  logic          [       CIW-1:0] ffwd_q;  // chips still to fast-forward

  // Datapath
  logic          [     WIN_W-1:0] win_q;
  logic          [  MAX_STEP-1:0] lfsr_chips;
  logic          [  MAX_STEP-1:0] mem_chips;
  logic          [  MAX_STEP-1:0] src_chips;
  logic          [CHIP_CNT_W-1:0] mem_count;
  logic          [       CIW-1:0] cp_idx_now;
  logic                           prep0;
  logic                           prep1;
  logic                           ffwd_adv;
  step_t                          ffwd_steps;
  logic                           fill_adv;
  logic                           lfsr_adv;
  logic                           mem_pop;
  logic                           win_adv;
  step_t                          steps;
  logic                           mem_en;
  logic                           lfsr_ready;
  logic          [       CIW-1:0] head_d;
  logic          [       CIW-1:0] ffwd_d;
  logic                           weight_rsvd;
  logic                           weight_pm1;
  logic                           weight_pm2;
  logic          [         F-1:0] has_p1;
  logic          [         F-1:0] has_m1;
  logic          [         F-1:0] has_p2;
  logic          [         F-1:0] has_m2;
  logic                           unused_ctx;

  // ------------------------------------------------------------------------------------------
  // Configuration capture
  // ------------------------------------------------------------------------------------------
  // A weight other than 0, +1, +2, -1, -2 is reserved; it acts as 0 in the combiner.
  always_comb begin
    weight_rsvd = 1'b0;
    has_p1      = '0;
    has_m1      = '0;
    has_p2      = '0;
    has_m2      = '0;
    for (int f = 0; f < F; f++) begin
      for (int t = 0; t < NUM_TAPS; t++) begin
        has_p1[f] |= (cfg_i.finger[f][t].weight == FW_PLUS1);
        has_m1[f] |= (cfg_i.finger[f][t].weight == FW_MIN1);
        has_p2[f] |= (cfg_i.finger[f][t].weight == FW_PLUS2);
        has_m2[f] |= (cfg_i.finger[f][t].weight == FW_MIN2);
        if (!(cfg_i.finger[f][t].weight inside {FW_ZERO, FW_PLUS1, FW_PLUS2, FW_MIN1, FW_MIN2}))
        begin
          weight_rsvd = 1'b1;
        end
      end
    end
  end

  // Cover-point terms: a finger with both signs of weight 1, or of weight 2.
  assign weight_pm1 = |(has_p1 & has_m1);
  assign weight_pm2 = |(has_p2 & has_m2);

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      code_len_q    <= cfg_i.code_len;
      epoch_chips_q <= cfg_i.epoch_chips;
      sec_len_q     <= cfg_i.sec_len;
      sec_code_q    <= cfg_i.sec_code;
      sec_en_q      <= cfg_i.sec_en;
      boc_en_q      <= cfg_i.boc_en;
      spacing_q     <= (cfg_i.spacing > 3'(SPC_MAX)) ? 3'(SPC_MAX) : cfg_i.spacing;
      code_src_q    <= cfg_i.code_src;
      mem_slot_q    <= cfg_i.mem_slot;
      lfsr_cfg_q[0] <= '{cfg_i.l1_fb, cfg_i.l1_out, cfg_i.l1_init, cfg_i.l1_short};
      lfsr_cfg_q[1] <= '{cfg_i.l2_fb, cfg_i.l2_out, cfg_i.l2_init, cfg_i.l2_short};
      for (int f = 0; f < F; f++) begin
        finger_q[f] <= cfg_i.finger[f];
      end
      cfg_err_q <= weight_rsvd;
      init_q    <= state_i.init_pending;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bank sequence
  // ------------------------------------------------------------------------------------------
  assign prep0 = (bank_q == BANK_PREP) && !p1_q;
  assign prep1 = (bank_q == BANK_PREP) && p1_q;

  always_comb begin
    bank_d = bank_q;
    unique case (bank_q)
      BANK_FREE: begin
        if (take_i) begin
          bank_d = BANK_PREP;
        end
      end
      BANK_PREP: begin
        if (p1_q) begin
          if (!init_q) begin
            bank_d = code_src_q ? BANK_MFILL : BANK_READY;
          end else if (!code_src_q && (ffwd_q != '0)) begin
            bank_d = BANK_FFWD;
          end else begin
            bank_d = BANK_FILL;
          end
        end
      end
      BANK_FFWD: begin
        if (ffwd_q <= CIW'(MAX_STEP)) begin
          bank_d = BANK_FILL;
        end
      end
      BANK_FILL: begin
        if (win_adv && (sub_q == 2'(FILL_WORDS - 1))) begin
          bank_d = code_src_q ? BANK_MFILL : BANK_READY;
        end
      end
      BANK_MFILL: begin
        if (mem_count > CHIP_CNT_W'(MEM_REFILL)) begin
          bank_d = BANK_READY;
        end
      end
      BANK_READY: begin
        if (swap_in_i) begin
          bank_d = BANK_ACTIVE;
        end
      end
      BANK_ACTIVE: begin
        if (swap_out_i) begin
          bank_d = BANK_DRAIN;
        end
      end
      BANK_DRAIN: begin
        if (sub_q == 2'd1) begin
          bank_d = BANK_FREE;
        end
      end
      default: bank_d = BANK_FREE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= BANK_FREE;
      p1_q   <= 1'b0;
      sub_q  <= '0;
    end else begin
      bank_q <= bank_d;
      p1_q   <= prep0;
      if (bank_d != bank_q) begin
        sub_q <= '0;
      end else if (win_adv || (bank_q == BANK_DRAIN)) begin
        sub_q <= sub_q + 1'b1;
      end
    end
  end

  // Start indices from CP_IDX (P0): the head (P + 24) mod CODE_LEN and the fast-forward
  // length (P - 8) mod CODE_LEN (CODE_LEN >= 32, so one correction suffices).
  assign head_d = (cp_idx_now + CIW'(WIN_HEAD) >= code_len_q) ?
      cp_idx_now + CIW'(WIN_HEAD) - code_len_q : cp_idx_now + CIW'(WIN_HEAD);
  assign ffwd_d = (cp_idx_now >= CIW'(WIN_PROMPT)) ?
      cp_idx_now - CIW'(WIN_PROMPT) : cp_idx_now + code_len_q - CIW'(WIN_PROMPT);

  always_ff @(posedge clk_i) begin
    if (prep0) begin
      head_q <= head_d;
      ffwd_q <= ffwd_d;
    end else if (ffwd_adv) begin
      ffwd_q <= ffwd_q - CIW'(ffwd_steps);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Window and chip sources
  // ------------------------------------------------------------------------------------------
  assign ffwd_adv = (bank_q == BANK_FFWD);
  assign ffwd_steps = (ffwd_q >= CIW'(MAX_STEP)) ? step_t'(MAX_STEP) : step_t'(ffwd_q);
  // A memory-code fill waits for 8 chips in the FIFO; an LFSR fill runs every cycle.
  assign fill_adv = (bank_q == BANK_FILL) && (!code_src_q || (mem_count >= CHIP_CNT_W'(MAX_STEP)));
  assign win_adv = fill_adv || c1_adv_i;
  assign steps = c1_adv_i ? c1_steps_i : (ffwd_adv ? ffwd_steps : step_t'(MAX_STEP));
  assign lfsr_adv = !code_src_q && (win_adv || ffwd_adv);
  assign mem_pop = code_src_q && win_adv;
  assign src_chips = code_src_q ? mem_chips : lfsr_chips;
  assign mem_en = code_src_q && (bank_q inside {BANK_FILL, BANK_MFILL, BANK_READY, BANK_ACTIVE});

  // New chips enter at the top: W'[j] = W[j + steps], the head chips above W[31].
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      win_q <= state_i.chip_win;
    end else if (win_adv) begin
      win_q <= WIN_W'({src_chips, win_q} >> steps);
    end
  end

  acg_code_nco #(
      .CFG(CFG)
  ) u_nco (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ld_i          (take_i),
      .ld_cp_frac_i  (state_i.cp_frac),
      .ld_cp_idx_i   (state_i.cp_idx),
      .ld_sec_idx_i  (state_i.sec_idx),
      .ld_ep_chip_i  (state_i.ep_chip),
      .ld_code_step_i(state_i.code_step),
      .code_len_i    (code_len_q),
      .epoch_chips_i (epoch_chips_q),
      .sec_len_i     (sec_len_q),
      .sec_code_i    (sec_code_q),
      .sec_en_i      (sec_en_q),
      .prep_i        (prep0),
      .adv_i         (c0_adv_i),
      .chip_adv_o    (c0_chip_adv_o),
      .frac_top_o    (c0_frac_top_o),
      .sec_chip_o    (c0_sec_chip_o),
      .bnd_o         (c0_bnd_o),
      .m_o           (c0_m_o),
      .cadv_o        (c0_cadv_o),
      .nxt_cp_frac_o (c0_cp_frac_o),
      .nxt_cp_idx_o  (c0_cp_idx_o),
      .nxt_sec_idx_o (c0_sec_idx_o),
      .nxt_ep_chip_o (c0_ep_chip_o),
      .cp_idx_o      (cp_idx_now)
  );

  acg_code_lfsr u_lfsr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (lfsr_cfg_q),
      .code_len_i (code_len_q),
      .prep_i     (prep0),
      .prep_done_o(lfsr_ready),
      .ld_ctx_i   (take_i),
      .ld_state_i ({state_i.lfsr2, state_i.lfsr1}),
      .ld_cnt_i   ({state_i.lfsr2_cnt, state_i.lfsr1_cnt}),
      .ld_pos_i   (prep1 && !code_src_q),
      .ld_init_i  (init_q),
      .ld_head_i  (head_q),
      .adv_i      (lfsr_adv),
      .steps_i    (steps),
      .chips_o    (lfsr_chips),
      .state_o    (lfsr_state_o),
      .cnt_o      (lfsr_cnt_o)
  );

  acg_code_memrd #(
      .CFG(CFG)
  ) u_memrd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (mem_slot_q),
      .code_len_i  (code_len_q),
      .en_i        (mem_en),
      .start_i     (prep1 && code_src_q),
      .start_chip_i(init_q ? ffwd_q : head_q),
      .pop_i       (mem_pop),
      .pop_cnt_i   (steps),
      .chips_o     (mem_chips),
      .count_o     (mem_count),
      .mem_req_o   (mem_req_o),
      .mem_addr_o  (mem_addr_o),
      .mem_gnt_i   (mem_gnt_i),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rdata_i (mem_rdata_i)
  );

  // The lane's fields (accumulators, carrier, band, epoch estimate) are not code fields.
  assign unused_ctx = ^{state_i, cfg_i};

  assign bank_o     = bank_q;
  assign win_o      = win_q;
  assign spacing_o  = spacing_q;
  assign boc_en_o   = boc_en_q;
  assign finger_o   = finger_q;
  assign cfg_err_o  = cfg_err_q;

  // Assertions
`ifndef SYNTHESIS
  // Cover points
  cp_weight_pm1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && weight_pm1);

  cp_weight_pm2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && weight_pm2);

  cp_weight_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take_i && weight_rsvd);

  cp_init_fast_forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      prep1 && init_q && !code_src_q && (ffwd_q > CIW'(1000)));

  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (bank_q == BANK_FREE))
  else $error("acg_code_ctx: context taken by a bank in use");

  a_swap_in_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_in_i |-> (bank_q == BANK_READY))
  else $error("acg_code_ctx: swap to a context that is not ready");

  a_swap_out_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_out_i |-> (bank_q == BANK_ACTIVE))
  else $error("acg_code_ctx: swap out of a context that is not active");

  a_c1_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c1_adv_i |-> (bank_q == BANK_ACTIVE))
  else $error("acg_code_ctx: word in C1 without an active context");

  a_lfsr_prepared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bank_q inside {BANK_FFWD, BANK_READY, BANK_ACTIVE}) && !code_src_q |-> lfsr_ready)
  else $error("acg_code_ctx: LFSR used before its tap rows");

  a_ffwd_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ffwd_adv |-> (ffwd_steps != '0))
  else $error("acg_code_ctx: fast-forward without chips to skip");
`endif

endmodule
