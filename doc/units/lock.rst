Lock, C/N0 and bit-sync unit
============================

The lock unit (``rtl/lock``, top module ``acg_lock``) runs, per channel and epoch, the
optimistic and pessimistic phase-lock detectors, the narrowband/wideband C/N0 estimator over
M one-epoch sums, false-frequency-lock detection, the energy-search bit synchronization for
GPS L1 C/A, secondary-code synchronization for Galileo E1-C, GPS L5 and Galileo E5a, and
symbol extraction (Leon Huaca, Doppler-effect mitigation algorithm for GPS receivers on FPGA,
sections 3.7 to 3.9). The integer algorithms are fixed in the chapter *Numeric formats and
record layouts* (sections *Lock detectors* to *Symbol extraction*). This chapter gives the
interfaces, storage and budgets.

.. contents::
   :local:

Function
--------

The loop engine sends one request per epoch close (``acg_lock_req_t``, loop engine chapter)
with the prompt sums, the DLL output, the channel's enables, secondary code and profile
parameters. The unit reads the channel's lock state, updates every enabled detector in the
order of the formats chapter, writes the state back and answers with ``acg_lock_rsp_t``
exactly LOCK_LAT = 96 cycles after the request. The response carries the lock flags and
counters after this epoch, the false-lock correction, the synchronization results, C/N0 and
the symbol. A FIRST request resets the channel's lock state before its update; an OVERRUN
request changes nothing and returns the current state. The first epoch after a duty-cycle
idle or a quiesce (RESUME, power chapter) reaches the unit as an OVERRUN request (the loop
engine sets ``overrun`` for it): the unit reports without updating, and the lock counters,
C/N0 sums and synchronization state continue with the next epoch.

Modules
-------

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_lock           top: request valid pipeline (fixed schedule), request register, state read
                   with the FIRST reset and magnitudes (c1), request copies (c8, c16), shared
                   squarers; connects the modules below
acg_lock_state     lock state store: main state RAM and C/N0 average RAM, per-channel lock
                   flags and "state written" bits, read ports shared with the register read-back
acg_lock_det       phase-lock, false-lock and secondary-code detectors and their merge (c16)
acg_lock_rsp       state word and lock-flag write-back (c23, c24), lock-change flag, response
                   hops and response register (c96)
acg_lock_pll       phase-lock low-pass filters, comparison, counters
acg_lock_cn0       block sums, power ratio divider, mu accumulation, ratio divider, log table
acg_lock_fll       false-lock window sum, scaling, threshold
acg_lock_bsync     bit-synchronization search contexts (pool), history and energy RAM
acg_lock_ssync     secondary-code history, 128-bit mismatch count, confirmation
acg_lock_sym       symbol sums and decisions
acg_lock_regs      registers, lock-change event
================== ==============================================================================

Ports
-----

=================== ==== ============================== ==============================================
Port                Dir  Type                           Function
=================== ==== ============================== ==============================================
clk_i, rst_ni       in   1                              core clock (gated with the loop engine), reset
lock_req_i          in   ``acg_lock_req_t``             request (valid only, at most one per 8 cycles)
lock_rsp_o          out  ``acg_lock_rsp_t``             response, LOCK_LAT cycles later
pess_lock_o         out  [NCH-1:0]                      pessimistic lock per channel (bank selection)
run_i               in   [NCH-1:0]                      channel in RUN (a stopped channel's search
                                                        context is released)
lock_evt_o          out  1                              one-cycle pulse: a channel's lock state
                                                        changed (IRQB_LOCK_CHANGE)
reg_req_i           in   req_t                          register port (base 0x98000)
reg_rsp_o           out  rsp_t
=================== ==== ============================== ==============================================

Storage
-------

=============== ============================================== ============ ============ ===============
Array           Contents                                       main         smallest     cell
=============== ============================================== ============ ============ ===============
lock state      per channel: LI, LQ, counters, lock flags;     128 x 512    8 x 512      ``acg_ram_1r1w``
                C/N0 block and average sums, CN0; false-lock   (65,536)     (4,096)      (two RAMs,
                sum and count; bit position and search                                   see below)
                context; secondary history (128) and counts;
                symbol sum and count
search          BS_CTX contexts: SX, SY, shift, epoch count,   8            2            flops
contexts        search and confirm counts, running maximum
history and     BS_CTX x 32 entries x {(I', Q') 32 bits,       256 x 64     64 x 64      ``acg_ram_1r1w``
energy RAM      E[k] 32 bits}
=============== ============================================== ============ ============ ===============

RAM depth. The RAM wrapper keeps an array of at most 4,096 bits in flops. In the smallest
configuration each of the unit's arrays is below that size, so each is padded in depth to the
smallest power-of-two multiple above it (``acg_lock_pkg::ram_words``) and maps onto a RAM
macro; the padding words are never addressed. Smallest: main state word 16 x 467 (eight macros
of 64 x 64), C/N0 average word 128 x 45 and history and energy 128 x 64 (one 128 x 64 macro
each). Main: 128 x 467, 128 x 45 and 256 x 64, not padded. The C/N0 average RAM's read and
write enables are held low while the unit's reset is asserted.

History and energy share one RAM word per entry, written together at the end of the
bit-synchronization pipeline (c17): the read is at c12, the next request reads at its own
c12 (8 cycles later at the earliest) and reads another context's entries until this channel's
next request. Before a context's first complete window no energy is computed and the word
read is written back with the new history; a new context reads nothing, so that energy value
is stale, but every E[k] is written by the first NB windows of a search before it is counted
(w >= NB), so no result changes.

Search contexts. BS_CTX = 8 (main) or 2 (smallest). A channel with BS_EN that is not yet
synchronized takes the lowest free context at one of its epochs; if none is free it waits
(it is served when a context frees, in epoch order). A context is released at BIT_SYNC, at
BS_FAIL, when BS_EN is cleared, or when the channel leaves RUN. A bit-synchronization search
takes ``NB * (BS_WIN + 1)`` epochs at least (1.02 s with the reset values), so eight contexts
serve a cold start of 64 L1 C/A channels in about 8 s; software can stagger BS_EN.

Lock state as built (``acg_lock_state``): the 512 bits of a channel are two ``acg_ram_1r1w``
words, a 467-bit main word (LI, LQ, the run counter, C/N0 block state, false-lock window, bit
position, secondary history and counts, symbol state), read at the request and written at
cycle 24 (assembled by ``acg_lock_rsp``), and a 45-bit C/N0 average word (MU_SUM, block count,
CN0), read at cycle 30 and written at cycle
74, so that each word has one read and one write per request. Field widths follow the value
ranges of the formats chapter: LI and LQ stay below 2^39 (39 bits); WB holds at most 30 epochs
before a block ends (36 bits); MU_SUM at most 127 values of NP <= M * 1024 (22 bits); C_OPT and
C_PESS share one 8-bit run counter and a flag (one of them is always 0); the secondary fill
count is not stored (before the first candidate it equals the age, and after it the history
stays full); the C/N0 wait for bit alignment is block position code 31. Beside the RAMs,
per-channel flops hold the lock flags OPT_LOCK, PESS_LOCK (``pess_lock_o``), BIT_SYNC,
BS_FAIL, SEC_SYNC and CN0_VALID and a "state written" bit: until a channel's first state
write its state reads as the reset state (registers read 0 and a request starts as after
FIRST), since RAM contents are undefined after reset. Main: 7 x 128 flops; smallest: 7 x 8.

Same-channel hazard: a channel's state is read at the request and written LOCK_LAT cycles
later; its next request comes at least the loop engine's write-back latency plus a context
load and one word later (more than 150 cycles), so no bypass is needed (asserted).

Registers
---------

Base 0x98000 (range 0x98000 .. 0x9FFFF). Offsets not listed answer err = 1.

====== ============== ==== =========== ==========================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== ==========================================================
0x000  LOCK_INFO      RO   see fields  [3:0] BS_CTX, [15:8] LOCK_LAT (96)
0x010  CHG_MASK0..3   W1C  0           bit i of word j: channel 32 j + i changed a lock flag
                                       (OPT_LOCK, PESS_LOCK, BIT_SYNC, BS_FAIL, SEC_SYNC, or a
                                       false lock)
0x020  BS_BUSY        RO   0           [BS_CTX-1:0] search context in use
0x100  CH_LOCK c      RO   0           at 0x100 + 0x10 c: [0] OPT_LOCK, [1] PESS_LOCK, [2]
                                       BIT_SYNC, [3] BS_FAIL, [4] BS_SEARCH, [5] SEC_SYNC,
                                       [6] SEC_NEG, [7] CN0_VALID, [12:8] BIT_POS, [23:16]
                                       C_OPT, [31:24] C_PESS
0x104  CH_CN0 c       RO   0           at 0x104 + 0x10 c: [15:0] CN0 (1/256 dB-Hz)
0x108  CH_FL c        RO   0           at 0x108 + 0x10 c: last f_err of a false-lock window
0x10C  CH_FLCNT c     RO   0           at 0x10C + 0x10 c: [15:0] false locks corrected
====== ============== ==== =========== ==========================================================

The per-channel registers read the lock state RAM through its read port between requests
(``acg_lock_state`` grants the port in a cycle without a pipeline read or write of that RAM;
answered within 12 cycles). ``lock_evt_o`` pulses once per cycle in which any channel's bit
in CHG_MASK is set (pulses at least 8 cycles apart, merged).

Throughput and latency budget
-----------------------------

* One request per 8 cycles (the loop engine's initiation interval); LOCK_LAT = 96 cycles,
  fixed. The critical path of the pipeline is the C/N0 update at the end of an averaging
  period: block sums (2 cycles), NB square (2), normalization (2), power-ratio division (19),
  mu (1), ratio division (35), log and dB scaling (5): 66 cycles, within LOCK_LAT.
* The loop engine joins the response at I + 143 of its 150-cycle pipeline, so the lock unit
  adds nothing to the epoch-close to write-back budget beyond the engine's latency (trk
  chapter: 1,188 cycles worst case against 1,500).
* Divider instances: two ``acg_div_iter`` (common cells; power ratio: 33/32 bits, FRAC 10, Q_W 17; mu
  ratio: 17/16 bits, FRAC 16, Q_W 33), each with the results and the latency (Q_W + 2) of
  the pipelined ``acg_div``. Since requests are at least LOCK_II = 8 cycles apart, a divider
  is built of ceil((Q_W + 1) / 8) iterative units (3 and 5) that take the starts in turn and
  produce one quotient bit a cycle, and one shared sign and saturation stage, instead of
  Q_W + 2 pipeline stages (asserted: a start finds its unit free).
* Squarers: one pair (I and Q, 21-bit signed operands) serves the C/N0 estimator's I'^2,
  Q'^2 (c7) and SI^2, SQ^2 (c8) and bit synchronization's SX^2, SY^2 (c14). The uses of one
  request are at distinct cycles and span 7 cycles, less than the request spacing, so those
  of different requests never meet (checked at elaboration, asserted).
* Phase-lock multipliers: the I filter has its own three K1 partial products (r1 of
  ``acg_lock_pll``, c3); the Q filter's three K1 partial products (c3) and the three K2
  partial products of LI_new (c7) share three multipliers (16 x 16 unsigned, 16 x 16
  unsigned, 17 x 13 signed), 4 cycles apart in a request (asserted).

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_opt_lock_set, cp_opt_lock_lost   OPT_LOCK set; cleared after LO + 1 bad epochs
cp_pess_lock_set, cp_pess_lock_lost PESS_LOCK set after LP + 1 good epochs; cleared
cp_cn0_floor, cp_cn0_ceiling        mu at or below 1024; mu at or above M * 1024
cp_cn0_block_realign                block restarted at bit synchronization
cp_false_lock                       false lock detected and corrected
cp_bsync_found, cp_bsync_fail       BIT_SYNC; BS_FAIL after BS_MAX searches
cp_bsync_ctx_wait                   a channel waits for a search context
cp_bsync_ctx_release_on_stop        context released by a stop
cp_ssync_pos, cp_ssync_neg          secondary synchronization with each polarity
cp_ssync_len[25, 20, 10, 100]       secondary code lengths of E1-C, L5 (NH20, NH10), E5a-Q
cp_sym_boundary_bsync               symbols aligned by bit synchronization
cp_bit_flip_pull_in                 a data-bit transition while OPT_LOCK = 1 and PESS_LOCK
                                    = 0 (pull-in); the carrier phase must not slip (checked
                                    in the top-level tracking test)
=================================== =========================================================

Pipeline (as built)
-------------------

Cycles after the request (c = 0). A register loaded at the end of cycle c holds its value for
cycles c + 1 .. c + 8 (the next request comes 8 cycles later at the earliest); values needed
later pass through hop registers every 8 cycles.

========== ========================================================================================
Cycle      Work
========== ========================================================================================
c0         request registered; main word read
c1         FIRST (or never-written state): reset state; flags; \|I_P\|, \|Q_P\|
c2 .. c9   phase lock (``acg_lock_pll``): filters, K2 product, comparison, counters
           (results c10)
c2 .. c10  false lock (``acg_lock_fll``): window sum, shift, FL_RATIO product, sat_32,
           threshold; decision with OPT_LOCK after the update at c10 (results c11)
c4 .. c8   secondary code (``acg_lock_ssync``): history, code alignment, 128-bit mismatch
           count in 16-bit groups, candidates, count and age (results c9)
c5 .. c8   C/N0 block (``acg_lock_cn0``): scale, I', Q', SI, SQ, WB (block state c9)
c9 .. c73  C/N0 at a block end: NB, t, power ratio (c12 .. c31), MU_SUM (average word read
           c30), mu, floor and ceiling, mu ratio (c33 .. c68), log2 and dB (c68 .. c72), CN0 and
           the average word write (c74)
c11 .. c17 bit sync (``acg_lock_bsync``): owner compare and allocation (c11), I', Q' with
           LI, LQ after this epoch's update, history and energy, maximum, decision, release (c17)
c18 .. c20 symbols (``acg_lock_sym``): alignment, sum, shift, clamp (results c21)
c23        main word, flags and response fields registered; c24: main word and flags written,
           CHG_MASK set (lock_evt_o at c25)
c95        response registered; valid at c96 = LOCK_LAT
========== ========================================================================================

Allocation (c11) and release (c17) of a search context are 6 cycles apart, so a request sees
the contexts after every earlier request. The C/N0 path from the estimator's start (c5) to CN0
takes 69 cycles (scale, three block-sum, two normalization, 19 division, MU_SUM, mu, 35
division, five log and dB cycles and the final selection), within LOCK_LAT.

Details fixed by the design
---------------------------

The formats chapter leaves these points open; the unit does as follows.

* Bit synchronization takes the scale s at j = 0 from LI and LQ after this epoch's phase-lock
  update (the detectors run in the order of the formats chapter); the C/N0 estimator uses the
  values before the epoch, as its formula states.
* CN0_EN = 0 keeps the C/N0 state (no accumulation); a bit synchronization still discards the
  open block. The realigned block starts at the first epoch with bit position 0 after the
  epoch of the decision.
* The false-lock window runs whatever FL_EN (FL_EN only gates the detection); CH_FL takes the
  f_err of every complete window; CH_FLCNT saturates at 65535.
* SC_EN = 0 keeps the secondary-code state. After SEC_SYNC the search stops and its state is
  kept; SEC_NEG is reported with SEC_SYNC from the epoch of synchronization on.
* SYM_EN = 0 keeps the symbol state; a synchronization still discards the open symbol. The
  aligned symbol starts at the first epoch with bit position 0 (after SEC_SYNC: TAG_SEC_IDX 0),
  the epoch of the synchronization included. SYM_BIT and SYM_SOFT are 0 without SYM_VALID;
  BIT_POS is 0 before BIT_SYNC.
* A FIRST request that is also OVERRUN writes the reset state and reports it.
* A channel takes a search context only while in RUN; a context is released in every cycle in
  which its owner is out of RUN. CH_LOCK.BS_SEARCH shows whether the channel holds a context
  now.
* CHG_MASK of a FIRST request compares with the reset state; a set wins over a clear in the
  same cycle.
* A block, window or symbol ends when its position reaches M, N or SYM_EPOCHS or more, so a
  smaller value written during a block ends it at the next epoch.

Status
------

Built: ``rtl/lock`` (``acg_lock``, the sub-modules above and ``acg_lock_pkg``), wired at the
top level (register range 0x98000 .. 0x9FFFF, ``LOCK_PRESENT = 1`` in the loop engine, run mask
from the channel unit, lock-change event on IRQB_LOCK_CHANGE). Lint (Verilator -Wall, slang,
Verible) and the Yosys elaboration check pass on both configurations. ``test_lock`` passes on
both configurations: every response field, ``pess_lock_o``, ``lock_evt_o`` and the registers
bit-exact against the model, the latency exact at every response.

Not built or not checked: the cover point cp_bit_flip_pull_in is left to the top-level
tracking test (the unit does not see the carrier phase); no synthesis or timing run of the
unit exists.

Two-component channels (specified, not built)
---------------------------------------------

This section specifies the lock unit's part of the two-component channels (pilot P and data
component D; code generator chapter, section *Two-component channels*). It is not built in
``rtl/lock``; the reference model implements it (``acg_model.lock``: ``LockModel.request``
with the request's data-component fields, ``make_req`` arguments ``comp2``, ``i_d``,
``sec2_en``, ``sec2_valid``, ``tag_sec2_idx``, ``tag_cp0``).

Division of work. On a two-component channel every pilot function stays on the pilot's prompt
(``i_p``, ``q_p`` of the request, finger FSEL_P): the optimistic and pessimistic phase lock,
C/N0, the false-frequency-lock detector and the secondary-code synchronization (SC_EN, with
the pilot's SEC_LEN and SEC_CODE), all as in the formats chapter. The CN0 field is the
pilot's C/N0; with equal power in both components, as in the supported signals, the
signal's total is 3 dB more. The data component gives the symbols: the symbol extraction of
the formats chapter (SYM_EN) takes the rotated data prompt ``I_D'`` (loop-engine chapter)
instead of ``I_P`` and its own alignment below. The energy-search bit synchronization is not
used (BS_EN acts as 0 on a two-component channel): its symbol boundaries come from the code
phase, since the data symbols of all supported two-component signals are whole secondary (or
primary) code periods, and the tracking-loop thesis uses its bit-transition search for GPS
L1 C/A only, because Galileo E1 OS has pilot and data modes (Leon Huaca, Doppler-effect
mitigation algorithm for GPS receivers on FPGA, section 3.8).

Request fields added to ``acg_lock_req_t`` (from the epoch-close message and the
configuration):

============== ====== =====================================================================
Field          Bits   Meaning
============== ====== =====================================================================
comp2          1      COMP_MODE = 2
i_d            32     ``I_D'``: the data prompt in the pilot's carrier frame (signed)
sec2_en        1      SEC2_EN of the epoch's configuration
sec2_valid     1      TAG_SEC2_VALID: the D secondary index is aligned (lane chapter)
tag_sec2_idx   5      TAG_SEC2_IDX: SEC2_IDX at the boundary sample
tag_cp0        1      TAG_CP_IDX = 0: the boundary sample starts a primary code period
============== ====== =====================================================================

The pilot's secondary synchronization gives the data component its code phase: in the epoch
of SEC_SYNC the write-back resets SEC_IDX and, on a two-component channel, sets SEC2_IDX to
SEC2_OFS and SEC2_VALID (code generator chapter). The lane applies it at the next epoch
start, so ``sec2_valid`` is 1 from the first epoch after the synchronization on. From then on
the data replica carries its secondary code (GPS L5 I5: NH10, Galileo E5a-I: CS20) and the
data prompt of each epoch is the data symbol times the signal amplitude: the data
component's secondary code is removed in the correlator.

Data symbols (two-component channel, SYM_EN, not OVERRUN):

::

    aligned = SEC_SYNC and sec2_valid                # SEC_SYNC after this epoch's update
    if not aligned:
        SYM_SUM = 0;  SYM_CNT = 0;  D_FULL = 0       # no symbol
    else:
        SYM_SUM = SYM_SUM + i_d                      # 37-bit signed, as the formats chapter
        SYM_CNT = min(SYM_CNT + 1, 63)
        end = tag_cp0 and (not sec2_en or tag_sec2_idx == 0)
        if end:
            if D_FULL:
                SYM_VALID = 1;  SYM_BIT = (SYM_SUM < 0)
                SYM_SOFT  = ssat_16(SYM_SUM >>> SYM_SHIFT)
            SYM_SUM = 0;  SYM_CNT = 0;  D_FULL = 1

In the epoch of the synchronization itself ``sec2_valid`` is still 0, so SEC_SYNC before
or after that epoch's update gives the same result. A symbol ends at the epoch whose
boundary sample starts a new data secondary period (TAG_CP_IDX
0 and TAG_SEC2_IDX 0), or, without a data secondary code (E1-B), a new primary period. The
first symbol after the alignment is dropped (D_FULL = 0 until the first end), as it may be
partial. SYM_EPOCHS is not used by a two-component channel; SYM_SHIFT is. The sum holds at
most 32 epochs of 32-bit values (at most 20 for the supported signals), within the 37 bits of
SYM_SUM. BIT_SYNC reports ``aligned and D_FULL`` and BIT_POS the epoch's position in the symbol
(SYM_CNT before this epoch's increment, 0 for the first epoch of a symbol); both are 0 before
the alignment.

============== ====== ================ ================= ========================================
Signal         Epoch  Symbol           Epochs a symbol   End of a symbol
============== ====== ================ ================= ========================================
GPS L5 I5      1 ms   100 sps          10 (NH10)         TAG_CP_IDX 0 and TAG_SEC2_IDX 0
Galileo E5a-I  1 ms   50 sps           20 (CS20)         TAG_CP_IDX 0 and TAG_SEC2_IDX 0
Galileo E1-B   4 ms   250 sps          1 (no secondary)  every epoch (each ends a code period)
Galileo E1-B   1 ms   250 sps          4                 TAG_CP_IDX 0
============== ====== ================ ================= ========================================

The pilot's secondary synchronization of the formats chapter needs epochs of one primary
period (E1-C with 4 ms epochs, L5 Q5 and E5a-Q with 1 ms); software may lengthen the pilot's
epochs after SEC_SYNC with SEC_EN. SC_ERR must stay below half the codes' smallest distance
between cyclic shifts (code generator chapter): at most 1 for NH10, 3 for NH20 and CS20, 5
for CS25. Before the pilot's secondary code is wiped off (SEC_EN = 0) the C/N0 blocks sum
prompts of both signs and read low, as before bit synchronization on GPS L1 C/A.

State added per channel: D_FULL (1 bit); the data symbol reuses the channel's symbol sum and
count (a pilot has no symbols of its own), so the 467-bit main word grows to 468 bits.
Pipeline: the symbol step (c18 .. c20) takes ``i_d`` in place of ``I_P`` and the alignment
terms of the request; no new cycle, LOCK_LAT stays 96.

Checked on the reference model (``dv/tests/test_dual_model.py``, one run, all passing):
``test_dual_sec_sync_data_symbols`` (GPS L5, Galileo E5a, Galileo E1 at epoch level, four
start phases and both carrier polarities each: the pilot's synchronization falls on the
last chip of its secondary code with the right polarity, SEC2_OFS = 0 is the data code's
index of the next epoch, and every data symbol after the dropped first one has its
transmitted sign) and the lock-model part of ``test_dual_correlation_e1`` (lane chapter).

Assertions to add: BS_EN never takes a search context on a two-component channel. Cover
points to add: cp_dsym_first_dropped (the partial first symbol after the alignment),
cp_dsym_l5, cp_dsym_e5a, cp_dsym_e1 (a symbol of each kind), cp_dsym_neg (a -1 symbol with
SEC_NEG set at the synchronization).
