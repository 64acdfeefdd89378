Tracking-loop engine
====================

The tracking-loop engine (``rtl/trk``, top module ``acg_trk``) closes every channel's carrier
and code loops in hardware, once per epoch: Costas phase discriminator (atan2 on a pipelined
CORDIC), cross-dot frequency discriminator, normalized early-minus-late envelope DLL, second-
or third-order FLL-assisted carrier loop filter, carrier-aided code loop filter, host aiding
and override. It writes the NCO words back to the channel, hands the prompt to the lock unit,
joins the lock result and assembles the epoch record for the results DMA. In its pipelined
form (the main configuration) it is one fixed-latency pipeline shared by all channels with an
initiation interval of 8 cycles; in its iterative form (the smallest configuration) one
micro-sequence per message runs on shared units, one message every 96 cycles at most
(section *Datapath forms*). The
arithmetic is fixed in the chapter *Numeric formats and record layouts* (sections
*Block normalization* to *NCO write-back rule*, and *Epoch record*).

.. contents::
   :local:

Function
--------

* Accept epoch-close messages from the lanes (one 2-entry FIFO per lane, round robin).
* Fetch the channel's loop configuration (4 beats of the active bank) from the channel unit,
  its loop state from the engine's state RAM and its loop profile.
* Compute E_P, E_F and D; run the carrier and code filters; send CODE_CORR and the prompt to
  the lock unit; join the lock result (false-lock correction, synchronization actions, lock
  flags, C/N0, symbols).
* Write back the NCO words (``acg_nco_wb_t``) to the channel unit and the scheduler; store the
  loop state; emit the epoch record (8 beats) on ring 0.
* Loop profiles: coefficient banks and lock, C/N0, synchronization and false-lock parameters,
  shared by the channels that select them.

Modules
-------

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_trk            top: instances, issue control (one issue per 8 cycles), latency counters
acg_trk_in         close FIFOs, round-robin input arbiter, configuration fetch, state RAM read
acg_trk_slots      per-message slot RAMs and their slot counters (issue to the last slot read)
acg_trk_disc       normalization, cross and dot products, CORDIC (``acg_cordic_vec``) and
                   divider (``acg_div_iter``, three iterative units at the 8-cycle interval)
                   instances, discriminator outputs
acg_trk_filt       carrier filter and code filter (time-shared 16 x 17 multipliers)
acg_trk_out        lock join, FW_next and CODE_STEP_next, write-back, state RAM write, record
acg_trk_prof       loop profiles (staging and active registers, commit)
acg_trk_regs       registers (response stage ``acg_reg_resp``)
================== ==============================================================================

Parameters
----------

``CFG``, ``req_t``, ``rsp_t``, ``BASE_ADDR`` (20'h9_0000), ``LOCK_PRESENT`` and the type
parameters of the other struct ports, each defaulting to its ``acg_pkg`` type: ``close_t``
(``acg_epoch_close_t``), ``cfg_rd_req_t`` (``acg_cfg_rd_req_t``), ``cfg_beat_t``
(``acg_ctx_beat_t``), ``nco_wb_t`` (``acg_nco_wb_t``), ``lock_req_t`` (``acg_lock_req_t``),
``lock_rsp_t`` (``acg_lock_rsp_t``), ``rec_beat_t`` (``acg_rec_beat_t``). The submodules
take the types of their own ports the same way (``acg_trk_in``, ``acg_trk_filt``,
``acg_trk_out``, ``acg_trk_regs``); ``close_t`` must have the size of
``acg_epoch_close_t`` (elaboration check), as the close FIFOs hold that type. ``NPROF = (CFG.num_chan >= 64) ? 8
: 4`` loop profiles. Elaboration check ``acg_pkg::cfg_ok(CFG)``.

Ports
-----

=================== ==== ============================== ==============================================
Port                Dir  Type                           Function
=================== ==== ============================== ==============================================
clk_i, rst_ni       in   1                              core clock (gated by CG_EN.TRK), reset
close_valid_i       in   [NL-1:0]                       epoch-close message from lane l
close_ready_o       out  [NL-1:0]                       FIFO l has room
close_i             in   ``acg_epoch_close_t`` [NL-1:0]
cfg_rd_valid_o      out  1                              configuration read (channel unit)
cfg_rd_ready_i      in   1
cfg_rd_o            out  ``acg_cfg_rd_req_t``
cfg_rd_beat_i       in   ``acg_ctx_beat_t``             4 beats (lane beats 0 and 1, loop beats 0
                                                        and 1 of the active bank)
nco_wb_o            out  ``acg_nco_wb_t``               write-back to the channel unit and the
                                                        scheduler (valid only)
lock_req_o          out  ``acg_lock_req_t``             request to the lock unit (valid only)
lock_rsp_i          in   ``acg_lock_rsp_t``             response, exactly LOCK_LAT cycles later
pess_lock_i         in   [NCH-1:0]                      pessimistic lock of each channel (lock unit)
rec_o               out  ``acg_rec_beat_t``             epoch records to DMA ring 0 (valid only)
busy_o              out  1                              a message in a close FIFO, fetch or flight
                                                        (power control)
reg_req_i           in   req_t                          register port
reg_rsp_o           out  rsp_t
=================== ==== ============================== ==============================================

Pipeline
--------

Fetch (before issue, overlapped with the previous messages): the arbiter takes the head of a
close FIFO, requests the configuration read (answered within 12 cycles while no lane load reads
configuration words; loads go first at the channel unit, 20 cycles measured with loads
interleaved, channel chapter) and reads the loop
state RAM (1 cycle). Issue at cycle I when the fetch is complete and at least 8 cycles have
passed since the previous issue. From issue the pipeline has fixed latency and never stalls:

========= ============================================================================================
Cycle     Work
========= ============================================================================================
I         message, configuration, loop state and profile registered; bank from ``pess_lock_i``
          and BANK_MODE (automatic: bank 0 at FIRST); FIRST: loop state replaced by its start
          values
I+1       magnitudes, Costas fold, ORs of magnitudes, leading-zero counts (``acg_lzc``)
I+2       normalization shifts (norm_24 for Costas and E/L, norm_11 for the FLL)
I+3       CORDIC input 1: Costas (x', y'); FLL products a d, c b, a c, b d (11 x 11)
I+4       CORDIC input 2: early (iE, qE); cross and dot, fold
I+5       CORDIC input 3: late (iL, qL); norm_24 of (dot, cross)
I+6       CORDIC input 4: FLL (dot, cross)
I+20      E_P (CORDIC latency 17); I+21 mE; I+22 mL; I+23 E_F
I+23      divider input (mE - mL, mE + mL)
I+24..29  carrier filter: T(KP1 .. KF2) products and shifts, a_new, v_mid, w, FW_loop
I+42      D (divider latency 19)
I+43..46  code filter: T(KD2, D), T(KD1, D), ci_new, CODE_CORR
I+47      lock request (prompt, CODE_CORR, flags, profile lock fields, secondary code)
I+143     lock response (LOCK_LAT = 96)
I+144     FL_CORR joined: v_new; I+145 FW_next
I+146..49 fd, aid (33 x 24 multiply in two stages), CODE_STEP_next
I+150     NCO write-back; loop state RAM write (a, v, ci, previous prompt, valid)
I+150..57 epoch record beats 0 .. 7
========= ============================================================================================

A RESUME message (first epoch after a duty-cycle idle) runs through the same cycles with no
filter update: a, v and ci are kept, the write-back repeats the epoch's CAR_FW and CODE_STEP,
the previous prompt is stored as invalid, and the lock request has ``overrun`` set (report
only); its record has RESUME and the computed discriminators.

An OVERRUN message runs through the same cycles with no filter update: its write-back has
``no_update`` set, its loop state is not written, its record has the OVERRUN flag, zero
discriminator and filter fields and the epoch's own words as CAR_FW_NEXT and CODE_STEP_NEXT,
and its lock request has ``overrun`` set (the lock unit reports without updating).

Initiation interval: 8 cycles. The CORDIC takes four inputs per channel (cycles I+3 .. I+6
of the channel's 8-cycle frame), the divider one, the lock unit one request, the record port
8 beats: every shared resource is used at most once per frame slot, so issues 8 cycles apart
never collide.

State
-----

============== =============================================== ============ ============ ===============
Array          Contents                                        main         smallest     cell
============== =============================================== ============ ============ ===============
loop state     per channel: a (64), v (64), ci (64), previous  128 x 257    8 x 257      ``acg_ram_1r1w``
               prompt I, Q (2 x 32), previous valid (1)        (32,896)     (2,056)      (smallest:
                                                                                         32 words,
                                                                                         8 used)
profiles       NPROF x (2 banks x 7 x 21 bits + ORDER3 +       8 x 445 x 2  4 x 445 x 2  staging: flops;
               lock fields 150 bits), staging and active                                 active:
                                                                                         ``acg_ram_1r1w``
close FIFOs    2 entries x ``acg_epoch_close_t`` per lane      2 x 2 x 766  1 x 2 x 766  flops
               (fingers at and above ``num_fingers`` unread)
fetch buffers  4 x (message: 798 main, 538 smallest; state     4 x 1,439    4 x 1,179    ``acg_ram_1r1w``
               word: 257; beats 9, 13, 14: 384); channel and                             (5 RAMs)
               secondary code length in flops
============== =============================================== ============ ============ ===============

A channel's loop state is read at its fetch and written at I+150. The same channel cannot be
fetched again before that write: it is not scheduled again until its write-back (I+150),
then needs a context load and at least one word before it can close another epoch.

Registers
---------

Range 0x90000 .. 0x97FFF (the lock unit has 0x98000 .. 0x9FFFF). Offsets not listed answer
err = 1.

Profile p (p < NPROF) at 0x90000 + 0x100 p. Writes go to the profile's staging registers
and reads return them; COMMIT copies the whole staging set into the active set in one cycle,
so the engine, which reads a profile at issue, sees either all old or all new values. A
change thus takes effect at each channel's next processed epoch boundary.

====== ============ ==== =========== =============================================================
Offset Name         Type Reset       Fields
====== ============ ==== =========== =============================================================
0x000  COEF b j     RW   0           at 0x40 b + 4 j, bank b = 0, 1, j = 0 .. 6 (KP1, KP2, KP3,
                                     KF1, KF2, KD1, KD2): [15:0] M (signed), [20:16] S
0x080  PCTRL        RW   0x0000_0001 [0] ORDER3
0x084  LOCK_K       RW   0xAA7F_0653 [15:0] K1 (1619), [31:16] K2 (43647)
0x088  LOCK_L       RW   0x0000_F032 [7:0] LO (50), [15:8] LP (240)
0x08C  CN0_CFG      RW   0x1E00_00B4 [4:0] M (20), [7:5] LOG2K (5), [31:16] CN0_OFS (7680)
0x090  BS_CFG       RW   0x0004_2654 [4:0] BS_EPOCHS (20), [11:5] BS_WIN (50), [14:12]
                                     BS_CONFIRM (2), [18:15] BS_MAX (8)
0x094  SC_CFG       RW   0x0000_0020 [3:0] SC_ERR (0), [6:4] SC_CONFIRM (2)
0x098  SYM_CFG      RW   0x0000_0101 [4:0] SYM_EPOCHS (1), [9:5] SYM_SHIFT (8)
0x09C  FL_CFG       RW   0x0000_604A [3:0] FL_LOG2N (10), [14:4] FL_RATIO (1540)
0x0A0  FL_THR       RW   0x0000_6680 [30:0] FL_THR (26240)
0x0FC  COMMIT       WO   -           [0] copy staging to active
====== ============ ==== =========== =============================================================

Global registers at 0x91000:

====== ============== ==== =========== ==========================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== ==========================================================
0x000  TRK_INFO       RO   see fields  [3:0] NPROF, [11:4] initiation interval (8; 96 in the
                                       iterative form), [23:12] issue-to-write-back latency (150;
                                       187 iterative), [31:24] LOCK_LAT (96)
0x004  TRK_STATUS     RO   0           [0] a message in the pipeline, [2:1] close FIFOs not empty
0x008  CLOSE_CNT      RO   0           epoch-close messages accepted (wraps)
0x00C  REC_CNT        RO   0           records emitted (wraps)
0x010  LAT_LAST       RO   0           cycles from the last message's acceptance to its write-back
0x014  LAT_MAX        RO   0           largest LAT since the last clear
0x018  GAP_MIN        RO   0xFFFF_FFFF smallest cycles between two issues since the last clear
0x01C  STALL_CNT      RO   0           cycles in which a lane offered a close and its FIFO was full
0x020  CNT_CLR        WO   -           [0] clears LAT_MAX, GAP_MIN, STALL_CNT
====== ============== ==== =========== ==========================================================

Per-channel loop state readback at 0x92000 + 0x20 c (RO, read through the state RAM's read
port between fetches): A_LO, A_HI, V_LO, V_HI, CI_LO, CI_HI, PREV_I, PREV_Q.

Check of the profile reset values: LOCK_K = (43647 << 16) | 1619 = 0xAA7F_0653; LOCK_L =
(240 << 8) | 50 = 0xF032; CN0_CFG = (7680 << 16) | (5 << 5) | 20 = 0x1E00_00B4; BS_CFG =
(8 << 15) | (2 << 12) | (50 << 5) | 20 = 0x0004_2654; SYM_CFG = (8 << 5) | 1 = 0x101;
FL_CFG = (1540 << 4) | 10 = 0x604A.

Proposed shared types
---------------------

.. code-block:: systemverilog

   // Loop configuration, configuration RAM beats 5 .. 6 of a bank (channel window 0x090 ..).
   typedef struct packed {
     logic [NCO_W-1:0] code_step_host;       // beat 6 [127:96]
     logic [NCO_W-1:0] carr_fw_host;
     logic [NCO_W-1:0] aid_dfw;
     logic [NCO_W-1:0] aid_fw;               // beat 6 [31:0]
     logic [NCO_W-1:0] if_fw;                // beat 5 [127:96]
     logic [7:0]       rsvd1;
     logic [23:0]      car_aid;              // beat 5 [87:64]
     logic [NCO_W-1:0] code_step_nom;        // beat 5 [63:32]
     logic [4:0]       rsvd0;
     logic [2:0]       fsel_l, fsel_e, fsel_p;
     logic             sym_en, cn0_en, fl_en, sc_en, bs_en, aid_en, ovr_code, ovr_carr;
     logic [1:0]       bank_mode;
     logic             fll_fold, dll_en, fll_en, pll_en;
     logic [3:0]       profile;              // beat 5 [3:0] (LOOP_CTRL = beat 5 [31:0])
   } acg_trk_cfg_t;                          // 256 bits

   // NCO write-back, loop engine -> channel unit and scheduler (valid only).
   typedef struct packed {
     logic                 valid;
     logic [CHAN_ID_W-1:0] chan;
     logic [GEN_W-1:0]     gen;
     logic [NCO_W-1:0]     car_fw;           // FW_next
     logic [NCO_W-1:0]     code_step;        // CODE_STEP_next
     logic                 phase_flip;       // add a half turn at the epoch start
     logic                 sec_reset;        // SEC_IDX = 0 at the epoch start
     logic                 no_update;        // overrun close: nothing to apply
   } acg_nco_wb_t;

   // Lock, C/N0 and synchronization parameters of a profile.
   typedef struct packed {
     logic [15:0] k1, k2;
     logic [7:0]  lo, lp;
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
   } acg_prof_lock_t;                        // 150 bits

   // Lock request, loop engine -> lock unit (valid only, at most one per 8 cycles).
   typedef struct packed {
     logic                 valid;
     logic [CHAN_ID_W-1:0] chan;
     logic [GEN_W-1:0]     gen;
     logic                 first;            // first epoch of the generation: reset lock state
     logic                 overrun;          // report only, no update
     logic                 bs_en, sc_en, fl_en, cn0_en, sym_en;
     logic [ACC_W-1:0]     i_p, q_p;         // prompt sums
     logic [31:0]          code_corr;        // DLL output of this epoch
     logic [SEC_IDX_W-1:0] sec_len;
     logic [127:0]         sec_code;
     logic [SEC_IDX_W-1:0] sec_idx;          // TAG_SEC_IDX of this epoch
     acg_prof_lock_t       prof;
   } acg_lock_req_t;

   // Lock response, lock unit -> loop engine (valid only, LOCK_LAT cycles after the request).
   typedef struct packed {
     logic                 valid;
     logic [CHAN_ID_W-1:0] chan;
     logic [GEN_W-1:0]     gen;
     logic                 opt_lock, pess_lock;
     logic                 false_lock;       // detected this epoch; fl_corr applies
     logic [31:0]          fl_corr;
     logic                 bit_sync;
     logic [4:0]           bit_pos;
     logic                 sec_sync, sec_new, sec_neg;  // sec_new: synchronized this epoch
     logic                 cn0_valid;
     logic [15:0]          cn0;
     logic                 sym_valid, sym_bit;
     logic [15:0]          sym_soft;
   } acg_lock_rsp_t;

The write-back's ``sec_reset`` and ``phase_flip`` come from ``sec_new`` and ``sec_neg`` of
the joined lock response.

Error behaviour
---------------

* Divide by zero (E + L = 0) and the (0, 0) CORDIC inputs give 0 by definition (formats).
* Saturations are those of the formats chapter; none wraps.
* A lock response whose channel and generation do not match the message at the join is a
  design error (asserted); the pipeline is in order, so this cannot happen in a correct
  design.
* A record offered while the DMA staging is full is dropped whole by the DMA and counted
  there (DMA chapter); the engine never waits.

Throughput and latency budget
-----------------------------

========================================================= ===========================================
Quantity                                                  Value
========================================================= ===========================================
initiation interval                                       8 cycles (target at most 8)
issue to NCO write-back                                   150 cycles
message acceptance to issue, idle engine                  at most 13 (configuration fetch)
epoch close to write-back, idle engine                    9 (lane) + 13 + 150 = 172 (target latency
                                                          under 300)
all 128 channels close together                           the k-th message issues at most 8 k + 13
                                                          cycles after the first acceptance; the last
                                                          write-back 8 x 127 + 13 + 150 = 1,179
                                                          cycles after the first close, plus 9 in
                                                          the lane: 1,188 (target at most 1,500)
record port                                               8 beats per issue: at most one beat a cycle
epoch rate capacity                                       409.2 M / 8 = 51.15 M epochs/s (target load:
                                                          128 k epochs/s)
========================================================= ===========================================

These are design figures; LAT_MAX and GAP_MIN are the registers through which the tests
measure them.

Datapath forms
--------------

The configuration selects the engine's datapath at elaboration: bit ``DPI_TRK`` of
``CFG.dp_iter`` (``acg_pkg``) clear builds the pipelined form described above (one issue per
8 cycles, sized for 128 channels); set, it builds the iterative form (generate blocks in
``acg_trk``). The main configuration is pipelined; the smallest configuration (8 channels)
is iterative. Both forms have the same ports, messages, registers, record contents and
timing contract toward the other units (configuration read, lock request and response
exactly LOCK_LAT = 96 cycles apart, NCO write-back, 8-beat records, ``busy_o``); only the
issue interval and the latency inside the bound below differ. The reference model is the
same for both: the iterative form computes every value with the same arithmetic, widths,
rounding and iteration counts as the pipelined form (section *Bit-exactness* below).

Structure of the iterative form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Shared with the pipelined form (unchanged): close FIFOs and fetch (``acg_trk_in``), loop
state RAM, profiles and registers (``acg_trk_regs``, ``acg_trk_prof``), the issue-stage
selection of the message fields (finger selects, bank, FIRST start values) and the slot RAMs
(``acg_trk_slots``, the same six words, written and read once per message in issue order).
Replacing ``acg_trk_disc``, ``acg_trk_filt`` and ``acg_trk_out``:

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_trk_iter       issue rule, frame counter and step decode (the per-message micro-sequence
                   ``acg_trk_pkg::iter_step``, one step a cycle, decoded one cycle ahead into a
                   step register), discriminator word register, filter and write-back result
                   registers, lock request, join, write-back, loop state write, record beats
acg_trk_iter_disc  normalization (one 33-bit negation unit, two OR registers, one leading-zero
                   count, two right shifters), CORDIC inputs, ``acg_cordic_iter`` (one
                   iteration a cycle) and ``acg_div_iter`` (one unit), discriminator outputs
acg_trk_iter_alu   the shared arithmetic: one 17 x 17 signed multiplier (output registered),
                   one left shifter for T(K, e), one adder of two halves (36-bit upper, 32-bit
                   lower with the carry deferred one step, as the pipelined filters' split
                   accumulators) with its accumulator, and the clamps (sat_64, sat_32)
================== ==============================================================================

Per message the engine runs one fixed micro-sequence of 195 steps (k = 0 .. 194 cycles after
the issue), with no stall. The micro-sequence is a constant function of k
(``acg_trk_pkg::iter_step``: the operation of each unit in step k); the step register holds,
for the next cycle, the union of the steps of the messages in flight. A new message may
issue every P = 96 cycles (the frame): the schedule is a modulo schedule in which the steps
of one message at k, k + 96 and k + 192 never use the same unit or write the same register,
so up to three messages overlap (the discriminators and filters of message n, the join and
write-back of message n - 1 in the same frame, the last record beats of message n - 2).
``acg_trk_pkg::iter_sched_ok`` checks this at elaboration over every pair of steps a
multiple of 96 apart. Values that live longer than one frame (filter results until the
write-back, the message's output fields, the finger sums of the record) are in the slot
RAMs, one word per message; every result register is read within 96 cycles of its write.
Issue rule: a complete fetch and a free slot, and either the frame counter at 0 (96 or 192
cycles after the previous issue) or at least K_DONE = 195 cycles since the previous issue
(all earlier messages finished). An engine that has been idle for 195 cycles therefore
issues at once, as the pipelined form does.

Schedule (k = cycles after the issue; each unit is used at most once per step):

========== ==========================================================================================
k          Step
========== ==========================================================================================
0          issue: slot words written; discriminator word registered (prompt, early and late sums,
           the previous prompt or 0, FLL valid, FLL_FOLD, DLL_EN; held to k = 96, used to k = 75)
2 .. 5     magnitudes of I_E, Q_E, I_L, Q_L ORed (norm_24 group of early and late)
6          early/late shift; magnitude of I_P (Costas x), ORed into the Costas and FLL groups
7          CORDIC start: early (I_E, Q_E) >>> s_EL; Costas y = sign(I_P) Q_P
8 .. 10    magnitudes of Q_P, I_P[n-1], Q_P[n-1] ORed; Costas shift at 9, FLL shift (norm_11) at 11
12, 13     a, b, c, d = norm_11 values (right shifts)
24         CORDIC: mE; start late (I_L, Q_L) >>> s_EL
41         CORDIC: mL; start Costas (x, y) >>> s_C; adder: mE + mL (den, k = 41, 42), mE - mL
           (num, k = 43, 44)
45         divider start (num, den)
46 .. 49   multiplier: a c, b d, a d, c b; adder: dot (47, 48), cross (49, 50); fold negation
           of dot (49) and cross (51) when FLL_FOLD and dot < 0
58         CORDIC: E_P (0 for a (0, 0) input); start FLL (dot, cross)
62         code slot word read
64         divider: D; multiplier T(KD2, dd) and (65) T(KD1, dd); adder: ci (64), + T(KD2) (66, not
           under OVR_CODE, RESUME, OVERRUN), carry (67), ci_new = sat_64 and + T(KD1) (68), carry
           (69)
70         CODE_CORR (0 for RESUME and OVERRUN)
71         lock request; code result slot word written
75         CORDIC: E_F (0 without FLL valid or for a (0, 0) input)
88         carrier slot word read
89 .. 105  carrier filter: a_new (adder 90 .. 93, sat_64 at 94), v_mid (94 .. 100, sat_64 at
           101), w and FW_loop (101 .. 104, at 105); multiplier T(KP3, ep) 89, T(KF2, ef) 90,
           T(KP2, ep) 95, T(KF1, ef) 96, T(KP1, ep) 100
106        carrier result slot word written
166        output, carrier result and code result slot words read
167        lock response joined (k = 71 + LOCK_LAT); FL_CORR taken
168 .. 171 FW_next = sat_32(FW_loop + aid + FL_CORR) (or the RESUME, OVERRUN, override word)
172 .. 174 fd = FW_next - IF_FW
174 .. 176 v_new = sat_64(v_mid + (FL_CORR << 32))
175 .. 182 (fd x CAR_AID) >>> 28 from four 17 x 17 partial products (multiplier 175 .. 178,
           adder 177 .. 181)
183 .. 186 CODE_STEP_next = clamp(CODE_STEP_NOM + caid + CODE_CORR) (or the RESUME, OVERRUN,
           override word); latency registered
186        finger-sum slot word read
187        NCO write-back; loop state write (a, v, ci, previous prompt, valid); record beat 0
187 .. 194 record beats 0 .. 7
========== ==========================================================================================

Cycles per update and the bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================================================== ==========================================
Quantity                                                 Iterative form (pipelined form)
======================================================== ==========================================
cycles per update (issue interval, GAP_MIN in a burst)   P = 96 (8)
issue to lock request                                    71 (47)
issue to NCO write-back                                  K_WB = 187 (150)
issue to the last record beat                            194 (157)
message acceptance to issue, idle engine                 at most 13, as the pipelined form
epoch close to write-back, idle engine                   9 (lane) + 13 + 187 = 209 (172)
all NCH channels close together                          9 + 13 + (NCH - 1) x 96 + 187; 881 for the
                                                         8 channels of the smallest configuration
cycles the configuration allows                          DP_ITER_BOUND = 1,500 (epoch close to NCO
                                                         write-back, requirements' target); at
                                                         1 ms epochs 409,200 cycles per epoch for
                                                         NCH updates
======================================================== ==========================================

Elaboration check (``acg_trk``, iterative form): ``NCH x P + FIX <= DP_ITER_BOUND``, with
FIX = 64 + K_WB - P = 155, where 64 cycles are allowed from the lane's epoch boundary word to
the first issue (the lane's 9 cycles to the close message, the fetch's allocation and issue
cycles and the configuration read, answered within 12 cycles without lane loads and measured
at 20 with them, channel chapter). Smallest configuration: 8 x 96 + 155 = 923 <= 1,500. The
check fails (``$error``) for 16 channels or more (1,691), so a configuration with more
channels must use the pipelined form. The latency is also checked while the engine runs:
a concurrent assertion in ``acg_trk_iter`` requires every message's acceptance-to-write-back
time (the value LAT_LAST reports) to be at most DP_ITER_BOUND.

Registers in the iterative form: TRK_INFO reports the form's figures, initiation interval
96 and issue-to-write-back latency 187 ([11:4] = 0x60, [23:12] = 187); every other register
and every record field is as in the pipelined form. GAP_MIN is 96 after a burst, and LAT_MAX
of the all-channels burst of the smallest configuration is 13 + 7 x 96 + 187 = 872 at most
(acceptance to write-back). The figures of this section are design figures computed from
the schedule; what was run on the RTL is listed under *Clarifications*.

A record is counted (REC_CNT) at its last beat, k = 194: after an epoch close the channel's
EPOCH_CNT is ahead of REC_CNT for up to 13 + 194 = 207 cycles with an idle engine (13 + 157
= 170 in the pipelined form), and for longer while other messages are ahead in a burst.

For tests: the iterative form elaborates for any finger count and lane count of
``acg_cfg_t`` and for up to 8 channels (NCH x 96 + 155 <= 1,500); a configuration of 16 or
more channels with ``DPI_TRK`` set stops at elaboration by design. In a burst the write-backs
and lock requests are 96 cycles apart; an isolated message has acceptance-to-write-back 13 +
187 = 200 cycles at most once the engine has been idle for 195 cycles.

Bit-exactness
~~~~~~~~~~~~~

The iterative form evaluates each quantity of the formats chapter with the same integer
arithmetic as the pipelined form, so both give the same value for every input:

* Normalization: the same OR of the magnitudes (exact 33-bit magnitudes), the same
  leading-zero rule ``s = max(0, bitlen - (N - 1))`` and arithmetic right shifts (floor),
  applied to the same groups (Costas after the fold; early and late together; the FLL's four
  values).
* CORDIC: ``acg_cordic_iter`` runs the algorithm of ``acg_cordic_vec`` one stage a cycle with
  the same parameters (IN_W 24, ITER 16, PH_W 16, GUARD 2): the same pre-rotation, the same
  arithmetic shifts of the same widths, the same arctangent table rounded at elaboration, 17
  cycles from input to result. The (0, 0) rule and the order of the four inputs per message
  do not change the results (each input is independent).
* Divider: ``acg_div_iter`` with the parameters of the pipelined form (NUM_W 27, DEN_W 27,
  Q_W 17, FRAC 15), one unit (interval 96), the same quotient and zero-denominator rule.
* Filters and write-back: every product is the exact 17 x 17 signed product of the same
  operands (e 17-bit, M 16-bit signed), shifted by S into 64 bits; every sum of 64-bit terms
  is accumulated exactly (68 bits in the two halves with the deferred carry, at most eight
  terms) and clamped once with sat_64, so the order of the terms does not matter; the
  averaged terms use ``(x >>> 1) + (y >>> 1) + (x[0] & y[0])`` as the pipelined filters do;
  32-bit sums are clamped with sat_32 on the same 34-bit values. The carrier aiding product
  ``fd x CAR_AID`` (33 x 24 bits) is summed exactly from four partial products (fd split
  16 / 17 bits, CAR_AID 12 / 12 bits) before the shift by 28, which equals the pipelined
  form's two 33 x 12 products. Holds and overrides act by forcing the added terms to 0 (the
  kept state then passes sat_64 unchanged) or by the same selections as the pipelined form.

Assertions
----------

Close FIFOs never written full (the lanes' credits guarantee it) and never read empty; issues
at least 8 cycles apart; lock response valid exactly LOCK_LAT cycles after each request with
the same channel and generation; one record of 8 beats per issue with ``last`` on beat 7;
configuration beats only for a pending fetch, four per fetch; no loop state write for an
OVERRUN message; the time tags of a channel never decrease within a generation
(``a_tag_monotonic``: a message's TAG_SIDX is above the previous message's of the channel, or
equal to it in an OVERRUN message, the close of an epoch that took no sample; a FIRST message
starts anew).

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_all_channels_close_together      128 (8 in the smallest configuration) messages within
                                    one write-back latency; LAT_MAX checked
cp_close_fifo_full                  a lane's close FIFO full
cp_first_epoch                      FIRST message (loop state start values)
cp_fll_prev_invalid                 E_F skipped for want of a previous prompt
cp_fll_fold                         fold applied (dot < 0) with FLL_FOLD
cp_costas_q_axis                    I_P = 0 with Q_P != 0
cp_cordic_zero                      a (0, 0) CORDIC input pair
cp_dll_den_zero                     E + L = 0
cp_bank_switch                      bank changes with the pessimistic lock
cp_first_pess_lock                  FIRST message under automatic selection with
                                    ``pess_lock_i`` set (bank 0)
cp_order2, cp_order3                each filter order
cp_override_carr, cp_override_code  override active
cp_aid_fw, cp_aid_dfw               each aiding input non-zero
cp_false_lock_applied               FL_CORR applied
cp_sec_phase_flip                   half-turn write-back
cp_code_step_clamp                  CODE_STEP_next clamped to 1 or 2^32 - 1
cp_filter_saturation                a 64-bit state saturates
cp_profile_commit_midrun            profile COMMIT while channels run
cp_overrun_record                   OVERRUN message processed
cp_overrun_tag_repeated             OVERRUN message with the previous message's TAG_SIDX
=================================== =========================================================

Status
------

Built (``rtl/trk``), wired into ``acg_top`` (ring 0 of the DMA) and tested by ``test_trk``
against the reference model. At the top level the engine runs with the lock unit
(``LOCK_PRESENT = 1``), which fills the lock-derived record fields (lock chapter). Both
datapath forms are built; the main configuration uses the pipelined form, the smallest the
iterative form (section *Datapath forms*).

Clarifications
--------------

Readings chosen where this chapter or the formats chapter leaves a choice; the RTL
(``rtl/trk``) implements them.

* Discriminator reporting. E_P is computed and reported whatever PLL_EN (only the filter
  input ``ep`` is gated). E_F is 0 unless FLL_EN is set and the previous prompt is valid;
  FLL_VALID = FLL_EN and a valid previous prompt. The previous prompt is not valid at FIRST,
  for a RESUME message (first epoch after an idle) and after a RESUME (stored invalid).
  D is reported in the record (D_DLL) whatever DLL_EN, as the formats chapter states; only
  the code filter takes 0 instead of D when DLL_EN = 0.
* BANK_MODE = 1 acts as BANK_MODE = 0 (automatic selection from ``pess_lock_i``).
* Automatic selection at FIRST gives bank 0 (formats chapter) whatever ``pess_lock_i`` shows:
  the lock unit's flag may still hold the previous generation's lock, which only the FIRST
  message's lock request, after the issue, resets.
* PROFILE selects profile ``PROFILE mod NPROF`` (its low log2(NPROF) bits).
* Finger selects: FSEL_P, FSEL_E and FSEL_L select among the configuration's
  ``num_fingers`` fingers; a select at or above ``num_fingers`` (which the channel unit's
  configuration check refuses, channel chapter) reads zero sums. The engine therefore keeps
  only the first ``num_fingers`` fingers' sums and saturation flags of an epoch-close
  message (the record carries only those, formats chapter).
* FIRST start value: ``v = sat_32(CAR_FW - aid) << 32``, clamped like the override value.
* FL_CORR is applied only in an epoch whose lock response has ``false_lock = 1``, and not
  under OVR_CARR, RESUME or OVERRUN.
* RESUME: a, v and ci are kept (RESUME takes precedence over an override), the previous prompt
  is stored (this epoch's prompt) with valid = 0, the write-back carries the epoch's CAR_FW and
  CODE_STEP (override or not) with ``phase_flip = sec_reset = 0``; the record has CAR_LOOP =
  0 and CODE_CORR = 0 and the computed E_P, E_F and D; the lock request has ``overrun = 1``
  and ``code_corr = 0``.
* OVERRUN: the write-back has ``no_update = 1`` with ``car_fw = code_step = 0`` and no
  synchronization action; the record's E_P, E_F, D_DLL, CODE_CORR, CAR_LOOP and FLL_VALID are
  0 and CAR_FW_NEXT and CODE_STEP_NEXT repeat the epoch's words (formats chapter); the lock
  request has ``overrun = 1`` and ``code_corr = 0``.
* Lock-derived record fields (BIT_POS, SYM_SOFT, CN0 and the lock, synchronization and symbol
  flags) are copied from the lock response unchanged, whatever their valid flags.
* Active profiles: the active set is a RAM (``acg_ram_1r1w``, one ``acg_trk_prof_t`` word of
  449 bits per profile, 16 words, NPROF used); COMMIT writes the profile's staging word. The engine reads
  the active profile of the head buffer's PROFILE field every cycle, and the issue uses the
  word read in the cycle before: a COMMIT of that profile in that cycle is forwarded, so the
  issue sees the active set as it stands at the issue cycle, as a combinational read would.
  A profile never committed reads its reset values (a flag per profile; the RAM has no
  reset). The PROFILE field of the head is known one cycle before its issue: from loop beat
  0, taken from the beat itself when it arrives in that cycle.
* ``acg_prof_lock_t`` has 154 bits (the field widths listed add up to 154).
* Schedule built (k = cycles after issue): CORDIC inputs early, late, Costas, FLL at
  k = 3 .. 6; divider input at k = 22, D at k = 41; carrier filter k = 24 .. 34; lock request
  at k = 47, response at k = 143; write-back and loop state write at k = 150; record beats at
  k = 150 .. 157. Sums of 64-bit terms are evaluated exactly in split accumulators (no add
  wider than 36 bits per cycle).
* Fetch: four fetch buffers; up to four configuration reads may be outstanding and the channel
  unit answers them in request order (the beats carry no channel number); beats are taken by
  index 8, 9, 13, 14. The loop state word is read in the cycle the message leaves its close
  FIFO.
* Fetch buffer storage: a buffer's message (acceptance time, the first ``num_fingers``
  fingers, the other fields), its loop state word and its configuration beats 9, 13 and 14
  are held in five RAMs (``acg_ram_1r1w``, one per write event: allocation, state capture,
  one per beat index), four words each; the channel number and the secondary code length
  (beat 8) stay in flops. The buffer next to issue (the head) is read every cycle in which it
  is in use, except a RAM written at the head's address in that cycle; a beat written to
  the head is forwarded from a 128-bit register in the next cycle. A message or state write
  to the head is never its last write (the configuration beats come after both), so the
  fields are ready in the cycle after the last beat, as with flops: the acceptance-to-issue
  time is unchanged. After an issue the next buffer is read in the next cycle, well within
  the 8-cycle initiation interval.
* In-flight storage: besides the arrays listed under *State*, each in-flight message keeps its
  fields in six slot RAMs (``acg_ram_1r1w``; written at issue or when a filter result is
  ready, each read once at a fixed cycle). SLOTS = min(NCH, 20) slots, as a channel is in
  flight at most once and 20 x 8 cycles cover the slot lifetime (issue to k = 152); the issue
  also waits for a free slot, which issues 8 cycles apart never need. Main: 20 x 2,167 =
  43,340 bits; smallest (4 fingers): 8 x 1,911 = 15,288 bits.
* RAM depth: the RAM wrapper keeps an array of at most 4,096 bits in flops, so an array
  smaller than that (every slot RAM and the state RAM of the smallest configuration, the
  carrier and code result slot RAMs of the main configuration, the five fetch buffer RAMs)
  is given the smallest
  power-of-two multiple of its depth above that size (``acg_trk_pkg::ram_words``: 32 words
  smallest, 40 for the two result slot RAMs main; fetch buffer RAMs: 8 words for the
  message, 16 for the state word, 64 for each beat) and maps onto a RAM macro; the words past
  SLOTS (or NCH, or the four buffers) are never addressed. This trades macro area for flops and read
  multiplexers.
* RESUME input: the ``resume`` field of the lane's ``acg_epoch_close_t``.
* ``busy_o`` (power control): TRK_STATUS[0], high while a fetch buffer is in use or a message
  is between issue and its last record beat (its lock request and response included), so the
  loop engine and the lock unit are drained when it is low and no close FIFO holds a message;
  ``busy_o`` is also high while a close FIFO is not empty.
* ``LOCK_PRESENT`` (parameter, default 1): with 0 the lock response is read as all zero and
  the join check is off, for integration before the lock unit exists.
* Registers: LAT counts from the cycle a message enters its close FIFO to the cycle of its
  write-back. GAP_MIN counts from the previous issue even across CNT_CLR. STALL_CNT adds one
  per cycle in which any lane offers a message to a full FIFO; GAP_MIN and STALL_CNT
  saturate. TRK_STATUS[0] is set while a fetch buffer is in use or a message is between issue
  and its last record beat. A write to the loop state readback is ignored (OKAY). COMMIT
  copies when written with bit 0 set (byte 0 strobed).
* What was run on the RTL: Verilator and slang lint and the Yosys elaboration check in both
  configurations; ``test_trk`` (modules trk_regs, trk_random, trk_burst, trk_aid_ovr,
  trk_pullin) in both configurations against the reference model (dv/acg_model); at the top
  level ``test_top_trk`` and, for the lock join, ``test_lock``. After the fetch-buffer and
  profile RAMs: test_trk in both configurations, test_lock in both, test_top_trk
  top_trk_l1ca and top_trk_lock in the smallest configuration, all passing with the figures
  of before (TRK_BURST: close to write-back 1,186 main and 225 smallest, acceptance to
  write-back of an idle engine 160 and 159). The other test_top_trk cases were not re-run.
* Datapath forms, what was run (this tree, the smallest configuration with the iterative
  form, the main configuration pipelined): ``make lint`` and ``make elab`` (both
  configurations, passing); ``test_trk`` main, the six modules passing; ``test_trk`` small
  (iterative form), every write-back, record beat, lock request and loop state readback
  value equal to the model's in the six modules, and the six cases failing only on checks of
  the pipelined schedule: write-back 103 cycles after the lock request (116 here), the
  initiation interval at most 8 and the idle engine's acceptance to write-back at most 13 +
  150 (trk_burst: 96 and 197), TRK_INFO 0x6009_6084 (0x600B_B604 here), trk_commit's issue
  time derived from the lock request at k = 47, and trk_pullin's run limit of 200 cycles per
  epoch of its four closed loops (four channels need 4 x 96 here). TRK_BURST small: worst
  epoch close to write-back 876 cycles (engine 867 + lane 9; bound 1,500), idle engine 206
  (acceptance to write-back 197), GAP_MIN 96, LAT_MAX 761. At the top level (small):
  ``test_top_trk`` top_trk_l1ca, top_trk_lag_wrap, top_trk_lock, top_trk_shadow_same_cycle
  and ``test_top_load`` top_load, top_load_close, top_load_init passing (epoch close to
  write-back at most 196 cycles for one channel, LAT_MAX 623 in top_load_close);
  top_trk_axi_err failing on REC_CNT read one record behind EPOCH_CNT (its reads follow an
  epoch close by fewer cycles than the iterative form's close-to-last-record-beat time, see
  *Datapath forms*). ``acg_cordic_iter`` was also compared with ``acg_cordic_vec`` on 11,764
  random and edge-case vectors ((0, 0), -2^23, small values) in a stand-alone Verilator bench
  that is not part of dv/: equal results. Main configuration at the top level:
  test_top_trk top_trk_l5_e1 passing (epoch close to write-back at most 159 cycles).
* Datapath forms, synthesis (ASAP7): ``make synth SYN_CFG=small SYN_UNITS=trk
  SYN_STAGE=1_synth SYN_CORES=2``: 51,017 cells, 9,332 flops, 85 RAM macros, 15,151 um2
  (85,540 cells, 12,700 flops, 19,732 um2 with the pipelined form, same command, this
  machine); at the floorplan stage (``SYN_STAGE=2_1_floorplan``) core slack +518.2 ps, no
  failing path. Of the 51,017 cells the units shared with the pipelined form take about
  31,200 (register block with the loop profiles 17,400, close FIFOs and fetch 10,500, loop
  state RAM 800, issue stage 2,500) and the slot RAMs 6,600; the iterative datapath
  (acg_trk_iter 5,200, acg_trk_iter_alu 5,300, acg_trk_iter_disc 5,900) about 16,400 (the
  split from one run of the same flow with these modules kept as hierarchy, 54,161 cells
  in all, outside the make targets). The 30,000-cell budget of the smallest configuration's
  engine is not met.
  Main configuration (pipelined form), ``make synth SYN_CFG=main SYN_UNITS=trk
  SYN_CORES=2``, floorplan stage, this tree against the tree before the datapath forms, one
  run each on this machine: 111,438 against 111,161 cells after synthesis (25,946.3 against
  25,908.6 um2), 120,810 against 120,533 cells after floorplan repair, 17,156 flops and 94
  RAM macros in both, core slack +302.7 against +433.8 ps, no failing path in either. The
  pipelined modules are unchanged; acg_trk holds them in a generate block now, and its
  netlist differs by these figures.
* Register header: ``test_regs`` regs_header (small) reads TRK_INFO 0x600B_B604 in the
  iterative form against the header's reset value 0x6009_6084 (``sw/acg_regs.h``,
  ACG_TRK_INFO_RESET_SMALL), its one mismatch.

Two-component channels (specified, not built)
---------------------------------------------

This section specifies the loop engine's part of the two-component channels (a dataless pilot
P and a data component D on one carrier and code clock; code generator chapter, section
*Two-component channels*). It is not built in ``rtl/trk``; the reference model implements it
(``acg_model.trk``: ``pll_4q``, ``costas_or_4q``, ``rotate_data``, ``cross_dot2``, ``dll2``,
``disc2``, and ``pre_lock`` with its ``disc`` argument). The arithmetic below is exact
integer arithmetic in the notation of the formats chapter and is part of its definition.

Configuration (loop-engine fields; register chapter, section *Two-component channels*):

============== ====== =====================================================================
Field          Bits   Meaning
============== ====== =====================================================================
PLL_DISC       2      LOOP_CTRL [28:27]: 0 Costas (reset), 1 four-quadrant, 2 automatic
                      (four-quadrant in an epoch whose configuration has SEC_EN = 1, Costas
                      otherwise), 3 acts as 0
FLL_SRC        1      LOOP_CTRL [29]: 0 pilot prompt, 1 non-coherent combination of both
DLL_SRC        1      LOOP_CTRL [30]: 0 pilot early and late, 1 combination of both
FSEL_D         3      data prompt finger (reset 5 main, 3 smallest)
FSEL_DE        3      data early finger (reset 6 main, 0 smallest), read with DLL_SRC = 1
FSEL_DL        3      data late finger (reset 7 main, 0 smallest), read with DLL_SRC = 1
DROT           2      D carrier phase ahead of P, quarter turns (lane beat 0)
============== ====== =====================================================================

FLL_SRC and DLL_SRC act only with COMP_MODE = 2 (a one-component channel uses the pilot
terms, whatever their value). PLL_DISC acts on every channel: a one-component channel of a
dataless code may also use the four-quadrant discriminator.

Four-quadrant PLL discriminator. A pilot carries no data, so the carrier loop needs no
immunity to half-turn rotations, which is what the Costas discriminator is for (Leon Huaca,
Doppler-effect mitigation algorithm for GPS receivers on FPGA, section 3.4.1: a Costas loop
is used for a composite signal when the system must be immune to rotations of pi rad; the
arctangent is the last discriminator of Table 3.1). The four-quadrant arctangent of the
prompt is the pure PLL discriminator: the same CORDIC as the Costas one, without the fold
into the right half-plane:

::

    x', y' = norm_24(I_P, Q_P)                            # one shift for both, |I_P| <= 2^31 - 1
    E_P    = (x' == 0 and y' == 0) ? 0 : phase(x', y')    # -32768 .. 32767, 2^-16 turn

Its output is linear over a whole turn (plus or minus half a turn) against a quarter turn
for Costas: the pull-in range doubles, and a loop that starts more than a quarter turn off
turns to the true phase instead of locking half a turn away. Near lock both have the slope
of one turn per turn, so the loop coefficients (formats chapter, *Loop filters*) do not
change with the select; ``T(K, e)`` stays exact since ``|E_P| <= 2^15``. The pilot's prompt
must have its secondary code wiped off for it (SEC_EN = 1 after the secondary
synchronization, lock chapter): with SEC_EN = 0 the prompt changes sign with every secondary
chip and only the Costas discriminator can track it. PLL_DISC = 2 makes that switch at the
commit that sets SEC_EN. The discriminator used is reported in the record (PLL_4Q, formats
chapter) and E_P keeps its field (16-bit signed, now -32768 .. 32767). Accuracy, measured by
the model's self-check (``test_dual_model``, ``test_dual_disc_4q``: 20,000 random prompt
sums of every magnitude up to 2^31 against numpy's arctan2): at most 3.5 x 2^-16 turn when a
sum has a magnitude of at least 2^12 (bound 4), where the Costas discriminator also stays
within 4 x 2^-16 turn of the same angle folded into the right half-plane; for smaller sums the
CORDIC's truncation dominates (up to 1,798 x 2^-16 turn for the prompt (-1, 0); the Costas
discriminator's error there was not measured, it uses the same CORDIC).

Data prompt and absolute polarity. The data prompt is turned into the pilot's carrier frame
by DROT quarter turns (exact: the sums are symmetric-saturated, so a negation never
overflows):

::

    (I_D, Q_D)   = finger sums of FSEL_D
    (I_D', Q_D') = ( I_D,  Q_D)     DROT = 0
                   ( Q_D, -I_D)     DROT = 1          # D a quarter turn ahead of P
                   (-I_D, -Q_D)     DROT = 2          # Galileo E1: E1-B against E1-C
                   (-Q_D,  I_D)     DROT = 3          # GPS L5, Galileo E5a: D a quarter turn behind

Once the pilot's secondary code is synchronized (SEC_SYNC; a negative polarity adds the half
turn to the carrier at that epoch's write-back, formats chapter) and tracked with the
four-quadrant discriminator, the pilot prompt's I is positive and the carrier phase is that
of the pilot itself, not ambiguous by half a turn. ``I_D'`` then carries the data symbol with
its transmitted sign: the symbol bit is ``I_D' < 0`` (1 means -1, as chips), with no Costas
ambiguity and no need for a preamble to resolve it. The lock unit forms the symbols (lock
chapter); the record carries ``I_D'`` and ``Q_D'``.

Non-coherent FLL combination (FLL_SRC = 1). Both components' cross and dot products over
the same two epochs, normalized together so that their weights stay in proportion, summed
before the arctangent. The data pair is always folded (its symbol may change between the
two epochs); the pilot pair follows FLL_FOLD. A common rotation leaves cross and dot
unchanged, so the unrotated data sums are used:

::

    a, b, c, d, e, f, g, h = norm_11(I_P[n-1], Q_P[n-1], I_P[n], Q_P[n],
                                     I_D[n-1], Q_D[n-1], I_D[n], Q_D[n])
    crossP = a * d - c * b;   dotP = a * c + b * d
    if FLL_FOLD and dotP < 0:  crossP, dotP = -crossP, -dotP
    crossD = e * h - g * f;   dotD = e * g + f * h
    if dotD < 0:               crossD, dotD = -crossD, -dotD
    cross  = crossP + crossD;  dot = dotP + dotD             # |.| <= 2^22, 23-bit signed
    dot', cross' = norm_24(dot, cross)
    E_F    = (dot' == 0 and cross' == 0) ? 0 : phase(dot', cross')

E_F is 0 and the frequency terms are skipped under the same conditions as for the pilot
(FLL_EN = 0, no valid previous prompt). The loop state keeps the previous data prompt (I_D,
Q_D) beside the previous pilot prompt, with the same valid flag.

Non-coherent DLL combination (DLL_SRC = 1). The early and late envelopes of both components
are added before the normalized early-minus-late ratio:

::

    iE, qE, iL, qL, jE, rE, jL, rL = norm_24(I_E, Q_E, I_L, Q_L, I_DE, Q_DE, I_DL, Q_DL)
    mE = mag(iE, qE) + mag(jE, rE)        # each mag 26-bit (gain K), sum < 2^26
    mL = mag(iL, qL) + mag(jL, rL)
    D  = (mE + mL == 0) ? 0 : div(mE - mL, mE + mL)      # Q1.15, divider of the DLL row

The divider row of the formats chapter (NUM_W 27, DEN_W 27, Q_W 17, FRAC 15) holds the sums:
each magnitude is at most ``K sqrt(2) 2^23`` (about 1.954e7), so ``mE + mL`` is below 7.82e7
< 2^27 and ``|mE - mL|`` below 3.91e7 < 2^26. D, the code filter and CODE_STEP_next are
otherwise unchanged.

Pipeline and budget (design figures for the build):

* Configuration fetch: 5 beats for a two-component channel (lane beats 0 and 1, loop beats 0
  and 1, and ``acg_comp2_cfg_t`` for the data finger selects); acceptance to issue at most 14
  cycles.
* CORDIC: six inputs per two-component message (pilot early and late, data early and late,
  pilot prompt, FLL) at k = 3 .. 8 of its frame; one-component messages keep four. The
  divider input waits for the last magnitude (k = 24, D at k = 43); the lock request moves to
  k = 48 (CODE_CORR after the code filter), its response to k = 144, the NCO write-back and
  the loop state write to k = 151. The pipeline has fixed latency for every message, so
  issue-to-write-back becomes 151 cycles for all channels (TRK_INFO then reads 151).
* Record: 9 beats for a two-component message (TYPE 0x08, formats chapter) at k = 151 ..
  159. The record port takes one beat a cycle, so an issue follows a two-component issue by
  at least 9 cycles (8 after a one-component issue); every shared resource then stays within
  its message's frame.
* Loop state: 321 bits per channel (the previous data prompt, 64 bits, added): main 128 x
  321 = 41,088 bits, smallest 8 x 321.
* Lock request: the rotated data prompt ``I_D'`` and the data-component fields (lock
  chapter).

========================================================= ===========================================
Quantity                                                  Value
========================================================= ===========================================
issue to NCO write-back                                   151 cycles (150 today)
initiation interval                                       8 cycles, 9 after a two-component issue
all 128 channels two-component, closing together          9 x 127 + 14 + 151 + 9 = 1,317 cycles from
                                                          the first close to the last write-back
                                                          (target at most 1,500)
the target load (64 L5 or E5a, 64 E1 B/C or L1 C/A)       at most 1,317 cycles, as above
epoch rate capacity                                       409.2 M / 9 = 45.5 M epochs/s
========================================================= ===========================================

These figures are computed from the schedule, not measured; no RTL of them exists.

Records per epoch: a two-component channel's record is TYPE 0x08 (9 beats); a one-component
channel's stays TYPE 0x01 (8 beats). E_P is the discriminator selected for that epoch, E_F
and D_DLL are the combined values when FLL_SRC or DLL_SRC is set.

Checked on the reference model (``dv/tests/test_dual_model.py``, one run, all passing):
``test_dual_disc_4q`` (above), ``test_dual_fll_dll_combined`` (the combined E_F within 40 x
2^-16 turn of the phase change for random prompts with a data-symbol change between the
epochs, largest error 32 against 29 for the one-component FLL on the same inputs; the
combined D equal to the one-component D when both components have the same envelopes, 0 for
a centred correlation) and ``test_dual_engine_defaults`` (50 random messages: with the
default selects the two-component engine model gives the one-component engine model's
discriminators, filter states, write-back and record beats 1 .. 7 bit for bit; the combined
selects route the combined values; the record is TYPE 0x08 of 9 beats) and
``test_dual_pll_pullin`` (the engine model's closed carrier loop on a dataless pilot,
``ChannelSim`` at GPS L5 rates, 45 dB-Hz, second-order PLL of 15 Hz without FLL, started 0.3,
0.4 and -0.35 turn off: with PLL_DISC = 1 the last 50 of 300 epochs sit within 0.007 turn of
the true phase, with Costas within 0.004 turn of half a turn away).

Assertions to add: FSEL_D, FSEL_DE and FSEL_DL below ``num_fingers`` for a committed
two-component configuration; at least 9 cycles after a two-component issue; 9 record beats
with ``last`` on beat 8 for a two-component message. Cover points to add: cp_pll_4q (an
epoch with the four-quadrant discriminator and ``|E_P| > 16384``), cp_pll_auto_switch
(PLL_DISC = 2 changes discriminator at a commit), cp_fll_combined, cp_dll_combined,
cp_drot[0..3].
