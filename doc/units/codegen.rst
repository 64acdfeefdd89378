Code generator
==============

The code generator (``rtl/codegen``) produces, for each lane word, the replica value of every
correlator finger at every sample instant. One lane code generator (``acg_codegen``) sits in
each correlator lane; the memory-code RAM (``acg_code_ram``) is shared by the lanes and the
acquisition engine; the acquisition engine has one code feeder (``acg_code_feed``) per code
group. The numbers are fixed bit for bit in the chapter *Numeric formats and record layouts*
(sections *Code NCO*, *Primary code chips*, *Replica delay line*, *Finger functions*); this
chapter gives the structure, interfaces, pipeline, state and budgets.

.. contents::
   :local:

Function
--------

* Code NCO: per sample of the word, the prompt chip advance ``c[n]`` and fraction
  ``frac[n]`` from CP_FRAC and CODE_STEP; epoch membership and the boundary position r.
* Chip source: the primary code from a programmable dual LFSR (Gold codes: GPS C/A, L5,
  Galileo E5a) or from a memory-code slot (Galileo E1-B, E1-C, test codes), kept in a
  32-chip window around the prompt.
* 16-position replica delay line at a spacing of ``2^-SPACING`` chip, BOC(1,1) subcarrier
  and secondary-code sign.
* Finger-function combiner: per finger, up to four positions with weights 0, +-1, +-2
  (simple, bipolar symmetrical and asymmetrical strobes: Eerola, Design and Silicon Area
  Optimization of Time-Domain GNSS Receiver Baseband Architectures, section 4.2.4).
* Context switch with no bubble: the generator holds an active and a next channel; at the
  slot change the next becomes active in one cycle.
* Channel start: fast-forward of the LFSR from the code start to the start chip, up to 8
  chips a cycle.

Modules
-------

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_codegen        lane code generator: code NCO, window, delay line, combiner, active/next
                   context, write-back state (one per lane)
acg_code_lfsr      dual LFSR with multi-step advance of 0 .. 8 chips a cycle, short cycle and
                   code-length restart (source of the acquisition code feeder; built of the
                   two modules below, which the lane generator uses directly)
acg_code_lfsr_prep prepared terms of a dual LFSR for an advance of STEPS chips a cycle: tap
                   rows, INIT feedback bits, short-cycle pattern (in ``acg_code_lfsr``; a lane
                   generator computes the same terms once for the context it takes)
acg_code_lfsr_adv  multi-step advance of 0 .. STEPS chips from the present state and the
                   prepared terms (one per lane generator, STEPS = L)
acg_code_lfsr_ffwd channel-start run of a dual LFSR, up to 8 chips a cycle, ending a cycle at
                   a restart (one per lane generator, serving the bank being prepared)
acg_code_memrd     memory-code chip reader: chip FIFO of 128 chips fed with 64-chip RAM words,
                   wrap at CODE_LEN, 0 .. STEPS chips a cycle (L in a lane generator, 8 in
                   the feeder)
acg_code_ram       memory-code RAM (``acg_ram_sp``), client arbitration, host window
acg_code_feed      acquisition code feeder: one replica sample a cycle for a group-correlator
                   code chain (interface here, use in the acquisition chapter)
================== ==============================================================================

Parameters
----------

``acg_codegen``: ``CFG`` (``acg_pkg::acg_cfg_t``); the generator serves ``L = CFG.lane_smp``
samples and ``F = CFG.num_fingers`` fingers. ``acg_code_ram``: ``CFG``, ``NUM_RD`` (read
clients: ``CFG.num_lanes`` lanes plus one acquisition port), ``req_t``, ``rsp_t``,
``BASE_ADDR`` (20'h8_0000). Elaboration checks: ``acg_pkg::cfg_ok(CFG)``, ``code_chips`` a
multiple of 64.

Every module of the unit takes the structs of its ports as type parameters, defaulting to
the package types, so that the instances of ``acg_top``, the lane and the acquisition engine
connect by name without naming them:

================= ============================================================================
Module            Type parameters (default)
================= ============================================================================
acg_codegen       ``state_t`` (``acg_pkg::acg_lane_state_t``), ``cfg_t``
                  (``acg_pkg::acg_lane_cfg_t``), ``finger_t`` (``acg_pkg::acg_finger_t``),
                  ``wb_t`` (``acg_codegen_pkg::acg_cg_wb_t``)
acg_code_ctx      ``state_t``, ``cfg_t``, ``finger_t`` (as above; passed on by acg_codegen)
acg_code_comb     ``finger_t`` (``acg_pkg::acg_finger_t``)
acg_code_lfsr     ``lfsr_cfg_t`` (``acg_codegen_pkg::acg_lfsr_cfg_t``)
acg_code_feed     ``init_t`` (``acg_codegen_pkg::acg_feed_init_t``)
acg_code_ram      ``req_t``, ``rsp_t`` (``acg_pkg::acg_reg_req_t``, ``acg_pkg::acg_reg_rsp_t``)
================= ============================================================================

``acg_code_nco`` and ``acg_code_memrd`` have no struct ports. A type given in place of a
default must have the fields the module reads (the code fields of the lane state and
configuration, the finger taps, the LFSR configuration fields).

Ports of acg_codegen
--------------------

All signals are in the core clock domain. Widths use the proposed package constants of the
lane chapter (``CODE_IDX_W`` = 14, ``SEC_IDX_W`` = 7, ``EPCHIP_W`` = 18).

===================== ==== ================================== ===================================
Port                  Dir  Type / width                       Function
===================== ==== ================================== ===================================
*Clock and reset*
clk_i                 in   1                                  core clock
rst_ni                in   1                                  active-low asynchronous reset
*Next context*
nxt_valid_i           in   1                                  a next context is presented
nxt_ready_o           out  1                                  the generator has taken it and is
                                                              ready (memory prefetch or LFSR
                                                              fast-forward done)
nxt_state_i           in   ``acg_lane_state_t``               dynamic state (code fields used)
nxt_cfg_i             in   ``acg_lane_cfg_t``                 lane configuration
*Word stream*
swap_i                in   1                                  the next context becomes active in
                                                              this cycle (slot start)
adv_i                 in   1                                  a word enters stage 1 this cycle
*Replica output*
rep_valid_o           out  1                                  replica of the word entered 3
                                                              cycles ago (registered outputs)
rep_o                 out  [F-1:0][L-1:0] 5-bit signed        R[f][n], finger values
mask_o                out  [L-1:0]                            sample belongs to the current epoch
close_o               out  1                                  the word is the boundary word
bpos_o                out  4 bits                             r, 1 .. L (samples of the word in
                                                              the closing epoch)
*End of slot*
wb_code_o             out  code fields of the state           CP_FRAC, CP_IDX, SEC_IDX, EP_CHIP,
                                                              window, LFSR states and counters
                                                              after the word (after r samples
                                                              for a boundary word); valid with
                                                              close_o or the slot's last word
*Code RAM client*
mem_req_o             out  1                                  read request
mem_addr_o            out  RAM word address width             RAM word address
                           (log2 of slots x chips / 64)
mem_gnt_i             in   1                                  request granted this cycle
mem_rvalid_i          in   1                                  read data valid (cycle after the
                                                              grant)
mem_rdata_i           in   64                                 64 chips, bit b = chip 64 w + b
===================== ==== ================================== ===================================

Handshake rules: ``swap_i`` only with a taken next context (asserted); ``adv_i`` only while a
context is active; the generator never stalls a word once ``adv_i`` is given (all stages have
fixed latency). The lane drives ``swap_i`` in the cycle in which the first word of the new
slot enters stage 1, so the last word of the old slot and the first word of the new one
enter in consecutive cycles.

Pipeline
--------

The lane's stage 1 (replica generation) takes three cycles inside the generator; the lane
delays the sample word by the same three cycles.

===== ================================================================================
Cycle Work
===== ================================================================================
C0    ``A[n] = CP_FRAC + n * CODE_STEP`` for n = 1 .. L from the step multiples ``n *
      CODE_STEP`` (registers loaded with the context: 2S, 4S, 8S by shift, 3S, 5S, 6S, 7S
      by one add, computed in the cycles of the context prefetch); carries c[n] and
      fractions; remaining chips ``REM = EPOCH_CHIPS - EP_CHIP`` (a register updated per
      word); boundary position r = first n in 1 .. L with ``c[n] >= REM`` (priority
      encoder); advance ``c' = c[r]`` or ``c[L]``; next-state code NCO fields
C1    window advance by c' chips: new chips from the LFSR (multi-step) or the memory
      reader's chip FIFO enter at the top; per sample and position the chip offset ``o`` and
      half-chip bit ``h`` from the top SPACING + 1 bits of frac[n]: the position's offset
      ``(8 - k) 2^(5 - SPACING) = 32 q + r`` (q, r constants of k and SPACING), one 5-bit
      add ``frac[n][31:27] + r`` gives h (bit 4) and the carry, ``o = q + carry``; the
      position's chip ``W[8 + c[n] + o]`` (window index 1 .. 24) is bit 8 + q or 9 + q of the
      sample's view ``W[j + c[n]]`` of the window; secondary chip of the
      prompt per sample (the wrap of CP_IDX + c[n] past CODE_LEN selects the next
      secondary chip); BOC bit; r[k][n] for the 16 positions and L samples (registered,
      16 L bits)
C2    finger combiner: per finger, four 16-to-1 selects and the weighted sum of four values
      in -2 .. 2 (three-level adder of 5 bits); rep_o, mask_o, close_o, bpos_o registered
===== ================================================================================

Window convention: W[j] (j = 0 .. 31) holds the primary chip of code index ``(P - 8 + j) mod
CODE_LEN`` where P is CP_IDX at the word's first sample; the generator's head (the next chip
it produces) is index ``(P + 24) mod CODE_LEN``. The secondary code and the BOC subcarrier are
not in the window; they are applied per position in C1, so a change of SEC_EN or SEC_IDX at
an epoch boundary needs no window rebuild.

LFSR multi-step (``acg_code_lfsr_adv``, L = ``CFG.lane_smp`` chips a cycle in a lane
generator: c' never exceeds L): the register states after 1 .. L shifts are computed
in a chain in one cycle, each step applying, when its chip index reaches CODE_LEN, the restart
of both registers to INIT, and when the LFSR's short counter reaches SHORT, the restart of
that register; the state after c' steps is selected. The output chips of the c' steps enter
the window. Per step the logic is one XOR tree of at most 14 inputs and a 14-bit compare; the
chain of 8 fits the 2.444 ns cycle (about 32 XOR levels and one multiplexer per step).

Memory reader (``acg_code_memrd``): a chip FIFO of 128 chips. The reader requests the next
64-chip RAM word when at most 64 chips are buffered; the words follow the code with wrap at
CODE_LEN (the last word of a code of length not a multiple of 64 contributes only its valid
chips, then word 0 follows). At most L (at most 8) chips are consumed a cycle, so a 64-chip
word lasts at least 8 cycles; the lane clients have priority on the RAM (below), so a
request waits at most one cycle for the other lane. Each generator has two readers (active
and next context); the next one fills its FIFO during the current slot (``nxt_ready_o``
waits for it).

Channel start: a next context with INIT_PENDING is made ready by running the LFSR from
code index 0 over ``X + 32`` chips, ``X = (P - 8) mod CODE_LEN``: every chip produced enters
the window at the top, so the last 32 are the window W[0 .. 31] (code indices X .. X + 31)
and the head is then ``(P + 24) mod CODE_LEN``. The run is done by one start-run unit per
generator (``acg_code_lfsr_ffwd``), which serves the bank being prepared while the shared
multi-step advance serves the active context's words; only one context is prepared at a
time. A cycle of the run advances ``d = min(8, chips still to run, chips to the code end,
chips to each register's SHORT restart)`` chips, so a restart falls on the last step of a
cycle, where the register loads INIT; its feedback bits are parities of the bank's tap rows
(L steps, applied 8 / L times in a chain). The run takes ``N <= ceil((X + 32) / 8) + R``
cycles, R the restarts inside it (the code end, when the window crosses it, and the short
cycles). For the longest code, 10,230 chips (X at most 10,229): at most 1,283 + 1 cycles for
Galileo E5a (the code end) and 1,283 + 2 = 1,285 for GPS L5 (its XA short cycle at 8,190
chips and the code end); 132 + 1 = 133 for C/A. A memory code starts its reader at X and
takes the 32 window chips L a cycle. The context that the lane writes back after the slot has
INIT_PENDING clear and carries the generator state. ``test_codegen`` (case
``codegen_start``) measures the time from the take to ``nxt_ready_o`` against ``3 + N``
with R counted from the LFSR definition: 1,286 cycles for L5 and for E5a with X = 10,229
(bounds 1,288 and 1,287), 135 for C/A with X = 1,022 (bound 136).

State
-----

The generator keeps no per-channel RAM. Its per-channel state travels in the lane context
(``acg_lane_state_t``, lane chapter): CP_FRAC, CP_IDX, SEC_IDX, EP_CHIP, CODE_STEP, the 32-chip
window, both LFSR states and both short-cycle counters (chips since the register's last
restart). Inside the generator: two context register sets (active, next) with their step
multiples, LFSR prepared terms and memory readers, one code NCO, one LFSR advance and one
channel-start run shared by both sets, and the C0 .. C2 pipeline registers.

Memory-code RAM
---------------

``acg_code_ram`` holds ``CFG.code_slots`` slots of ``CFG.code_chips`` chips in one
``acg_ram_sp`` of 64-bit words: word ``w = slot * code_chips / 64 + chip / 64``, bit
``chip mod 64``.

============================== =============== ===============
Figure                         main            smallest
============================== =============== ===============
slots x chips                  64 x 4096       4 x 4096
RAM words x bits               4096 x 64       256 x 64
bits                           262,144         16,384
============================== =============== ===============

Arbitration per cycle (one access): lane clients first, lowest lane index first, then the
acquisition port, then the host window. A granted read returns data in the next cycle.

Host window (core-domain register port, base 0x80000): the 32-bit register at offset ``4 v``
holds chips ``32 v .. 32 v + 31`` of the code memory (bit b = chip ``32 v + b``; slot
``v / (code_chips / 32)``). Main: offsets 0x0000 .. 0x7FFC (64 slots x 512 bytes); smallest:
0x0000 .. 0x07FC. Other offsets in 0x80000 .. 0x8FFFF answer err = 1. A write is a
read-modify-write of the 64-bit RAM word (the RAM has no write mask) and is answered after
at most 4 cycles plus the wait for the RAM; a read is answered after at most 3 cycles plus
the wait. ``wstrb`` is honoured per byte. Software writes a slot only while no running
channel or pending job uses it; the hardware does not lock slots.

Acquisition code feeder
-----------------------

``acg_code_feed`` (one per acquisition code group) supplies one replica sample a cycle to a
group-correlator code chain: code chips at SPC samples per chip (1 .. 4), with BOC(1,1)
sub-chip sign for SPC = 2 or 4, generated from the same LFSR or memory source. Ports: ``CFG``;
``init_i`` with the job's code configuration (the code fields of ``acg_lane_cfg_t``) and the
start code index and sample-in-chip; ``adv_i`` (one sample), ``chip_o``; a memory-code
client port. The sweep order and the preload are specified in the acquisition chapter.

Error behaviour
---------------

* A reserved finger weight acts as 0 and sets CFG_ERR in the epoch record.
* CODE_LEN below 32, EPOCH_CHIPS below 32, a memory code longer than ``code_chips`` or a
  MEM_SLOT at or above ``code_slots``: the behaviour is undefined in data but never hangs;
  the channel unit refuses such a configuration at the commit (channel chapter, CFG_ERR).
* CODE_STEP = 0 is impossible (the loop clamps it to 1; the host value is checked at the
  commit).

Throughput and latency
----------------------

One word a cycle per lane (8 samples main, 4 smallest), no bubble at a slot change when the
next context was made ready during the previous slot (at least the context-load time, lane
chapter). Latency from ``adv_i`` to ``rep_valid_o``: 3 cycles. Memory-code RAM load: each lane
at most one RAM word per 8 cycles; with two lanes and the acquisition feeders (at most one
word per 64 cycles each, 16 groups) the RAM is at most 50% busy.

Assertions
----------

``swap_i`` only with a next context taken; ``adv_i`` only with an active context; the window
index ``8 + c[n] + o`` within 1 .. 24; at most one boundary per word; the memory reader's
FIFO never below the chips needed by a word (no underflow) and never written over 128 chips;
RAM grants one-hot; a granted read returns exactly one data word.

Cover points
------------

=============================== =======================================================
Name                            Event
=============================== =======================================================
cp_epoch_rollover_pos[0..7]     boundary word whose last epoch sample is at position
                                0 .. L - 1 (r - 1)
cp_code_wrap_in_word            CP_IDX wraps past CODE_LEN inside a word
cp_sec_wrap                     SEC_IDX wraps from SEC_LEN - 1 to 0
cp_spacing[0..4]                each delay-line spacing used
cp_weight_pm1, cp_weight_pm2    weights +-1 and +-2 used in one finger
cp_weight_reserved              a reserved weight configured
cp_lfsr_short_cycle             LFSR 1 restarted by SHORT inside a word
cp_lfsr_code_restart            both LFSRs restarted at the code start inside a word
cp_mem_wrap                     memory code wraps at CODE_LEN not a multiple of 64
cp_mem_rd_collision             both lanes request the code RAM in one cycle
cp_init_fast_forward            a start with fast-forward of more than 1,000 chips
cp_boc_half_chip                BOC second half-chip on early and late positions
=============================== =======================================================

Area
----

Cells and flops per part of ``acg_codegen`` in a generic Yosys synthesis with the hierarchy
kept (``yosys -p "read_slang --keep-hierarchy -G CFG=acg_pkg::ACG_CFG_SMALL -Irtl/common -f
rtl/common/common.f -f rtl/codegen/codegen.f --top acg_codegen; synth -top acg_codegen;
stat"``, ``_MAIN`` for the main configuration; no technology mapping). Before: each bank with
its own NCO, LFSR (multi-step advance, fast-forward, tap rows) and memory reader, and the
generator's C1. Now: the banks keep registers, the INIT feedback bits and their memory
readers; one NCO, one LFSR advance and one channel-start run serve both, and the tap rows of
a taken context are computed once.

Cells (flops), smallest configuration:

================================================ ================ ================
Part, smallest                                   before           now
================================================ ================ ================
LFSR multi-step advance, C1 (per bank before)    2 x 7,285 (324)  2,217 (0)
LFSR channel-start run, 8 chips a cycle          (in the above)   1,754 (0)
code NCO, C0 (per bank before)                   2 x 3,779 (200)  2,806 (0)
memory reader, per bank                          2 x 2,508 (227)  2 x 2,375 (227)
bank registers, preparation and sequence         2 x 1,278 (471)  2 x 2,605 (873)
delay line (C1 positions), bank selects, tap-row 5,308 (520)      3,712 (512)
terms, pipeline and output registers
finger combiner, C2                              2,348 (0)        2,416 (0)
whole                                            37,356 (2,964)   22,865 (2,712)
================================================ ================ ================

Cells (flops), main configuration:

================================================ ================ ================
Part, main                                       before           now
================================================ ================ ================
LFSR multi-step advance, C1 (per bank before)    2 x 7,109 (324)  4,604 (0)
LFSR channel-start run, 8 chips a cycle          (in the above)   1,749 (0)
code NCO, C0 (per bank before)                   2 x 6,815 (266)  5,273 (0)
memory reader, per bank                          2 x 2,505 (227)  2 x 2,510 (227)
bank registers, preparation and sequence         2 x 1,436 (583)  2 x 3,520 (1,179)
delay line (C1 positions), bank selects, tap-row 10,402 (870)     7,569 (858)
terms, pipeline and output registers
finger combiner, C2                              9,180 (0)        9,155 (0)
whole                                            55,312 (3,670)   40,409 (3,670)
================================================ ================ ================

The bank registers now include the NCO state, step multiples, LFSR state and tap rows that
were counted with the NCO and LFSR before. The bank selects are the 2-to-1 multiplexers that
give the shared NCO, advance, start run and combiner the registers of their bank; with the
delay-line chip selects they are the 1,623 two-input multiplexers of the generator module's
own cells in the smallest configuration. Flattened (the same run without
``--keep-hierarchy``): smallest configuration 34,329 cells and 2,932 flops before, 21,519
and 2,624 now; main 38,811 cells and 3,543 flops now. With the ASAP7 flow (``make synth
SYN_CFG=small SYN_UNITS=codegen SYN_STAGE=1_synth SYN_CORES=2``): 43,737 cells and 2,933
flops before; the present design was not run with this target. In the main configuration
the lane run (``make synth SYN_CFG=main SYN_UNITS=lane SYN_CORES=2``, the lane's generator)
gives 65,673 cells and 3,591 flops before, 52,881 and 3,535 now, with the worst setup slack
of the lane run at the floorplan stage +5.7 ps (on the generator's C0 paths, the end of
the repair; +554.7 ps before the sharing): 409.2 MHz is met, with little margin
(doc/known_issues.rst). The budget of the smallest configuration is 12,000 cells;
doc/known_issues.rst lists what remains.

Status
------

Built (``rtl/codegen``) and tested by ``test_codegen`` against the reference model; wired
into ``acg_top`` inside each lane, with the memory-code RAM. The acquisition code feeder
(``acg_code_feed``) is built but has no user until the acquisition engine exists.

Clarifications
--------------

Readings chosen by the RTL (``rtl/codegen``) where this chapter leaves a point open:

* Modules. Besides the table above: ``acg_code_ctx`` (one context bank: the registers of
  the configuration, code NCO, dual LFSR and window, the LFSR prepared terms, the memory
  reader and the preparation sequence; the generator has two), ``acg_code_lfsr_ffwd``
  (the channel-start run, one per generator), ``acg_code_nco`` (C0, one per generator: the bank of the word is
  selected at its inputs), ``acg_code_comb`` (C2 combiner) and ``acg_codegen_pkg`` (sizes,
  bank states, the tap-row function, the write-back and feeder structs). The context
  layouts are those of ``acg_pkg``.
* Shared logic and the swap. The banks hold registers only, besides their preparation
  (step multiples, remainders, INIT feedback bits). The tap rows and the short-cycle pattern
  of a context are computed once in the generator from ``nxt_cfg_i`` and registered by the
  bank that takes it (one take a cycle); the channel-start run of the bank in BANK_FFWD goes
  through the generator's one ``acg_code_lfsr_ffwd`` (one context is prepared at a time: a
  context is taken only while no other next context is held). C0 of a word reads the NCO registers of bank
  ``swap_i ? ready bank : active bank`` through one 2-to-1 select ahead of the phase adders,
  and that bank loads the NCO state after the word at the clock edge. C1 reads the LFSR
  registers, prepared terms, window and memory chips of the bank of the word in C1 (a
  register, ``c1_bank_q``), and that bank loads the LFSR state and window after the word.
  Each stage thus changes bank when the first word of the new slot reaches it: in the swap
  cycle C0 works for the new context while C1 still advances the old one, whose registers
  then hold its state after its last word for the write-back in C2 (the bank drains for two
  cycles before it is free). The next context is prepared in the other bank while the
  active one runs; the shared logic never serves two words in one cycle, since one word
  enters C0 and one is in C1 a cycle.
* Next-context handshake. The generator registers ``nxt_state_i`` and ``nxt_cfg_i`` in the
  first cycle in which ``nxt_valid_i`` is high, a bank is free and no other next context is
  held; ``nxt_ready_o`` rises when the context is prepared and stays high until ``swap_i``.
  The lane holds the context until ``nxt_ready_o`` and keeps ``nxt_valid_i`` low in the
  cycle after ``swap_i`` unless it presents a new context; a swapped-out bank is free again
  3 cycles after the swap. ``swap_i`` without ``adv_i`` makes the context active with no
  word.
* Preparation time. A taken context (cycle T, which registers the tap rows) spends T + 1
  and T + 2 on the step multiples, the remainders REM and CODE_LEN - CP_IDX, the INIT
  feedback bits and the start position. An LFSR context without INIT_PENDING is ready in
  T + 3; with INIT_PENDING in T + 3 + N (N the start-run cycles under Channel start, X =
  (P - 8) mod CODE_LEN), so at most T + 1,288 for a 10,230-chip code. A memory context is ready when its reader holds more than 64 chips (with
  INIT_PENDING after the 32 window chips have been taken from it, L a cycle).
* Memory context without INIT_PENDING: the window comes from the context and the reader
  starts at the head, (CP_IDX + 24) mod CODE_LEN. The LFSR fields of a memory context are
  written back as loaded.
* LFSR counters. A counter counts the chips since its register's last restart, a code
  restart included; with SHORT = 0 it equals the head's code index. State and counters in
  the context and in the write-back are those of the head index (CP_IDX + 24) mod CODE_LEN.
* LFSR multi-step. ``acg_code_lfsr_adv`` computes the function of the step chain without
  the chain: tap rows prepared with the context (``acg_code_lfsr_prep``) give the feedback
  bit of each step 1 .. STEPS as one parity of at most 14 bits over the present state;
  restarts (code start, short cycles, several in one word when SHORT < STEPS) select states
  of the INIT sequence, whose first STEPS feedback bits are also prepared. The channel-start
  run needs no INIT sequence: it stops each cycle at the next restart.
* End-of-slot state. ``wb_code_o`` (``acg_cg_wb_t``: CP_FRAC, CP_IDX, SEC_IDX, EP_CHIP,
  window, both LFSR states and counters, CFG_ERR) is registered with ``rep_valid_o`` of each
  word and holds the state after that word, after r samples for a boundary word, until the
  next word leaves; the lane takes it with the slot's last replica. CFG_ERR is high when a
  tap of one of the context's first ``CFG.num_fingers`` fingers has a reserved weight.
  CODE_STEP is not changed by the generator and is not in it.
* ``bpos_o`` is r with ``close_o`` and L otherwise; ``mask_o[n]`` is ``n < bpos_o``.
* Window index: with c[n] <= L - 1 and o in -7 .. 8 the index is 1 .. 23 (asserted within
  1 .. 24).
* Memory reader: "at most 64 chips buffered" counts the word in flight, so a request may
  follow a short word (the code's last word) at once; one word is in flight at a time.
  Inside a generator the active context's reader has the RAM client first.
* Memory-code RAM: read clients 0 .. ``num_lanes`` - 1 are the lanes, client ``num_lanes``
  the acquisition port. The read data bus is shared; ``rd_rvalid_o[i]`` is the registered
  grant. Host window: with no wait, a read is answered in cycle 3 and a write in cycle 4 after
  the cycle in which the request is seen; an offset past the code memory answers err = 1 in
  the next cycle without a RAM access. A MEM_SLOT at or above ``code_slots`` reads slot 0,
  and a memory CODE_LEN above ``code_chips`` wraps inside the slot (never outside the RAM).
* ``acg_code_feed`` (ports not fixed by the acquisition chapter): ``init_valid_i`` with
  ``acg_feed_init_t`` (code fields, SPC 1 .. 4, start code index and sample in chip)
  restarts it; ``ready_o`` after the LFSR fast-forward from code index 0
  (3 + ceil(start / 8) cycles) or the reader prefill; ``chip_o`` is the present sample and
  ``adv_i`` moves to the next one, code index increasing with wrap at CODE_LEN; the BOC(1,1)
  sign is the chip's second half for SPC = 2 (sample 1) and SPC = 4 (samples 2, 3) and is
  not applied for SPC = 1 or 3.

Two-component channels (specified, not built)
---------------------------------------------

This section specifies the second code of a two-component channel. It is not built in the
RTL: ``rtl/codegen`` generates one code per channel, and doc/known_issues.rst lists the
feature as not built. The reference model implements it (``acg_model.codegen``: ``Code2Cfg``,
``word2``; ``acg_model.codes``: secondary codes).

Components. GPS L5, Galileo E5a and Galileo E1 OS each send a dataless *pilot* and a *data*
component on one carrier and one code clock. A two-component channel (COMP_MODE = 2)
correlates both in the same lane pass:

* component P, the pilot: the existing code fields (CODE_SRC, MEM_SLOT, L1_*, L2_*, BOC_EN,
  SEC_EN, SEC_LEN, SEC_CODE, SEC_IDX). The carrier loop tracks it.
* component D, the data component: the new fields below, with their own primary code,
  secondary code and secondary index.
* shared by both: the code NCO (CP_FRAC, CP_IDX, EP_CHIP, CODE_STEP), CODE_LEN, EPOCH_CHIPS,
  SPACING and so the delay-line offsets ``o`` and half-chip bits ``h`` of every position.

COMP_MODE (2 bits): 0 one component (the behaviour of the sections above, unchanged);
2 pilot and data; 1 and 3 reserved: an invalid configuration for the channel unit's check at
START and at a commit (STATUS.CFG_ERR, channel chapter; the register chapter's section
*Two-component channels* lists the added checks). GPS L1 C/A channels keep COMP_MODE = 0.

Second-code fields (configuration, active and shadow bank):

============== ====== ======================================================================
Field          Bits   Meaning
============== ====== ======================================================================
CODE2_SRC      1      source of the D primary code: 0 dual LFSR (L1B, L2B), 1 memory slot
MEM_SLOT2      6      memory-code slot of the D primary code (CODE2_SRC = 1)
L1B_*          4 x 14 first register of the D pair: FB, OUT, INIT, SHORT, encoded as L1_*
                      (bit j - 1 stands for stage j)
L2B_*          4 x 14 second register of the D pair: FB, OUT, INIT, SHORT, encoded as L2_*
BOC2_EN        1      BOC(1,1) subcarrier on D (Galileo E1: BOC_EN = BOC2_EN = 1)
SEC2_EN        1      D has a secondary code (SEC2_CODE, SEC2_LEN)
SEC2_LEN       5      D secondary code length, 1 .. 31, code 0 means 32
SEC2_CODE      32     D secondary code, chip k at bit k (1 means -1)
SEC2_OFS       5      D secondary index at the pilot's secondary index 0 (below)
DROT           2      carrier phase of D relative to P, in quarter turns (loop-engine chapter)
FCOMP          8      bit f: finger f correlates against D (lane chapter)
============== ====== ======================================================================

The D primary code p2[i] follows section *Primary code chips* of the formats chapter with the
D fields in place of the P fields (the L1B, L2B registers restart from their INIT at i = 0 and
at their SHORT like L1, L2; a memory code is bit i of slot MEM_SLOT2). The D code has the same
CODE_LEN as P: the supported pairs are codes of equal length and chip rate.

Second-code state (dynamic context, written back with the state):

============== ====== ======================================================================
Field          Bits   Meaning
============== ====== ======================================================================
CHIP_WIN2      32     W2[j] = p2[(P - 8 + j) mod CODE_LEN], the D window (convention above)
LFSR1B, LFSR2B 2 x 14 D register states at the generator head (P + 24) mod CODE_LEN
LFSR1B_CNT     14     chips since D register 1's last restart (as LFSR1_CNT)
LFSR2B_CNT     14     chips since D register 2's last restart (as LFSR2_CNT)
SEC2_IDX       5      index of the current primary period in the D secondary code
SEC2_VALID     1      SEC2_IDX is aligned to the transmitted D secondary code
============== ====== ======================================================================

Delay line of D. For position k and sample n, with ``o``, ``h``, ``i`` and ``c[n]`` as in the
formats chapter (section *Replica delay line*):

::

    s2[n]    = SEC2_IDX, plus one (SEC2_IDX + 1 == SEC2_LEN' ? 0 : SEC2_IDX + 1)
               if P + c[n] >= CODE_LEN                  # SEC2_LEN' = SEC2_LEN, 0 read as 32
    sec2     = SEC2_EN and SEC2_VALID and SEC2_CODE[s2[n]]
    boc2     = BOC2_EN and h
    r2[k][n] = p2[i] XOR sec2 XOR boc2                   # 1 means -1

SEC2_IDX advances with the same primary-code wrap as SEC_IDX (section *Code NCO* of the
formats chapter): ``wrap ? (SEC2_IDX + 1 == SEC2_LEN' ? 0 : SEC2_IDX + 1) : SEC2_IDX``, a
compare and an increment, no modulo. Until SEC2_VALID is set the D replica carries no
secondary chip: the D prompt then shows the D secondary code's signs epoch by epoch.

Secondary codes of the supported signals (chip 0 first; 1 means -1):

============ ========= ====== ===================================== ========================
Signal       Component Length Code                                  Field
============ ========= ====== ===================================== ========================
GPS L5       Q5, P     20     NH20 = 00000100110101001110           SEC_CODE, SEC_LEN 20
GPS L5       I5, D     10     NH10 = 0000110101                     SEC2_CODE, SEC2_LEN 10
Galileo E5a  E5a-Q, P  100    per satellite (ICD table)             SEC_CODE, SEC_LEN 100
Galileo E5a  E5a-I, D  20     CS20 = hex 842E9                      SEC2_CODE, SEC2_LEN 20
Galileo E1   E1-C, P   25     CS25 = hex 380AD90, first 25 bits     SEC_CODE, SEC_LEN 25
Galileo E1   E1-B, D   none   -                                     SEC2_EN = 0
============ ========= ====== ===================================== ========================

The GPS codes are those of the GPS L5 interface specification (IS-GPS-705, Neuman-Hofman
codes); the Galileo codes those of the Galileo OS signal-in-space ICD (secondary codes
table). Every D secondary code of the supported signals has at most 20 chips, so SEC2_CODE
has 32 bits and SEC2_LEN 5; the pilot's codes of up to 100 chips stay in the 128-bit
SEC_CODE. Properties that the design relies on, computed by the model's self-check
(``codes.sec_code_properties``): the peak aperiodic autocorrelation sidelobe is 2 for NH10,
NH20 and CS25 and 4 for CS20; the smallest Hamming distance between a code and any of its
non-zero cyclic shifts is 4 (NH10), 8 (NH20), 12 (CS25) and 8 (CS20), and between a code and
the complement of any cyclic shift 4, 8, 11 and 8. The pilot's secondary synchronization
(lock chapter) is therefore unique with SC_ERR at most 1 for NH10, 3 for NH20 and CS20 and 5
for CS25. The E5a-Q codes are not typed into the model (the model uses a 100-chip memory code
for them, and doc/known_issues.rst says so).

Secondary phase of D. The pilot's secondary synchronization (lock chapter) gives the D code
phase: the write-back that resets SEC_IDX to 0 (``sec_reset``) also sets ``SEC2_IDX =
SEC2_OFS`` and ``SEC2_VALID = 1`` at the same epoch start. SEC2_OFS is the D secondary index
in the primary period whose pilot secondary index is 0. For GPS L5 and Galileo E5a both
secondary codes restart at every common period start of the message frame, so SEC2_OFS = 0
(D index = P index mod SEC2_LEN: the pilot's period of 20 or 100 primary periods is a whole
number of D periods of 10 or 20); E1-B has no secondary code. A START or handover clears
SEC2_VALID and SEC2_IDX.

BOC on both. The BOC(1,1) bit of each position, ``h`` of the shared delay line, applies to P
with BOC_EN and to D with BOC2_EN. Galileo E1 sets both (the E1 OS signal is modelled as
BOC(1,1), as in the signal generator).

Finger combiner. Each finger takes all four taps from one component: ``FCOMP[f] = 0`` reads
``r[POS_t][n]``, ``FCOMP[f] = 1`` reads ``r2[POS_t][n]``; the weights and the sum are those of
section *Finger functions* of the formats chapter. The correlator thesis describes a delay
line from which each finger selects its replica independently (Eerola, Design and Silicon
Area Optimization of Time-Domain GNSS Receiver Baseband Architectures, section 4.2.4,
Table 10, the delay-selection case); the component bit extends the selection to a second
delay line. In the combiner the bit is the top bit of a 5-bit position ``{FCOMP[f], POS_t}``
into the 32 position chips of the sample: one more 2-to-1 level in front of each tap's
16-to-1 select.

Settings per signal (the model's ``codegen.dual_settings``):

============= ============== =============== ====== ==== =========================================
Signal        P code         D code          BOC    DROT Epoch, symbols
============= ============== =============== ====== ==== =========================================
Galileo E1    E1-C, memory,  E1-B, memory,   both   2    4 ms (EPOCH_CHIPS = CODE_LEN = 4092);
B/C           CS25           no secondary                one 250 sps symbol per epoch
GPS L5        Q5, LFSR,      I5, LFSR,       none   3    1 ms; 100 sps, one symbol per NH10 period
              NH20           NH10
Galileo E5a   E5a-Q, LFSR,   E5a-I, LFSR,    none   3    1 ms; 50 sps, one symbol per CS20 period
              100-chip       CS20
GPS L1 C/A    C/A            -               -      -    COMP_MODE = 0
============= ============== =============== ====== ==== =========================================

DROT is the phase of the D carrier ahead of the P carrier in quarter turns: E1-B enters the
E1 OS signal with the opposite sign of E1-C (half a turn, DROT = 2); the L5 and E5a pilots
are in quadrature ahead of the data (``s = d + j p``: the data a quarter turn behind the pilot,
DROT = 3). The loop engine applies it (loop-engine chapter).

Context cost. Per channel the dynamic context grows by the second-code state: 32 + 2 x 14 +
2 x 14 + 5 + 1 = 94 bits, held in a ninth state word (``acg_lane_state2_t``, 128 bits, 34
reserved). The configuration grows by the D code fields: 49 bits in the reserved top of lane
beat 0 (SEC2_CODE, SEC2_LEN, SEC2_OFS, SEC2_EN, BOC2_EN, CODE2_SRC, COMP_MODE, DROT), FCOMP
(8 bits) in the reserved top of lane beat 4 and a new configuration word
(``acg_comp2_cfg_t``: the L1B and L2B fields, 112 bits, MEM_SLOT2 and the loop engine's data
finger selects). Word layouts are in the register chapter's section *Two-component channels*.
Inside the generator each of the two context banks grows by the D window (32), the D LFSR
states and counters (56), SEC2_IDX and SEC2_VALID (6), the D secondary configuration (39)
and the D pair's prepared terms and INIT feedback bits (as many as the P pair's); each bank
gets a second memory reader (128-chip FIFO). Shared logic added once per generator: a second
LFSR multi-step advance and a second channel-start run (the two pairs run in parallel, so the
start time N is that of the longer pair and unchanged: at most 1,288 cycles for a 10,230-chip
code), the D positions of C1 (16 L more registered bits) and the component select of C2.
Estimated from the area table above (main configuration, generic synthesis, not measured):
about 4,600 cells for the second advance, 1,750 for the second start run, 5,000 for the two
readers, 3,000 for the bank registers, 3,800 for the D positions and 2,700 for the combiner's
component selects: about 21,000 cells more than the present 40,409.

Context-load bound. A two-component load carries two more words than today: state word 8
(``acg_lane_state2_t``) and the bank's configuration word ``acg_comp2_cfg_t``, 14 words in
all. In the main configuration both words are in a component-2 RAM of the channel unit
(``acg_ram_1r1w``, 384 x 128: the state word and the two banks' configuration words per
channel, 49,152 bits) with its own read port, and they reach the lane on a second context
beat port (``ctx_beat2_i``) in parallel with the ordinary beats: the load time stays 15
cycles without contention (17 at an epoch start), at most 26 with the other lane's load, and
the lane's ordinary 12 beats still end in T + 14 after a swap in T (lane chapter), so the
load stays hidden behind a 16-word slot. In the smallest configuration the state and
configuration share one RAM and one read port: the two words are read there (state word 8 c
+ 7 and configuration word 7 of the bank, unused today), serially after the ordinary 12, so
its load takes 2 cycles more (17 without contention); a 16-buffer-word slot lasts 32 lane
cycles at L = 4, so the load is still hidden. The write-back sends 8 state beats instead of
7 for a two-component channel.

Memory-code RAM load. With both components from memory (Galileo E1) a lane's active context
reads two 64-chip words per at most 8 cycles: two lanes 4 words per 8 cycles, with the 16
acquisition feeders at most 0.75 of the RAM's cycles (0.5 before). A lane reader's request
waits for at most three other lane readers; its FIFO holds 64 chips of margin, 8 cycles at
the maximum of 8 chips a cycle, so no reader underflows. At the target sample rate of E1,
4.092 Msps (2 chips a word), each reader needs one word per 32 cycles.

Checked on the reference model (``dv/tests/test_dual_model.py``, one run, all passing):
``test_dual_sec_codes`` (the properties above, from the typed-in codes), ``test_dual_second_code``
(the D LFSR pair programmed with the GPS L5 XA and XB registers and with the Galileo E5a
registers gives the codes of the independent generator of ``acg_model.codes``; the second
memory slot; the D window of the context) and the correlation checks of the lane chapter's
section *Two-component channels*.

Assertions to add when built: a finger with FCOMP set only with COMP_MODE = 2; SEC2_IDX below
SEC2_LEN'; the D window index within 1 .. 24 (as P); both start runs done before
``nxt_ready_o``. Cover points: cp_dual_sec2_wrap (SEC2_IDX wraps), cp_dual_sec2_align (a
context loaded with SEC2_VALID newly set), cp_dual_fcomp_mixed (fingers on both components in
one context), cp_dual_both_memory (both readers active in one slot).
