// acg_lock_pkg: definitions local to the lock, C/N0 and bit-sync unit (doc/units/lock.rst).
// Function: the fixed schedule of the unit's pipeline, the per-channel lock state words
//   (main word and C/N0 average word) and lock flags, the merged early detector results, the
//   bit-synchronization search context, the number of search contexts per configuration, the
//   log2 table of the C/N0 estimator and small arithmetic helpers.
// Latency: none (package).
// Handshakes: none.
package acg_lock_pkg;

  // ------------------------------------------------------------------------------------------
  // Constants and the fixed schedule, in cycles after the request cycle (c = 0).
  // A register loaded at the end of cycle c holds its value for cycles c + 1 .. c + 8: the
  // next request comes 8 cycles later at the earliest, so every stage reads values that were
  // registered at most 8 cycles before (longer distances go through hop registers).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned LOCK_LAT = 96;  // request to response (acg_trk_pkg::LOCK_LAT)
  localparam int unsigned LOCK_II = 8;  // minimum request spacing
  localparam int unsigned SAME_CH_GAP = 150;  // minimum spacing of one channel's requests

  localparam int unsigned C_PLL = 2;  // phase-lock detectors start (state registered)
  localparam int unsigned C_FL = 2;  // false-lock detector starts
  localparam int unsigned C_SS = 4;  // secondary-code synchronization starts
  localparam int unsigned C_CN0 = 5;  // C/N0 estimator starts
  localparam int unsigned C_REQ2 = 8;  // second copy of the request fields loaded
  localparam int unsigned C_BS = 11;  // bit synchronization starts (after the LI, LQ update)
  localparam int unsigned C_MRG = 16;  // early detector results merged; third request copy
  localparam int unsigned C_SYM = 18;  // symbol extraction starts (after bit sync)
  localparam int unsigned C_ASM = 23;  // state word and response fields registered
  localparam int unsigned C_WR = 24;  // main state RAM write, lock flags, change mask

  localparam int unsigned PLL_LAT = 8;  // results at C_PLL + PLL_LAT = 10
  localparam int unsigned FL_LAT = 9;  // results at 11 (uses OPT_LOCK at its cycle 8)
  localparam int unsigned SS_LAT = 5;  // results at 9
  localparam int unsigned CN0_EARLY_LAT = 4;  // block sums at 9
  localparam int unsigned CN0_AVG_RD = 25;  // average word read at C_CN0 + 25 = 30
  localparam int unsigned CN0_LAT = 69;  // CN0 and the average word write at 74
  localparam int unsigned BS_LAT = 7;  // results at 18
  localparam int unsigned SYM_LAT = 3;  // results at 21

  // ------------------------------------------------------------------------------------------
  // Field widths
  // ------------------------------------------------------------------------------------------
  // LI and LQ stay below 2^39: |I_P| << 8 <= 2^39 and the filter never reaches its input.
  localparam int unsigned LF_W = 39;
  localparam int unsigned CNT_W = 8;  // lock counters
  localparam int unsigned SI_W = 21;  // C/N0 block sums of I', Q'
  localparam int unsigned SQ_W = 2 * SI_W - 1;  // square of an SI_W-bit signed value
  // WB holds at most 30 epochs of I'^2 + Q'^2 <= 2 * 32767^2 before a block ends: < 2^36.
  localparam int unsigned WB_W = 36;
  localparam int unsigned NB_W = 42;
  // NP <= M * 1024 <= 31744; at most 127 values are summed before the average: < 2^22.
  localparam int unsigned MU_SUM_W = 22;
  localparam int unsigned MU_W = 17;
  localparam int unsigned CN0_W = 16;
  localparam int unsigned FL_SUM_W = 42;
  localparam int unsigned FL_CNT_W = 15;  // window position, N <= 2^15
  localparam int unsigned FLCNT_W = 16;  // false locks corrected (saturating)
  localparam int unsigned SH_W = 128;  // secondary-code history
  localparam int unsigned SYM_SUM_W = 37;
  localparam int unsigned BPOS_W = 5;
  localparam int unsigned BS_E_W = 32;
  localparam int unsigned BS_W_W = 12;  // windows of one search, NB * BS_WIN <= 3937
  localparam int unsigned BS_ENTRIES = 32;  // history and energy entries per context

  // C/N0 block position code of a channel that waits for the first epoch of a data bit after
  // bit synchronization (M <= 31, so positions are 0 .. 30).
  localparam logic [4:0] CN0_POS_WAIT = 5'd31;

  // ------------------------------------------------------------------------------------------
  // Per-channel state. The main word is read at the request and written at C_WR; the C/N0
  // average word is read at C_CN0 + CN0_AVG_RD and written at C_CN0 + CN0_LAT. The lock flags
  // (OPT_LOCK, PESS_LOCK, BIT_SYNC, BS_FAIL, SEC_SYNC, CN0_VALID) are flops beside them.
  // ------------------------------------------------------------------------------------------
  // Phase lock: C_OPT is 0 after a good epoch and C_PESS is 0 after a bad one, so one run
  // counter holds the non-zero one: C_OPT = run_good ? 0 : run, C_PESS = run_good ? run : 0.
  typedef struct packed {
    logic [LF_W-1:0]  li;
    logic [LF_W-1:0]  lq;
    logic [CNT_W-1:0] run;
    logic             run_good;
  } acg_lock_pll_st_t;  // 87 bits

  // C/N0 block: pos = epochs already in the block (CN0_POS_WAIT: waiting for alignment).
  typedef struct packed {
    logic [4:0]             pos;
    logic [4:0]             s;
    logic signed [SI_W-1:0] si;
    logic signed [SI_W-1:0] sq;
    logic [WB_W-1:0]        wb;
  } acg_lock_cn0_st_t;  // 88 bits

  // False-lock window.
  typedef struct packed {
    logic signed [FL_SUM_W-1:0] acc;     // FL_SUM
    logic [FL_CNT_W-1:0]        cnt;
    logic [31:0]                f_err;   // f_err of the last complete window
    logic [FLCNT_W-1:0]         fl_cnt;
  } acg_lock_fl_st_t;  // 105 bits

  // Secondary-code synchronization. The fill count is not stored: before the first candidate
  // the age equals the fill count (both count epochs from FIRST), and after a candidate the
  // history stays full; age saturates at 127, which acts as any larger value. pol is SEC_NEG
  // once SEC_SYNC is set (the search stops then).
  typedef struct packed {
    logic [SH_W-1:0] sh;
    logic [6:0]      age;
    logic [2:0]      cnt;
    logic            pol;  // 1: negative polarity
  } acg_lock_ss_st_t;  // 139 bits

  // Symbol extraction.
  typedef struct packed {
    logic signed [SYM_SUM_W-1:0] acc;         // SYM_SUM
    logic [4:0]                  cnt;         // epochs in the current symbol
    logic                        wait_align;  // waiting for the first epoch of a bit or code
  } acg_lock_sym_st_t;  // 43 bits

  typedef struct packed {
    acg_lock_pll_st_t  pll;
    acg_lock_cn0_st_t  cn0;
    acg_lock_fl_st_t   fl;
    logic [BPOS_W-1:0] bit_pos;  // bit position of the last epoch (0 before BIT_SYNC)
    acg_lock_ss_st_t   ss;
    acg_lock_sym_st_t  sym;
  } acg_lock_st_t;  // 467 bits

  typedef struct packed {
    logic [MU_SUM_W-1:0] mu_sum;
    logic [6:0]          blk;     // blocks in the current average
    logic [CN0_W-1:0]    cn0;
  } acg_lock_avg_t;  // 45 bits: 512 bits per channel with the main word

  localparam int unsigned ST_W = $bits(acg_lock_st_t);
  localparam int unsigned AVG_W = $bits(acg_lock_avg_t);

  // Lock flags of one channel (flops beside the state RAM): the five written with the main word,
  // and with them CN0_VALID, written with the C/N0 average word.
  typedef struct packed {
    logic opt;
    logic pess;
    logic bit_sync;
    logic bs_fail;
    logic sec_sync;
  } acg_lock_lflags_t;

  typedef struct packed {
    acg_lock_lflags_t l;
    logic             cn0_valid;
  } acg_lock_flags_t;

  // Early detector results of one request, merged at C_MRG (held C_MRG + 1 .. C_MRG + 8).
  typedef struct packed {
    acg_lock_pll_st_t pll;
    logic             opt;
    logic             pess;
    acg_lock_fl_st_t  fl;
    logic             false_lock;
    logic [31:0]      fl_corr;
    acg_lock_ss_st_t  ss;
    logic             sec_sync;
    logic             sec_new;
    logic             sec_neg;
    acg_lock_cn0_st_t cn0;
  } acg_lock_mrg_t;

  // Hop registers that carry the response fields (C_ASM + 1 .. LOCK_LAT - 1) and CN0 (from
  // C_CN0 + CN0_LAT + 8) to the response register; each hop holds 8 cycles.
  localparam int unsigned RSP_HOPS = 9;
  localparam int unsigned CN0_HOPS = 2;

  // Bit-synchronization search context (flops, BS_CTX of them).
  typedef struct packed {
    logic [4:0]             s;
    logic [4:0]             k;       // hypothesis of the next epoch (j mod NB)
    logic [4:0]             j;       // epochs since the search start, saturating at 31
    logic [BS_W_W-1:0]      w;       // complete windows so far in the current search
    logic signed [SI_W-1:0] sx;
    logic signed [SI_W-1:0] sy;
    logic [BS_E_W-1:0]      e_max;   // running maximum over the final round
    logic [4:0]             h;       // its hypothesis
    logic [4:0]             prev_h;  // decision of the previous search
    logic [2:0]             conf;
    logic [3:0]             srch;    // searches done
  } acg_lock_bs_ctx_t;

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

  // Search contexts: 8 in configurations of more than 8 channels, 2 otherwise.
  function automatic int unsigned bs_ctx(int unsigned num_chan);
    return (num_chan > 8) ? 8 : 2;
  endfunction

  // ------------------------------------------------------------------------------------------
  // C/N0 log table: LOG2_TAB[j] = floor(256 * log2(1 + j / 64) + 0.5) (formats chapter).
  // ------------------------------------------------------------------------------------------
  localparam logic [63:0][7:0] LOG2_TAB = {
    8'd253,
    8'd250,
    8'd247,
    8'd244,
    8'd241,
    8'd238,
    8'd235,
    8'd232,
    8'd229,
    8'd226,
    8'd223,
    8'd220,
    8'd216,
    8'd213,
    8'd210,
    8'd207,
    8'd203,
    8'd200,
    8'd197,
    8'd193,
    8'd190,
    8'd186,
    8'd183,
    8'd179,
    8'd176,
    8'd172,
    8'd169,
    8'd165,
    8'd161,
    8'd157,
    8'd154,
    8'd150,
    8'd146,
    8'd142,
    8'd138,
    8'd134,
    8'd130,
    8'd126,
    8'd122,
    8'd118,
    8'd113,
    8'd109,
    8'd105,
    8'd100,
    8'd96,
    8'd92,
    8'd87,
    8'd82,
    8'd78,
    8'd73,
    8'd68,
    8'd63,
    8'd59,
    8'd54,
    8'd49,
    8'd44,
    8'd38,
    8'd33,
    8'd28,
    8'd22,
    8'd17,
    8'd11,
    8'd6,
    8'd0
  };

  // ------------------------------------------------------------------------------------------
  // Arithmetic helpers (combinational)
  // ------------------------------------------------------------------------------------------
  // ssat_16(x >>> s) of a 32-bit signed value.
  function automatic logic signed [15:0] ssat16_shr(logic signed [31:0] x, logic [4:0] s);
    logic signed [31:0] y;
    y = x >>> s;
    if (y > 32'sd32767) begin
      return 16'sd32767;
    end
    if (y < -32'sd32767) begin
      return -16'sd32767;
    end
    return y[15:0];
  endfunction

  // Saturating increment of an unsigned counter of any width up to 16 bits.
  function automatic logic [15:0] inc_sat(logic [15:0] x, logic [15:0] max);
    return (x >= max) ? max : x + 16'd1;
  endfunction

endpackage
