// acg_chan_pkg: definitions local to the channel unit (doc/units/chan.rst).
// Function: channel ownership states, host commands, initialization jobs, the layout of one
//   configuration bank as a vector, the host field map of the shadow registers, reset
//   values and the configuration check. The interface structs the unit shares with the
//   lane, scheduler, loop engine and job queue are in acg_pkg.
// Latency: none (package).
// Handshakes: none.
package acg_chan_pkg;

  import acg_pkg::CTX_BEAT_W;

  // ------------------------------------------------------------------------------------------
  // Channel ownership
  // ------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CH_FREE     = 3'd0,
    CH_IDLE     = 3'd1,
    CH_INIT     = 3'd2,
    CH_RUN      = 3'd3,
    CH_STOPPING = 3'd4,
    CH_OVERRUN  = 3'd5
  } acg_chan_st_e;

  typedef enum logic [1:0] {
    OWN_NONE = 2'd0,
    OWN_HOST = 2'd1,
    OWN_HW   = 2'd2
  } acg_chan_owner_e;

  // Host command (CMD register, lowest set bit)
  typedef enum logic [2:0] {
    CMD_CLAIM   = 3'd0,
    CMD_RELEASE = 3'd1,
    CMD_START   = 3'd2,
    CMD_STOP    = 3'd3,
    CMD_UPDATE  = 3'd4
  } acg_chan_cmd_e;

  // Initialization jobs of acg_chan_init
  typedef enum logic [1:0] {
    INIT_START = 2'd0,  // copy shadow to active, initialize the state flags
    INIT_COPY  = 2'd1,  // copy shadow to active (UPDATE outside RUN)
    INIT_HO    = 2'd2   // template to both banks, state from the handover request
  } acg_init_kind_e;

  // ------------------------------------------------------------------------------------------
  // Configuration bank: 7 beats of 128 bits (lane configuration beats 0 .. 4, loop
  // configuration beats 5 .. 6); beat b is bits [128 b + 127 : 128 b].
  // ------------------------------------------------------------------------------------------
  localparam int unsigned BANK_BEATS = 7;
  localparam int unsigned BANK_W = BANK_BEATS * CTX_BEAT_W;
  localparam int unsigned POS_W = 10;  // bit position inside a bank

  // Bit positions of the fields the unit itself reads (acg_lane_cfg_t, acg_trk_cfg_t).
  localparam int unsigned P_BAND = 0;
  localparam int unsigned P_CODE_SRC = 2;
  localparam int unsigned P_MEM_SLOT = 8;
  localparam int unsigned P_CODE_LEN = 21;
  localparam int unsigned P_EPOCH_CHIPS = 35;
  localparam int unsigned P_EPOCH_SAMPLES = 53;
  localparam int unsigned P_L1_FB = 256;
  localparam int unsigned P_LOOP = 640;  // acg_trk_cfg_t

  // Host field of a shadow register: bank bit position, width, and whether the register holds
  // two 14-bit fields at [13:0] and [29:16] (the LFSR registers).
  typedef struct packed {
    logic             hit;
    logic [POS_W-1:0] pos;
    logic [5:0]       width;
    logic             split;
  } acg_cfg_field_t;

  // off is the byte offset inside the window, 0x040 .. 0x0AC. FINGER f (0x070 + 4 f) is a
  // field only for f < num_fingers; the other finger offsets miss (err = 1, like any offset
  // not listed), in the channel windows and in the templates alike.
  function automatic acg_cfg_field_t cfg_field(logic [7:0] off, int unsigned num_fingers);
    acg_cfg_field_t       f;
    logic           [2:0] finger;
    f      = '{hit: 1'b1, pos: '0, width: 6'd32, split: 1'b0};
    finger = 3'(off[7:2] - 6'h1C);
    case (off)
      8'h40:                      f.width = 6'd21;
      8'h44: begin
        f.pos   = POS_W'(P_CODE_LEN);
        f.width = 6'd14;
      end
      8'h48: begin
        f.pos   = POS_W'(P_EPOCH_CHIPS);
        f.width = 6'd18;
      end
      8'h4C: begin
        f.pos   = POS_W'(P_EPOCH_SAMPLES);
        f.width = 6'd24;
      end
      8'h50, 8'h54, 8'h58, 8'h5C: begin
        f.pos   = POS_W'(P_L1_FB + 28 * int'(off[3:2]));
        f.width = 6'd28;
        f.split = 1'b1;
      end
      8'h60, 8'h64, 8'h68, 8'h6C: f.pos = POS_W'(128 + 32 * int'(off[3:2]));
      8'h70, 8'h74, 8'h78, 8'h7C, 8'h80, 8'h84, 8'h88, 8'h8C: begin
        f.hit   = (32'(finger) < num_fingers);
        f.pos   = POS_W'(384 + 28 * int'(finger));
        f.width = 6'd28;
      end
      // LOOP_CTRL: bits [31:27] are reserved (read 0, writes ignored)
      8'h90: begin
        f.pos   = POS_W'(P_LOOP);
        f.width = 6'd27;
      end
      8'h94, 8'h9C, 8'hA0, 8'hA4, 8'hA8, 8'hAC: begin
        f.pos = POS_W'(P_LOOP + 32 * (int'(off[5:2]) - 4));
      end
      8'h98: begin
        f.pos   = POS_W'(P_LOOP + 64);
        f.width = 6'd24;
      end
      default:                    f.hit = 1'b0;
    endcase
    return f;
  endfunction

  // Register bits to field bits (and back): the LFSR registers carry [13:0] and [29:16].
  function automatic logic [31:0] reg_to_field(logic [31:0] v, logic split);
    return split ? {4'd0, v[29:16], v[13:0]} : v;
  endfunction

  function automatic logic [31:0] field_to_reg(logic [31:0] v, logic split);
    return split ? {2'd0, v[27:14], 2'd0, v[13:0]} : v;
  endfunction

  function automatic logic [31:0] width_mask(logic [5:0] w);
    return (w >= 6'd32) ? 32'hFFFF_FFFF : ((32'd1 << w) - 32'd1);
  endfunction

  // Reset value of a configuration bank (window reset values).
  function automatic logic [BANK_W-1:0] bank_reset();
    logic [BANK_W-1:0] b;
    b                      = '0;
    b[P_CODE_LEN+:14]      = 14'h03FF;
    b[P_EPOCH_CHIPS+:18]   = 18'h003FF;
    b[P_EPOCH_SAMPLES+:24] = 24'h000FFC;
    b[P_LOOP+:32]          = 32'h0000_0070;
    b[P_LOOP+32+:32]       = 32'h4000_0000;
    b[P_LOOP+64+:24]       = 24'h02_A8E5;
    b[P_LOOP+224+:32]      = 32'h4000_0000;
    return b;
  endfunction

  // Configuration check flags of one bank, kept per channel so that START and a commit decide
  // at once: [0] beat 0 fields valid, [1] finger selects valid, [2] OVR_CODE,
  // [3] CODE_STEP_HOST = 0.
  localparam int unsigned CHK_W = 4;

  function automatic logic [CHK_W-1:0] chk_beat0(logic [P_EPOCH_SAMPLES-1:0] b0,
                                                 int unsigned code_chips, int unsigned code_slots,
                                                 int unsigned num_ports);
    logic ok;
    ok = (b0[P_CODE_LEN+:14] >= 14'd32) && (b0[P_EPOCH_CHIPS+:18] >= 18'd32);
    ok &= !(b0[P_CODE_SRC] && (32'(b0[P_CODE_LEN+:14]) > code_chips));
    ok &= !(b0[P_CODE_SRC] && (32'(b0[P_MEM_SLOT+:6]) >= code_slots));
    ok &= (32'(b0[P_BAND+:2]) < num_ports);
    return {3'd0, ok};
  endfunction

  // fsel = LOOP_CTRL [26:18] (FSEL_L, FSEL_E, FSEL_P), ovr_code = LOOP_CTRL [11].
  function automatic logic [CHK_W-1:0] chk_beat5(logic [8:0] fsel, logic ovr_code,
                                                 int unsigned num_fingers);
    logic ok;
    ok = (32'(fsel[2:0]) < num_fingers) && (32'(fsel[5:3]) < num_fingers);
    ok &= (32'(fsel[8:6]) < num_fingers);
    return {1'b0, ovr_code, ok, 1'b0};
  endfunction

  // csh = CODE_STEP_HOST.
  function automatic logic [CHK_W-1:0] chk_beat6(logic [31:0] csh);
    return {(csh == 32'd0), 3'd0};
  endfunction

  function automatic logic chk_ok(logic [CHK_W-1:0] k);
    return k[0] && k[1] && !(k[2] && k[3]);
  endfunction

endpackage
