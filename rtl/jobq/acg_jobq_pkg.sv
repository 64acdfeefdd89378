// acg_jobq_pkg: definitions local to the acquisition job queue (doc/units/jobq.rst).
// Function: descriptor layout (word numbers, field positions, writable bits), entry states,
//   the global register offsets at 0x7F000 and the depth of the descriptor ring per
//   configuration. The interface structs shared with the engine, the channel unit and the DMA
//   are in acg_pkg.
// Latency: none (package).
// Handshakes: none.
package acg_jobq_pkg;

  import acg_pkg::*;

  // ------------------------------------------------------------------------------------------
  // Ring depth and descriptor geometry
  // ------------------------------------------------------------------------------------------
  localparam int unsigned DESC_WORDS = 16;  // 32-bit words per descriptor (64 bytes)
  localparam int unsigned WORD_IDX_W = 4;  // word within a descriptor
  localparam int unsigned RD_WORDS = 15;  // words 0 .. 14 are stored; 15 is the status

  // JQ_DEPTH: 16 descriptors in the main configuration, 4 in the smallest (configurations of
  // fewer than 64 channels).
  function automatic int unsigned jq_depth(int unsigned num_chan);
    return (num_chan >= 64) ? 16 : 4;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Descriptor words
  // ------------------------------------------------------------------------------------------
  localparam logic [WORD_IDX_W-1:0] W_CTRL = 4'd0;
  localparam logic [WORD_IDX_W-1:0] W_CODE_CFG = 4'd1;
  localparam logic [WORD_IDX_W-1:0] W_L1_TAPS = 4'd2;
  localparam logic [WORD_IDX_W-1:0] W_L1_INIT = 4'd3;
  localparam logic [WORD_IDX_W-1:0] W_L2_TAPS = 4'd4;
  localparam logic [WORD_IDX_W-1:0] W_L2_INIT = 4'd5;
  localparam logic [WORD_IDX_W-1:0] W_PHASE = 4'd6;
  localparam logic [WORD_IDX_W-1:0] W_DOP_CENTRE = 4'd7;
  localparam logic [WORD_IDX_W-1:0] W_DOP_STEP = 4'd8;
  localparam logic [WORD_IDX_W-1:0] W_DWELL = 4'd9;
  localparam logic [WORD_IDX_W-1:0] W_START_LO = 4'd10;
  localparam logic [WORD_IDX_W-1:0] W_START_HI = 4'd11;
  localparam logic [WORD_IDX_W-1:0] W_THRESH = 4'd12;
  localparam logic [WORD_IDX_W-1:0] W_CODE_STEP = 4'd13;
  localparam logic [WORD_IDX_W-1:0] W_ACQ_CFG = 4'd14;
  localparam logic [WORD_IDX_W-1:0] W_STATUS = 4'd15;

  // CTRL fields
  localparam int unsigned CTRL_VALID = 0;
  localparam int unsigned CTRL_PRIO = 1;  // [3:1]
  localparam int unsigned CTRL_HO_EN = 4;
  localparam int unsigned CTRL_MAP_DUMP = 5;
  localparam int unsigned CTRL_VERIFY_EN = 6;
  localparam int unsigned CTRL_BAND = 7;  // [8:7]
  localparam int unsigned CTRL_LOG2_SPC = 9;  // [10:9]
  localparam int unsigned CTRL_GROUP = 11;  // [13:11]
  localparam int unsigned CTRL_TPL = 14;  // [15:14]
  localparam int unsigned CTRL_JOB_ID = 16;  // [23:16]
  localparam int unsigned PRIO_W = 3;

  // Writable bits of each stored word; the others are reserved (read 0, writes ignored).
  // CTRL.VALID is not stored: it reads as "the entry is pending".
  function automatic logic [REG_DATA_W-1:0] word_mask(logic [WORD_IDX_W-1:0] w);
    logic [REG_DATA_W-1:0] m;
    case (w)
      W_CTRL:                                     m = 32'h00FF_FFFE;
      W_CODE_CFG:                                 m = 32'h003F_FFFF;
      W_L1_TAPS, W_L1_INIT, W_L2_TAPS, W_L2_INIT: m = 32'h3FFF_3FFF;
      W_START_HI:                                 m = 32'h0000_FFFF;
      W_ACQ_CFG:                                  m = 32'h0007_FFFF;
      W_STATUS:                                   m = 32'h0000_0000;
      default:                                    m = 32'hFFFF_FFFF;
    endcase
    return m;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Entry states (descriptor STATUS [1:0])
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENT_EMPTY   = 2'd0,
    ENT_PENDING = 2'd1,
    ENT_RUNNING = 2'd2,
    ENT_DONE    = 2'd3
  } acg_jobq_ent_e;

  // ------------------------------------------------------------------------------------------
  // Register map, offsets from the queue's base (0x78000)
  // ------------------------------------------------------------------------------------------
  // The global registers fill the window's last 4 KiB (0x7F000 .. 0x7FFFF).
  localparam int unsigned GLOBAL_SPAN_W = 12;
  localparam int unsigned WIN_SPAN_W = 15;  // 0x78000 .. 0x7FFFF

  localparam logic [11:0] GR_INFO = 12'h000;
  localparam logic [11:0] GR_CTRL = 12'h004;
  localparam logic [11:0] GR_STATUS = 12'h008;
  localparam logic [11:0] GR_PENDING = 12'h00C;
  localparam logic [11:0] GR_CANCEL = 12'h010;
  localparam logic [11:0] GR_ABORT = 12'h014;
  localparam logic [11:0] GR_SUBMITTED = 12'h020;
  localparam logic [11:0] GR_STARTED = 12'h024;
  localparam logic [11:0] GR_FINISHED = 12'h028;
  localparam logic [11:0] GR_CANCELLED = 12'h02C;
  localparam logic [11:0] GR_REFUSED = 12'h030;
  localparam logic [11:0] GR_HO_OK = 12'h034;
  localparam logic [11:0] GR_HO_FAIL = 12'h038;
  localparam logic [11:0] GR_HO_LAT = 12'h03C;

  // JQ_STATUS fields
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_FULL = 1;
  localparam int unsigned ST_QUIESCE = 2;
  localparam int unsigned ST_HOLD = 3;
  localparam int unsigned ST_ABORT = 4;
  localparam int unsigned ST_HO_WAIT = 5;
  localparam int unsigned ST_ENTRY = 8;  // [11:8]
  localparam int unsigned ST_JOB_ID = 16;  // [23:16]
  localparam int unsigned ST_NPEND = 24;  // [28:24]

  // ------------------------------------------------------------------------------------------
  // Result record (formats chapter, section Acquisition result record)
  // ------------------------------------------------------------------------------------------
  // 8 + ceil(S / 2) beats: beats 8 and up hold the S group bests, two a beat.
  localparam int unsigned REC_FIX_BEATS = 8;
  localparam int unsigned REC_MAX_BEATS = 16;
  localparam int unsigned REC_BEAT_W = 4;
  localparam logic [7:0] REC_TYPE_ACQ = 8'h02;

  function automatic int unsigned rec_beats(int unsigned sections);
    return REC_FIX_BEATS + (sections + 1) / 2;
  endfunction

endpackage
