// acg_sbuf_pkg: definitions local to the sample buffer.
// Function: prefetch depth, distance-subtraction split, read-priority ageing, the band
//   segment struct for snapshot capture, register offsets and field positions of the
//   sample-buffer register range (see doc/units/sbuf.rst).
// Latency: none (package).
// Handshakes: none.
package acg_sbuf_pkg;

  // Aligned words of prefetch per read port (FIFO depth and reservation limit).
  localparam int unsigned SBUF_PREFETCH = 8;
  // The 46-bit writer-to-entry word distance is subtracted in two stages of this many bits.
  localparam int unsigned SBUF_DIST_LO_W = 23;
  // Word index width: sample index without the three sample-in-word bits.
  localparam int unsigned SBUF_WIDX_W = acg_pkg::SIDX_W - 3;
  // Entry count of one stream: up to 65,536 words plus one for an unaligned start.
  localparam int unsigned SBUF_LEFT_W = acg_pkg::SBUF_LEN_W + 1;

  // Read priorities: a background port (acquisition, snapshot) refused AGE consecutive cycles
  // is served before the lanes, AGE = sbuf_age(CFG.sbuf_banks). With two or more banks a lane
  // makes up a cycle lost to an aged port with its second request, so AGE is short and gives
  // each background port more than the fastest write rate. With one bank every aged grant is
  // a cycle the lane loses: AGE is long enough to leave the lane SBUF_LANE_MIN_PCT % of the
  // cycles at the fastest write rate (the background share is then below that rate, see
  // sbuf.rst). The bounds are checked at elaboration in acg_sbuf.
  localparam int unsigned SBUF_AGE_BANKS = 15;
  localparam int unsigned SBUF_AGE_ONE_BANK = 255;
  // Fastest band write rate: one word every 160 core cycles (81.84 Msps decimated by 4 is
  // 20.46 Msps, eight samples a word, five core cycles per 81.84 MHz sample cycle).
  localparam int unsigned SBUF_WR_GAP_MIN = 160;
  // Lane read rate with every port streaming at the fastest write rate, percent of cycles.
  localparam int unsigned SBUF_LANE_MIN_PCT = 98;

  // Ageing limit of a configuration with `banks` banks per band buffer (CFG.sbuf_banks).
  function automatic int unsigned sbuf_age(int unsigned banks);
    return (banks >= 2) ? SBUF_AGE_BANKS : SBUF_AGE_ONE_BANK;
  endfunction

  // Segment base and time mapping of one band, for snapshot capture.
  typedef struct packed {
    logic [acg_pkg::SIDX_W-1:0] seg_sidx;  // segment base index
    logic [acg_pkg::TIME_W-1:0] seg_time;  // segment base time
    logic [15:0]                decim;     // TMAP.DECIM
    logic [15:0]                gdelay;    // TMAP.GDELAY
  } sbuf_seg_t;

  // Register range: 128 KiB from the unit's base address.
  localparam int unsigned SBUF_SPAN_W = 17;
  localparam logic [SBUF_SPAN_W-1:0] SBUF_REG_CONFIG = 17'h0_0000;
  localparam logic [SBUF_SPAN_W-1:0] SBUF_REG_RD_BUSY = 17'h0_0004;
  localparam logic [SBUF_SPAN_W-1:0] SBUF_REG_RD_OVERRUN = 17'h0_0008;
  localparam logic [SBUF_SPAN_W-1:0] SBUF_REG_RD_OVR_COUNT = 17'h0_0040;  // + 4 * port
  localparam logic [SBUF_SPAN_W-1:0] SBUF_REG_BAND = 17'h0_0100;  // + 0x40 * band
  localparam int unsigned SBUF_BAND_STRIDE_W = 6;  // 0x40 bytes per band block

  // Word offsets (offset / 4) inside a band block.
  typedef enum logic [3:0] {
    BREG_WIDX_LO     = 4'd0,
    BREG_WIDX_HI     = 4'd1,
    BREG_SEG_SIDX_LO = 4'd2,
    BREG_SEG_SIDX_HI = 4'd3,
    BREG_SEG_TIME_LO = 4'd4,
    BREG_SEG_TIME_HI = 4'd5,
    BREG_DISC_COUNT  = 4'd6,
    BREG_TMAP        = 4'd7,
    BREG_STATUS      = 4'd8
  } sbuf_band_reg_e;

  // STATUS bits of a band block.
  localparam int unsigned SBUF_STATUS_ACTIVE = 0;
  localparam int unsigned SBUF_STATUS_DISC = 1;

  // TMAP reset value: DECIM = 1, GDELAY = 0.
  localparam logic [31:0] SBUF_TMAP_RESET = 32'h0000_0001;

  // ------------------------------------------------------------------------------------------
  // Snapshot capture (doc/units/sbuf.rst, section Snapshot capture; records in
  // doc/formats.rst, section Snapshot records)
  // ------------------------------------------------------------------------------------------
  // Register range of snapshot capture: 4 KiB at the sample buffer's base + 0x1000.
  localparam int unsigned SNAP_SPAN_W = 12;
  localparam logic [SBUF_SPAN_W-1:0] SNAP_REG_OFFSET = 17'h0_1000;

  // Register word offsets (offset / 4).
  typedef enum logic [3:0] {
    SREG_CTRL     = 4'd0,
    SREG_CMD      = 4'd1,
    SREG_BLOCKS   = 4'd2,
    SREG_SIDX_LO  = 4'd3,
    SREG_SIDX_HI  = 4'd4,
    SREG_TIME_LO  = 4'd5,
    SREG_TIME_HI  = 4'd6,
    SREG_STATUS   = 4'd7,
    SREG_START_LO = 4'd8,
    SREG_START_HI = 4'd9,
    SREG_TTAG_LO  = 4'd10,
    SREG_TTAG_HI  = 4'd11,
    SREG_SAMPLES  = 4'd12,
    SREG_DROP     = 4'd13
  } snap_reg_e;

  // Trigger modes (SNAP_CTRL.MODE).
  typedef enum logic [1:0] {
    SNAP_MODE_NOW  = 2'd0,
    SNAP_MODE_SIDX = 2'd1,
    SNAP_MODE_TIME = 2'd2,
    SNAP_MODE_TCAP = 2'd3
  } snap_mode_e;

  // SNAP_STATUS.STATE.
  typedef enum logic [1:0] {
    SNAP_ST_IDLE    = 2'd0,
    SNAP_ST_ARMED   = 2'd1,
    SNAP_ST_RUNNING = 2'd2,
    SNAP_ST_DONE    = 2'd3
  } snap_state_e;

  // End record END codes.
  typedef enum logic [1:0] {
    SNAP_END_COMPLETE = 2'd0,
    SNAP_END_OVERRUN  = 2'd1,
    SNAP_END_ABORTED  = 2'd2
  } snap_end_e;

  // Field widths and record constants.
  localparam int unsigned SNAP_BLOCKS_W = 24;  // capture length in 16-sample blocks
  localparam int unsigned SNAP_ID_W = 8;
  localparam logic [7:0] SNAP_TYPE_HDR = 8'h04;
  localparam logic [7:0] SNAP_TYPE_DATA = 8'h05;
  localparam logic [7:0] SNAP_TYPE_END = 8'h06;
  localparam int unsigned SNAP_REC_BEATS = 15;  // data beats of a full data record
  localparam int unsigned SNAP_CMD_WORDS = 2 * SNAP_REC_BEATS;  // words of one read command
  localparam int unsigned SNAP_REC_SAMPLES = 8 * SNAP_CMD_WORDS;  // samples of a data record
  localparam int unsigned SNAP_END_WAIT = 3;  // cycles before the end record

  // Capture settings from the registers.
  typedef struct packed {
    snap_mode_e                    mode;
    logic [acg_pkg::PORT_ID_W-1:0] band;
    logic [SNAP_BLOCKS_W-1:0]      blocks;
    logic [acg_pkg::SIDX_W-1:0]    sidx;
    logic [acg_pkg::TIME_W-1:0]    stime;
  } snap_cfg_t;

  // Capture status to the registers.
  typedef struct packed {
    snap_state_e                state;
    logic                       overrun;
    logic                       aborted;
    logic                       dropped;
    logic                       ttag_valid;
    logic [SNAP_ID_W-1:0]       snap_id;
    logic [acg_pkg::SIDX_W-1:0] start;
    logic [acg_pkg::TIME_W-1:0] ttag;
    logic [31:0]                samples;
    logic [31:0]                drops;
  } snap_stat_t;

endpackage
