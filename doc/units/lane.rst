Correlator lane
===============

A correlator lane (``rtl/lane``, top module ``acg_lane``) correlates one channel at a time
against the band-buffer samples: code wipe-off on a word of samples a cycle, pre-integration
and decimation, carrier mixing at the word rate, per-finger accumulation (the rearranged,
time-multiplexed correlator: Eerola, Design and Silicon Area Optimization of Time-Domain GNSS
Receiver Baseband Architectures, section 4.2.3). The main configuration has two lanes of 8
samples a cycle, the smallest one lane of 4. Channels share the lanes in *slots* granted by
the scheduler; the channel context is loaded from and written back to the channel unit's
state RAM with no bubble between slots. The arithmetic is fixed in the chapter *Numeric
formats and record layouts*; this chapter gives structure, interfaces, timing and budgets.

.. contents::
   :local:

Function
--------

* Take a slot grant (channel, band, start sample index, words) from the scheduler, one slot
  ahead of the running one.
* Load the slot's context (dynamic state and lane configuration) from the channel unit while
  the previous slot runs; prepare the code generator's next context.
* Open the slot's sample stream on the lane's sample-buffer read port.
* Per word: replica generation (code generator), code wipe-off, pre-integration over the word
  (decimation by L), carrier mixing with the sin/cos value at the word's centre, per-finger
  accumulation.
* End the slot at the epoch boundary (the code generator finds the sample; the rest of the
  word is masked and the rest of the stream drained) or at the stream's last word.
* At an epoch boundary send the epoch-close message to the loop engine.
* Write the context back to the channel unit and report the slot's end to the scheduler.
* An overrun word from the buffer, or an overrun slot from the scheduler, closes the open
  epoch with the OVERRUN flag and stops the channel.

Modules
-------

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_lane           top: instances, slot control (grant, stream, drain, swap, close credit)
acg_lane_ctx       active register, write-back register and beat sender, epoch-close message
acg_lane_load      next-slot register and context load: grant, context request, assembly of
                   the channel unit's beats into the next context, code-generator offer,
                   finger-weight check (instanced in ``acg_lane_ctx``)
acg_codegen        code generator (stage 1; chapter *Code generator*)
acg_lane_wipe      stages 2 and 3: sample levels, finger products, masked sums over the word
acg_lane_mix       carrier NCO, sin/cos table, stage 4 mixing
acg_lane_acc       stage 5: rounding, saturating accumulators, epoch-close message
================== ==============================================================================

Parameters
----------

``CFG`` (``acg_pkg::acg_cfg_t``), ``LANE`` (lane index, 0 .. ``CFG.num_lanes`` - 1).
``L = CFG.lane_smp``, ``F = CFG.num_fingers``. Elaboration check ``acg_pkg::cfg_ok(CFG)``.

Ports
-----

All signals in the core clock domain. Types are the proposed package types below and
existing ``acg_pkg`` types.

===================== ==== ============================ ==========================================
Port                  Dir  Type                         Function
===================== ==== ============================ ==========================================
*Clock and reset*
clk_i                 in   1                            core clock (gated by CG_EN.LANE<n>)
rst_ni                in   1                            active-low asynchronous reset
test_en_i             in   1                            test mode: forces both of the lane's
                                                        clock gates open
*Slot grant*
grant_valid_i         in   1                            a grant is offered
grant_ready_o         out  1                            the lane's next-slot register is free
grant_i               in   ``acg_slot_grant_t``         channel, generation, band, start, words,
                                                        kind, cont
done_o                out  ``acg_slot_done_t``          valid for one cycle at the end of a slot
                                                        (after the write-back is accepted)
*Context*
ctx_req_valid_o       out  1                            load request for the next slot
ctx_req_ready_i       in   1                            request accepted
ctx_req_o             out  ``acg_ctx_req_t``            channel, generation, lane
ctx_beat_i            in   ``acg_ctx_beat_t``           context beats (valid only; the lane
                                                        always takes them)
wb_valid_o            out  1                            write-back beat offered
wb_ready_i            in   1                            beat accepted
wb_o                  out  ``acg_ctx_wb_t``             write-back beat
*Sample buffer*
sb_cmd_valid_o        out  1                            stream command (read port LANE)
sb_cmd_ready_i        in   1
sb_cmd_o              out  ``acg_sbuf_cmd_t``           band, start, words, cont
sb_data_valid_i       in   1                            aligned word
sb_data_ready_o       out  1                            the lane takes the word
sb_data_i             in   ``acg_sbuf_data_t``          8 samples, overrun, last
*Epoch close*
close_valid_o         out  1                            epoch-close message offered
close_ready_i         in   1                            accepted
close_o               out  ``acg_epoch_close_t``        finger sums, time tag, NCO words, flags
*Code RAM client*
mem_*                 -    see code generator           one client port of ``acg_code_ram``
*Status*
busy_o                out  1                            lane busy this cycle (definition below)
word_o                out  1                            a sample word entered stage 1 this cycle
active_o              out  1                            the lane has work (below); holds the
                                                        lane's unit clock gate open
===================== ==== ============================ ==========================================

Type parameters: ``grant_t`` (``acg_slot_grant_t``), ``done_t`` (``acg_slot_done_t``),
``ctx_req_t`` (``acg_ctx_req_t``), ``ctx_beat_t`` (``acg_ctx_beat_t``), ``wb_t``
(``acg_ctx_wb_t``), ``sb_cmd_t`` (``acg_sbuf_cmd_t``), ``sb_data_t`` (``acg_sbuf_data_t``),
``close_t`` (``acg_epoch_close_t``), each defaulting to the ``acg_pkg`` type; the lane's
modules take the ones they use. The fields the lane reads and writes are those of the
``acg_pkg`` types.

Clocks. The lane gates ``clk_i`` twice (lane idle gating, power chapter *Clock gates*), with
two ``acg_clock_gate`` cells fed from ``clk_i`` side by side; ``test_en_i`` forces both open:

* Context clock (``clk_lane``, gate ``u_cg_ctx``): the context registers (``acg_lane_ctx``
  and ``acg_lane_load``: next, active and write-back contexts), stage 1 (the code generator
  with its memory-code readers, the boundary finder, the carrier NCO and table-index pipeline
  of ``acg_lane_mix``, the sample registers), the slot control and the enable registers of
  both gates. Its enable in cycle k is ``active_o or dp_en or grant_valid_i`` (``dp_en``: the
  datapath gate's enable register), so the registers get the edge that ends cycle k in every
  cycle in which the lane has work or is offered a grant, and no edge while it idles between
  slots; a reset-hold register also keeps it open during reset and in the cycle after the
  release, as the unit gates are (power chapter), so the registers and checks on this clock
  have an edge with their reset values.
* Datapath clock (``clk_dp``, gate ``u_cg_dp``): stages 2 to 5 (``acg_lane_wipe``, the COS/SIN
  and stage-4 registers of ``acg_lane_mix``, ``acg_lane_acc``); out of reset its gate cell is
  enabled in cycle k exactly when a word entered stage 1 in one of the cycles k - 6 .. k - 3,
  so each word gets the four edges that register it in stages 2 to 5. The reset-hold register
  also keeps this gate open during reset and in the cycle after the release, so the stage
  valids on this clock have an edge with their reset values.

No transfer is lost to the context gate: every input the lane's registers take (grant,
context request acceptance and beats, stream command acceptance, sample words, write-back and
close acceptance, code-RAM grant and returning word) arrives only in a cycle in which the
enable is high, because it answers a request the lane holds in a register (counted in
``active_o``) or is the grant itself (asserted: no transfer while the enable is low). A
prefetched context and a grant are therefore taken in the same cycles as with a free-running
clock: the slot sequence, the swap without a bubble and the context-load bound are unchanged.
The code generator's memory-code requests (``mem_req_o``, also for the refill of an active
bank after its slot has ended) and the returning word (``mem_rd``, the cycle after a grant)
hold the gate open, and the end-of-slot code state and write-back are covered by the ended
slot's terms. The enable is an OR of lane registers, of ``mem_req_o`` (a compare of
code-generator registers) and of the scheduler's grant register; it must settle within one
cycle before the gate cell's clock-gating setup, a check of ``make synth`` for the lane unit
(integration chapter, Synthesis).

``active_o`` is high while the lane has a slot active, drained or granted (``busy_o``), an
ended slot waiting for or in the write-back register (until its last beat and its close
message are accepted, and in the cycle of ``done_o``), a word in C1 .. stage 5 or a slot end
on its way to the write-back register, a stream command accepted for the next slot, or a
code-RAM read requested or returning. It is formed from the lane's registers and
``mem_req_o`` only, so it is stable while the lane's clocks are stopped.

Slot sequence
-------------

A lane holds at most two slots: the *active* slot and the *next* slot.

1. Grant. ``grant_ready_o`` is high while the next-slot register is empty. A grant is never
   for the channel of the active slot (the scheduler keeps a granted channel out of the
   eligible set until its slot has ended; asserted).
2. Context load. In the cycle after the grant the lane requests the context. The channel
   unit sends 7 state beats (index 0 .. 6) and 5 lane-configuration beats (index 8 .. 12);
   at an epoch start it applies the NCO write-back and any host commit first (channel
   chapter). The lane assembles them in the next-context register and hands them to the
   code generator, which loads its next context (memory-code prefetch, or LFSR
   fast-forward for a context with INIT_PENDING).
3. Stream. The lane issues the next slot's sample-buffer command as soon as the port accepts
   it, which the sample buffer allows once the active stream has requested its last entry,
   while its last words are still being delivered (chapter *Sample buffer*, command
   acceptance), so the next slot's first word can follow the active slot's last word with no
   idle cycle. The command's band, start, words
   and ``cont`` are the grant's: with ``cont = 1`` (the slot continues the channel's previous
   slot, scheduler chapter, Continuation) a segment that starts exactly at the slot's first
   sample makes the first word an overrun word. A grant of kind OVERRUN has no stream.
4. Swap. The next slot becomes active in the cycle in which its first sample word enters
   stage 1, when (a) the active slot has ended at stage 1, (b) the code generator's next
   context is ready, (c) a close credit is free (below) and (d) the write-back register has
   sent all beats of the slot before the active one (it receives the active slot's state).
   The code generator's ``swap_i`` is given in that cycle.
5. Words. One buffer word enters stage 1 per lane cycle in the main configuration; in the
   smallest configuration (L = 4) a buffer word is two lane words (samples 0 .. 3, then
   4 .. 7) and ``sb_data_ready_o`` is high every second cycle.
6. Boundary. The code generator finds the boundary in C0, the cycle in which the boundary
   word enters. ``sb_data_ready_o`` is registered and low from the next cycle for stage 1;
   the remaining words of the stream (up to the one with ``last``) are taken and discarded,
   one a cycle (drain). Nothing after the boundary word enters stage 1.
7. End. A slot ends at stage 1 with its boundary word, with its stream's last word, or with
   an overrun word (not accumulated). The state after the last word (code generator
   end-of-slot state, carrier phase, next sample index) goes to the write-back register; the
   accumulators join it when the slot's last word has left stage 5 (the first word of the
   next slot reaches stage 5 in the cycle after, and the accumulator register then starts
   from the next context's values).
8. Close. If the slot closed an epoch (boundary or overrun), the epoch-close message is
   formed from the final accumulators and the boundary state and offered to the loop
   engine; its credit was reserved at the swap.
9. Write-back. The write-back register sends 7 state beats. With ``closed = 1`` the state
   holds zero accumulators, EPOCH_CNT + 1, EP_START = 1 and FIRST = 0; otherwise the running
   accumulators. After the last beat is accepted, ``done_o`` reports the channel, the next
   sample index, ``closed`` and ``overrun`` to the scheduler.

Close credit: the loop engine's input FIFO for this lane has 2 entries; the lane keeps a
credit counter (2 at reset, minus 1 at each swap, plus 1 when a slot ends without closing or
its close message is accepted). A slot starts only with a credit, so a close message never
waits for space inside the pipeline; a stall, if any, happens before the swap and is counted
as busy.

Next sample index (in ``done_o`` and the state): the band sample index of the last lane word's
first sample plus L, or plus r for a boundary word; for a slot ended by an overrun word, the
index of that buffer word's first sample. For a boundary word this is the boundary sample
index, which is the epoch's TAG_SIDX.

Overrun. A buffer word with ``overrun = 1`` ends the stream (the buffer sends it as the last
word): the lane does not accumulate it, closes the epoch with OVERRUN, and reports
``overrun`` in ``done_o``; the scheduler stops the channel. A grant of kind OVERRUN loads the
context, opens no stream, and closes the open epoch the same way with the accumulators as
loaded.

Pipeline
--------

One lane word a cycle, no stall after stage 1 (every stage has fixed latency). Entry cycle t:

====== ======= ===============================================================================
Cycle  Stage   Work
====== ======= ===============================================================================
t      1 (C0)  code NCO phases, boundary position; carrier centre phase PC and index k,
               carrier phase advance (from the multiples ``n * CAR_FW``, n = 1 .. 8, loaded
               with the context); sample word registered
t + 1  1 (C1)  delay-line positions and chips (code generator)
t + 2  1 (C2)  finger functions R[f][n] (code generator)
t + 3  2       sample levels, products ``u = x * R`` for F fingers, L samples, I and Q (5 by
               5 bits, 8-bit results); mask applied
t + 4  3       pre-integration: per finger and component an L-input adder tree (11 bits)
t + 5  4       COS[k], SIN[k]; MI, MQ per finger (four 11 x 8 multiplies, two adds; 19 bits)
t + 6  5       ``ACC = ssat_32(ACC + rhu(M, 7))`` per finger and component; SAT flags
====== ======= ===============================================================================

Latency from a word's entry to its accumulation: 7 cycles. The active context's NCO fields
update in C0 every word; a boundary word leaves the state of the boundary sample.

Timing at 409.2 MHz (2.444 ns): C0 has eight 35-bit adds in parallel (one add and a compare
each, about 1.3 ns); stage 4 one 11 x 8 multiply and one add (about 1.6 ns); stage 5 the
rounding add folded into a 32-bit add and the saturation select (about 1.6 ns).

State and storage
-----------------

The lane has no RAM. It holds three context registers: *active* (NCO, code generator and
accumulators in use), *next* (assembled from the channel unit's beats), *write-back* (the
ended slot's state, sent back in beats). Per-channel state lives in the channel unit's state
RAM in the layout of ``acg_lane_state_t``; the configuration in the layout of
``acg_lane_cfg_t``.

Beat layout: RAM beat b of a struct holds its bits ``[128 b + 127 : 128 b]`` (the packed
struct's least significant bits in beat 0), zero-extended at the top.

Error behaviour
---------------

* Overrun (above): the epoch is closed with OVERRUN, the channel stops, the record shows it;
  no sample of an overwritten or discontinuous buffer word is ever accumulated.
* A grant for the active channel, a context beat while no load is pending, or a ``words`` of
  0 on a NORMAL grant are protocol errors (asserted).
* Accumulator saturation: sticky per finger per epoch, reported (SAT).
* Reserved finger weight: CFG_ERR in the record (code generator).

Throughput and busy budget
--------------------------

Busy definition (``busy_o``, counted by the scheduler's LANE_BUSY counter): a lane is busy in
a cycle in which it has an active slot (from the swap to the cycle the slot's last word or
last drained word is taken from the buffer) or a granted next slot that has not yet started.
It is idle otherwise.

Costs per slot beyond one cycle per buffer word (main configuration):

* stream restart: the sample buffer accepts the next command in the cycle after the active
  stream's last word is taken and delivers its first word 7 or 8 cycles after acceptance:
  about 9 cycles per slot;
* drain: the scheduler requests one margin word past the estimated boundary: at most 1
  discarded word per epoch when the estimate is exact;
* the boundary word is read twice (by the closing slot and by the next epoch's first slot):
  one word per epoch (none when the boundary is the first sample of a buffer word);
* context load: 12 beats; hidden behind the active slot when that slot lasts at least 16
  cycles (shorter slots only occur at the end of an epoch);
* close credit stalls: only when several epochs close within 16 cycles on one lane (at most
  8 cycles each).

Target load (main configuration, 1 ms epochs): 64 channels at 20.46 Msps and 64 at 4.092
Msps.

================================================= ================================================
Quantity                                          Value
================================================= ================================================
samples per second                                64 x 20.46 M + 64 x 4.092 M = 1,571.328 M
buffer words per second (8 samples)               196.416 M, per lane 98.208 M (two lanes)
lane cycles per second                            409.2 M
word cycles per lane                              98.208 / 409.2 = 24.00%
slots per ms, upper bound (SLOT_MIN = 256 words)  20.46 Msps: 2,557.5 / 256 -> 10 + 1 per epoch;
                                                  4.092 Msps: 511.5 / 256 -> 2 + 1 per epoch;
                                                  64 x 11 + 64 x 3 = 896, per lane 448
slot overhead per lane per ms                     448 x (9 restart + 1 drain) = 4,480 cycles
boundary words per lane per ms                    64 cycles
close credit stalls per lane per ms (worst)       64 x 8 = 512 cycles
bank-conflict allowance (buffer read rate at      98,208 / 0.99 - 98,208 = 992 cycles
least 0.99 word a cycle per lane)
busy per lane, worst case                         (98,208 + 4,480 + 64 + 512 + 992) / 409,200
                                                  = 25.5%
target                                            at most 50%
================================================= ================================================

The bound holds for any slot pattern the scheduler produces with SLOT_MIN = 256 (scheduler
chapter), since every slot that does not end at an epoch boundary has at least SLOT_MIN
words. Smallest configuration: 8 channels at 4.092 Msps fill 32.7 M samples/s of a lane
capacity of 1,636.8 M (2.0% plus overhead). These figures are computed, not measured; the
measurement is in the scheduler's full-load test (test plan).

Latency of a word from the buffer's data handshake to its accumulation: 7 cycles. Epoch
close message: 2 cycles after the boundary word's accumulation.

Proposed shared types
---------------------

For ``acg_pkg`` (sized for the largest configuration; the lane uses the first
``CFG.num_fingers`` fingers and ``CFG.lane_smp`` samples):

.. code-block:: systemverilog

   localparam int unsigned GEN_W = 4;            // channel generation
   localparam int unsigned CODE_IDX_W = 14;      // primary chip index
   localparam int unsigned SEC_IDX_W = 7;        // secondary chip index
   localparam int unsigned EPCHIP_W = 18;        // chips in an epoch
   localparam int unsigned EPSMP_W = 24;         // samples in an epoch (estimate)
   localparam int unsigned NCO_W = 32;           // NCO phase, word and step
   localparam int unsigned ACC_W = 32;           // finger accumulator
   localparam int unsigned CTX_BEAT_W = 128;     // state and configuration RAM beat
   localparam int unsigned STATE_BEATS = 7;      // acg_lane_state_t beats
   localparam int unsigned LANE_CFG_BEATS = 5;   // acg_lane_cfg_t beats
   localparam int unsigned TRK_CFG_BEATS = 2;    // acg_trk_cfg_t beats
   localparam int unsigned CFG_BEATS = 8;        // configuration RAM beats per channel and bank

   typedef struct packed {
     logic [2:0] weight;                         // 0, +1, +2, -1 (3'b111), -2 (3'b110)
     logic [3:0] pos;                            // delay-line position 0 .. 15
   } acg_ftap_t;

   typedef acg_ftap_t [3:0] acg_finger_t;        // four taps, tap 0 in bits [6:0]

   // Slot grant, scheduler -> lane (valid/ready).
   typedef enum logic [1:0] {
     SLOT_NORMAL  = 2'd0,                        // stream 'words' buffer words from 'start'
     SLOT_OVERRUN = 2'd1                         // no stream: close the open epoch as overrun
   } acg_slot_kind_e;

   typedef struct packed {
     logic                  cont;                // the slot continues the channel's previous
                                                 // slot at start (0 for OVERRUN)
     logic [CHAN_ID_W-1:0]  chan;
     logic [GEN_W-1:0]      gen;
     logic [PORT_ID_W-1:0]  band;
     logic [SIDX_W-1:0]     start;               // first sample of the slot
     logic [SBUF_LEN_W-1:0] words;               // buffer words, >= 1 for SLOT_NORMAL
     acg_slot_kind_e        kind;
   } acg_slot_grant_t;

   // Slot end, lane -> scheduler (valid for one cycle).
   typedef struct packed {
     logic                 valid;
     logic [CHAN_ID_W-1:0] chan;
     logic [GEN_W-1:0]     gen;
     logic [SIDX_W-1:0]    next_sidx;            // first sample not processed
     logic                 closed;               // an epoch closed (next_sidx = its boundary)
     logic                 overrun;              // the channel fell behind and stops
   } acg_slot_done_t;

   // Dynamic context, state RAM (7 beats; beat 0 = bits [127:0]).
   typedef struct packed {
     logic [MAX_FINGERS-1:0][1:0][ACC_W-1:0] acc;  // [f][0] I, [f][1] Q     beats 3 .. 6
     logic [MAX_FINGERS-1:0] acc_sat;              //                        beat 2 [127:120]
     logic [13:0]            lfsr2_cnt;            // chips since LFSR 2 restart
     logic [13:0]            lfsr1_cnt;
     logic [13:0]            lfsr2;                // LFSR states at the generator head
     logic [13:0]            lfsr1;
     logic [31:0]            chip_win;             // W[j] = chip (CP_IDX - 8 + j) mod CODE_LEN
     logic [31:0]            epoch_cnt;            //                        beat 2 [31:0]
     logic [24:0]            rsvd1;                //                        beat 1 [127:103]
     logic [EPCHIP_W-1:0]    ep_chip;
     logic [SEC_IDX_W-1:0]   sec_idx;
     logic [CODE_IDX_W-1:0]  cp_idx;
     logic [NCO_W-1:0]       code_step;
     logic [NCO_W-1:0]       cp_frac;              //                        beat 1 [31:0]
     logic [6:0]             rsvd0;                //                        beat 0 [127:121]
     logic                   resume;               // first epoch after an idle (power chapter)
     logic                   cfg_err;              // a reserved weight was loaded
     logic                   first;                // the open epoch is the first after a start
     logic                   init_pending;         // code generator must fast-forward
     logic                   ep_start;             // next load starts an epoch (apply shadow)
     logic [GEN_W-1:0]       gen;
     logic [NCO_W-1:0]       car_fw;               // carrier word in use
     logic [NCO_W-1:0]       car_phase;            // carrier phase at the next sample
     logic [SIDX_W-1:0]      next_sidx;            //                        beat 0 [47:0]
   } acg_lane_state_t;                             // 896 bits

   // Lane configuration, configuration RAM beats 0 .. 4 of a bank.
   typedef struct packed {
     logic [31:0]                        rsvd2;    //                        beat 4 [127:96]
     acg_finger_t [MAX_FINGERS-1:0]      finger;   // finger f at [384 + 28 f +: 28]
     logic [15:0]                        rsvd1;    //                        beat 2 [127:112]
     logic [13:0] l2_short, l2_init, l2_out, l2_fb;
     logic [13:0] l1_short, l1_init, l1_out, l1_fb; //                       beat 2 [55:0]
     logic [127:0]                       sec_code; // chip k at bit k       beat 1
     logic [50:0]                        rsvd0;    //                        beat 0 [127:77]
     logic [EPSMP_W-1:0]                 epoch_samples;   // scheduler estimate
     logic [EPCHIP_W-1:0]                epoch_chips;
     logic [CODE_IDX_W-1:0]              code_len;
     logic [SEC_IDX_W-1:0]               sec_len;         // 0 means 128
     logic [5:0]                         mem_slot;
     logic [2:0]                         spacing;         // Delta = 2^-spacing chip
     logic                               sec_en;
     logic                               boc_en;
     logic                               code_src;        // 0 dual LFSR, 1 memory code
     logic [PORT_ID_W-1:0]               band;            //                 beat 0 [1:0]
   } acg_lane_cfg_t;                                      // 640 bits

   // Epoch close, lane -> loop engine (valid/ready).
   typedef struct packed {
     logic [MAX_FINGERS-1:0][1:0][ACC_W-1:0] acc;  // final finger sums
     logic [MAX_FINGERS-1:0]  sat;
     logic [SIDX_W-1:0]       tag_sidx;            // boundary sample index
     logic [NCO_W-1:0]        tag_cp_frac;         // code phase at the boundary sample
     logic [CODE_IDX_W-1:0]   tag_cp_idx;
     logic [SEC_IDX_W-1:0]    tag_sec_idx;
     logic [NCO_W-1:0]        tag_car_phase;       // carrier phase at the boundary sample
     logic [NCO_W-1:0]        car_fw;              // words used in the epoch
     logic [NCO_W-1:0]        code_step;
     logic [31:0]             epoch_cnt;
     logic [CHAN_ID_W-1:0]    chan;
     logic [GEN_W-1:0]        gen;
     logic [PORT_ID_W-1:0]    band;
     logic                    first;
     logic                    resume;
     logic                    overrun;
     logic                    cfg_err;
   } acg_epoch_close_t;                            // 766 bits

RESUME (power chapter): the lane copies the loaded state's RESUME flag into the epoch-close
message of the epoch it closes (also for an overrun close) and writes RESUME = 0 in the
write-back that closes that epoch; a write-back that does not close an epoch keeps it.

The field order in ``acg_lane_state_t`` and ``acg_lane_cfg_t`` fixes the RAM beat layout and
the channel window's register fields (channel chapter). The context beat and write-back beat
types are in the channel chapter.

Assertions
----------

Grant handshake stable until accepted; no grant for the active channel; close credit never
below 0 or above 2; at most one close per slot; ``swap_i`` only with the next context ready;
no word enters stage 1 after a boundary word of the same slot; the drain takes exactly the
stream's remaining words up to ``last``; ``sb_data_ready_o`` never high for stage 1 without
an active slot; the write-back register never overwritten before its last beat is accepted;
context beats only while a load is pending, in index order, each index once.

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_epoch_rollover_pos[0..7]         boundary word with its last epoch sample at lane-word
                                    position 0 .. L - 1 (shared with the code generator)
cp_boundary_next_word_start         boundary sample is the first sample of the next word
cp_ctx_switch_back_to_back          first word of a slot enters stage 1 the cycle after the
                                    previous slot's last word
cp_slot_short                       a slot shorter than the context-load time
cp_drain_words                      one or more words drained after a boundary
cp_overrun_word_mid_slot            overrun word from the buffer in the middle of a slot
cp_overrun_slot                     grant of kind OVERRUN
cp_acc_saturation                   a finger accumulator saturates
cp_close_credit_stall               swap delayed for want of a close credit
cp_wb_stall                         write-back not accepted for several cycles
cp_two_lanes_same_band              both lanes stream the same band at the same time
=================================== =========================================================

Status
------

Built (``rtl/lane``), wired into ``acg_top`` and tested by ``test_lane`` (with both gates of
the lane idle gating in module ``lane_idle_gate``) and ``test_lane_short_slots`` against the reference
model (channel-unit answers at the fastest
rate the chapter allows; see the known issues for the margin with the real channel unit).

Clarifications
--------------

Readings chosen by the RTL where this chapter leaves a point open (RTL in ``rtl/lane``):

* Boundary in C0. The code generator reports the boundary only with its replica (``close_o``,
  ``bpos_o``, three cycles after the word). The lane therefore finds the boundary itself in
  C0 (``acg_lane_epoch``: ``A[n] = CP_FRAC + n CODE_STEP``, ``c[n] >= REM`` with
  ``REM = EPOCH_CHIPS - EP_CHIP``) to stop stage 1 and start the drain; an assertion checks
  that the code generator's ``close_o`` and ``bpos_o`` agree.
* End state. C0 advances the carrier phase by ``L CAR_FW`` for every word. The exact state
  after the slot, ``CAR_PHASE + m CAR_FW`` and ``start of the last word + m`` with
  ``m = r`` (boundary word), ``L`` (stream's last word) or 0 (overrun word), is formed in the
  write-back register; the values are those of the numeric formats chapter.
* Swap condition (d) means: the ended slot's state is in the write-back register or moves
  into it in the swap cycle. While the write-back register is busy the ended slot waits in
  the active register; its code state (3 cycles after its last word) and its accumulators
  (7 cycles after) join it in whichever register holds it. The write-back register is freed
  when its last beat and its close message (if any) have been accepted; ``done_o`` follows
  the last beat. A swap also waits until the previous slot's first word has passed stage 5
  (its accumulators start from the active register); this never costs a cycle, since a
  context load takes at least 12 cycles.
* Context to the code generator. The code generator is offered the next context in the cycle
  of its last beat: that beat is merged into the next-context register's value on its way to
  the generator (``acg_lane_load``), so the generator's preparation (3 cycles for an LFSR
  context without INIT_PENDING) runs while the register is written. The lane's own registers
  derived from the next context hold their values from the second cycle after the last beat
  (``nxt_loaded_o``), before the generator is ready. With the swap in cycle T, the grant is
  taken in T + 1 and the request in T + 2; with the first beat one cycle after the request,
  the beats arrive in T + 3 .. T + 14 and the generator is ready in T + 17, the cycle in which
  the next stream's first word can arrive after a 16-word slot (command accepted in T + 16,
  first word one cycle later). Measured by the unit test ``test_lane_short_slots`` (main and
  smallest configurations, slots of 16 .. 20 words, channel unit and sample buffer at their
  fastest): no idle cycle added by the lane. A later first beat, a load with the epoch-start
  apply, a context with INIT_PENDING or a memory-code context (chip FIFO prefill) moves the
  earliest swap later by its extra cycles; these cases were not measured with short slots.
* Stage split: the COS/SIN table is read in the stage-3 cycle and registered; the rounding
  constant of ``rhu(M, 7)`` is added in stage 4, so stage 5 is a shift, one 33-bit add and the
  symmetric clamp.
* Overrun word as the first word of a NORMAL slot (a continuation whose first sample is a
  segment start, or an overwritten first word): the code generator gets ``swap_i`` without
  ``adv_i``; the write-back carries the loaded code state and INIT_PENDING. For any overrun
  word ``next_sidx`` is the overrun word's first sample and the carrier phase is not advanced.
  Such a slot, like an OVERRUN grant, ends without a word and so without an end-of-slot code
  state or accumulators of its own: the code state and accumulators that arrive while it
  waits in the active register (up to 7 cycles after the previous slot's last word, when its
  first word followed that word at once) are the previous slot's and go to the write-back
  register only (asserted: each code state goes to exactly one slot).
* A grant of kind OVERRUN is not presented to the code generator; its close message carries
  the loaded accumulators and state, and ``next_sidx`` = the grant's start.
* An overrun close writes back like a boundary close (zero accumulators and SAT, EPOCH_CNT +
  1, EP_START = 1, FIRST = 0) with ``closed = 1`` and ``overrun = 1``.
* CFG_ERR in the close message and the write-back is the OR of the loaded state's CFG_ERR, the
  lane's check of the loaded finger weights and the code generator's flag.
* ``word_o`` is high for each lane word entering stage 1 (two per buffer word when L = 4).
* Modules: the epoch-close message is formed from the write-back register in
  ``acg_lane_ctx`` (not in ``acg_lane_acc``); ``acg_lane_epoch`` is the C0 boundary finder;
  the shared types are in ``acg_pkg``; ``acg_lane_pkg`` keeps the lane's own constants.

Two-component channels (specified, not built)
---------------------------------------------

This section specifies the lane's part of the two-component channels (pilot and data
component on one carrier and code clock; code generator chapter, section *Two-component
channels*). It is not built in ``rtl/lane``; the reference model implements it
(``acg_model.lane``: ``lane_word2``, ``run_slot2``).

Finger component select. Each finger f has a component bit FCOMP[f] (configuration, lane beat
4 [96 + f]): 0 correlates it against the pilot's replica, 1 against the data component's.
The bit and the finger's four taps (position and weight) define the finger's replica
``R[f][n]``, formed in the code generator's C2 from the position chips of its component. A
single-component channel (COMP_MODE = 0) ignores FCOMP (the data positions are not formed).

Both replica streams in the wipe-off. C1 of the code generator registers the position chips
of both components, ``r[k][n]`` and ``r2[k][n]`` (2 x 16 L bits), and C2 gives each finger its
replica from its component's chips; stage 2 multiplies every sample by each finger's replica
as today (``u = x * R[f][n]``, widths and the masked sums of stage 3 unchanged). The carrier
mixing, rounding and accumulation (stages 4 and 5) are per finger and do not depend on the
component. A finger therefore correlates one component with all the finger-function
freedom of the formats chapter (prompt, early, late, strobes), and both components share the
word's carrier phase, as they share the carrier.

Reset finger assignment. When COMP_MODE = 2 is set the fingers should be programmed as below
(the driver's default two-component configuration and the handover templates of the
register chapter); FCOMP and the loop engine's data finger selects have these reset values,
the finger taps keep their reset value 0 (software programs them, as for every channel).
``d`` is the early-late offset in delay-line positions (spacing ``d 2^-SPACING`` chip):

====== ============================ ======================= ===========================
Finger Main configuration (8)       Smallest (4)            Taps (position: weight)
====== ============================ ======================= ===========================
0      pilot prompt (FSEL_P)        pilot prompt            8: +1
1      pilot early (FSEL_E)         pilot early             8 - d: +1
2      pilot late (FSEL_L)          pilot late              8 + d: +1
3      pilot very early             data prompt (FSEL_D)    8 - 2d: +1 (main), 8: +1
4      pilot very late              -                       8 + 2d: +1
5      data prompt (FSEL_D)         -                       8: +1
6      data early (FSEL_DE)         -                       8 - d: +1
7      data late (FSEL_DL)          -                       8 + d: +1
====== ============================ ======================= ===========================

FCOMP reset: 0xE0 in the main configuration (fingers 5 .. 7 on the data component), 0x08 in
the smallest (finger 3). The data early and late fingers are needed only with DLL_SRC = 1
(loop-engine chapter); without it fingers 6 and 7 are free for any other function of either
component. The smallest configuration has no room for them: DLL_SRC = 1 there needs two
pilot fingers given up, and the channel unit refuses a commit whose data finger selects
reach past ``num_fingers`` (as for FSEL_P, FSEL_E and FSEL_L).

Timing: 8 samples a cycle, no bubble. The per-word pipeline keeps its stages and its latency
(7 cycles from entry to accumulation): C0 is shared (one code NCO), C1 forms the D positions
beside the P positions (the same ``o``, ``h`` and window index ``8 + c[n] + o``, a second
32-chip window and the D secondary chip per sample: the same logic depth in parallel), and C2
adds one 2-to-1 select level in front of each tap's 16-to-1 select (about 50 ps against the
three-level 5-bit adder that sets C2's path). One lane word a cycle (8 samples in the main
configuration, 4 in the smallest) holds for two-component channels. The swap condition (b),
the code generator's next context ready, covers both components: the two LFSR start runs
work in parallel, both memory readers prefill in parallel, so a two-component context is
ready as early as a one-component context of the slower of its two sources.

Context. The lane's three context registers (next, active, write-back) each grow by the
94 bits of the second-code state (``acg_lane_state2_t``) and by the configuration bits it
reads (49 in lane beat 0, 8 in beat 4, 118 of ``acg_comp2_cfg_t``: the L1B and L2B fields
and MEM_SLOT2); the epoch-close message grows by TAG_SEC2_IDX (5 bits) and TAG_SEC2_VALID
(1 bit), the D secondary index and its valid flag at the boundary sample, to 772 bits. The
load takes 14 words; in the main configuration the two new words arrive on the second beat
port during the ordinary 12 beats (code generator chapter, *Context-load bound*), so the
sequence of the section *Slot sequence* and the figures of *Clarifications* (beats in
T + 3 .. T + 14, generator ready in T + 17 after a swap in T) are unchanged; in the smallest
configuration they follow the 12 beats (T + 15, T + 16; ready in T + 19), hidden within the
32 lane cycles of a 16-buffer-word slot. The write-back of a two-component slot sends 8
state beats (index 7 the second-code state word); the channel unit writes index 7 into the
component-2 RAM (main) or word 8 c + 7 (smallest). At a boundary close the write-back keeps
the second-code state like the code state (SEC2_IDX after the boundary, SEC2_VALID
unchanged).

Busy budget. The word count per epoch is that of a single-component channel: both components
are correlated in the same pass, so the busy figures of section *Throughput and busy budget*
hold for 64 two-component channels of L5 or E5a at 20.46 Msps and 64 of E1 B/C (or L1 C/A) at
4.092 Msps with 1 ms epochs (E1 B/C with EPOCH_CHIPS = 1023 of its 4,092-chip code; with 4 ms
epochs a quarter of the slot ends). The only added costs are the smallest configuration's two
load cycles (hidden) and a memory-code load of up to 0.75 of the code RAM's cycles with two E1
channels on both lanes (code generator chapter), which a lane reader absorbs in its FIFO. The
estimate stays 25.5% per lane against the target of at most 50%; like the figures above it is
computed, not measured: no RTL of it exists, and the model checks below do not measure
busy cycles.

Checked on the reference model (no RTL exists; ``dv/tests/test_dual_model.py``, one run,
all passing): ``test_dual_correlation_e1`` (main and smallest lane shapes: a Galileo E1 B/C
signal of the signal generator, memory codes, BOC(1,1) on both components, the reset finger
assignment, six 4 ms epochs: after one four-quadrant correction the pilot prompt is positive
and the data prompt in the pilot's frame has each transmitted symbol's sign, the four
symbols after the first also through the lock model; the Costas correction of the same
start leaves them inverted) and ``test_dual_correlation_l5_main`` (GPS L5, two LFSR pairs,
NH20 and NH10 wiped off, DROT = 3, four 1 ms epochs across a symbol boundary and an NH10 sign
change). Each was also run once with a fault put into the model or the test's channel (DROT 0,
FCOMP 0, no BOC, no NH10 wipe-off) and failed, as it should.

Assertions to add: the second beat port's beats only during a load, index 7 and 15 once
each; no data position formed with COMP_MODE = 0; 8 write-back beats exactly for a
two-component slot.

Cover points to add: cp_dual_load_smallest_serial (a two-component load in the smallest
configuration behind a 16-word slot), cp_dual_back_to_back (a two-component slot followed
at once by a one-component slot and the reverse).
