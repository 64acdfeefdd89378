// acg_codegen_pkg: definitions local to the code generator (doc/units/codegen.rst).
// Function: chip window, delay-line and LFSR sizes, the memory-code RAM geometry and host
//   window, the context-bank states and the end-of-slot state that the lane writes back.
//   The lane context layouts themselves are in acg_pkg.
// Latency: none (package).
// Handshakes: none.
package acg_codegen_pkg;

  import acg_pkg::CODE_IDX_W;
  import acg_pkg::SEC_IDX_W;
  import acg_pkg::EPCHIP_W;
  import acg_pkg::NCO_W;

  // ------------------------------------------------------------------------------------------
  // Sizes
  // ------------------------------------------------------------------------------------------
  localparam int unsigned LFSR_W = 14;  // stages of each LFSR
  localparam int unsigned MAX_STEP = 8;  // most chips a generator advances in one cycle
  localparam int unsigned STEP_W = 4;  // 0 .. MAX_STEP
  localparam int unsigned WIN_W = 32;  // chip window W[0 .. 31]
  localparam int unsigned WIN_PROMPT = 8;  // W[8] is the prompt chip at the word's start
  localparam int unsigned WIN_HEAD = WIN_W - WIN_PROMPT;  // head index = CP_IDX + 24
  localparam int unsigned NUM_POS = 16;  // delay-line positions
  localparam int unsigned POS_PROMPT = 8;  // position of the prompt
  localparam int unsigned NUM_TAPS = 4;  // finger taps
  localparam int unsigned REP_W = 5;  // finger value -8 .. 8
  localparam int unsigned SPC_MAX = 4;  // largest SPACING (values 5 .. 7 act as 4)
  localparam int unsigned FRAC_TOP_W = SPC_MAX + 1;  // fraction bits that decide o and h
  localparam int unsigned SEC_CODE_W = 128;  // secondary code pattern bits

  // Memory code
  localparam int unsigned MEM_WORD_W = 64;  // chips per RAM word
  localparam int unsigned MEM_WORD_SH = 6;  // log2(MEM_WORD_W)
  localparam int unsigned CHIP_FIFO = 128;  // chip FIFO of one memory reader
  localparam int unsigned CHIP_CNT_W = 8;  // 0 .. CHIP_FIFO
  localparam int unsigned MEM_REFILL = 64;  // request a word at this many chips or fewer
  localparam int unsigned MEM_SLOT_W = 6;  // MEM_SLOT field

  // Host window of the memory-code RAM: 64 KiB from the unit's base address.
  localparam int unsigned CODE_RAM_SPAN_W = 16;
  localparam logic [19:0] CODE_RAM_BASE = 20'h8_0000;

  // ------------------------------------------------------------------------------------------
  // Context bank of a lane generator (two per generator: active and next)
  // ------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BANK_FREE   = 3'd0,  // no context
    BANK_PREP   = 3'd1,  // two cycles: step multiples, LFSR tap rows, start indices
    BANK_FFWD   = 3'd2,  // LFSR fast-forward from code index 0 (INIT_PENDING)
    BANK_FILL   = 3'd3,  // 32 window chips from the LFSR or the memory reader (INIT_PENDING)
    BANK_MFILL  = 3'd4,  // memory reader fills its chip FIFO
    BANK_READY  = 3'd5,  // next context ready, waiting for swap_i
    BANK_ACTIVE = 3'd6,  // active context
    BANK_DRAIN  = 3'd7   // swapped out; its last word still in C1 and C2
  } acg_cg_bank_e;

  // ------------------------------------------------------------------------------------------
  // End-of-slot state: the code fields of acg_lane_state_t after a word (after r samples for
  // a boundary word), and the reserved-weight flag of the context's finger configuration.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [NCO_W-1:0]      cp_frac;
    logic [CODE_IDX_W-1:0] cp_idx;
    logic [SEC_IDX_W-1:0]  sec_idx;
    logic [EPCHIP_W-1:0]   ep_chip;
    logic [WIN_W-1:0]      chip_win;
    logic [LFSR_W-1:0]     lfsr1;
    logic [LFSR_W-1:0]     lfsr2;
    logic [LFSR_W-1:0]     lfsr1_cnt;
    logic [LFSR_W-1:0]     lfsr2_cnt;
    logic                  cfg_err;    // a reserved finger weight is configured
  } acg_cg_wb_t;

  // One LFSR's configuration fields (bit j - 1 stands for stage j).
  typedef struct packed {
    logic [LFSR_W-1:0] fb;         // feedback taps
    logic [LFSR_W-1:0] out;        // output taps
    logic [LFSR_W-1:0] init;       // initial state
    logic [LFSR_W-1:0] short_len;  // short-cycle length, 0 = none
  } acg_lfsr_cfg_t;

  // Tap rows of an LFSR with feedback taps fb: row t - 1 holds the coefficients, over the
  // present state, of the feedback bit produced by step t: f_1 = FB; f_(t+1) = (FB >> t) XOR
  // the rows f_(t-b) of the stages b < t that FB selects (stage b + 1 holds f_(t-b) after t
  // steps). A module advancing at most STEPS chips a cycle uses rows 0 .. STEPS - 1.
  function automatic logic [MAX_STEP-1:0][LFSR_W-1:0] lfsr_tap_rows(logic [LFSR_W-1:0] fb);
    logic [MAX_STEP-1:0][LFSR_W-1:0] rows;
    rows[0] = fb;
    for (int unsigned t = 1; t < MAX_STEP; t++) begin
      rows[t] = fb >> t;
      for (int unsigned b = 0; b < t; b++) begin
        if (fb[b]) begin
          rows[t] = rows[t] ^ rows[t-1-b];
        end
      end
    end
    return rows;
  endfunction

  // Short-cycle pattern: bit v (0 .. MAX_STEP - 1) is set when v is a multiple of SHORT
  // (SHORT = 0: only v = 0), for restarts every SHORT steps after a restart.
  function automatic logic [MAX_STEP-1:0] short_multiples(logic [LFSR_W-1:0] short_len);
    logic [MAX_STEP-1:0] mult;
    mult[0] = 1'b1;
    for (int unsigned v = 1; v < MAX_STEP; v++) begin
      mult[v] = 1'b0;
      for (int unsigned d = 1; d <= v; d++) begin
        if (((v % d) == 0) && (short_len == LFSR_W'(d))) begin
          mult[v] = 1'b1;
        end
      end
    end
    return mult;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Acquisition code feeder: the job's code and the first replica sample (acg_code_feed)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned SPC_W = 3;  // samples per chip, 1 .. 4
  localparam int unsigned SUB_W = 2;  // sample in chip, 0 .. SPC - 1

  typedef struct packed {
    logic [CODE_IDX_W-1:0] code_len;
    logic                  code_src;   // 0 dual LFSR, 1 memory code
    logic [MEM_SLOT_W-1:0] mem_slot;
    logic                  boc_en;     // BOC(1,1) sub-chip sign, for SPC = 2 or 4
    acg_lfsr_cfg_t [1:0]   lfsr;       // [0] LFSR 1, [1] LFSR 2
    logic [SPC_W-1:0]      spc;        // samples per chip, 1 .. 4
    logic [CODE_IDX_W-1:0] start_idx;  // code index of the first sample
    logic [SUB_W-1:0]      start_sub;  // sample in chip of the first sample
  } acg_feed_init_t;

endpackage
