Channel scheduler
=================

The channel scheduler (``rtl/sched``, top module ``acg_sched``) decides which channel each
correlator lane processes next and for how many words. It grants lane slots by earliest epoch
deadline, tracks every channel's read pointer against its band's writer, stops a channel that
falls behind (overrun), forces a slot end at every epoch boundary through the slot length, and
counts the lanes' busy cycles for the throughput measurement. It runs on the core clock.

.. contents::
   :local:

Function
--------

* Per channel: scheduling state, band, generation, continuation flag and deadline key in
  flops; start sample
  index (read pointer), epoch start and EPOCH_SAMPLES (the estimated next boundary is their
  sum) in RAM banks read by the refresh sweep (Per-channel storage below).
* Eligibility, refreshed for E channels a cycle from the writer status of the bands (``E =
  NCH / 32`` from 32 channels up, else 1: main 4 channels a cycle, smallest 1; every channel
  once a refresh round of ``NCH / E`` cycles, main 32, smallest 8).
* Earliest-deadline-first selection by a pipelined comparator tree over the per-channel
  deadline keys of the eligible channels; never a sequential search.
* One slot ahead per lane: a lane's next grant is decided while its active slot runs.
* Slot length: up to SLOT_MAX words, no more than the words available, and ending one margin
  word after the estimated epoch boundary when the boundary is already in the buffer.
* Overrun: a channel whose read pointer is more than the buffer depth minus a margin behind
  the writer receives an overrun slot, which closes its epoch as OVERRUN and stops it.
* Counters: core cycles, per-lane busy cycles and words.

Modules
-------

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_sched          top: per-channel flags, state machine, instances
acg_sched_store    per-channel storage in RAM banks: START, epoch start and EPS, grant store
acg_sched_store_ff per-channel storage in flops, one copy (refresh rounds of 8 groups or less)
acg_sched_bank     one storage bank: acg_ram_1r1w padded to a macro, or a register (one word)
acg_sched_elig     eligibility refresh sweep: E channels a cycle read from the store
acg_sched_tree     EDF comparator tree: log2(num_chan) levels, one level per register stage
acg_sched_issue    per-lane next-grant registers, recheck, slot length, overrun slot
acg_sched_regs     registers and counters
================== ==============================================================================

Parameters
----------

``CFG``, ``req_t``, ``rsp_t``, ``BASE_ADDR`` (20'h6_0000), and the struct types of the
other ports as type parameters with the ``acg_pkg`` types as defaults: ``wstat_t``
(``acg_sbuf_wstat_t``), ``ev_t`` (``acg_chan_ev_t``), ``grant_t`` (``acg_slot_grant_t``),
``done_t`` (``acg_slot_done_t``), ``nco_wb_t`` (``acg_nco_wb_t``); ``acg_sched_elig`` takes
``wstat_t``, ``acg_sched_issue`` ``grant_t``. The register responder of ``acg_sched_regs`` is
the common ``acg_reg_resp`` (answer one cycle after valid). ``NCH = CFG.num_chan``, ``NL =
CFG.num_lanes``, ``N = CFG.sbuf_words`` (band buffer words).

Ports
-----

=================== ==== ============================== ==============================================
Port                Dir  Type                           Function
=================== ==== ============================== ==============================================
clk_i, rst_ni       in   1                              core clock, reset
wstat_i             in   ``acg_sbuf_wstat_t`` [NP-1:0]  writer status of each band (every cycle)
chan_ev_i           in   ``acg_chan_ev_t``              start, stop, configuration events
grant_valid_o       out  [NL-1:0]                       grant to lane l
grant_ready_i       in   [NL-1:0]
grant_o             out  ``acg_slot_grant_t`` [NL-1:0]
done_i              in   ``acg_slot_done_t`` [NL-1:0]   slot ends
nco_wb_i            in   ``acg_nco_wb_t``               loop engine write-back (the channel may run)
lane_en_i           in   [NL-1:0]                       lane enable: the CG_EN lane bits in the
                                                        core domain (ones in test mode); a lane
                                                        with 0 gets no new grant (power
                                                        chapter, Clock gates)
lane_busy_i         in   [NL-1:0]                       lane busy (lane chapter)
lane_word_i         in   [NL-1:0]                       a word entered stage 1
idle_o              out  [NCH-1:0]                      no slot open or reserved, no write-back
                                                        outstanding (to the channel unit)
overrun_evt_o       out  1                              one-cycle pulse, IRQB_CHAN_OVERRUN
park_i              in   1                              power control: park every channel at its
                                                        epoch boundary
parked_o            out  1                              parked: no slot active or granted, no
                                                        channel in the middle of an epoch, no
                                                        write-back outstanding
reg_req_i           in   req_t                          register port
reg_rsp_o           out  rsp_t
=================== ==== ============================== ==============================================

Per-channel storage
-------------------

Flops per channel (main: 128 channels x 38 bits): the state and the flags that the
comparator tree, the issue stage and the power control read every cycle.

======== ===== ====================================================================
Field    Bits  Meaning
======== ===== ====================================================================
ST       3     OFF, READY, ACTIVE, WB_WAIT, STOPPING, STOPPED
GEN      4     generation (from the start event)
BAND     2     band
CONT     1     START is the channel's last slot end's next_sidx (Continuation below)
KEY      16    deadline key (comparator tree leaf; Deadline key below)
ELIG     1     eligibility (refreshed)
OVR      1     the channel is behind the overrun limit (refreshed)
LEAF     2     tree leaf stage: candidate and overrun flags
flags    8     slot open, write-back outstanding, OPEN (park), dirty (refresh), current copy
               of START and of ESTART (below), started since reset
======== ===== ====================================================================

RAM (``acg_sched_store``, main configuration): channel ``c = E g + e`` is word g of bank e,
so that the sweep reads the E channels of group g in one cycle (main: 4 banks of 32 words in
RAM macros). A refresh round of at most 8 groups (smallest configuration: 8 groups of one
channel) keeps the storage in flops instead (``acg_sched_store_ff``, below), so that the
smallest configuration spends none of its RAM instances on the scheduler.

======== ===== ====================================================================
Field    Bits  Meaning
======== ===== ====================================================================
START    48    first sample not yet processed (the channel's read pointer)
ESTART   48    first sample of the open epoch; BEST = ESTART + EPS is the estimated
               boundary sample index of the open epoch
EPS      24    EPOCH_SAMPLES (from start and configuration events)
GS       112   grant store: START, BEST and the slot limit of the channel's last clean
               refresh (written by the sweep, read by the issue stage and CHAN_PTR)
======== ===== ====================================================================

START and ESTART are written by slot ends (two lanes) and by channel events in the same
cycle; each bank of a RAM has one write port, so each has two copies: SD and ED written by
slot ends, SE written by events (START and ESTART are equal after an event), with a flag per
channel telling which copy is current. Slot ends of the two lanes in the same bank in the same
cycle: lane 1's write is made one cycle later (a lane's slot ends are at least two cycles
apart, asserted, so the deferred write never meets another), and the channel counts as
changed in that cycle too. EPS is written by events only. The main configuration's banks are
padded in depth to the smallest power of two above 4,096 bits (128 words for the 48-bit
copies, 256 for EPS, 64 for the grant store), so that the RAM wrapper maps them onto
fakeregfile macros; the words above 32 are never addressed.

Flop store (``acg_sched_store_ff``, smallest configuration): one register each for START,
ESTART and EPS per channel, written by slot ends and events in the same cycle (the event last,
as in the state machine), so there are no copies, no copy flags and no deferred write; of the
grant store only the slot limit is kept (LIMW bits a channel, written by the sweep's clean
refreshes). The sweep's group is registered and the data are the registers, so a write in the
cycle after the read shows; that channel was changed and the sweep discards its refresh. An
issue or CHAN_PTR read registers the channel's START, BEST = ESTART + EPS and limit in its
read cycle. For the issue stage these are the values of the channel's last clean refresh
(ELIG or OVR is set, so the channel has not changed since); CHAN_PTR shows the current START
and BEST (within one cycle of the last change, instead of up to one round after it).

State transitions:

=================== ============================= =========================================
From                Event                         To
=================== ============================= =========================================
any                 CHEV_START                    READY: START = ESTART = start
READY               grant decided                 ACTIVE
ACTIVE              slot end, not closed          READY: START = next_sidx
ACTIVE              slot end, closed              WB_WAIT: START = ESTART = next_sidx
ACTIVE              slot end, overrun             STOPPED (overrun event)
WB_WAIT             NCO write-back, same GEN      READY
READY, STOPPED      CHEV_STOP                     OFF
ACTIVE, WB_WAIT     CHEV_STOP                     STOPPING
STOPPING            slot end or write-back, and   OFF
                    nothing outstanding
=================== ============================= =========================================

``idle_o[c]`` is high in OFF, READY and STOPPED. Slot ends and write-backs of another
generation are ignored.

Deadline key
------------

The deadline of a channel is the sample-clock time at which its epoch's boundary sample
arrives. With per-band DECIM (sample-clock cycles per band sample) and T0 (sample-clock time of
band sample index 0, low 32 bits), written by software from the sample-buffer's TMAP and
segment registers, the deadline and the 16-bit key are:

::

    T   = (BEST[31:0] * DECIM[band] + T0[band]) mod 2^32      # deadline, sample-clock cycles
    KEY = (T >> 8) mod 2^16                                   # units of 256 cycles

with BEST = ESTART + EPS; the refresh forms ``BEST * DECIM`` as ``ESTART * DECIM + EPS *
DECIM`` so that no add precedes the multiply in one stage, and keeps only the 24 low bits of
each term (the bits above bit 23 of T never reach KEY). The comparator tree orders two
channels by their relative deadline ``D = signed_16(KEY_a - KEY_b)``: a is earlier when D < 0;
equal keys (deadlines in the same 256-cycle unit) go to the lower channel index. Only the
keys and the candidate flags are flops in the tree (16 bits a channel and a node).

Why 16 bits in units of 256 sample-clock cycles (3.13 us at 81.84 MHz) are enough: the order
is exact while all compared deadlines lie within 2^15 units, 8,388,608 sample-clock cycles
(102.5 ms), of each other. A running channel's boundary lies between one buffer depth behind
its band's writer (further behind, the channel is stopped as overrun) and one epoch ahead of
it. The longest buffer span is that of the slowest band: with the front end's largest
decimation of 32 (2.5575 Msps) the main configuration's 65,536 samples span 25.6 ms and the
smallest configuration's 16,384 samples 6.4 ms, which leaves more than 76 ms for the epoch
(the configurations' epochs are 1 ms for GPS L1 C/A, GPS L5 and Galileo E5a, 4 ms for
Galileo E1). The resolution is far below the margins the order protects: at most 1,280 core
cycles (about one slot of 1,024 words) between two channels whose deadlines fall in one unit,
against a buffer span of 3.2 ms at 20.46 Msps.

At the bound: deadlines 2^15 units or more apart (only with epochs or T0 offsets beyond the
ranges above) compare the wrong way round, so the later channel is granted first while it is
eligible. Eligibility, slot length, overrun and the OVR priority do not depend on the key, so
a wrong order never feeds a stale sample and never grants more than is written; it costs only
the EDF order of those channels. With the reset values DECIM = 1 and T0 = 0 the order is exact
within a band (to 256 samples) and approximate across bands.

Eligibility
-----------

Refreshed for channels ``c = E i .. E i + E - 1`` in the cycles i = 0, 1, ... (round robin,
all channels every ``NCH / E`` cycles: 32 in the main configuration, 8 in the smallest), from
the band's write index W (``wstat_i[BAND].wr_sidx``):

::

    avail  = W - START                                 # samples written, not yet processed
    bnd_in = W >= BEST + 8 * (1 + BND_MARGIN)           # boundary word and margin written
    OVR    = avail > 8 * (N - OVR_MARGIN)              # too far behind the writer
    ELIG   = (ST == READY) and not OVR and (avail >= 8 * SLOT_MIN or bnd_in)

The sweep reads START, ESTART and EPS from the store in its first stage (the read of group
g is issued with the group pointer, the data arrive in the next cycle), so the refresh is as
old as with registers: a refreshed value is at most one round old (main 32, smallest 8
cycles), plus one cycle for a deferred slot-end write. W only grows, so a stale ELIG or OVR
is conservative for the data condition: a channel can become eligible up to one round late,
never early; the state
condition is checked live at the decision (below). A change of the channel (slot end,
write-back, decision, event, deferred write) clears ELIG and OVR in that cycle and discards
every refresh of the channel launched before it, so ELIG, KEY and the grant-store entry of a
channel are always those of its current START, ESTART and EPS: a stale stored value never
meets a set ELIG. KEY changes only with BEST, DECIM or T0; after a DECIM or T0 write the keys
follow within one refresh round (main 32 cycles), during which the order across bands may use the
old values, as the chapter allows for any refresh age.

Worst grant latency, from the cycle a channel's eligibility condition becomes true (writer,
slot end or write-back) to the grant offered: the entry register (1) and a deferred write (1),
the wait for its group's sweep slot (NCH / E: main 32, smallest 8), the three refresh
stages (3), the tree (log2(NCH) + 1: main 8, smallest 4) and the issue cycle (1): 46 cycles
in the main configuration, 18 in the smallest, when an issue stage is empty; otherwise the
lane's active slot hides it. The round of 32 cycles keeps the main configuration's sweep at
four datapaths (their subtracts, compares and key products are a large part of the
scheduler's logic) at the price of 16 cycles of refresh age against 8 channels a cycle.

Selection and grant
-------------------

The EDF tree takes the keys of the channels with ``ELIG and ST == READY``, and of the OVR
channels in READY, and returns the winner: an OVR channel before any channel that is not OVR,
then the earliest key by the relative deadline (Deadline key), then the lowest index among
equal keys (so among
several overrun channels the one whose deadline passed first is stopped first). One tree level per register stage: 7 levels for 128 channels, latency 9 cycles
from the eligibility registers.

Per lane l the issue stage holds one next grant. When it is empty (the lane's grant register
was taken, or at start), it takes the tree's result c if, in that cycle, ``ST[c] == READY``
and c is not the choice of the other lane's issue stage in the same cycle (the lower lane
index takes it), and sets ``ST[c] = ACTIVE``. An issue stage whose lane has ``lane_en_i``
low takes no result (the other lane takes every decision; with no enabled lane there is
none); a grant already in its register is still offered until the lane takes it (the lane's
gate is held open while a grant is offered). The stale tree output for c in the next 9
cycles fails the check and is skipped. Slot length at the decision:

::

    wa    = avail >> 3                                 # whole buffer words available
    wb    = ((BEST - START) >> 3) + 1 + BND_MARGIN     # up to the boundary word, plus margin
    words = min(SLOT_MAX, wa, bnd_in ? max(wb, 1) : SLOT_MAX)
    kind  = OVR ? SLOT_OVERRUN : SLOT_NORMAL

using values computed in the last refresh of c (avail and bnd_in are at most one refresh round old,
so ``words`` never exceeds what is written). The refresh writes the slot limit
``min(wa, bnd_in ? max(wb, 1) : no bound)`` with START and BEST to the grant store; the
decision reads the store entry of c in its cycle and the grant, offered in the next cycle,
takes START and ``min(SLOT_MAX, limit)`` from it (the tree has one result a cycle, so one
read a cycle suffices). A sweep write to the entry being read in the same cycle is dropped:
the entry keeps the previous clean refresh, which is the current one since ELIG is still
set. If BEST < START (an estimate below the read
pointer), wb is taken as SLOT_MAX. Lanes whose issue stages are both empty are served in
round-robin order. The grant's ``cont`` is CONT[c] for a NORMAL grant and 0 for an OVERRUN
grant (Continuation below); like GEN and BAND it is taken from the flops in the decision
cycle.

Continuation. A channel's epoch is read in several slots, each its own sample-buffer read
stream, and the read port ends a stream at a segment start (stream discontinuity) only when
it lies after the stream's first sample, unless the command is a continuation (chapter
*Sample buffer*, read ports). The grant therefore carries ``cont``, which the lane copies into
its read command: 1 when the slot goes on with the samples of the channel's previous slot,
so that a segment that starts exactly at the slot's first sample ends the slot with an
overrun word (the lane closes the epoch as OVERRUN, and the channel stops as for any overrun
word). The flag CONT[c] is 0 after reset, set by every applied slot end of the channel's
generation (START = next_sidx, so the next slot starts where this one stopped, also across
an epoch boundary), and cleared by CHEV_START (a new generation: a host START or a handover's
INIT, which the channel unit reports as CHEV_START) and by an applied CHEV_PROP; the event
wins over a slot end in the same cycle, as for START itself. So a channel's first slot after
its start event has ``cont = 0`` (its stream may begin at a segment base, as after a stream
restart), and every later slot of that generation has ``cont = 1``; a commit that changes
BAND (CHEV_EPS) leaves CONT as it is, so on the new band too a segment that starts exactly
at the slot's first sample ends the slot. What the read ports then
detect for a running channel: every segment start after its start sample up to the sample
it is reading, wherever it falls in a slot or on a slot boundary (the epoch closes as OVERRUN
at the buffer word holding it). Not detected: a segment start at or before the channel's
START sample (the stream the channel starts on), and a segment start in an idle gap that a
propagation skips, from the park boundary up to and including the propagated START (below);
a discontinuity there is seen only in the sample buffer's DISC_COUNT and SEG_SIDX.

Boundary estimate. ``BEST = next boundary sample + EPS`` with EPS = EPOCH_SAMPLES from the
configuration (software: ``round(EPOCH_CHIPS * f_s / f_code)``, 4092 for 1 ms of L1 C/A at
4.092 Msps, 20460 for 1 ms of L5 at 20.46 Msps). It is re-anchored to the true boundary at
every epoch close, so its error stays within the code Doppler of one epoch (about 0.1 sample
at 1 ms). The estimate only sizes slots and orders deadlines; the lane finds the exact
boundary, so a wrong estimate costs at most one more slot or a few drained words, never a
wrong result.

Overrun. The limit ``8 * (N - OVR_MARGIN)`` keeps OVR_MARGIN words between the read
pointer and the oldest word the writer has not overwritten; with SLOT_MAX = 1024 and a band
writing one word per 160 core cycles at 20.46 Msps, a slot of SLOT_MAX words sees the writer
advance by at most 7 words, so the default OVR_MARGIN = 64 leaves room for the refresh age,
the decision and the stream. The sample buffer's own per-word check remains the final guard
(lane chapter). An overrun slot closes the epoch with OVERRUN; the slot end stops the
channel and pulses ``overrun_evt_o`` (pulses at least 8 cycles apart, merged), sets the
channel's bit in OVR_MASK and counts it.

Park (power chapter). Per channel a flag OPEN is set by a slot end of its generation that
neither closed an epoch nor overran, and cleared by a closing or overrun slot end and by a
CHEV_START or CHEV_PROP event. While ``park_i`` is high a grant is decided only for a channel
with OPEN set (it completes its open epoch); a channel at its boundary (or started and not
yet granted) is not granted and takes no part in the EDF selection (its leaf is not valid),
so that it never hides a channel that must finish its epoch; the issue stage checks the hold
again for tree results older than the rise of ``park_i``. ``parked_o`` is a flop, high when in the previous cycle no
grant was pending or decided, no slot was open, no channel was in WB_WAIT or STOPPING, and
no channel in READY or ACTIVE had OPEN set; without ``park_i`` it has the same meaning (it is
not used then). A channel whose band writer stops in the middle of an epoch keeps
``parked_o`` low.

CHEV_PROP (power chapter, propagation across an idle gap): for a channel of the event's
generation that is not OFF or STOPPED, START = ESTART = ``start`` (BEST = ``start +
epoch_samples``), CONT = 0, ELIG and OVR cleared as for every event. The new START is usually
ahead of the writer (the channel is not eligible until its samples are written). CONT = 0:
the samples of the gap are skipped on purpose, so the first slot after the propagation
continues no read and its stream may start at a segment base; a stream restart during the
gap therefore goes unnoticed by the channel (Continuation above). A propagate request that
fails (PROP_ERR) sends no event: the channel continues from its park boundary with CONT = 1,
reading the gap's samples, so a segment start in the gap is detected.

Registers
---------

Base 0x60000. Offsets not listed answer err = 1.

====== ============== ==== =========== =============================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== =============================================================
0x000  SCHED_INFO     RO   see fields  [7:0] num_chan - 1, [9:8] num_lanes - 1, [15:12] refresh
                                       width log2 (main 2, smallest 0), [23:16] tree latency (main 9,
                                       smallest 5)
0x004  SLOT_MIN       RW   0x0000_0100 [15:0] minimum words waiting before a slot (1 .. 65535)
0x008  SLOT_MAX       RW   0x0000_0400 [15:0] largest slot in words (1 .. 65535)
0x00C  OVR_MARGIN     RW   0x0000_0040 [15:0] words kept clear of the overwrite point
0x010  BND_MARGIN     RW   0x0000_0001 [3:0] words past the estimated boundary
0x020  BAND_DECIM b   RW   0x0000_0001 at 0x020 + 8 b: [5:0] DECIM
0x024  BAND_T0 b      RW   0x0000_0000 at 0x024 + 8 b: [31:0] T0
0x040  CYCLE_LO       RO   0           core cycles since the last clear [31:0]; a read copies
                                       [47:32] into CYCLE_HI
0x044  CYCLE_HI       RO   0           [15:0] as copied
0x048  BUSY_LO l      RO   0           at 0x048 + 0x10 l: busy cycles of lane l [31:0] (copy of
                                       the counters taken with the CYCLE_LO read)
0x04C  BUSY_HI l      RO   0           [15:0]
0x050  WORDS_LO l     RO   0           at 0x050 + 0x10 l: words of lane l [31:0] (same copy)
0x054  WORDS_HI l     RO   0           [15:0]
0x080  CNT_CLR        WO   -           [0] clears CYCLE, BUSY and WORDS counters in one cycle
0x090  OVR_MASK0..3   W1C  0           bit i of word j: channel 32 j + i stopped on an overrun
0x0A0  GRANTS         RO   0           slots granted (wraps)
0x0A4  OVERRUNS       RO   0           overrun slots granted (wraps)
0x100  CHAN_ST c      RO   0           at 0x100 + 4 c: [2:0] ST, [6:3] GEN, [8:7] BAND, [9] ELIG,
                                       [10] OVR
0x400  CHAN_PTR c     RO   0           at 0x400 + 0x10 c: START [31:0], START [47:32], BEST
                                       [31:0], BEST [47:32] (four words, from the grant
                                       store: as of the channel's last clean refresh, at
                                       most 35 cycles after its last change in the main
                                       configuration; the current values in the smallest;
                                       0 for a channel never started)
====== ============== ==== =========== =============================================================

A CHAN_PTR read answers (ready) two or three cycles after valid, in both configurations
(asserted, ``a_ptr_rd_bound``): the grant store is read first, in the read's first cycle
unless the issue stage reads it in that cycle; then in the next cycle, in which the issue
stage takes no decision (the tree result of that cycle is skipped like a stale one, and the
next cycle's result is taken). A sweep write to the entry in the read cycle does not delay
the read: the written value is forwarded to the answer. The issue stage can lose at most one
decision cycle per CHAN_PTR read. A CYCLE_LO read copies all 48-bit counters at once, so the lane busy fraction BUSY / CYCLE is
consistent (the lane busy fraction is BUSY / CYCLE). A write of SLOT_MIN or SLOT_MAX takes effect at the next decision.

Proposed shared types
---------------------

``acg_slot_grant_t`` and ``acg_slot_done_t`` (lane chapter), ``acg_chan_ev_t`` (channel
chapter), ``acg_nco_wb_t`` (loop engine chapter).

Error behaviour
---------------

A slot end or write-back for a channel not in the matching state, or of a stale generation,
is ignored (asserted to be of a stale generation). A grant never goes to a channel not in
READY (asserted). A band whose writer is not active makes its channels ineligible (avail does
not grow).

Throughput and latency budget
-----------------------------

* Decision rate: one grant decision per cycle per lane at most; a lane needs one per slot
  (at least 16 cycles apart except at epoch ends), and decisions are made one slot ahead, so
  the decision latency (refresh round 32 + tree 9 + issue 2 cycles in the main
  configuration, 8 + 5 + 2 in the smallest) is hidden behind the active slot whenever that
  slot lasts longer than 43 cycles (main; 15 smallest).
* Lane busy at the target load: 25.5% per lane worst case (computation in the lane
  chapter), against at most 50%. SLOT_MIN = 256 bounds the number of slots per epoch; a
  smaller SLOT_MIN raises the restart overhead (about 10 cycles per slot).
* Buffer depth: main 8,192 words = 3.2 ms at 20.46 Msps and 16 ms at 4.092 Msps. With EDF
  and lanes at most 25% busy, a channel's boundary is processed within a few slots of its
  arrival; the margin to overrun is the depth minus OVR_MARGIN, about 3.1 ms at 20.46 Msps.
* Handover: a new channel is granted as a lane's next slot after at most one active slot
  per lane (channel chapter's budget).

Assertions
----------

Grant valid held with stable payload until ready; at most one issue stage holds a given
channel; a channel in ACTIVE is in exactly one lane's active or next slot; tree output
channel eligible when it was sampled; words of a NORMAL grant at least 1 and not above the
words available; refresh index covers every channel every ``NCH / E`` cycles; counters never
decrease between clears; an OVERRUN grant has ``cont = 0``; a NORMAL decision has CONT = 1
exactly when the channel was granted before since its last CHEV_START or CHEV_PROP; a NORMAL
grant starts at the channel's last START write (slot end or event), from a checker copy kept
in simulation only.

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_lag_at_wrap                      a channel lagging by more than N - OVR_MARGIN - 16 words
                                    while its band's write index crosses a multiple of 8 N
                                    (buffer wrap); both outcomes (served in time, overrun)
cp_overrun_at_grant                 overrun slot granted
cp_two_lanes_same_candidate         both issue stages take the tree output in one cycle
cp_stale_tree_skip                  a stale tree output skipped
cp_boundary_in_buffer_grant         grant sized by the boundary estimate
cp_estimate_low, cp_estimate_high   boundary estimate before / after the true boundary
cp_slot_max_grant                   grant of SLOT_MAX words
cp_equal_keys                       equal deadline keys, lowest index chosen
cp_all_channels_ready               every channel eligible in one refresh round
cp_park                             park with slots active
cp_park_open_epochs                 park with channels in the middle of an epoch
=================================== =========================================================

Status
------

Built (``rtl/sched``), wired into ``acg_top`` and tested by ``test_sched`` against the
reference model (both configurations, every module, with the storage above); failing checks
are listed in the known issues. Size and timing: integration chapter, Synthesis (sched row, ``make
synth SYN_CFG=main SYN_UNITS=sched``) and doc/known_issues.rst.

Clarifications
--------------

Readings chosen where the text above leaves a choice:

* ``chan_ev_i``, ``done_i`` and ``nco_wb_i`` are registered on entry and act one cycle later.
* Refresh is a three-stage pipeline (operand select; subtracts and the key product; compares and
  the key add). Any event of a channel clears its ELIG and OVR at once and discards a refresh of
  it that was in flight, so a registered ELIG and slot limit always belong to the channel's
  current START, BEST and state.
* ELIG also needs at least one whole word available. A channel whose START is ahead of the
  writer (avail < 0) is neither eligible nor overrun.
* KEY is recomputed at every refresh (not only when BEST changes), so DECIM and T0 writes take
  effect within one refresh round.
* Tree latency: a leaf register stage (the candidate flags; the keys are the refresh's key
  registers) and one register stage per level (main 1 + 7, smallest 1 + 3 cycles), plus one
  issue cycle: SCHED_INFO reports 9 (main) and 5 (smallest). A node of level k holds the k
  low bits of its winner's index.
* The tree has one result a cycle, so at most one decision is made a cycle. The issue stage
  checks the live state (READY) and the live ELIG or OVR of the result.
* An OVERRUN grant carries ``words = 0``. SLOT_MAX = 0 acts as 1.
* CHEV_EPS re-anchors BEST = ESTART + EPS: the new EPOCH_SAMPLES applies to the open epoch
  counted from its first sample (the event arrives during the epoch's first slot, when START
  is the epoch start, so this is START + EPS as well).
* STOPPING keeps two flags, slot open and write-back outstanding; a closed or overrun slot end
  in STOPPING waits for the write-back (the loop engine sends one with ``no_update`` for an
  overrun close).
* ``overrun_evt_o``: the first event pulses at once, then at least 7 quiet cycles; events in
  between are merged into the next pulse.
* Park blocks decisions of channels at their boundary only while ``park_i`` is high. After it falls the rules above apply
  unchanged: a channel whose next epoch is already in the buffer is granted again once its
  write-back makes it READY, so one release can be followed by several slots of one channel
  (one decision for each period in which it is READY and eligible).
