// acg_code_ctx: one context bank of a lane code generator (active or next context).
// Function: the registers of a channel's code context (configuration, code NCO, dual LFSR
//   with its prepared terms, 32-chip window) and its memory reader (acg_code_memrd), and the
//   preparation of a taken context: P0 step multiples, remainders, LFSR tap rows and start
//   indices; P1 the LFSR position and the memory-reader start; then, for INIT_PENDING, the
//   LFSR start run from code index 0 over X + 32 chips (X = (P - 8) mod CODE_LEN), whose
//   last 32 chips are the window, up to 8 chips a cycle through the generator's shared
//   acg_code_lfsr_ffwd, or the 32 window chips from the memory reader (L a cycle), and for a
//   memory code the chip FIFO prefill. The run-time logic is shared by the generator's two
//   banks (acg_codegen): the bank of a word loads the NCO state after the word in C0 and the
//   LFSR state and window after the word in C1 from the shared code NCO and LFSR advance.
// Latency: take_i in cycle T; ready in T + 3 for an LFSR context, T + 3 + N with
//   INIT_PENDING (N <= ceil((X + 32) / 8) + the restarts in the run: the code end, SHORT),
//   and after the FIFO holds more than 64 chips for a memory code. A swapped-out bank drains
//   for 2 cycles before it is free.
// Handshakes: take_i only while free; swap_in_i only while ready; swap_out_i only while
//   active; c0_adv_i and c1_adv_i only while active (c0_adv_i also with swap_in_i).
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
    localparam int unsigned       NW       = acg_pkg::NCO_W,
    localparam int unsigned       MW       = NW + 3
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Next context to take (held stable by the lane)
    input logic take_i,
    input state_t state_i,
    input cfg_t cfg_i,
    // LFSR tap rows and short-cycle pattern of cfg_i (computed once in acg_codegen)
    input logic [1:0][L-1:0][LFSR_W-1:0] rows_i,
    input logic [1:0][L-1:0] mult_i,
    // Bank control
    input logic swap_in_i,
    input logic swap_out_i,
    output acg_cg_bank_e bank_o,
    // Configuration registers
    output logic [CIW-1:0] code_len_o,
    output logic [EPW-1:0] epoch_chips_o,
    output logic [SIW-1:0] sec_len_o,
    output logic [SEC_CODE_W-1:0] sec_code_o,
    output logic sec_en_o,
    output logic code_src_o,  // 0 LFSR, 1 memory
    output acg_lfsr_cfg_t [1:0] lfsr_cfg_o,
    output logic [2:0] spacing_o,  // clamped to 0 .. 4
    output logic boc_en_o,
    output finger_t [F-1:0] finger_o,
    output logic cfg_err_o,
    // Code NCO registers, and their values after the word in C0 (shared acg_code_nco)
    output logic [NW-1:0] cp_frac_o,
    output logic [CIW-1:0] cp_idx_o,
    output logic [SIW-1:0] sec_idx_o,
    output logic [EPW-1:0] ep_chip_o,
    output logic [EPW-1:0] rem_o,
    output logic [CIW-1:0] to_wrap_o,
    output logic [L:1][MW-1:0] mul_o,
    input logic c0_adv_i,
    input logic [NW-1:0] c0_cp_frac_i,
    input logic [CIW-1:0] c0_cp_idx_i,
    input logic [SIW-1:0] c0_sec_idx_i,
    input logic [EPW-1:0] c0_ep_chip_i,
    input logic [EPW-1:0] c0_rem_i,
    input logic [CIW-1:0] c0_to_wrap_i,
    // LFSR registers and window, and their values after the word in C1 (shared advance)
    output logic [1:0][L-1:0][LFSR_W-1:0] rows_o,
    output logic [1:0][L-1:0] init_fb_o,
    output logic [1:0][L-1:0] mult_o,
    output logic [1:0][LFSR_W-1:0] lfsr_state_o,
    output logic [1:0][LFSR_W-1:0] lfsr_cnt_o,
    output logic [CIW-1:0] to_end_o,
    output logic [WIN_W-1:0] win_o,
    output logic [L-1:0] mem_chips_o,
    input logic c1_adv_i,
    input logic [STEP_W-1:0] c1_steps_i,
    input logic [1:0][LFSR_W-1:0] c1_lfsr_state_i,
    input logic [1:0][LFSR_W-1:0] c1_lfsr_cnt_i,
    input logic [CIW-1:0] c1_to_end_i,
    input logic [WIN_W-1:0] c1_win_i,
    // Start run (shared acg_code_lfsr_ffwd): chips still to run, and the state after this
    // cycle's steps while the bank is in BANK_FFWD
    output logic ffwd_o,
    output logic [CIW:0] run_o,
    input logic [STEP_W-1:0] ff_steps_i,
    input logic [1:0][LFSR_W-1:0] ff_state_i,
    input logic [1:0][LFSR_W-1:0] ff_cnt_i,
    input logic [CIW-1:0] ff_to_end_i,
    input logic [WIN_W-1:0] ff_win_i,
    // Memory-code RAM client of this context's reader
    output logic mem_req_o,
    output logic [ADDR_W-1:0] mem_addr_o,
    input logic mem_gnt_i,
    input logic mem_rvalid_i,
    input logic [MEM_WORD_W-1:0] mem_rdata_i
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG) || (L > MAX_STEP) || ((WIN_W % L) != 0)) begin : g_cfg_check
    $error("acg_code_ctx: invalid configuration");
  end

  localparam int unsigned SUB_CNT_W = 5;  // window fill cycles, drain cycles
  localparam int unsigned MEM_FILL = WIN_W / L;  // memory window fill: cycles of L chips
  localparam int unsigned RUN_W = CIW + 1;  // start run, X + 32 chips

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [LFSR_W-1:0] vec_t;

  // Configuration registers (loaded at take_i)
  logic [CIW-1:0] code_len_q;
  logic [EPW-1:0] epoch_chips_q;
  logic [SIW-1:0] sec_len_q;
  logic [SEC_CODE_W-1:0] sec_code_q;
  logic sec_en_q;
  logic boc_en_q;
  logic [2:0] spacing_q;
  logic code_src_q;  // 0 dual LFSR, 1 memory code
  logic [MEM_SLOT_W-1:0] mem_slot_q;
  acg_lfsr_cfg_t [1:0] lfsr_cfg_q;
  finger_t [F-1:0] finger_q;
  logic cfg_err_q;
  logic init_q;  // INIT_PENDING

  // Control state
  acg_cg_bank_e bank_q;
  acg_cg_bank_e bank_d;
  logic p1_q;  // second preparation cycle
  logic [SUB_CNT_W-1:0] sub_q;  // window fill cycles, drain cycles
  logic [CIW-1:0] head_q;  // (CP_IDX + 24) mod CODE_LEN
  logic [RUN_W-1:0] ffwd_q;  // start run: chips still to run; memory
                             // code: the start chip X

  // Code NCO registers
  logic [NW-1:0] cp_frac_q;
  logic [CIW-1:0] cp_idx_q;
  logic [SIW-1:0] sec_idx_q;
  logic [EPW-1:0] ep_chip_q;
  logic [EPW-1:0] rem_q;  // EPOCH_CHIPS - EP_CHIP, 1 .. EPOCH_CHIPS
  logic [CIW-1:0] to_wrap_q;  // CODE_LEN - CP_IDX, 1 .. CODE_LEN
  logic [L:1][MW-1:0] mul_q;  // n * CODE_STEP

  // LFSR registers
  vec_t [1:0] lfsr_q;
  vec_t [1:0] lcnt_q;
  logic [CIW-1:0] to_end_q;  // CODE_LEN - head index, 1 .. CODE_LEN
  logic lfsr_ready;
  logic [1:0][L-1:0][LFSR_W-1:0] rows_q;
  logic [1:0][L-1:0] init_fb_q;  // feedback of steps 1 .. L from INIT
  logic [1:0][L-1:0] mult_q;  // mult_q[v]: v is a multiple of SHORT

  // Datapath
  logic [WIN_W-1:0] win_q;
  logic [L-1:0] mem_chips;
  logic [CHIP_CNT_W-1:0] mem_count;
  logic prep0;
  logic prep1;
  logic ffwd_adv;
  logic mem_fill;
  logic mem_pop;
  logic mem_en;
  logic [CIW-1:0] head_d;
  logic [CIW-1:0] ffwd_d;
  logic weight_rsvd;
  logic weight_pm1;
  logic weight_pm2;
  logic [F-1:0] has_p1;
  logic [F-1:0] has_m1;
  logic [F-1:0] has_p2;
  logic [F-1:0] has_m2;
  logic unused_ctx;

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
          end else if (!code_src_q) begin
            bank_d = BANK_FFWD;
          end else begin
            bank_d = BANK_FILL;
          end
        end
      end
      BANK_FFWD: begin
        if (ffwd_q == RUN_W'(ff_steps_i)) begin
          bank_d = BANK_READY;
        end
      end
      BANK_FILL: begin
        if (mem_fill && (sub_q == SUB_CNT_W'(MEM_FILL - 1))) begin
          bank_d = BANK_MFILL;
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
        if (sub_q == SUB_CNT_W'(1)) begin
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
      end else if (mem_fill || (bank_q == BANK_DRAIN)) begin
        sub_q <= sub_q + 1'b1;
      end
    end
  end

  // Start indices from CP_IDX (P0): the head (P + 24) mod CODE_LEN and the window start
  // X = (P - 8) mod CODE_LEN (CODE_LEN >= 32, so one correction suffices). An LFSR start
  // runs X + 32 chips from code index 0; a memory code starts its reader at X.
  assign head_d = (cp_idx_q + CIW'(WIN_HEAD) >= code_len_q) ?
      cp_idx_q + CIW'(WIN_HEAD) - code_len_q : cp_idx_q + CIW'(WIN_HEAD);
  assign ffwd_d = (cp_idx_q >= CIW'(WIN_PROMPT)) ?
      cp_idx_q - CIW'(WIN_PROMPT) : cp_idx_q + code_len_q - CIW'(WIN_PROMPT);

  always_ff @(posedge clk_i) begin
    if (prep0) begin
      head_q <= head_d;
      ffwd_q <= code_src_q ? RUN_W'(ffwd_d) : RUN_W'(ffwd_d) + RUN_W'(WIN_W);
    end else if (ffwd_adv) begin
      ffwd_q <= ffwd_q - RUN_W'(ff_steps_i);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Code NCO registers: loaded with the context, step multiples and remainders in P0, the
  // state after each of the bank's words from the shared C0 logic.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      cp_frac_q <= state_i.cp_frac;
      cp_idx_q  <= state_i.cp_idx;
      sec_idx_q <= state_i.sec_idx;
      ep_chip_q <= state_i.ep_chip;
      mul_q[1]  <= MW'(state_i.code_step);
    end else if (prep0) begin
      rem_q     <= epoch_chips_q - ep_chip_q;
      to_wrap_q <= code_len_q - cp_idx_q;
    end else if (c0_adv_i) begin
      cp_frac_q <= c0_cp_frac_i;
      cp_idx_q  <= c0_cp_idx_i;
      sec_idx_q <= c0_sec_idx_i;
      ep_chip_q <= c0_ep_chip_i;
      rem_q     <= c0_rem_i;
      to_wrap_q <= c0_to_wrap_i;
    end
  end

  // Step multiples: powers of two by shift, the others by one add (3, 5, 6) or one
  // subtract (7) of two shifted copies.
  for (genvar n = 2; n <= L; n++) begin : g_mul
    logic [MW-1:0] mul_d;
    if ((n & (n - 1)) == 0) begin : g_pow2
      assign mul_d = mul_q[1] << $clog2(n);
    end else if (n == 7) begin : g_seven
      assign mul_d = (mul_q[1] << 3) - mul_q[1];
    end else begin : g_two_bits
      // n has two set bits: the highest and the lowest.
      localparam int unsigned HI = $clog2(n + 1) - 1;
      localparam int unsigned LO = $clog2(n - (1 << HI));
      assign mul_d = (mul_q[1] << HI) + (mul_q[1] << LO);
    end
    always_ff @(posedge clk_i) begin
      if (prep0) begin
        mul_q[n] <= mul_d;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // LFSR: prepared terms for the shared advance and the start run; the start run of a
  // context with INIT_PENDING loads the state after each cycle's steps from the shared
  // acg_code_lfsr_ffwd, whose new chips enter the window (its last 32 chips stay there).
  // ------------------------------------------------------------------------------------------
  // Tap rows and short-cycle pattern are taken with the context; the feedback bits of the
  // INIT sequence follow in P0 from the rows (a parity of at most 14 bits each).
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      rows_q <= rows_i;
      mult_q <= mult_i;
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_init_fb
    logic [L-1:0] init_fb_d;

    always_comb begin
      for (int unsigned t = 0; t < L; t++) begin
        init_fb_d[t] = ^(rows_q[r][t] & lfsr_cfg_q[r].init);
      end
    end

    always_ff @(posedge clk_i) begin
      if (prep0) begin
        init_fb_q[r] <= init_fb_d;
      end
    end
  end

  // The prepared terms are complete from P1 on, until the bank takes another context.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_ready <= 1'b0;
    end else if (take_i) begin
      lfsr_ready <= 1'b0;
    end else if (prep0) begin
      lfsr_ready <= 1'b1;
    end
  end

  assign ffwd_adv = (bank_q == BANK_FFWD);
  // A memory-code fill waits for L chips in the FIFO.
  assign mem_fill = (bank_q == BANK_FILL) && code_src_q && (mem_count >= CHIP_CNT_W'(L));

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      lfsr_q <= {state_i.lfsr2, state_i.lfsr1};
      lcnt_q <= {state_i.lfsr2_cnt, state_i.lfsr1_cnt};
    end else if (prep1 && !code_src_q) begin
      if (init_q) begin
        for (int unsigned r = 0; r < 2; r++) begin
          lfsr_q[r] <= lfsr_cfg_q[r].init;
          lcnt_q[r] <= '0;
        end
      end
      to_end_q <= init_q ? code_len_q : code_len_q - head_q;
    end else if (ffwd_adv) begin
      lfsr_q   <= ff_state_i;
      lcnt_q   <= ff_cnt_i;
      to_end_q <= ff_to_end_i;
    end else if (c1_adv_i && !code_src_q) begin
      lfsr_q   <= c1_lfsr_state_i;
      lcnt_q   <= c1_lfsr_cnt_i;
      to_end_q <= c1_to_end_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Window: new chips enter at the top, W'[j] = W[j + steps], the head chips above W[31].
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      win_q <= state_i.chip_win;
    end else if (ffwd_adv) begin
      win_q <= ff_win_i;
    end else if (mem_fill) begin
      win_q <= WIN_W'({mem_chips, win_q} >> L);
    end else if (c1_adv_i) begin
      win_q <= c1_win_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Memory reader
  // ------------------------------------------------------------------------------------------
  assign mem_pop = code_src_q && (mem_fill || c1_adv_i);
  assign mem_en  = code_src_q && (bank_q inside {BANK_FILL, BANK_MFILL, BANK_READY, BANK_ACTIVE});

  acg_code_memrd #(
      .CFG  (CFG),
      .STEPS(L)
  ) u_memrd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (mem_slot_q),
      .code_len_i  (code_len_q),
      .en_i        (mem_en),
      .start_i     (prep1 && code_src_q),
      .start_chip_i(init_q ? ffwd_q[CIW-1:0] : head_q),
      .pop_i       (mem_pop),
      .pop_cnt_i   (c1_adv_i ? c1_steps_i : STEP_W'(L)),
      .chips_o     (mem_chips),
      .count_o     (mem_count),
      .mem_req_o   (mem_req_o),
      .mem_addr_o  (mem_addr_o),
      .mem_gnt_i   (mem_gnt_i),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rdata_i (mem_rdata_i)
  );

  // The lane's fields (accumulators, carrier, band, epoch estimate) are not code fields.
  assign unused_ctx    = ^{state_i, cfg_i};

  assign bank_o        = bank_q;
  assign code_len_o    = code_len_q;
  assign epoch_chips_o = epoch_chips_q;
  assign sec_len_o     = sec_len_q;
  assign sec_code_o    = sec_code_q;
  assign sec_en_o      = sec_en_q;
  assign code_src_o    = code_src_q;
  assign lfsr_cfg_o    = lfsr_cfg_q;
  assign spacing_o     = spacing_q;
  assign boc_en_o      = boc_en_q;
  assign finger_o      = finger_q;
  assign cfg_err_o     = cfg_err_q;
  assign cp_frac_o     = cp_frac_q;
  assign cp_idx_o      = cp_idx_q;
  assign sec_idx_o     = sec_idx_q;
  assign ep_chip_o     = ep_chip_q;
  assign rem_o         = rem_q;
  assign to_wrap_o     = to_wrap_q;
  assign mul_o         = mul_q;
  assign lfsr_state_o  = lfsr_q;
  assign lfsr_cnt_o    = lcnt_q;
  assign to_end_o      = to_end_q;
  assign win_o         = win_q;
  assign mem_chips_o   = mem_chips;
  assign rows_o        = rows_q;
  assign init_fb_o     = init_fb_q;
  assign mult_o        = mult_q;
  assign ffwd_o        = ffwd_adv;
  assign run_o         = ffwd_q;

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
      prep1 && init_q && !code_src_q && (ffwd_q > RUN_W'(1000 + WIN_W)));

  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (bank_q == BANK_FREE))
  else $error("acg_code_ctx: context taken by a bank in use");

  a_swap_in_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_in_i |-> (bank_q == BANK_READY))
  else $error("acg_code_ctx: swap to a context that is not ready");

  a_swap_out_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_out_i |-> (bank_q == BANK_ACTIVE))
  else $error("acg_code_ctx: swap out of a context that is not active");

  a_c0_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c0_adv_i |-> (swap_in_i || (bank_q == BANK_ACTIVE)))
  else $error("acg_code_ctx: word in C0 without an active context");

  a_c1_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c1_adv_i |-> (bank_q == BANK_ACTIVE))
  else $error("acg_code_ctx: word in C1 without an active context");

  a_lfsr_prepared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (bank_q inside {BANK_READY, BANK_ACTIVE}) && !code_src_q |-> lfsr_ready)
  else $error("acg_code_ctx: LFSR used before its prepared terms");
`endif

endmodule
