// acg_pkg: shared definitions of the Acadia-GNSS baseband.
// Function: named widths and encodings, the configuration struct with the two shipped
//   configurations, and the request/response structs that pass between units (including
//   the tracking-path context layouts and messages).
// Latency: none (package).
// Handshakes: each struct family below states its own handshake rule.
// Structs are sized for the largest configuration; a unit uses only the fields and the
// element counts that its configuration enables, and unused upper elements are tied to zero.
package acg_pkg;

  // ------------------------------------------------------------------------------------------
  // Fixed widths
  // ------------------------------------------------------------------------------------------
  localparam int unsigned SMP_PER_WORD = 8;  // samples in one band-buffer word
  localparam int unsigned SMP_CODE_W = 4;  // one component: sign + 3-bit magnitude
  localparam int unsigned SMP_IQ_W = 2 * SMP_CODE_W;
  localparam int unsigned SWORD_W = SMP_PER_WORD * SMP_IQ_W;
  localparam int unsigned TIME_W = 64;  // sample-clock time base
  localparam int unsigned SIDX_W = 48;  // band sample index, wider than any buffer
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_ID_W = 2;
  localparam int unsigned MAX_CHAN = 128;
  localparam int unsigned CHAN_ID_W = 7;
  localparam int unsigned MAX_FINGERS = 8;
  localparam int unsigned MAX_LANES = 2;

  // Register port (inside a clock domain)
  localparam int unsigned REG_ADDR_W = 20;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;

  // AXI4-Lite subordinate and AXI4 write manager
  localparam int unsigned AXIL_ADDR_W = REG_ADDR_W;
  localparam int unsigned AXIL_DATA_W = REG_DATA_W;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned AXI_LEN_W = 8;

  // Results DMA
  localparam int unsigned DMA_RINGS = 4;
  localparam int unsigned DMA_RING_W = 2;
  localparam int unsigned DMA_BEAT_W = AXI_DATA_W;
  localparam int unsigned NUM_IRQ = 4;

  // ------------------------------------------------------------------------------------------
  // Encodings
  // ------------------------------------------------------------------------------------------
  // Sign/magnitude sample code, as on the RF ports and in the band buffers.
  // Level = (sign ? -1 : +1) * (2 * mag + 1): 4-bit codes give +-1 .. +-15.
  // 2-bit samples use sign and mag[2] only (port bits [3:2]); mag[1:0] are zero and the
  // 2-bit level is (sign ? -1 : +1) * (2 * mag[2] + 1), that is +-1 or +-3.
  typedef struct packed {
    logic       sign;
    logic [2:0] mag;
  } acg_smp_code_t;

  typedef struct packed {
    acg_smp_code_t i;
    acg_smp_code_t q;
  } acg_smp_iq_t;

  // AXI responses
  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } acg_axi_resp_e;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Results DMA rings (AXI ID = ring number)
  typedef enum logic [DMA_RING_W-1:0] {
    RING_EPOCH = 2'd0,  // epoch records
    RING_ACQ   = 2'd1,  // acquisition results: peak lists, job status
    RING_MAP   = 2'd2,  // correlation-map dumps
    RING_SNAP  = 2'd3   // snapshots
  } acg_ring_e;

  // Interrupt outputs
  typedef enum logic [1:0] {
    IRQ_JOB_DONE    = 2'd0,
    IRQ_RING_THRESH = 2'd1,
    IRQ_LOCK_CHANGE = 2'd2,
    IRQ_ERROR       = 2'd3
  } acg_irq_e;

  // Interrupt status register bits (IRQ_STATUS). Each source raises a one-cycle event in its
  // own domain; the interrupt controller synchronizes it and sets the sticky bit.
  localparam int unsigned IRQ_SRC_W = 32;
  localparam int unsigned IRQB_JOB_DONE = 0;  // acquisition job finished
  localparam int unsigned IRQB_RING_THRESH = 4;  // 4 bits: ring threshold or coalescing
  localparam int unsigned IRQB_LOCK_CHANGE = 8;  // a channel's lock state changed
  localparam int unsigned IRQB_RING_ERR = 16;  // 4 bits: ring stopped on an AXI error
  localparam int unsigned IRQB_FE_DROP = 20;  // 4 bits: port word dropped (FIFO full)
  localparam int unsigned IRQB_CHAN_OVERRUN = 24;  // a channel fell behind the writer
  localparam int unsigned IRQB_SBUF_OVERRUN = 25;  // a buffer reader read overwritten data
  localparam int unsigned IRQB_REC_DROP = 26;  // a record was dropped at DMA staging
  localparam int unsigned IRQB_JOB_ERR = 27;  // acquisition job error
  localparam int unsigned IRQB_FE_INTF = 28;  // 4 bits: port interference or jamming detected
  localparam logic [IRQ_SRC_W-1:0] IRQ_ERROR_MASK = 32'hFFFF_0000;

  // Register map: top-level address ranges (byte addresses on AXI4-Lite)
  localparam logic [REG_ADDR_W-1:0] RA_BUS_BASE = 20'h0_0000;  // bus domain
  localparam logic [REG_ADDR_W-1:0] RA_SAMPLE_BASE = 20'h1_0000;  // sample domain
  localparam logic [REG_ADDR_W-1:0] RA_CORE_BASE = 20'h2_0000;  // core domain, to 20'hF_FFFF
  localparam int unsigned RA_BUS_SPAN_W = 16;
  localparam int unsigned RA_SAMPLE_SPAN_W = 16;

  // Identification
  localparam logic [31:0] ACG_ID = 32'h4143_4701;  // "ACG" and block revision 1
  localparam logic [31:0] ACG_VERSION = 32'h0001_0000;  // major 1, minor 0

  // ------------------------------------------------------------------------------------------
  // Configuration
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_ports;          // RF ports = band buffers, 1 .. MAX_PORTS
    int unsigned smp_bits;           // input and stored bits per component: 2 or 4
    int unsigned num_chan;           // tracking channels, power of two, up to MAX_CHAN
    int unsigned num_fingers;        // fingers per channel, up to MAX_FINGERS
    int unsigned num_lanes;          // correlator lanes, up to MAX_LANES
    int unsigned lane_smp;           // samples a lane processes per cycle: 4 or 8
    int unsigned sbuf_words;         // words per band buffer, power of two
    int unsigned sbuf_banks;         // single-port banks per band buffer, power of two
    int unsigned fe_taps_per_phase;  // polyphase FIR taps per phase = multipliers per sample
    int unsigned fe_max_decim;       // largest decimation factor of the conditioner
    int unsigned fe_notches;         // cascaded adaptive notch filters per port, 0 .. 4
    int unsigned fe_mon_points;      // spectrum-monitor FFT points per port, power of two
    int unsigned code_slots;         // memory-code RAM slots
    int unsigned code_chips;         // chips per memory-code slot, power of two
    int unsigned acq_sections;       // group-correlator sections
    int unsigned acq_taps;           // taps (code phases) per section
    int unsigned acq_bins;           // Doppler bins of the mixer bank
    int unsigned acq_mem_kib;        // integration memory, KiB
    int unsigned dma_stage_beats;    // per-ring record staging, 128-bit beats
    int unsigned dp_iter;            // datapath form per unit: bit DPI_<unit> set = iterative
  } acg_cfg_t;

  // Datapath forms (bits of acg_cfg_t.dp_iter). A unit whose bit is clear builds its pipelined
  // datapath (one update per few cycles, sized for the main configuration's 128 channels);
  // a set bit builds the iterative form (one multiplier, one adder, one-iteration-a-cycle
  // CORDIC and divider, sequenced per channel), for configurations whose channel count leaves
  // the cycles. Both forms give the same results bit for bit. Each unit checks at elaboration
  // that the iterative form's worst case (every channel of the configuration updating at once)
  // stays within its stated latency bound (DP_ITER_BOUND core cycles).
  localparam int unsigned DPI_TRK = 0;  // tracking-loop engine
  localparam int unsigned DPI_LOCK = 1;  // lock, C/N0 and bit-sync unit
  localparam int unsigned DPI_CHAN = 2;  // channel unit's propagation
  localparam int unsigned DP_UNITS = 3;
  // Epoch close to NCO write-back (requirements' target, architecture's tracking path): the
  // bound every form's worst case must meet, in core cycles.
  localparam int unsigned DP_ITER_BOUND = 1500;

  // Handset dual-band
  localparam acg_cfg_t ACG_CFG_MAIN = '{
      num_ports: 4,
      smp_bits: 4,
      num_chan: 128,
      num_fingers: 8,
      num_lanes: 2,
      lane_smp: 8,
      sbuf_words: 8192,
      sbuf_banks: 4,
      fe_taps_per_phase: 16,
      fe_max_decim: 32,
      fe_notches: 2,
      fe_mon_points: 256,
      code_slots: 64,
      code_chips: 4096,
      acq_sections: 16,
      acq_taps: 128,
      acq_bins: 8,
      acq_mem_kib: 256,
      dma_stage_beats: 64,
      dp_iter: 0
  };

  // Wearable L1
  localparam acg_cfg_t ACG_CFG_SMALL = '{
      num_ports: 1,
      smp_bits: 2,
      num_chan: 8,
      num_fingers: 4,
      num_lanes: 1,
      lane_smp: 4,
      sbuf_words: 2048,
      sbuf_banks: 1,
      fe_taps_per_phase: 8,
      fe_max_decim: 32,
      fe_notches: 1,
      fe_mon_points: 64,
      code_slots: 4,
      code_chips: 4096,
      acq_sections: 2,
      acq_taps: 64,
      acq_bins: 4,
      acq_mem_kib: 8,
      dma_stage_beats: 16,
      dp_iter: 1 << DPI_TRK
  };

  function automatic bit is_pow2(int unsigned v);
    return (v != 0) && ((v & (v - 1)) == 0);
  endfunction

  // Elaboration check used by every module that takes a configuration.
  function automatic bit cfg_ok(acg_cfg_t c);
    bit ok;
    ok = (c.num_ports >= 1) && (c.num_ports <= MAX_PORTS);
    ok &= (c.smp_bits == 2) || (c.smp_bits == 4);
    ok &= is_pow2(c.num_chan) && (c.num_chan <= MAX_CHAN);
    ok &= (c.num_fingers >= 3) && (c.num_fingers <= MAX_FINGERS);
    ok &= (c.num_lanes >= 1) && (c.num_lanes <= MAX_LANES);
    ok &= (c.lane_smp == 4) || (c.lane_smp == 8);
    ok &= is_pow2(c.sbuf_words) && is_pow2(c.sbuf_banks) && (c.sbuf_banks <= c.sbuf_words);
    ok &= (c.fe_taps_per_phase >= 1) && (c.fe_max_decim >= 20);
    ok &= (c.fe_notches <= 4) && is_pow2(c.fe_mon_points);
    ok &= (c.fe_mon_points >= 16) && (c.fe_mon_points <= 1024);
    ok &= (c.code_slots >= 1) && is_pow2(c.code_chips);
    ok &= (c.acq_sections >= 1) && (c.acq_taps >= 1) && (c.acq_bins >= 1);
    ok &= c.dma_stage_beats >= 16;
    ok &= c.dp_iter < (1 << DP_UNITS);
    return ok;
  endfunction

  // Configuration identification register value (read-only, for software).
  function automatic logic [31:0] cfg_id(acg_cfg_t c);
    logic [31:0] id;
    id        = '0;
    id[2:0]   = 3'(c.num_ports);
    id[3]     = (c.smp_bits == 4);
    id[11:4]  = 8'(c.num_chan - 1);
    id[15:12] = 4'(c.num_fingers - 1);
    id[17:16] = 2'(c.num_lanes - 1);
    id[18]    = (c.lane_smp == 8);
    id[23:19] = 5'(c.acq_sections - 1);
    id[27:24] = 4'(c.acq_bins - 1);
    return id;
  endfunction

  // CORDIC arctangent table (acg_cordic_vec, acg_cordic_iter): atan(2^-i) / (2 * pi), a fraction
  // of a full turn, typed in to 17 digits; the cells round it to their phase width.
  localparam int unsigned CORDIC_MAX_ITER = 32;
  localparam real CORDIC_ATAN_TURNS[CORDIC_MAX_ITER] = '{
      1.25000000000000000e-01,  // i = 0
      7.37918088252166315e-02,  // i = 1
      3.89895651886846620e-02,  // i = 2
      1.97917120802827730e-02,  // i = 3
      9.93426215277042057e-03,  // i = 4
      4.97197391179463738e-03,  // i = 5
      2.48659363947520678e-03,  // i = 6
      1.24337269683486972e-03,  // i = 7
      6.21695834357050264e-04,  // i = 8
      3.10849102961685813e-04,  // i = 9
      1.55424699705010194e-04,  // i = 10
      7.77123683805657747e-05,  // i = 11
      3.88561865062917087e-05,  // i = 12
      1.94280935426469977e-05,  // i = 13
      9.71404680751114176e-06,  // i = 14
      4.85702340827902667e-06,  // i = 15
      2.42851170470494510e-06,  // i = 16
      1.21425585242315152e-06,  // i = 17
      6.07127926220410630e-07,  // i = 18
      3.03563963111309687e-07,  // i = 19
      1.51781981555792884e-07,  // i = 20
      7.58909907779137001e-08,  // i = 21
      3.79454953889590073e-08,  // i = 22
      1.89727476944797717e-08,  // i = 23
      9.48637384723992058e-09,  // i = 24
      4.74318692361996442e-09,  // i = 25
      2.37159346180998263e-09,  // i = 26
      1.18579673090499152e-09,  // i = 27
      5.92898365452495760e-10,  // i = 28
      2.96449182726247880e-10,  // i = 29
      1.48224591363123940e-10,  // i = 30
      7.41122956815619700e-11  // i = 31
  };

  // Carrier sine/cosine table (numeric formats chapter, section Lane accumulation), shared by
  // the lane mixer and the acquisition engine: COS[k] = round(127 cos(2 pi (k + 0.5) / 64)),
  // first quadrant typed in from that chapter, the rest by symmetry. SIN[k] is
  // cos_tab64(k + 48) (index mod 64).
  function automatic logic signed [7:0] cos_tab64(logic [5:0] k);
    logic [3:0] j;
    logic [7:0] q;
    logic       neg;
    j = k[3:0];
    if (k[4]) begin
      j = ~k[3:0];  // quadrants 1 and 3 read the quarter table mirrored
    end
    neg = k[5] ^ k[4];  // quadrants 1 and 2 are negative
    unique case (j)
      4'd0:    q = 8'd127;
      4'd1:    q = 8'd126;
      4'd2:    q = 8'd123;
      4'd3:    q = 8'd120;
      4'd4:    q = 8'd115;
      4'd5:    q = 8'd109;
      4'd6:    q = 8'd102;
      4'd7:    q = 8'd94;
      4'd8:    q = 8'd85;
      4'd9:    q = 8'd76;
      4'd10:   q = 8'd65;
      4'd11:   q = 8'd54;
      4'd12:   q = 8'd43;
      4'd13:   q = 8'd31;
      4'd14:   q = 8'd19;
      default: q = 8'd6;
    endcase
    return neg ? -$signed(q) : $signed(q);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register port inside a clock domain (APB-like).
  // The requester raises valid with addr/write/wdata/wstrb and holds them stable until the
  // cycle in which the responder raises ready for one cycle; rdata and err are valid in that
  // cycle. A new request may start in the cycle after ready. addr is the full byte address.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] wstrb;
  } acg_reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic [REG_DATA_W-1:0] rdata;
    logic                  err;
  } acg_reg_rsp_t;

  // ------------------------------------------------------------------------------------------
  // AXI4-Lite subordinate (AMBA AXI4-Lite rules: valid never waits for ready)
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] awaddr;
    logic [2:0]             awprot;
    logic                   awvalid;
    logic [AXIL_DATA_W-1:0] wdata;
    logic [AXIL_STRB_W-1:0] wstrb;
    logic                   wvalid;
    logic                   bready;
    logic [AXIL_ADDR_W-1:0] araddr;
    logic [2:0]             arprot;
    logic                   arvalid;
    logic                   rready;
  } acg_axil_req_t;

  typedef struct packed {
    logic                   awready;
    logic                   wready;
    logic [1:0]             bresp;
    logic                   bvalid;
    logic                   arready;
    logic [AXIL_DATA_W-1:0] rdata;
    logic [1:0]             rresp;
    logic                   rvalid;
  } acg_axil_rsp_t;

  // ------------------------------------------------------------------------------------------
  // AXI4 write manager (AW, W, B only; the block never reads system memory)
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_ID_W-1:0]   awid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [AXI_LEN_W-1:0]  awlen;
    logic [2:0]            awsize;
    logic [1:0]            awburst;
    logic                  awlock;
    logic [3:0]            awcache;
    logic [2:0]            awprot;
    logic [3:0]            awqos;
    logic                  awvalid;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_STRB_W-1:0] wstrb;
    logic                  wlast;
    logic                  wvalid;
    logic                  bready;
  } acg_axi_req_t;

  typedef struct packed {
    logic                awready;
    logic                wready;
    logic [AXI_ID_W-1:0] bid;
    logic [1:0]          bresp;
    logic                bvalid;
  } acg_axi_rsp_t;

  // ------------------------------------------------------------------------------------------
  // Conditioner to sample buffer: one packed word of eight samples, carried through the
  // sample-to-core asynchronous FIFO. The conditioner never waits: a word that finds the FIFO
  // full is dropped and the next word that is written carries disc = 1.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    acg_smp_iq_t [SMP_PER_WORD-1:0] smp;   // smp[0] is the oldest sample
    logic [TIME_W-1:0]              ttag;  // sample-clock time of smp[0] at the port
    logic                           disc;  // one or more words were dropped before this one
  } acg_sword_t;

  // ------------------------------------------------------------------------------------------
  // Sample-buffer read ports (lanes, acquisition reader, snapshot reader), core clock.
  // Command: valid/ready; opens a stream of 'words' aligned words starting at sample index
  // 'start' of band 'band' (any sample offset). Data: valid/ready; word k holds samples
  // start + 8k .. start + 8k + 7, smp[0] first. A word whose samples are not yet written is
  // waited for (data valid stays low). overrun = 1 marks a word whose samples were
  // overwritten before they were read, or that spans a stream discontinuity: its samples are
  // zero and the stream ends with it (last = 1). A new command is accepted once the
  // previous stream has requested all its entries, while its last words are still being
  // delivered: the next stream's words follow the previous stream's last word.
  // cont = 1 marks a continuation: the command goes on with the samples of a read that an
  // earlier command of the same reader ended at 'start'. A segment that starts exactly at
  // 'start' then lies inside the read and ends the stream with an overrun word 0; with
  // cont = 0 a stream that starts at a segment base index is not affected.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned SBUF_LEN_W = 16;  // words per read command

  typedef struct packed {
    logic                  cont;   // continuation of the reader's previous command
    logic [PORT_ID_W-1:0]  band;
    logic [SIDX_W-1:0]     start;
    logic [SBUF_LEN_W-1:0] words;
  } acg_sbuf_cmd_t;

  typedef struct packed {
    acg_smp_iq_t [SMP_PER_WORD-1:0] smp;
    logic                           overrun;
    logic                           last;
  } acg_sbuf_data_t;

  // Writer status of one band, broadcast every core cycle.
  typedef struct packed {
    logic [SIDX_W-1:0] wr_sidx;  // index of the next sample to be written (all below exist)
    logic              active;   // stream running
  } acg_sbuf_wstat_t;

  // ------------------------------------------------------------------------------------------
  // Record producer to DMA staging, core clock, one port per ring. Valid only: staging never
  // back-pressures. A record is 1 .. DMA_REC_MAX_BEATS beats with last on the final one; the
  // staging accepts it whole or drops it whole (and counts the drop).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned DMA_REC_MAX_BEATS = 16;

  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic [DMA_BEAT_W-1:0] data;
  } acg_rec_beat_t;

  // ------------------------------------------------------------------------------------------
  // Tracking path: scheduler, correlator lane, code generator, channel unit, loop engine and
  // lock unit. The widths, encodings and structs below pass between these units; each struct
  // states its own handshake rule. Context layouts are in RAM beat order (beat 0 = bits
  // [127:0]); the reference model and the tests depend on them bit for bit.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned GEN_W = 4;  // channel generation
  localparam int unsigned CODE_IDX_W = 14;  // primary chip index
  localparam int unsigned SEC_IDX_W = 7;  // secondary chip index
  localparam int unsigned EPCHIP_W = 18;  // chips in an epoch
  localparam int unsigned EPSMP_W = 24;  // samples in an epoch (estimate)
  localparam int unsigned NCO_W = 32;  // NCO phase, word and step
  localparam int unsigned ACC_W = 32;  // finger accumulator
  localparam int unsigned CTX_BEAT_W = 128;  // state and configuration RAM beat
  localparam int unsigned STATE_BEATS = 7;  // acg_lane_state_t beats
  localparam int unsigned LANE_CFG_BEATS = 5;  // acg_lane_cfg_t beats
  localparam int unsigned CTX_IDX_W = 4;  // context beat index
  localparam int unsigned WB_IDX_W = 3;  // write-back beat index

  // ------------------------------------------------------------------------------------------
  // Finger function taps
  // ------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FW_ZERO  = 3'b000,  // tap unused
    FW_PLUS1 = 3'b001,
    FW_PLUS2 = 3'b010,
    FW_MIN2  = 3'b110,
    FW_MIN1  = 3'b111
  } acg_fweight_e;

  typedef struct packed {
    logic [2:0] weight;  // 0, +1, +2, -1 (3'b111), -2 (3'b110); others reserved
    logic [3:0] pos;     // delay-line position 0 .. 15
  } acg_ftap_t;

  typedef acg_ftap_t [3:0] acg_finger_t;  // four taps, tap 0 in bits [6:0]

  // ------------------------------------------------------------------------------------------
  // Slot grant, scheduler -> lane (valid/ready, payload stable until accepted).
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SLOT_NORMAL  = 2'd0,  // stream 'words' buffer words from 'start'
    SLOT_OVERRUN = 2'd1   // no stream: close the open epoch as overrun
  } acg_slot_kind_e;

  typedef struct packed {
    logic                  cont;   // the slot continues the channel's previous slot at start
    logic [CHAN_ID_W-1:0]  chan;
    logic [GEN_W-1:0]      gen;
    logic [PORT_ID_W-1:0]  band;
    logic [SIDX_W-1:0]     start;  // first sample of the slot
    logic [SBUF_LEN_W-1:0] words;  // buffer words, >= 1 for SLOT_NORMAL
    acg_slot_kind_e        kind;
  } acg_slot_grant_t;

  // Slot end, lane -> scheduler (valid for one cycle).
  typedef struct packed {
    logic                 valid;
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic [SIDX_W-1:0]    next_sidx;  // first sample not processed
    logic                 closed;     // an epoch closed (next_sidx = its boundary)
    logic                 overrun;    // the channel fell behind and stops
  } acg_slot_done_t;

  // ------------------------------------------------------------------------------------------
  // Dynamic context, state RAM (7 beats; beat 0 = bits [127:0]).
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [MAX_FINGERS-1:0][1:0][ACC_W-1:0] acc;           // [f][0] I, [f][1] Q, beats 3 .. 6
    logic [MAX_FINGERS-1:0]                 acc_sat;       // beat 2 [127:120]
    logic [13:0]                            lfsr2_cnt;     // chips since LFSR 2 restart
    logic [13:0]                            lfsr1_cnt;
    logic [13:0]                            lfsr2;         // LFSR states at the generator head
    logic [13:0]                            lfsr1;
    logic [31:0]                            chip_win;      // W[j] = chip (CP_IDX - 8 + j)
    logic [31:0]                            epoch_cnt;     // beat 2 [31:0]
    logic [24:0]                            rsvd1;         // beat 1 [127:103]
    logic [EPCHIP_W-1:0]                    ep_chip;
    logic [SEC_IDX_W-1:0]                   sec_idx;
    logic [CODE_IDX_W-1:0]                  cp_idx;
    logic [NCO_W-1:0]                       code_step;
    logic [NCO_W-1:0]                       cp_frac;       // beat 1 [31:0]
    logic [6:0]                             rsvd0;         // beat 0 [127:121]
    logic                                   resume;        // first epoch after an idle gap
    logic                                   cfg_err;       // a reserved weight was loaded
    logic                                   first;         // first epoch after a start
    logic                                   init_pending;  // code generator must fast-forward
    logic                                   ep_start;      // next load starts an epoch
    logic [GEN_W-1:0]                       gen;
    logic [NCO_W-1:0]                       car_fw;        // carrier word in use
    logic [NCO_W-1:0]                       car_phase;     // carrier phase at the next sample
    logic [SIDX_W-1:0]                      next_sidx;     // beat 0 [47:0]
  } acg_lane_state_t;  // 896 bits

  // Lane configuration, configuration RAM beats 0 .. 4 of a bank.
  typedef struct packed {
    logic [31:0]                   rsvd2;          // beat 4 [127:96]
    acg_finger_t [MAX_FINGERS-1:0] finger;         // finger f at [384 + 28 f +: 28]
    logic [15:0]                   rsvd1;          // beat 2 [127:112]
    logic [13:0]                   l2_short;
    logic [13:0]                   l2_init;
    logic [13:0]                   l2_out;
    logic [13:0]                   l2_fb;
    logic [13:0]                   l1_short;
    logic [13:0]                   l1_init;
    logic [13:0]                   l1_out;
    logic [13:0]                   l1_fb;          // beat 2 [13:0]
    logic [127:0]                  sec_code;       // chip k at bit k, beat 1
    logic [50:0]                   rsvd0;          // beat 0 [127:77]
    logic [EPSMP_W-1:0]            epoch_samples;  // scheduler estimate
    logic [EPCHIP_W-1:0]           epoch_chips;
    logic [CODE_IDX_W-1:0]         code_len;
    logic [SEC_IDX_W-1:0]          sec_len;        // 0 means 128
    logic [5:0]                    mem_slot;
    logic [2:0]                    spacing;        // Delta = 2^-spacing chip
    logic                          sec_en;
    logic                          boc_en;
    logic                          code_src;       // 0 dual LFSR, 1 memory code
    logic [PORT_ID_W-1:0]          band;           // beat 0 [1:0]
  } acg_lane_cfg_t;  // 640 bits

  // ------------------------------------------------------------------------------------------
  // Epoch close, lane -> loop engine (valid/ready).
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [MAX_FINGERS-1:0][1:0][ACC_W-1:0] acc;            // final finger sums
    logic [MAX_FINGERS-1:0]                 sat;
    logic [SIDX_W-1:0]                      tag_sidx;       // boundary sample index
    logic [NCO_W-1:0]                       tag_cp_frac;    // code phase at the boundary
    logic [CODE_IDX_W-1:0]                  tag_cp_idx;
    logic [SEC_IDX_W-1:0]                   tag_sec_idx;
    logic [NCO_W-1:0]                       tag_car_phase;  // carrier phase at the boundary
    logic [NCO_W-1:0]                       car_fw;         // words used in the epoch
    logic [NCO_W-1:0]                       code_step;
    logic [31:0]                            epoch_cnt;
    logic [CHAN_ID_W-1:0]                   chan;
    logic [GEN_W-1:0]                       gen;
    logic [PORT_ID_W-1:0]                   band;
    logic                                   first;
    logic                                   resume;         // first epoch after an idle gap
    logic                                   overrun;
    logic                                   cfg_err;
  } acg_epoch_close_t;  // 766 bits

  // ------------------------------------------------------------------------------------------
  // Context load and write-back (channel unit), doc/units/chan.rst.
  // ------------------------------------------------------------------------------------------
  // Context load request, lane -> channel unit (valid/ready).
  typedef struct packed {
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
  } acg_ctx_req_t;

  // Context beat, channel unit -> lane or loop engine (valid only).
  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic [CTX_IDX_W-1:0]  idx;    // 0 .. 6 state beats; 8 + b lane configuration beat b
    logic [CTX_BEAT_W-1:0] data;
  } acg_ctx_beat_t;

  // Write-back beat, lane -> channel unit (valid/ready).
  typedef struct packed {
    logic [CHAN_ID_W-1:0]  chan;
    logic [GEN_W-1:0]      gen;
    logic [WB_IDX_W-1:0]   idx;      // state beat 0 .. 6, in order
    logic                  last;
    logic                  closed;   // the slot closed an epoch (boundary capture on idx 0)
    logic                  overrun;  // the channel stopped on an overrun
    logic [CTX_BEAT_W-1:0] data;
  } acg_ctx_wb_t;

  // ------------------------------------------------------------------------------------------
  // Loop engine interfaces: loop configuration, configuration read, NCO write-back, lock unit.
  // ------------------------------------------------------------------------------------------
  // Loop configuration, configuration RAM beats 5 .. 6 of a bank (channel window 0x090 ..).
  typedef struct packed {
    logic [NCO_W-1:0] code_step_host;  // beat 6 [127:96]
    logic [NCO_W-1:0] carr_fw_host;
    logic [NCO_W-1:0] aid_dfw;
    logic [NCO_W-1:0] aid_fw;          // beat 6 [31:0]
    logic [NCO_W-1:0] if_fw;           // beat 5 [127:96]
    logic [7:0]       rsvd1;
    logic [23:0]      car_aid;         // beat 5 [87:64]
    logic [NCO_W-1:0] code_step_nom;   // beat 5 [63:32]
    logic [4:0]       rsvd0;
    logic [2:0]       fsel_l;
    logic [2:0]       fsel_e;
    logic [2:0]       fsel_p;
    logic             sym_en;
    logic             cn0_en;
    logic             fl_en;
    logic             sc_en;
    logic             bs_en;
    logic             aid_en;
    logic             ovr_code;
    logic             ovr_carr;
    logic [1:0]       bank_mode;
    logic             fll_fold;
    logic             dll_en;
    logic             fll_en;
    logic             pll_en;
    logic [3:0]       profile;         // beat 5 [3:0] (LOOP_CTRL = beat 5 [31:0])
  } acg_trk_cfg_t;  // 256 bits

  // Engine configuration read request, loop engine -> channel unit (valid/ready).
  typedef struct packed {logic [CHAN_ID_W-1:0] chan;} acg_cfg_rd_req_t;

  // NCO write-back, loop engine -> channel unit and scheduler (valid only).
  typedef struct packed {
    logic                 valid;
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic [NCO_W-1:0]     car_fw;      // FW_next
    logic [NCO_W-1:0]     code_step;   // CODE_STEP_next
    logic                 phase_flip;  // add a half turn at the epoch start
    logic                 sec_reset;   // SEC_IDX = 0 at the epoch start
    logic                 no_update;   // overrun close: nothing to apply
  } acg_nco_wb_t;

  // Lock, C/N0 and synchronization parameters of a profile.
  typedef struct packed {
    logic [15:0] k1;
    logic [15:0] k2;
    logic [7:0]  lo;
    logic [7:0]  lp;
    logic [4:0]  cn0_m;
    logic [2:0]  cn0_log2k;
    logic [15:0] cn0_ofs;
    logic [4:0]  bs_epochs;
    logic [6:0]  bs_win;
    logic [2:0]  bs_confirm;
    logic [3:0]  bs_max;
    logic [3:0]  sc_err;
    logic [2:0]  sc_confirm;
    logic [4:0]  sym_epochs;
    logic [4:0]  sym_shift;
    logic [3:0]  fl_log2n;
    logic [10:0] fl_ratio;
    logic [30:0] fl_thr;
  } acg_prof_lock_t;  // 154 bits

  // Lock request, loop engine -> lock unit (valid only, at most one per 8 cycles).
  typedef struct packed {
    logic                 valid;
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic                 first;      // first epoch of the generation: reset lock state
    logic                 overrun;    // report only, no update
    logic                 bs_en;
    logic                 sc_en;
    logic                 fl_en;
    logic                 cn0_en;
    logic                 sym_en;
    logic [ACC_W-1:0]     i_p;        // prompt sums
    logic [ACC_W-1:0]     q_p;
    logic [31:0]          code_corr;  // DLL output of this epoch
    logic [SEC_IDX_W-1:0] sec_len;
    logic [127:0]         sec_code;
    logic [SEC_IDX_W-1:0] sec_idx;    // TAG_SEC_IDX of this epoch
    acg_prof_lock_t       prof;
  } acg_lock_req_t;

  // Lock response, lock unit -> loop engine (valid only, a fixed latency after the request:
  // acg_trk_pkg::LOCK_LAT cycles).
  typedef struct packed {
    logic                 valid;
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic                 opt_lock;
    logic                 pess_lock;
    logic                 false_lock;  // detected this epoch; fl_corr applies
    logic [31:0]          fl_corr;
    logic                 bit_sync;
    logic [4:0]           bit_pos;
    logic                 sec_sync;
    logic                 sec_new;     // synchronized this epoch
    logic                 sec_neg;
    logic                 cn0_valid;
    logic [15:0]          cn0;
    logic                 sym_valid;
    logic                 sym_bit;
    logic [15:0]          sym_soft;
  } acg_lock_rsp_t;

  // ------------------------------------------------------------------------------------------
  // Acquisition: job queue -> engine (valid/ready, payload stable until accepted) and engine ->
  // job queue result (valid only). Fields as the descriptor (job queue chapter) and the
  // acquisition result record (formats chapter).
  // ------------------------------------------------------------------------------------------
  localparam int unsigned ACQ_TOP = 8;  // peak list length
  localparam int unsigned ACQ_MAX_GRP = 16;  // code groups (sections), largest configuration
  localparam int unsigned ACQ_PH_W = 16;  // code phase, 1/SPC chip

  // Acquisition result statuses (record beat 0 [27:24])
  typedef enum logic [3:0] {
    ACQ_ST_NONE      = 4'd0,  // no detection
    ACQ_ST_DETECTED  = 4'd1,  // detected, not confirmed
    ACQ_ST_CONFIRMED = 4'd2,  // confirmed
    ACQ_ST_HANDED    = 4'd3,  // confirmed and handed over (job queue)
    ACQ_ST_HO_FAIL   = 4'd4,  // confirmed, handover refused (job queue)
    ACQ_ST_ABORTED   = 4'd5,  // aborted by software
    ACQ_ST_OVERRUN   = 4'd6,  // samples overwritten before use
    ACQ_ST_DESC_ERR  = 4'd7   // descriptor error, nothing read
  } acg_acq_status_e;

  typedef struct packed {
    logic [7:0]            job_id;
    logic [PORT_ID_W-1:0]  band;
    logic [1:0]            log2_spc;     // SPC = 1, 2, 4; 3 reserved
    logic [2:0]            group;        // log2 of sections per code
    logic                  verify_en;
    logic                  map_dump;
    logic                  code_src;     // 0 dual LFSR, 1 memory code
    logic                  boc_en;
    logic [5:0]            mem_slot;
    logic [CODE_IDX_W-1:0] code_len;
    logic [13:0]           l1_fb;
    logic [13:0]           l1_out;
    logic [13:0]           l1_init;
    logic [13:0]           l1_short;
    logic [13:0]           l2_fb;
    logic [13:0]           l2_out;
    logic [13:0]           l2_init;
    logic [13:0]           l2_short;
    logic [ACQ_PH_W-1:0]   phase_start;  // 1/SPC chip
    logic [ACQ_PH_W-1:0]   phase_count;
    logic [NCO_W-1:0]      dop_centre;   // carrier word of the first pass's centre
    logic [NCO_W-1:0]      dop_step;     // carrier word between bins
    logic [7:0]            coh;          // data blocks per coherent interval
    logic [15:0]           noncoh;       // coherent intervals per pass
    logic [7:0]            dop_passes;
    logic                  start_now;    // start at the writer's index (START all ones)
    logic [SIDX_W-1:0]     start_sidx;
    logic [15:0]           det_thr;      // 2^-8
    logic [15:0]           conf_thr;     // 2^-8
    logic [NCO_W-1:0]      code_step;    // chips per input sample, 2^-32
    logic [3:0]            rq_shift;
    logic                  sec_en;       // secondary-code wipe-off of the replica
    logic [6:0]            sec_len;      // secondary code length, 0 means 128
    logic [6:0]            sec_start;    // secondary chip of replica samples 0 .. LC - 1
  } acg_acq_job_t;

  typedef struct packed {
    logic [ACQ_PH_W-1:0] phase;
    logic [7:0]          bin;      // signed bin number
    logic [3:0]          section;  // code group
    logic [7:0]          pass;
    logic [31:0]         mag;
  } acg_acq_peak_t;

  typedef struct packed {
    logic                            valid;
    acg_acq_status_e                 status;       // 0, 1, 2, 5, 6 or 7
    logic                            sat;
    logic                            nc_sat;
    logic [SIDX_W-1:0]               start_sidx;
    logic [31:0]                     noise;
    acg_acq_peak_t                   best;         // confirmed value when status 2
    logic [NCO_W-1:0]                best_fw;
    logic [31:0]                     best_ratio;
    acg_acq_peak_t [ACQ_TOP-1:0]     top;          // distinct peak list L, [0] first in key order
    logic [3:0]                      peaks;        // entries in L (0 .. 8)
    acg_acq_peak_t [ACQ_MAX_GRP-1:0] gbest;        // group bests BEST[g]; 0 for g >= S / G
    logic [31:0]                     srch_stall;   // cycles the search waited (SRCH_STALL)
    // Handover start values and the code of the peak's group
    logic                            ho_valid;
    logic [SIDX_W-1:0]               ho_sidx;
    logic [NCO_W-1:0]                ho_cp_frac;
    logic [NCO_W-1:0]                ho_step;
    logic [NCO_W-1:0]                ho_fw;
    logic [5:0]                      ho_mem_slot;
    logic [13:0]                     ho_l2_init;
    logic [13:0]                     ho_l2_out;
    // Throughput
    logic [31:0]                     cyc_busy;
    logic [31:0]                     cyc_job;
    logic [31:0]                     blocks;
  } acg_acq_res_t;

  // ------------------------------------------------------------------------------------------
  // Channel unit interfaces: channel events and the handover from the job queue.
  // ------------------------------------------------------------------------------------------
  // Channel events, channel unit -> scheduler (valid only).
  typedef enum logic [1:0] {
    CHEV_START = 2'd0,  // channel enters RUN at 'start'
    CHEV_STOP  = 2'd1,  // stop or release accepted: no new slot
    CHEV_EPS   = 2'd2,  // a commit was applied: EPOCH_SAMPLES and BAND of the new epoch
    CHEV_PROP  = 2'd3   // propagated across an idle gap: START = start (power control)
  } acg_chan_ev_e;

  typedef struct packed {
    logic                 valid;
    acg_chan_ev_e         kind;
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic [PORT_ID_W-1:0] band;
    logic [SIDX_W-1:0]    start;
    logic [EPSMP_W-1:0]   epoch_samples;
  } acg_chan_ev_t;

  // Propagate request, power controller -> channel unit (valid/ready): advance the channel's
  // state by 'epochs' epoch periods (power chapter, duty-cycled tracking idle).
  localparam int unsigned PROP_G_W = 16;

  typedef struct packed {
    logic [CHAN_ID_W-1:0] chan;
    logic [PROP_G_W-1:0]  epochs;
  } acg_prop_req_t;

  // Handover request, job queue -> channel unit (valid/ready).
  typedef struct packed {
    logic [7:0]            job_id;
    logic [1:0]            tpl;
    logic [PORT_ID_W-1:0]  band;
    logic [SIDX_W-1:0]     start;      // most recent epoch start of the peak's code
    logic [NCO_W-1:0]      cp_frac;
    logic [NCO_W-1:0]      car_fw;
    logic [NCO_W-1:0]      code_step;
    logic                  code_src;
    logic                  boc_en;
    logic [5:0]            mem_slot;
    logic [CODE_IDX_W-1:0] code_len;
    logic [13:0]           l1_fb;
    logic [13:0]           l1_out;
    logic [13:0]           l1_init;
    logic [13:0]           l1_short;
    logic [13:0]           l2_fb;
    logic [13:0]           l2_out;
    logic [13:0]           l2_init;
    logic [13:0]           l2_short;
  } acg_ho_req_t;

  // Handover result (valid only).
  typedef struct packed {
    logic                 valid;
    logic                 ok;
    logic [CHAN_ID_W-1:0] chan;
    logic [GEN_W-1:0]     gen;
    logic [7:0]           job_id;
  } acg_ho_rsp_t;

endpackage
