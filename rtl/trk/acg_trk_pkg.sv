// acg_trk_pkg: definitions local to the tracking-loop engine (doc/units/trk.rst).
// Function: the fixed pipeline schedule and the lock latency, coefficients, loop profiles,
//   loop state, fetch buffer entries and the per-message slot words. The loop configuration,
//   configuration read request, NCO write-back and lock-unit request and response that the
//   engine shares with other units are in acg_pkg.
// Latency: none (package).
// Handshakes: none.
package acg_trk_pkg;

  import acg_pkg::CHAN_ID_W;
  import acg_pkg::PORT_ID_W;
  import acg_pkg::MAX_FINGERS;
  import acg_pkg::GEN_W;
  import acg_pkg::NCO_W;
  import acg_pkg::ACC_W;
  import acg_pkg::SEC_IDX_W;
  import acg_pkg::CODE_IDX_W;
  import acg_pkg::acg_trk_cfg_t;
  import acg_pkg::acg_prof_lock_t;

  // ------------------------------------------------------------------------------------------
  // Engine constants and the fixed schedule, in cycles after the issue cycle (k = 0).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned TRK_II = 8;  // initiation interval
  localparam int unsigned LOCK_LAT = 96;  // lock request to lock response
  // Messages that can be between issue and their last slot read (k = K_ACC_RD) at once.
  localparam int unsigned SLOTS_MAX = 20;
  localparam int unsigned NUM_COEF = 7;

  localparam int unsigned K_D = 41;  // divider output (latency 19)
  localparam int unsigned K_FILT_RD = 23;  // carrier-filter slot word read
  localparam int unsigned K_FILT = 24;  // carrier filter, k = 24 .. 33
  localparam int unsigned K_CF_WR = 34;  // carrier results stored
  localparam int unsigned K_CODE_RD = 40;  // code-filter and lock slot word read
  localparam int unsigned K_LOCK_REQ = 47;  // lock request valid
  localparam int unsigned K_CD_WR = 47;  // code results stored
  localparam int unsigned K_OUT_RD = 142;  // output slot words read
  localparam int unsigned K_JOIN = K_LOCK_REQ + LOCK_LAT;  // 143: lock response
  localparam int unsigned K_WB = 150;  // NCO write-back and loop state write
  localparam int unsigned K_ACC_RD = 152;  // finger sums read for record beats 4 .. 7
  localparam int unsigned K_LAST = 157;  // record beat 7
  localparam int unsigned REC_BEATS = 8;

  // RAM depth of an array of `words` words: the RAM wrapper keeps arrays of at most
  // RAM_FLOP_MAX_BITS bits in flops (acg_ram_1r1w), so a smaller array gets the smallest
  // power-of-two multiple of its depth above that size and is mapped onto a RAM macro; the
  // words past its own depth are never addressed.
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  function automatic int unsigned ram_words(int unsigned words, int unsigned width);
    int unsigned n;
    n = words;
    while ((n * width) <= RAM_FLOP_MAX_BITS) begin
      n = 2 * n;
    end
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Coefficients and loop profiles
  // ------------------------------------------------------------------------------------------
  // COEF register layout: [20:16] S (left shift), [15:0] M (signed mantissa).
  typedef struct packed {
    logic [4:0]  s;
    logic [15:0] m;
  } acg_trk_coef_t;

  typedef enum logic [2:0] {
    C_KP1 = 3'd0,  // PLL proportional
    C_KP2 = 3'd1,  // PLL to velocity
    C_KP3 = 3'd2,  // PLL to acceleration (third order)
    C_KF1 = 3'd3,  // FLL to velocity
    C_KF2 = 3'd4,  // FLL to acceleration (third order)
    C_KD1 = 3'd5,  // DLL proportional
    C_KD2 = 3'd6   // DLL integral
  } acg_trk_coef_e;

  typedef acg_trk_coef_t [NUM_COEF-1:0] acg_trk_bank_t;

  typedef struct packed {
    acg_prof_lock_t      lock;
    logic                order3;
    acg_trk_bank_t [1:0] bank;
  } acg_trk_prof_t;

  // ------------------------------------------------------------------------------------------
  // Loop state, one word per channel. 32-bit word w of the packed struct is readback
  // register w (A_LO, A_HI, V_LO, V_HI, CI_LO, CI_HI, PREV_I, PREV_Q).
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                    prev_valid;
    logic signed [ACC_W-1:0] prev_q;
    logic signed [ACC_W-1:0] prev_i;
    logic signed [63:0]      ci;          // DLL integrator, 2^-64 chip per sample
    logic signed [63:0]      v;           // frequency, 2^-64 turn per sample
    logic signed [63:0]      a;           // acceleration, 2^-64 turn per sample, per epoch
  } acg_trk_state_t;  // 257 bits

  localparam int unsigned STATE_W = $bits(acg_trk_state_t);

  // Epoch-close message with its acceptance time (close FIFO entry).
  typedef struct packed {
    logic [31:0]               ts;     // core cycle of the acceptance
    acg_pkg::acg_epoch_close_t close;
  } acg_trk_msg_t;

  // Fetched message: close message, configuration fields and loop state (fetch buffer).
  typedef struct packed {
    acg_trk_msg_t         msg;
    logic [SEC_IDX_W-1:0] sec_len;   // lane configuration beat 0
    logic [127:0]         sec_code;  // lane configuration beat 1
    acg_trk_cfg_t         cfg;       // loop configuration beats
    acg_trk_state_t       state;     // loop state RAM word
  } acg_trk_fetch_t;

  // ------------------------------------------------------------------------------------------
  // Slot words: written once per message, read once at a fixed cycle of the schedule.
  // ------------------------------------------------------------------------------------------
  // Carrier filter inputs (written at issue, read at K_FILT_RD).
  typedef struct packed {
    logic signed [63:0]      a;
    logic signed [63:0]      v;
    acg_trk_coef_t           kp1;
    acg_trk_coef_t           kp2;
    acg_trk_coef_t           kp3;           // mantissa 0 in second order
    acg_trk_coef_t           kf1;
    acg_trk_coef_t           kf2;           // mantissa 0 in second order
    logic                    pll_en;
    logic                    ovr_carr;
    logic                    hold;          // RESUME or OVERRUN: states kept
    logic signed [NCO_W-1:0] aid;           // AID_EN ? AID_FW : 0
    logic signed [NCO_W-1:0] aid_dfw;
    logic signed [NCO_W-1:0] carr_fw_host;
  } acg_trk_slot_filt_t;

  // Code filter inputs and the lock request fields (written at issue, read at K_CODE_RD).
  typedef struct packed {
    logic signed [63:0]   ci;
    acg_trk_coef_t        kd1;
    acg_trk_coef_t        kd2;
    logic                 ovr_code;
    logic                 hold;
    logic                 no_corr;   // RESUME or OVERRUN: CODE_CORR reported as 0
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic                 first;
    logic                 overrun;   // OVERRUN or RESUME: report only
    logic                 bs_en;
    logic                 sc_en;
    logic                 fl_en;
    logic                 cn0_en;
    logic                 sym_en;
    logic [ACC_W-1:0]     i_p;
    logic [ACC_W-1:0]     q_p;
    logic [SEC_IDX_W-1:0] sec_len;
    logic [127:0]         sec_code;
    logic [SEC_IDX_W-1:0] sec_idx;
    acg_prof_lock_t       prof;
  } acg_trk_slot_code_t;

  // Join, write-back, loop state and record fields (written at issue, read at K_OUT_RD).
  typedef struct packed {
    logic [31:0]             ts;
    logic [CHAN_ID_W-1:0]    chan;
    logic [GEN_W-1:0]        gen;
    logic [PORT_ID_W-1:0]    band;
    logic [31:0]             epoch_cnt;
    logic [47:0]             tag_sidx;
    logic [CODE_IDX_W-1:0]   tag_cp_idx;
    logic [NCO_W-1:0]        tag_cp_frac;
    logic [SEC_IDX_W-1:0]    tag_sec_idx;
    logic [NCO_W-1:0]        tag_car_phase;
    logic [NCO_W-1:0]        car_fw;
    logic [NCO_W-1:0]        code_step;
    logic                    first;
    logic                    resume;
    logic                    overrun;
    logic                    cfg_err;
    logic                    sat;
    logic                    bank;
    logic                    ovr_carr;
    logic                    ovr_code;
    logic signed [NCO_W-1:0] aid;
    logic signed [NCO_W-1:0] if_fw;
    logic [23:0]             car_aid;
    logic [NCO_W-1:0]        code_step_nom;
    logic [NCO_W-1:0]        code_step_host;
    logic [NCO_W-1:0]        carr_fw_host;
  } acg_trk_slot_out_t;

  // Finger sums of the record (written at issue, read at K_ACC_RD; the slot RAM holds the
  // first CFG.num_fingers fingers).
  typedef logic [MAX_FINGERS-1:0][1:0][ACC_W-1:0] acg_trk_slot_acc_t;

  // Carrier filter results (written at K_CF_WR, read at K_OUT_RD).
  typedef struct packed {
    logic signed [63:0]      a_new;
    logic signed [63:0]      v_mid;      // v_new before the false-lock correction
    logic signed [NCO_W-1:0] fw_loop;
    logic signed [15:0]      e_p;
    logic signed [15:0]      e_f;
    logic                    fll_valid;
  } acg_trk_slot_cf_t;

  // Code filter results (written at K_CD_WR, read at K_OUT_RD).
  typedef struct packed {
    logic signed [16:0] d;
    logic signed [63:0] ci_new;
    logic signed [31:0] code_corr;
    logic [ACC_W-1:0]   i_p;        // prompt, stored as the previous prompt
    logic [ACC_W-1:0]   q_p;
  } acg_trk_slot_cd_t;


  // ------------------------------------------------------------------------------------------
  // Iterative form (CFG.dp_iter[DPI_TRK] set): one fixed micro-sequence per message, k cycles
  // after its issue, on a modulo-ITER_P schedule (a message may issue every ITER_P cycles; the
  // steps at k, k + ITER_P and k + 2 ITER_P never share a unit, checked at elaboration in
  // acg_trk_iter).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned ITER_P = 96;  // frame: cycles per update (issue interval)
  localparam int unsigned ITER_AGES = 3;  // messages in flight at once
  localparam int unsigned IK_LZC_EL = 6;  // early/late shift
  localparam int unsigned IK_LZC_C = 9;  // Costas shift
  localparam int unsigned IK_LZC_F = 11;  // FLL shift
  localparam int unsigned IK_SH_AB = 12;  // FLL a, b
  localparam int unsigned IK_SH_CD = 13;  // FLL c, d
  localparam int unsigned IK_CS_E = 7;  // CORDIC starts: early, late, Costas, FLL
  localparam int unsigned IK_CS_L = 24;
  localparam int unsigned IK_CS_C = 41;
  localparam int unsigned IK_CS_F = 58;
  localparam int unsigned IK_DEN = 43;  // den registered
  localparam int unsigned IK_DIV = 45;  // divider start
  localparam int unsigned IK_CODE_RD = 62;  // code slot word read
  localparam int unsigned IK_CI_NEW = 68;  // ci_new registered
  localparam int unsigned IK_CORR = 70;  // CODE_CORR registered
  localparam int unsigned IK_LOCK_REQ = 71;  // lock request; code result slot word written
  localparam int unsigned IK_FILT_RD = 88;  // carrier slot word read
  localparam int unsigned IK_A_NEW = 94;  // a_new registered
  localparam int unsigned IK_V_MID = 101;  // v_mid registered
  localparam int unsigned IK_FW_LOOP = 105;  // FW_loop registered
  localparam int unsigned IK_CF_WR = 106;  // carrier result slot word written
  localparam int unsigned IK_OUT_RD = 166;  // output, carrier and code result words read
  localparam int unsigned IK_JOIN = IK_LOCK_REQ + LOCK_LAT;  // 167: lock response
  localparam int unsigned IK_FW_NEXT = 171;  // FW_next registered
  localparam int unsigned IK_FD = 174;  // fd registered
  localparam int unsigned IK_V_NEW = 176;  // v_new registered
  localparam int unsigned IK_CAID = 182;  // carrier aiding term registered
  localparam int unsigned IK_CS_NEXT = 186;  // CODE_STEP_next and latency registered
  localparam int unsigned IK_ACC_RD = 186;  // finger-sum word read
  localparam int unsigned IK_WB = 187;  // NCO write-back, loop state write, record beat 0
  localparam int unsigned IK_DONE = IK_WB + REC_BEATS;  // 195: all steps done
  // Allowance from the lane's epoch boundary word to the first issue of a burst (the lane's
  // close message, the fetch's allocation and issue cycles, the configuration read).
  localparam int unsigned ITER_CLOSE_TO_ISSUE = 64;
  // Fixed part of the worst close-to-write-back: NCH x ITER_P + ITER_FIX_LAT.
  localparam int unsigned ITER_FIX_LAT = ITER_CLOSE_TO_ISSUE + IK_WB - ITER_P;

  // Discriminator inputs of a message (iterative form; registered at issue, used to k = 75).
  typedef struct packed {
    logic signed [ACC_W-1:0] i_p;
    logic signed [ACC_W-1:0] q_p;
    logic signed [ACC_W-1:0] i_e;
    logic signed [ACC_W-1:0] q_e;
    logic signed [ACC_W-1:0] i_l;
    logic signed [ACC_W-1:0] q_l;
    logic signed [ACC_W-1:0] prev_i;     // previous prompt, 0 without a valid one
    logic signed [ACC_W-1:0] prev_q;
    logic                    fll_valid;  // FLL_EN and a valid previous prompt
    logic                    fll_fold;
    logic                    dll_en;
  } acg_trk_disc_word_t;

  // Micro-operations of one step (iter_step): at most one operation per unit.
  typedef enum logic [3:0] {
    NG_NONE  = 4'd0,
    NG_IE    = 4'd1,   // |I_E| -> early/late OR (first)
    NG_QE    = 4'd2,   // |Q_E| -> early/late OR
    NG_IL    = 4'd3,   // |I_L| -> early/late OR
    NG_QL    = 4'd4,   // |Q_L| -> early/late OR
    NG_IP    = 4'd5,   // |I_P| -> Costas x, Costas OR and FLL OR (first)
    NG_QPF   = 4'd6,   // sign(I_P) * Q_P -> Costas y
    NG_QP    = 4'd7,   // |Q_P| -> Costas OR, FLL OR
    NG_PI    = 4'd8,   // |I_P[n-1]| -> FLL OR
    NG_PQ    = 4'd9,   // |Q_P[n-1]| -> FLL OR
    NG_DOT   = 4'd10,  // dot (adder), negated by the fold -> CORDIC x
    NG_CROSS = 4'd11   // cross (adder), negated by the fold -> CORDIC y
  } acg_trk_neg_e;

  typedef enum logic [1:0] {
    LZ_NONE = 2'd0,
    LZ_EL   = 2'd1,  // early/late shift
    LZ_C    = 2'd2,  // Costas shift
    LZ_F    = 2'd3   // FLL shift
  } acg_trk_lzc_e;

  typedef enum logic [2:0] {
    SR_NONE = 3'd0,
    SR_E    = 3'd1,  // CORDIC start: early
    SR_L    = 3'd2,  // CORDIC start: late
    SR_C    = 3'd3,  // CORDIC start: Costas
    SR_F    = 3'd4,  // CORDIC start: FLL (no shift)
    SR_AB   = 3'd5,  // FLL a, b
    SR_CD   = 3'd6   // FLL c, d
  } acg_trk_shr_e;

  typedef enum logic [3:0] {
    MA_NONE = 4'd0,
    MA_EP   = 4'd1,  // PLL_EN ? E_P : 0
    MA_EF   = 4'd2,  // E_F
    MA_DD   = 4'd3,  // DLL_EN ? D : 0
    MA_FA   = 4'd4,  // FLL a
    MA_FB   = 4'd5,  // FLL b
    MA_FC   = 4'd6,  // FLL c
    MA_FDL  = 4'd7,  // fd[15:0] (unsigned)
    MA_FDH  = 4'd8   // fd[32:16]
  } acg_trk_mula_e;

  typedef enum logic [3:0] {
    MB_NONE = 4'd0,
    MB_KP1  = 4'd1,
    MB_KP2  = 4'd2,
    MB_KP3  = 4'd3,
    MB_KF1  = 4'd4,
    MB_KF2  = 4'd5,
    MB_KD1  = 4'd6,
    MB_KD2  = 4'd7,
    MB_FB   = 4'd8,   // FLL b
    MB_FC   = 4'd9,   // FLL c
    MB_FD   = 4'd10,  // FLL d
    MB_CAL  = 4'd11,  // CAR_AID[11:0]
    MB_CAH  = 4'd12   // CAR_AID[23:12]
  } acg_trk_mulb_e;

  // Adder operand A
  typedef enum logic [1:0] {
    AA_ZERO = 2'd0,
    AA_ACC  = 2'd1,
    AA_SAT  = 2'd2   // sat_64 of the (carry-resolved) accumulator
  } acg_trk_adda_e;

  // Adder operand B: 64-bit terms (upper and lower half) and 32/33-bit terms (upper half).
  typedef enum logic [4:0] {
    AB_ZERO    = 5'd0,   // 64-bit 0: resolves the deferred carry
    AB_T       = 5'd1,   // T(K, e) or a shifted partial product
    AB_A       = 5'd2,   // a (carrier slot word)
    AB_V_ALT   = 5'd3,   // v; CARR_FW_HOST (32-bit) under the override
    AB_ADFW    = 5'd4,   // AID_DFW << 16; -aid (32-bit) under the override
    AB_ANEW    = 5'd5,   // a_new
    AB_VMID    = 5'd6,   // v_mid (this message)
    AB_V       = 5'd7,   // v
    AB_CI      = 5'd8,   // ci (code slot word)
    AB_VMID_WB = 5'd9,   // v_mid (carrier result word, write-back side)
    AB_MULQ    = 5'd10,  // product, 32-bit
    AB_ME      = 5'd11,  // mE
    AB_ML      = 5'd12,  // mL
    AB_FWL     = 5'd13,  // FW_loop (carrier result word)
    AB_AID_WB  = 5'd14,  // aid (output word)
    AB_FL      = 5'd15,  // FL_CORR (upper half: FL_CORR << 32 as a 64-bit term)
    AB_FWN     = 5'd16,  // FW_next
    AB_IFFW    = 5'd17,  // IF_FW
    AB_CAID    = 5'd18,  // carrier aiding term
    AB_NOM     = 5'd19,  // CODE_STEP_NOM (unsigned)
    AB_CORR    = 5'd20   // CODE_CORR (code result word)
  } acg_trk_addb_e;

  // Forcing of the B term to 0 (holds and overrides)
  typedef enum logic [1:0] {
    AG_NONE = 2'd0,
    AG_CODE = 2'd1,  // OVR_CODE, RESUME or OVERRUN (code slot word)
    AG_CAR  = 2'd2   // OVR_CARR, RESUME or OVERRUN (carrier slot word)
  } acg_trk_addg_e;

  // Carry into the lower half: (x + y) >>> 1 = (x >>> 1) + (y >>> 1) + (x[0] & y[0])
  typedef enum logic [1:0] {
    AC_NONE = 2'd0,
    AC_A    = 2'd1,  // a[0] & a_new[0]
    AC_V    = 2'd2   // v[0] & v_mid[0]
  } acg_trk_addc_e;

  // Result register written in the step (from the accumulator)
  typedef enum logic [3:0] {
    RD_NONE    = 4'd0,
    RD_DEN     = 4'd1,
    RD_CI_NEW  = 4'd2,
    RD_CORR    = 4'd3,
    RD_A_NEW   = 4'd4,
    RD_V_MID   = 4'd5,
    RD_FW_LOOP = 4'd6,
    RD_FW_NEXT = 4'd7,
    RD_FD      = 4'd8,
    RD_V_NEW   = 4'd9,
    RD_CAID    = 4'd10,
    RD_CS_NEXT = 4'd11
  } acg_trk_rdst_e;

  typedef struct packed {
    acg_trk_neg_e  neg;
    acg_trk_lzc_e  lzc;
    acg_trk_shr_e  shr;
    logic          div;       // divider start
    acg_trk_mula_e mul_a;     // multiplier (MA_NONE: idle)
    acg_trk_mulb_e mul_b;
    logic          shl;       // shifted product registered
    logic          add;       // adder step
    acg_trk_adda_e add_a;
    acg_trk_addb_e add_b;
    logic          add_sub;   // subtract B
    logic          add_shr1;  // B >>> 1
    acg_trk_addg_e add_gate;
    acg_trk_addc_e add_cin;
    acg_trk_rdst_e rdst;
    logic          code_rd;   // slot RAM reads and writes
    logic          filt_rd;
    logic          cd_wr;
    logic          cf_wr;
    logic          out_rd;
    logic          acc_rd;
    logic          lock_req;  // lock request valid
    logic          rsp_join;  // lock response
    logic          wb;        // write-back and loop state write valid
    logic          rec;       // record beat rec_beat registered for the next cycle
    logic [2:0]    rec_beat;
  } acg_trk_step_t;

  // The micro-sequence: the operations of step k (k cycles after the issue), k < IK_DONE.
  function automatic acg_trk_step_t iter_step(int unsigned k);
    acg_trk_step_t s;
    s = '0;
    // Normalization and CORDIC inputs
    case (k)
      2:       s.neg = NG_IE;
      3:       s.neg = NG_QE;
      4:       s.neg = NG_IL;
      5:       s.neg = NG_QL;
      6:       s.neg = NG_IP;
      7:       s.neg = NG_QPF;
      8:       s.neg = NG_QP;
      9:       s.neg = NG_PI;
      10:      s.neg = NG_PQ;
      49:      s.neg = NG_DOT;
      51:      s.neg = NG_CROSS;
      default: ;
    endcase
    case (k)
      IK_LZC_EL: s.lzc = LZ_EL;
      IK_LZC_C:  s.lzc = LZ_C;
      IK_LZC_F:  s.lzc = LZ_F;
      default:   ;
    endcase
    case (k)
      IK_CS_E:  s.shr = SR_E;
      IK_CS_L:  s.shr = SR_L;
      IK_CS_C:  s.shr = SR_C;
      IK_CS_F:  s.shr = SR_F;
      IK_SH_AB: s.shr = SR_AB;
      IK_SH_CD: s.shr = SR_CD;
      default:  ;
    endcase
    s.div = (k == IK_DIV);
    // Multiplier (operands) and shifter (the product of the previous step)
    case (k)
      46:      {s.mul_a, s.mul_b} = {MA_FA, MB_FC};
      47:      {s.mul_a, s.mul_b} = {MA_FB, MB_FD};
      48:      {s.mul_a, s.mul_b} = {MA_FA, MB_FD};
      49:      {s.mul_a, s.mul_b} = {MA_FC, MB_FB};
      64:      {s.mul_a, s.mul_b} = {MA_DD, MB_KD2};
      65:      {s.mul_a, s.mul_b} = {MA_DD, MB_KD1};
      89:      {s.mul_a, s.mul_b} = {MA_EP, MB_KP3};
      90:      {s.mul_a, s.mul_b} = {MA_EF, MB_KF2};
      95:      {s.mul_a, s.mul_b} = {MA_EP, MB_KP2};
      96:      {s.mul_a, s.mul_b} = {MA_EF, MB_KF1};
      100:     {s.mul_a, s.mul_b} = {MA_EP, MB_KP1};
      175:     {s.mul_a, s.mul_b} = {MA_FDL, MB_CAL};
      176:     {s.mul_a, s.mul_b} = {MA_FDL, MB_CAH};
      177:     {s.mul_a, s.mul_b} = {MA_FDH, MB_CAL};
      178:     {s.mul_a, s.mul_b} = {MA_FDH, MB_CAH};
      default: ;
    endcase
    s.shl = (k inside {65, 66, 90, 91, 96, 97, 101, 176, 177, 178, 179});
    // Adder: {A, B, subtract, B >>> 1, forcing, carry}
    s.add = 1'b1;
    case (k)
      // den = mE + mL, num = mE - mL
      41:      {s.add_a, s.add_b} = {AA_ZERO, AB_ME};
      42:      {s.add_a, s.add_b} = {AA_ACC, AB_ML};
      43:      {s.add_a, s.add_b} = {AA_ZERO, AB_ME};
      44:      {s.add_a, s.add_b, s.add_sub} = {AA_ACC, AB_ML, 1'b1};
      // dot = a c + b d, cross = a d - c b
      47:      {s.add_a, s.add_b} = {AA_ZERO, AB_MULQ};
      48:      {s.add_a, s.add_b} = {AA_ACC, AB_MULQ};
      49:      {s.add_a, s.add_b} = {AA_ZERO, AB_MULQ};
      50:      {s.add_a, s.add_b, s.add_sub} = {AA_ACC, AB_MULQ, 1'b1};
      // ci_new = sat_64(ci + T(KD2, dd)); sat_64(ci_new + T(KD1, dd))
      64:      {s.add_a, s.add_b} = {AA_ZERO, AB_CI};
      66:      {s.add_a, s.add_b, s.add_gate} = {AA_ACC, AB_T, AG_CODE};
      67:      {s.add_a, s.add_b} = {AA_ACC, AB_ZERO};
      68:      {s.add_a, s.add_b} = {AA_SAT, AB_T};
      69:      {s.add_a, s.add_b} = {AA_ACC, AB_ZERO};
      // a_new = sat_64(a + T(KP3, ep) + T(KF2, ef))
      90:      {s.add_a, s.add_b} = {AA_ZERO, AB_A};
      91:      {s.add_a, s.add_b, s.add_gate} = {AA_ACC, AB_T, AG_CAR};
      92:      {s.add_a, s.add_b, s.add_gate} = {AA_ACC, AB_T, AG_CAR};
      93:      {s.add_a, s.add_b} = {AA_ACC, AB_ZERO};
      // v_mid = sat_64(v + (AID_DFW << 16) + (a >>> 1) + T(KP2, ep) + T(KF1, ef) +
      // (a_new >>> 1) + (a[0] & a_new[0]))
      94:      {s.add_a, s.add_b} = {AA_ZERO, AB_V_ALT};
      95:      {s.add_a, s.add_b} = {AA_ACC, AB_ADFW};
      96:      {s.add_a, s.add_b, s.add_shr1, s.add_gate} = {AA_ACC, AB_A, 1'b1, AG_CAR};
      97:      {s.add_a, s.add_b, s.add_gate} = {AA_ACC, AB_T, AG_CAR};
      98:      {s.add_a, s.add_b, s.add_gate} = {AA_ACC, AB_T, AG_CAR};
      99: begin
        {s.add_a, s.add_b, s.add_shr1, s.add_gate} = {AA_ACC, AB_ANEW, 1'b1, AG_CAR};
        s.add_cin                                  = AC_A;
      end
      100:     {s.add_a, s.add_b} = {AA_ACC, AB_ZERO};
      // w = sat_64((v >>> 1) + T(KP1, ep) + (v_mid >>> 1) + (v[0] & v_mid[0]))
      101:     {s.add_a, s.add_b, s.add_shr1} = {AA_ZERO, AB_V, 1'b1};
      102:     {s.add_a, s.add_b} = {AA_ACC, AB_T};
      103: begin
        {s.add_a, s.add_b, s.add_shr1} = {AA_ACC, AB_VMID, 1'b1};
        s.add_cin                      = AC_V;
      end
      104:     {s.add_a, s.add_b} = {AA_ACC, AB_ZERO};
      // FW_next = sat_32(FW_loop + aid + FL_CORR); fd = FW_next - IF_FW
      168:     {s.add_a, s.add_b} = {AA_ZERO, AB_FWL};
      169:     {s.add_a, s.add_b} = {AA_ACC, AB_AID_WB};
      170:     {s.add_a, s.add_b} = {AA_ACC, AB_FL};
      172:     {s.add_a, s.add_b} = {AA_ZERO, AB_FWN};
      173:     {s.add_a, s.add_b, s.add_sub} = {AA_ACC, AB_IFFW, 1'b1};
      // v_new = sat_64(v_mid + (FL_CORR << 32))
      174:     {s.add_a, s.add_b} = {AA_ZERO, AB_VMID_WB};
      175:     {s.add_a, s.add_b} = {AA_ACC, AB_FL};
      // fd x CAR_AID from four partial products
      177:     {s.add_a, s.add_b} = {AA_ZERO, AB_T};
      178:     {s.add_a, s.add_b} = {AA_ACC, AB_T};
      179:     {s.add_a, s.add_b} = {AA_ACC, AB_T};
      180:     {s.add_a, s.add_b} = {AA_ACC, AB_T};
      181:     {s.add_a, s.add_b} = {AA_ACC, AB_ZERO};
      // CODE_STEP_NOM + caid + CODE_CORR
      183:     {s.add_a, s.add_b} = {AA_ZERO, AB_CAID};
      184:     {s.add_a, s.add_b} = {AA_ACC, AB_NOM};
      185:     {s.add_a, s.add_b} = {AA_ACC, AB_CORR};
      default: s.add = 1'b0;
    endcase
    // Result registers
    case (k)
      IK_DEN:     s.rdst = RD_DEN;
      IK_CI_NEW:  s.rdst = RD_CI_NEW;
      IK_CORR:    s.rdst = RD_CORR;
      IK_A_NEW:   s.rdst = RD_A_NEW;
      IK_V_MID:   s.rdst = RD_V_MID;
      IK_FW_LOOP: s.rdst = RD_FW_LOOP;
      IK_FW_NEXT: s.rdst = RD_FW_NEXT;
      IK_FD:      s.rdst = RD_FD;
      IK_V_NEW:   s.rdst = RD_V_NEW;
      IK_CAID:    s.rdst = RD_CAID;
      IK_CS_NEXT: s.rdst = RD_CS_NEXT;
      default:    ;
    endcase
    // Slot RAMs, ports, record
    s.code_rd  = (k == IK_CODE_RD);
    s.filt_rd  = (k == IK_FILT_RD);
    s.cd_wr    = (k == IK_LOCK_REQ);
    s.cf_wr    = (k == IK_CF_WR);
    s.out_rd   = (k == IK_OUT_RD);
    s.acc_rd   = (k == IK_ACC_RD);
    s.lock_req = (k == IK_LOCK_REQ);
    s.rsp_join = (k == IK_JOIN);
    s.wb       = (k == IK_WB);
    s.rec      = (k >= IK_WB - 1) && (k < IK_DONE - 1);
    if (s.rec) begin
      s.rec_beat = 3'(k - (IK_WB - 1));
    end
    return s;
  endfunction

  // Two steps k apart by a multiple of ITER_P that use one unit (or write one register).
  function automatic bit iter_step_clash(acg_trk_step_t x, acg_trk_step_t y);
    bit c;
    c = ((x.neg != NG_NONE) && (y.neg != NG_NONE)) || ((x.lzc != LZ_NONE) && (y.lzc != LZ_NONE));
    c |= (x.shr != SR_NONE) && (y.shr != SR_NONE);
    c |= (x.div && y.div) || ((x.mul_a != MA_NONE) && (y.mul_a != MA_NONE));
    c |= (x.mul_b != MB_NONE) && (y.mul_b != MB_NONE);
    c |= (x.shl && y.shl) || (x.add && y.add) || ((x.rdst != RD_NONE) && (y.rdst != RD_NONE));
    // Operand fields are set only with their unit's step; checked as well.
    c |= ((x.add_a != AA_ZERO) && (y.add_a != AA_ZERO)) || ((x.add_b != AB_ZERO) &&
        (y.add_b != AB_ZERO));
    c |= (x.add_sub && y.add_sub) || (x.add_shr1 && y.add_shr1);
    c |= ((x.add_gate != AG_NONE) && (y.add_gate != AG_NONE)) || ((x.add_cin != AC_NONE) &&
        (y.add_cin != AC_NONE));
    c |= (x.code_rd && y.code_rd) || (x.filt_rd && y.filt_rd);
    c |= (x.cd_wr && y.cd_wr) || (x.cf_wr && y.cf_wr) || (x.out_rd && y.out_rd);
    c |= (x.acc_rd && y.acc_rd) || (x.lock_req && y.lock_req) || (x.rsp_join && y.rsp_join);
    c |= (x.wb && y.wb) || (x.rec && y.rec) || ((x.rec_beat != '0) && (y.rec_beat != '0));
    return c;
  endfunction

  // 1 when the micro-sequence is a valid modulo-ITER_P schedule.
  function automatic bit iter_sched_ok();
    for (int unsigned k = 0; k < IK_DONE; k++) begin
      for (int unsigned j = k + ITER_P; j < IK_DONE; j += ITER_P) begin
        if (iter_step_clash(iter_step(k), iter_step(j))) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Arithmetic helpers (combinational).
  // ------------------------------------------------------------------------------------------
  // Clamp a 68-bit signed value to the signed 64-bit range.
  function automatic logic signed [63:0] sat64(logic signed [67:0] x);
    if ((x[67:63] != '0) && (x[67:63] != '1)) begin
      return x[67] ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
    end
    return x[63:0];
  endfunction

  // Clamp a 34-bit signed value to the signed 32-bit range.
  function automatic logic signed [31:0] sat32(logic signed [33:0] x);
    if ((x[33:31] != '0) && (x[33:31] != '1)) begin
      return x[33] ? {1'b1, 31'd0} : {1'b0, {31{1'b1}}};
    end
    return x[31:0];
  endfunction

endpackage
