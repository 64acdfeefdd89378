// acg_fe_pkg: widths, register offsets, structs and the sin/cos table of the front-end
//   conditioner (acg_fe and its stages) and of the sample time base.
// Latency: none (package).
// Handshakes: none. The formats are those of the front-end chapter of the specification.
package acg_fe_pkg;

  // ------------------------------------------------------------------------------------------
  // Datapath widths
  // ------------------------------------------------------------------------------------------
  localparam int unsigned LVL_W = 5;  // unpacked level, -15 .. 15
  localparam int unsigned MAG_W = 3;  // magnitude code of a sample component
  localparam int unsigned ABS_W = 5;  // |I| + |Q| of one sample, 2 .. 30
  localparam int unsigned BSUM_W = 9;  // blanking moving sum, 0 .. 480
  localparam int unsigned BWIN_LEN = 16;  // longest blanking window (samples)
  localparam int unsigned BWIN_LOG_MAX = 4;  // largest BLANK_WIN value
  localparam int unsigned PHASE_W = 32;  // NCO phase accumulator and frequency word
  localparam int unsigned TAB_IDX_W = 8;  // sin/cos table index, phase[31:24]
  localparam int unsigned TRIG_W = 8;  // table value, -127 .. 127
  localparam int unsigned NF_W = 14;  // notch cascade value, 8 fractional bits, +-8192
  localparam int unsigned NF_FRAC = 8;  // fractional bits of a cascade value
  localparam int unsigned MIXIN_P_W = NF_W + TRIG_W + 1;  // zI * c + zQ * s, |v| < 2**21
  localparam int unsigned MIX_RND_SH = 4 + NF_FRAC;  // mixer output = (v + 2**11) >>> 12
  localparam int unsigned MIX_BYP_SH = NF_FRAC - 3;  // bypass output = (z + 16) >>> 5
  localparam int unsigned MIX_W = 10;  // mixer output, |y| <= 361
  localparam int unsigned COEF_W = 12;  // FIR coefficient, two's complement
  localparam int unsigned PROD_W = COEF_W + MIX_W;  // one tap product
  localparam int unsigned PSUM_W = PROD_W + 4;  // sum of up to 16 tap products
  localparam int unsigned ACC_W = 32;  // filter output accumulator
  localparam int unsigned GAIN_W = 8;  // requantizer gain, unsigned
  localparam int unsigned SHIFT_W = 5;  // requantizer shift, 0 .. 31
  localparam int unsigned RQ_W = 40;  // filter output times gain, |Y * G| < 2**36
  localparam int unsigned THR_W = 10;  // blanking threshold
  localparam int unsigned EXT_W = 16;  // blanking extension
  localparam int unsigned WIN_W = 3;  // BLANK_WIN field
  localparam int unsigned AGC_W = 16;  // histogram window length and bin count
  localparam int unsigned AGC_BINS = 16;  // 8 magnitude codes x (I, Q)
  localparam int unsigned DECIM_W = 6;  // DECIM field, 4 .. 32
  localparam int unsigned ROW_W = 5;  // FIR branch / RAM row, 0 .. 31
  localparam int unsigned TAP_IDX_W = 4;  // FIR tap within a row, 0 .. 15
  localparam int unsigned OPOS_W = 3;  // output position within a word, 0 .. 7
  localparam int unsigned P_MAX = 16;  // most taps per phase the register map holds
  localparam int unsigned DECIM_MIN = 4;  // smallest decimation factor
  localparam int unsigned DECIM_LIMIT = 32;  // largest CFG.fe_max_decim
  localparam int unsigned FIFO_DEPTH = 4;  // sample-to-core FIFO, words
  localparam int unsigned CNT_W = 32;  // event counters
  localparam int unsigned IDX_W = 32;  // sample index (APPLY_IDX)
  // Notch filters
  localparam int unsigned NOTCH_MAX = 4;  // most notches per port
  localparam int unsigned NCO_W = 18;  // notch coefficient, 1.0 = 65536
  localparam int unsigned NCOEF_ONE_SH = 16;  // product scale of the coefficient
  localparam int unsigned NPROD_W = NCO_W + NF_W;  // one coefficient product, |.| < 2**31
  localparam int unsigned NSUM_W = 34;  // notch sum s, |s| < 2**32
  localparam int unsigned NG_W = 2 * NF_W;  // product of two cascade values, |.| <= 2**26
  localparam int unsigned NGS_W = 34;  // block gradient sum, |G| <= 2**32
  localparam int unsigned NBLK_W = 5;  // position within a notch block of 32 samples
  localparam int unsigned NK_W = 4;  // pole contraction K field, 2 .. 12
  localparam int unsigned NK_MIN = 2;
  localparam int unsigned NK_MAX = 12;
  localparam int unsigned NSTEP_W = 5;  // tracking step field, 0 .. 24
  localparam int unsigned NSTEP_MAX = 24;
  localparam int unsigned NHC_W = 4;  // hysteresis counts
  localparam int unsigned RATIO_W = 16;  // ratio, 4 fractional bits
  localparam int unsigned MON_INT_W = 24;  // monitor repetition interval R
  localparam int unsigned MON_AVG_MAX = 4;  // largest MON_CTRL.AVG
  localparam logic [MON_INT_W-1:0] MON_INT_RST = 24'h01_0000;
  localparam logic [2:0] MON_AVG_RST = 3'd2;
  localparam int unsigned CS_PH_W = 18;  // CORDIC phase, a full turn = 2**18
  localparam int unsigned CS_W = 21;  // CORDIC x and y, 2 guard bits
  localparam int unsigned CS_Z_W = 20;  // CORDIC residual angle
  localparam int unsigned CS_ITER = 16;  // CORDIC iterations
  localparam int unsigned CS_GUARD = 2;  // guard bits dropped with rounding at the end
  localparam int signed CS_C = 159188;  // 2**18 / CORDIC gain, rounded
  // Jamming indicator
  localparam int unsigned JAM_E_W = 25;  // window energy, < 2**25
  localparam int unsigned JAM_RATIO_W = 8;  // threshold ratio, 4 fractional bits
  localparam int unsigned JAM_TC_W = 4;  // reference time constant
  // Interference causes (INTF_CAUSE bits)
  localparam int unsigned INTF_W = 5;
  localparam int unsigned INTFB_ENGAGE = 0;
  localparam int unsigned INTFB_RELEASE = 1;
  localparam int unsigned INTFB_DETECT = 2;
  localparam int unsigned INTFB_JAM = 3;
  localparam int unsigned INTFB_NSAT = 4;

  // ------------------------------------------------------------------------------------------
  // Register offsets of a front-end port (byte offset from the port's base)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned OFF_W = 12;  // 4 KiB range per unit

  localparam logic [OFF_W-1:0] FE_CTRL = 12'h000;
  localparam logic [OFF_W-1:0] FE_CMD = 12'h004;
  localparam logic [OFF_W-1:0] FE_STATUS = 12'h008;
  localparam logic [OFF_W-1:0] FE_DECIM = 12'h00C;
  localparam logic [OFF_W-1:0] FE_NCO_FREQ = 12'h010;
  localparam logic [OFF_W-1:0] FE_BLANK_THR = 12'h014;
  localparam logic [OFF_W-1:0] FE_BLANK_EXT = 12'h018;
  localparam logic [OFF_W-1:0] FE_BLANK_WIN = 12'h01C;
  localparam logic [OFF_W-1:0] FE_GAIN = 12'h020;
  localparam logic [OFF_W-1:0] FE_APPLY_IDX = 12'h024;
  localparam logic [OFF_W-1:0] FE_AGC_IN_WIN = 12'h028;
  localparam logic [OFF_W-1:0] FE_AGC_OUT_WIN = 12'h02C;
  localparam logic [OFF_W-1:0] FE_AGC_IN_CNT = 12'h030;
  localparam logic [OFF_W-1:0] FE_AGC_OUT_CNT = 12'h034;
  localparam logic [OFF_W-1:0] FE_CNT_BLANK = 12'h040;
  localparam logic [OFF_W-1:0] FE_CNT_SAT_I = 12'h044;
  localparam logic [OFF_W-1:0] FE_CNT_SAT_Q = 12'h048;
  localparam logic [OFF_W-1:0] FE_CNT_DROP = 12'h04C;
  localparam logic [OFF_W-1:0] FE_CNT_WORD = 12'h050;
  localparam logic [OFF_W-1:0] FE_NOTCH_CFG = 12'h054;
  localparam logic [OFF_W-1:0] FE_ENG_RATIO = 12'h058;
  localparam logic [OFF_W-1:0] FE_REL_RATIO = 12'h05C;
  localparam logic [OFF_W-1:0] FE_HYST_CNT = 12'h060;
  localparam logic [OFF_W-1:0] FE_MON_CTRL = 12'h064;
  localparam logic [OFF_W-1:0] FE_MON_INT = 12'h068;
  localparam logic [OFF_W-1:0] FE_DET_RATIO = 12'h06C;
  localparam logic [OFF_W-1:0] FE_MON_CNT = 12'h070;
  localparam logic [OFF_W-1:0] FE_MON_RES_CNT = 12'h074;
  localparam logic [OFF_W-1:0] FE_MON_IDX = 12'h078;
  localparam logic [OFF_W-1:0] FE_MON_BIN = 12'h07C;
  localparam logic [OFF_W-1:0] FE_DET_FLOOR = 12'h080;
  localparam logic [OFF_W-1:0] FE_DET_STAT = 12'h084;
  localparam logic [OFF_W-1:0] FE_DET0 = 12'h088;  // 4 words
  localparam logic [OFF_W-1:0] FE_JAM_CTRL = 12'h098;
  localparam logic [OFF_W-1:0] FE_JAM_E = 12'h09C;
  localparam logic [OFF_W-1:0] FE_JAM_REF = 12'h0A0;
  localparam logic [OFF_W-1:0] FE_INTF_CAUSE = 12'h0A4;
  localparam logic [OFF_W-1:0] FE_INTF_MASK = 12'h0A8;
  localparam logic [OFF_W-1:0] FE_INTF_STAT = 12'h0AC;
  localparam logic [OFF_W-1:0] FE_CNT_NSAT = 12'h0B0;
  localparam logic [OFF_W-1:0] FE_DUMP_CNT = 12'h0B4;
  localparam logic [OFF_W-1:0] FE_HIST_IN = 12'h100;  // 16 words
  localparam logic [OFF_W-1:0] FE_HIST_OUT = 12'h140;  // 16 words
  localparam logic [OFF_W-1:0] FE_NOTCH = 12'h180;  // 0x180 + 0x10 * j: CTRL, FREQ, STAT, TH
  localparam logic [OFF_W-1:0] FE_COEF = 12'h800;  // 0x800 + 0x40 * row + 4 * tap

  // Reset values of the writable registers
  localparam logic [DECIM_W-1:0] DECIM_RST = 6'd4;
  localparam logic [THR_W-1:0] THR_RST = 10'h3FF;
  localparam logic [EXT_W-1:0] EXT_RST = 16'd0;
  localparam logic [WIN_W-1:0] WIN_RST = 3'd4;
  localparam logic [GAIN_W-1:0] GAIN_RST = 8'd1;
  localparam logic [SHIFT_W-1:0] SHIFT_RST = 5'd0;
  localparam logic [AGC_W-1:0] AGC_IN_WIN_RST = 16'h1000;
  localparam logic [AGC_W-1:0] AGC_OUT_WIN_RST = 16'h0400;
  localparam logic [NK_W-1:0] NK_RST = 4'd8;
  localparam logic [NSTEP_W-1:0] NSTEP_RST = 5'd12;
  localparam logic [RATIO_W-1:0] ENG_RATIO_RST = 16'h0200;
  localparam logic [RATIO_W-1:0] REL_RATIO_RST = 16'h0100;
  localparam logic [RATIO_W-1:0] DET_RATIO_RST = 16'h0100;
  localparam logic [NHC_W-1:0] ENG_CNT_RST = 4'd2;
  localparam logic [NHC_W-1:0] REL_CNT_RST = 4'd3;
  localparam logic [JAM_RATIO_W-1:0] JAM_RATIO_RST = 8'h20;
  localparam logic [JAM_TC_W-1:0] JAM_TC_RST = 4'd4;
  localparam logic [INTF_W-1:0] INTF_MASK_RST = 5'h1F;

  // Register offsets of the sample time base
  localparam logic [OFF_W-1:0] TB_TIME_LO = 12'h000;
  localparam logic [OFF_W-1:0] TB_TIME_HI = 12'h004;
  localparam logic [OFF_W-1:0] TB_CAP_LO = 12'h008;
  localparam logic [OFF_W-1:0] TB_CAP_HI = 12'h00C;
  localparam logic [OFF_W-1:0] TB_CAP_CNT = 12'h010;

  // ------------------------------------------------------------------------------------------
  // Structs
  // ------------------------------------------------------------------------------------------
  // Notch modes (NOTCH_CTRL.MODE)
  typedef enum logic [1:0] {
    NMODE_OFF   = 2'd0,
    NMODE_FORCE = 2'd1,
    NMODE_AUTO  = 2'd2
  } fe_nmode_e;

  // Host values of one notch
  typedef struct packed {
    logic [1:0]         mode;   // NOTCH_CTRL.MODE (fe_nmode_e)
    logic               track;  // NOTCH_CTRL.TRACK
    logic [PHASE_W-1:0] freq;   // NOTCH_FREQ
  } fe_nhost_t;

  // Host values common to the notches of a port
  typedef struct packed {
    logic [NK_W-1:0]    k;          // NOTCH_CFG.K
    logic [NSTEP_W-1:0] step;       // NOTCH_CFG.STEP
    logic [RATIO_W-1:0] eng_ratio;  // ENG_RATIO
    logic [RATIO_W-1:0] rel_ratio;  // REL_RATIO
    logic [NHC_W-1:0]   eng_cnt;    // HYST_CNT.ENG_CNT
    logic [NHC_W-1:0]   rel_cnt;    // HYST_CNT.REL_CNT
  } fe_ncfg_t;

  typedef fe_nhost_t [NOTCH_MAX-1:0] fe_nhost_arr_t;

  // Dynamic registers: host copy, snapshot at an update, working copy in each stage.
  typedef struct packed {
    fe_ncfg_t           ncfg;   // notch registers common to the port
    fe_nhost_arr_t      notch;  // notch j registers
    logic [PHASE_W-1:0] freq;   // NCO_FREQ
    logic [THR_W-1:0]   thr;    // BLANK_THR
    logic [EXT_W-1:0]   ext;    // BLANK_EXT
    logic [GAIN_W-1:0]  gain;   // GAIN.GAIN
    logic [SHIFT_W-1:0] shift;  // GAIN.SHIFT
  } fe_dyn_t;

  // Static registers: changed only while the port is disabled.
  typedef struct packed {
    logic               fmt2;         // 2-bit input format
    logic               mix_en;       // IF mixer enabled (0: bypass)
    logic               blank_en;     // pulse blanking enabled
    logic [DECIM_W-1:0] decim;        // decimation factor D
    logic [WIN_W-1:0]   blank_win;    // blanking window W = 2**blank_win
    logic [AGC_W-1:0]   agc_in_win;   // input histogram window, samples
    logic [AGC_W-1:0]   agc_out_win;  // output histogram window, outputs
  } fe_stat_t;

  // Side information that travels with a sample through the stages before the filter output.
  typedef struct packed {
    logic [ROW_W-1:0] row;    // FIR branch r = D - 1 - (n mod D)
    logic             apply;  // sample n0 of a dynamic-register update
  } fe_side_t;

  // One bank of histogram bins: index 8 * c + m (c = 0 I, 1 Q; m = magnitude code).
  typedef logic [AGC_BINS-1:0][AGC_W-1:0] fe_bins_t;

  // ------------------------------------------------------------------------------------------
  // Sin/cos table: Q[i] = floor(127 * cos(2 * pi * i / 256) + 0.5), i = 0 .. 64.
  // ------------------------------------------------------------------------------------------
  function automatic logic [TRIG_W-2:0] quarter_cos(logic [TAB_IDX_W-2:0] i);
    logic [TRIG_W-2:0] v;
    unique case (i)
      7'd0, 7'd1, 7'd2, 7'd3: v = 7'd127;
      7'd4, 7'd5, 7'd6:       v = 7'd126;
      7'd7, 7'd8:             v = 7'd125;
      7'd9:                   v = 7'd124;
      7'd10:                  v = 7'd123;
      7'd11, 7'd12:           v = 7'd122;
      7'd13:                  v = 7'd121;
      7'd14:                  v = 7'd120;
      7'd15:                  v = 7'd118;
      7'd16:                  v = 7'd117;
      7'd17:                  v = 7'd116;
      7'd18:                  v = 7'd115;
      7'd19:                  v = 7'd113;
      7'd20:                  v = 7'd112;
      7'd21:                  v = 7'd111;
      7'd22:                  v = 7'd109;
      7'd23:                  v = 7'd107;
      7'd24:                  v = 7'd106;
      7'd25:                  v = 7'd104;
      7'd26:                  v = 7'd102;
      7'd27:                  v = 7'd100;
      7'd28:                  v = 7'd98;
      7'd29:                  v = 7'd96;
      7'd30:                  v = 7'd94;
      7'd31:                  v = 7'd92;
      7'd32:                  v = 7'd90;
      7'd33:                  v = 7'd88;
      7'd34:                  v = 7'd85;
      7'd35:                  v = 7'd83;
      7'd36:                  v = 7'd81;
      7'd37:                  v = 7'd78;
      7'd38:                  v = 7'd76;
      7'd39:                  v = 7'd73;
      7'd40:                  v = 7'd71;
      7'd41:                  v = 7'd68;
      7'd42:                  v = 7'd65;
      7'd43:                  v = 7'd63;
      7'd44:                  v = 7'd60;
      7'd45:                  v = 7'd57;
      7'd46:                  v = 7'd54;
      7'd47:                  v = 7'd51;
      7'd48:                  v = 7'd49;
      7'd49:                  v = 7'd46;
      7'd50:                  v = 7'd43;
      7'd51:                  v = 7'd40;
      7'd52:                  v = 7'd37;
      7'd53:                  v = 7'd34;
      7'd54:                  v = 7'd31;
      7'd55:                  v = 7'd28;
      7'd56:                  v = 7'd25;
      7'd57:                  v = 7'd22;
      7'd58:                  v = 7'd19;
      7'd59:                  v = 7'd16;
      7'd60:                  v = 7'd12;
      7'd61:                  v = 7'd9;
      7'd62:                  v = 7'd6;
      7'd63:                  v = 7'd3;
      default:                v = 7'd0;  // i = 64 (cos of a quarter turn); 65 .. 127 never occur
    endcase
    return v;
  endfunction

  // Signed table value from the quarter table: magnitude Q[i] or Q[64 - i], then the sign.
  function automatic logic signed [TRIG_W-1:0] trig_value(logic [TAB_IDX_W-2:0] qi, logic neg);
    logic signed [TRIG_W-1:0] mag;
    mag = $signed({1'b0, quarter_cos(qi)});
    return neg ? -mag : mag;
  endfunction

endpackage
