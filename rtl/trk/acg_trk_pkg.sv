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
