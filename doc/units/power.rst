Power control
=============

Power control spans the register unit (bus domain: clock-gate enables, Q-Channel device) and
a small core-domain controller (``acg_pwr_core`` in ``rtl/regs``) that sequences the
duty-cycled tracking idle and the quiesce. This chapter fixes the interfaces, the sequences
and their budgets. The bus-domain registers are in the chapter *Register map*; the Q-Channel
controller's present behaviour is in the chapter *Registers, interrupts and Q-Channel*.

.. contents::
   :local:

Clock gates
-----------

Unit gates. CG_EN (register map) drives one ``acg_clock_gate`` per unit instance in
``acg_top``; the gated clock clocks the whole unit, its register slice included:

======= ======== ========================================================================
Bit     Clock    Gate cells (``acg_top``) and the units they clock
======= ======== ========================================================================
FE      sample   one per RF port: that port's front-end conditioner (its sample-clock side;
                 the read side of its sample-to-core FIFO stays on the free core clock).
                 The sample time base is never gated.
SBUF    core     one: the sample buffer
LANE l  core     one per lane: correlator lane l with its code generator
ACQ     core     two: the acquisition engine, the job queue
TRK     core     one: the loop engine with the lock unit
DMA     bus      two: the DMA's bus side (``clk_bus_i``) and its core-side record staging
        and core (``clk_core_i``), both from the one bit through the DMA gate controller,
                 which closes them only once the DMA is idle (*DMA gate* below)
======= ======== ========================================================================

Never gated: the register block (subordinate, decoders, bridges, interrupt controller,
Q-Channel device), the sample-domain and core-domain register decoders, the time base, the
channel unit, the scheduler, the memory-code RAM and the reset synchronizers.

* Enable path: each CG_EN bit leaves the register block synchronized (``acg_sync_2ff``) into
  the clock domain of its gate cells; the DMA bit goes through the DMA gate controller
  (*DMA gate* below), whose state ON is synchronized into the core domain for the staging. A
  write reaches the gate two to three cycles of its domain after the register is written (a
  clear of CG_EN.DMA once the DMA is idle).
* Test mode: ``test_mode_i`` is the test enable of every gate cell and forces every gate open
  whatever CG_EN holds; the register block then also passes every access to the unit (below).
* Use: software gates a unit only while it is idle (no stream, no job, no burst, no record on
  its way). Gating a busy unit freezes it in place and is not a supported use, except for the
  lanes and the DMA: a lane may be gated at any time, and CG_EN.DMA may be cleared at any time,
  since the DMA's gates close only once the DMA is idle and open again for every record
  (*DMA gate* below), so no record is lost to the DMA's gate. The scheduler takes the core-domain copy of the CG_EN lane bits (the same
  synchronizer outputs that drive the lane gate cells), forced to ones in test mode (every
  gate open) and registered once in ``acg_top`` (so no primary input reaches the scheduler's
  eligibility logic combinationally; the scheduler sees a CG_EN change one cycle after the
  gate cells), as its per-lane enable ``lane_en_i`` and gives a lane whose bit is 0 no new
  grant (a grant decided in the cycle the gate enable fell is offered to the lane and its
  valid holds the gate open, so it completes); the other lane serves every
  channel (with one lane, as in the smallest configuration, no channel is served until the
  bit is 1 again: the channels wait at their read pointers and catch up from the buffer, or
  stop on an overrun if the gap exceeds the buffer depth). The lane's gate cell stays open
  while the lane still has work (``active_o`` of the lane: a slot active, drained or
  granted, an ended slot or its write-back or close message, a word in the pipeline, a
  code-RAM read) or a grant is offered to it, so a slot in progress and a grant decided
  before the write complete, and the clock stops once the lane is empty. The enable of a
  lane's gate cell is ``(CG_EN.LANE<l> and lane_clk_en) or active_o or grant_valid`` (every
  term a core-domain flop or logic of flops, settled in the gate's low phase). Timing: a
  decision in cycle k uses ``lane_en_i`` of cycle k and loads the grant register at the end
  of k; the gate passes the edge at the end of cycle k when its enable is high in cycle k, so
  a grant register loaded from an enabled lane is offered to a clocked lane (the grant's
  valid itself holds the gate open).

DMA gate. A clear of CG_EN.DMA is a request to stop the DMA's clocks; it takes effect only
once the DMA is idle, and no record is ever lost or dropped because of it. Records that
producers present while the request is pending, or after the gates have closed, are staged,
written and committed exactly as with CG_EN.DMA = 1 (the staging and ring-full drop rules of
the chapter *Results DMA* are unchanged: a record is dropped only for lack of room, and then
counted). The rule, built by the gate controller ``acg_dma_cg_ctrl`` in the register block
(bus domain, free-running bus clock):

* Idle, as the gate needs it: the DMA's ``cg_idle_o`` (bus domain, registered) is high when
  ``idle_o``'s condition holds (no record staged or queued in the core domain, none in a
  crossing FIFO, every ring's bus-side buffer empty and no burst outstanding, no W data
  pending) and no interrupt-coalescing timer runs (no ring with PEND != 0 and IRQ_TMO != 0),
  so that a pending threshold event is raised before the clock stops; and the DMA's core
  activity ``core_busy_o`` (core domain, a flop of the DMA's gated core clock, carried to the
  bus domain through ``acg_sync_2ff`` in the register block) is low. ``core_busy_o`` is high
  in the cycle after any record port presented a beat, while a beat is staged, being read or
  queued, a record is being stored, within DMA_HOLD_CYC = 8 cycles of a beat handed to the
  crossing, and while a staging drop event is pending (its pulse and its 8-cycle gap, which
  also covers the drop count's crossing).
* Gate state ON (bus-domain flop, reset 1): set in every bus cycle in which CG_EN.DMA = 1 or
  the synchronized core activity is high; cleared after QUIET = 4 consecutive bus cycles in
  which CG_EN.DMA = 0, ``cg_idle_o`` is high and the synchronized core activity is low (the
  margin covers the registered idle, the DMA's own synchronizer of the same level resolving
  one cycle apart, and the ring events registered one cycle after the state they follow).
* Bus-side gate enable: CG_EN.DMA or ON or the synchronized core activity (flops only). Core-
  side gate enable: ON synchronized into the core domain (``acg_sync_2ff``, reset 1), or the
  core reset hold (*Reset of gated units* below), or ``core_busy_o``, or the valid bit of any
  record port (``rec_valid_o`` of the DMA: the OR of the four ports' valid bits, which leave
  the producers' registers, settled in the gate's low phase).
* So a record whose first beat arrives at a closed core-side gate in cycle k opens it in
  cycle k (the gate passes the edge that ends cycle k, which takes the beat); ``core_busy_o``
  holds it open from cycle k + 1 until the record has crossed; the synchronized activity
  opens the bus-side gate 2 to 3 bus cycles after ``core_busy_o`` rises, and keeps it open
  until the crossing's beats are visible there; the DMA then writes and commits the record
  and both gates close QUIET cycles after it is idle again. Every beat of a record is taken
  by the edge that ends its own cycle (its valid bit is an enable term), so beats separated
  by idle cycles and records dropped at a full staging are handled as with a free clock.
* While the gates are closed ``idle_o`` holds its last value, high (they closed with the DMA
  idle); a record presented to closed gates lowers it within about 9 bus cycles of its first
  beat (the activity flop, 2 to 3 cycles of each of the two synchronizers, the idle
  register), inside the Q-Channel device's QCH_SETTLE of 16 bus cycles.
* Timing with the DMA idle: the bus-side gate passes no edge from about QUIET + 1 = 5 bus
  cycles after the CG_EN write, the core-side gate 2 to 3 core cycles later. A write of
  CG_EN.DMA = 1 opens the bus-side gate for the edge that ends the cycle after the write, and
  the core side 2 to 3 core cycles later.
* State: CG_STATUS (register map) shows DMA_ON, the bus-side gate's enable in the cycle of the
  read, and DMA_CORE_ON, the core-side gate's enable registered in the core domain and
  synchronized into the bus domain (3 to 5 bus cycles old).
* Register accesses follow the CG_EN.DMA bit, not the gate state: while CG_EN.DMA = 0 every
  DMA register access answers SLVERR (below), also while the gates are still open or opened
  by a record, so no access can be inside the DMA when its gate closes. Software reads the
  DMA's registers (WR_IDX, DROP, DMA_STATUS) after writing CG_EN.DMA = 1.
* Assertions: in the controller, the bus-side gate enable is never low while ``cg_idle_o`` is
  low, the synchronized activity is high or CG_EN.DMA is 1, and ON falls only after QUIET
  quiet cycles; in the register block (free core clock), the core-side enable is never low in
  a cycle with a record beat presented or ``core_busy_o`` high.

Register accesses to a gated unit. The register block answers, in the bus domain, every
access whose address lies in the range of a unit whose CG_EN bit is 0 (and test mode low)
with SLVERR (read data 0, a write discarded), as for an unmapped address, one bus cycle after
the request leaves the AXI4-Lite subordinate: the access never reaches a decoder, a register
bridge or the unit, so no bridge waits on a stopped clock. The
ranges: FE 0x10000 - 0x17FFF (all port ranges and the gap before the time base), SBUF
0x20000 - 0x3FFFF, ACQ 0x70000 - 0x7FFFF (engine and job queue), TRK 0x90000 - 0x9FFFF (loop
engine and lock unit), DMA 0x01000 - 0x01FFF. The lanes have no register range. The rule uses
the bus-domain CG_EN value: it applies from the access after the CG_EN write, and since one
register access is in flight at a time no access is inside a unit when its gate closes. After
a write of 1, the gate has opened before the next access can cross a bridge (the bridge's
request passes the same two-flop depth, started later).

Reset of gated units. Every reset is asynchronous, so a unit's flops reset without a clock
whatever its gate does. Release:

* every gate is open during its domain's reset and for the first 16 cycles of that domain
  after the release (the enable synchronizers reset to 1, then a hold counter keeps them
  forced open);
* a reset of the sample or core domain also sets that domain's CG_EN bits back to 1 in the bus
  domain (FE for the sample domain; SBUF, LANE0, LANE1, ACQ, TRK and DMA for the core domain):
  an "out of reset" level of the domain crosses to the bus domain and, while it reads low,
  holds those bits at 1; CG_EN then reads 1 for them and writes to them have no effect;
* a bus-domain reset resets CG_EN to all ones.

So after any reset every unit is clocked through its post-reset sequences (for example the
job queue's descriptor clear) and no unit is left half reset by a gate that was off; software
gates units again after the reset. The 16-cycle hold covers the bus domain's two-flop view
of the reset, which may arrive a few cycles after the domain's own release.

Lane idle gating: inside each lane the datapath registers after stage 1 (stages 2 and 3 of
``acg_lane_wipe``, the COS/SIN registers and stage 4 of ``acg_lane_mix``, the accumulators of
``acg_lane_acc``) are clocked through an ``acg_clock_gate`` of the lane (``u_cg_dp``) whose
enable is high only while a word is in those stages, so an idle lane draws no datapath clock
power; ``test_en_i`` of the lane (``test_mode_i`` of the block) forces it open. Enable timing:
a word that enters stage 1 in cycle t is registered by the gated stages at the edges that end
cycles t + 3 (stage 2) to t + 6 (stage 5, which also clears the stage-4 valid). The gate cell
passes the edge that ends cycle k when its enable register is high in cycle k (the enable is
captured in the low phase: the gate's latency of one cycle), so the enable register is set
one cycle ahead of the data, from the word's position in the free-running stage-1 tracking
register: high in cycle k exactly when a word entered stage 1 in one of the cycles k - 6 ..
k - 3. Like the context gate below, the gate is also open during the lane's reset and in the
cycle after its release (the lane's reset-hold register), so the gated stages' valids have
an edge with their reset values before the lane idles. The stage-5 context transfers travel with the words (the accumulators load the
active context's values at a slot's first word; the write-back register reads the stage-5
register in the cycle after the slot's last edge, from the held value), so no further term
is needed. Assertions in the lane check that the gated stages' valids follow the tracking
register (a missed edge fails them).

The rest of the lane, the context registers of ``acg_lane_ctx`` and ``acg_lane_load`` (next,
active and write-back contexts), stage 1 (code generator, carrier NCO and table-index
pipeline, boundary finder, sample registers), the slot control and the two gates' enable
registers, is clocked through a second ``acg_clock_gate`` of the lane (``u_cg_ctx``, output
``clk_lane``, fed from the lane's clock beside ``u_cg_dp``; ``test_en_i`` forces it open).
Its enable is ``active_o or dp_en or grant_valid_i``: the lane's activity (``active_o``,
Clock gates above), the datapath gate's enable register, and the scheduler's grant register
for this lane; a reset-hold register of the lane adds the lane's reset and the cycle after
its release (the gate is open then, like the unit gates). The gate passes the edge that ends cycle k when the enable is high in cycle
k, so a grant offered in cycle k is taken at the end of k as with a free-running clock, and
the lane is clocked from then until its last transfer (the write-back's last beat, the close
message, ``done_o``, a code-RAM refill of the active bank and its returning word). Every
input the lane takes answers a request the lane holds in a register or is the grant, so it
arrives only while the enable is high (asserted in the lane): no context beat, sample word,
handshake or code-RAM word is lost, a prefetched context swaps in without a bubble, and the
context-load bound is that of the channel chapter. A lane idle between slots has no clock
on any of its registers. Timing: the enable is an OR of lane registers, ``mem_req_o`` (a
compare of code-generator registers) and the scheduler's grant register, launched at the
edge that starts cycle k and checked at the gate cell as a clock-gating setup check against
the edge that ends it (``make synth SYN_CFG=main SYN_UNITS=lane``; integration chapter, Synthesis).

Parked gating: the lane and code-generator clocks also stop while the scheduler is parked
for a duty-cycle idle or a quiesce. ``acg_pwr_core`` drives ``lane_clk_en_o``, a flop, as an
additional enable term of every lane gate cell in ``acg_top``: it falls at the edge after the
controller enters IDLE (the scheduler parked, ``parked_i`` seen two cycles after ``park_o``,
and the loop engine idle: no slot, word, context transfer or close message is left in a
lane), stays low through IDLE and PROP, and rises at the same edge at which ``park_o`` falls.
Release timing: with that edge at the start of cycle n, the scheduler sees ``park_i`` low in
cycle n and loads a grant register at the earliest at the end of cycle n; the gate passes the
edge at the end of cycle n (enable high in cycle n), so the lane is clocked from one cycle
before the first grant after the park can be offered to it. A quiesce withdrawn before the
park completes never stops the lane clocks.

Per-channel enables: a channel that is FREE, IDLE, OVERRUN or stopped is never granted a
slot and its context is never loaded (scheduler chapter); it costs no lane, RAM or engine
activity.

Duty-cycled tracking idle
-------------------------

Software programs a period of R epochs of tracking followed by G epochs of idle in the
core-domain registers of ``acg_pwr_core`` (*Power-controller registers* below). All channels
share the epoch period (1 ms; every channel's EPOCH_SAMPLES is its band's number of samples in
one epoch period); software names one running channel the reference channel and copies its
BAND and EPOCH_SAMPLES into PWR_REF and PWR_REF_EPS. Sequence:

1. Run: the scheduler grants normally until R epochs of the reference channel have closed
   (counted on the lanes' slot ends with ``closed = 1`` for REF_CHAN; the first count starts
   when EN is set or at the previous release).
2. Park: at the slot end of the R-th close the controller raises ``park_i`` of the scheduler
   and keeps that slot end's ``next_sidx`` (the reference boundary B). While ``park_i`` is
   high the scheduler grants only channels in the middle of an epoch (their last slot ended
   without a close), so every channel finishes its open epoch and stops at its own boundary
   (EP_START = 1, EP_CHIP = 0; a channel started but not yet granted stays at its start).
   ``parked_o`` rises when no slot is active or granted, no channel is in the middle of an
   epoch and no loop-engine write-back is outstanding. The controller waits for ``parked_o``
   and for the loop engine's ``busy_o`` to fall (no message, lock request or record in
   flight). The lanes then have no slot; their clocks, with the code generators', are stopped
   from the entry into IDLE to the release (parked gating, *Clock gates* above).
3. Idle: the controller counts reference epochs on the write index of band REF_BAND: k = 0 at
   B, k + 1 each time the write index reaches ``B + (k + 1) * REF_EPS``. The sample path keeps
   running. The idle ends when k = G.
4. Propagate: for every channel in RUN (``run_o`` of the channel unit, scanned one channel a
   cycle) the controller sends one propagate request (``acg_prop_req_t``: channel, gap G in
   epochs) to the channel unit, which advances the channel's state by ``N = G * EPS``
   samples, EPS being the channel's own EPOCH_SAMPLES (active configuration), all arithmetic
   modulo the field widths:

   ::

       N            = G * EPS                                   # 40 bits
       CAR_PHASE    = (CAR_PHASE + N * CAR_FW) mod 2^32
       A            = (CP_FRAC + N * CODE_STEP) mod 2^64
       c            = A >> 32;  CP_FRAC = A mod 2^32          # chips advanced (mod 2^32)
       d            = (c - G * EPOCH_CHIPS) mod 2^32, signed  # chips off the epoch grid
       error        = |d| >= CODE_LEN                          # nothing written, PROP_ERR
       i            = CP_IDX + d                               # -CODE_LEN < i < 2 CODE_LEN
       CP_IDX       = i < 0 ? i + CODE_LEN : i >= CODE_LEN ? i - CODE_LEN : i
       SEC_IDX      = (SEC_IDX + (i < 0 ? -1 : i >= CODE_LEN ? 1 : 0)) mod SEC_LEN
       e            = EP_CHIP + d
       EP_CHIP      = e < 0 ? e + EPOCH_CHIPS : e >= EPOCH_CHIPS ? e - EPOCH_CHIPS : e
       NEXT_SIDX    = (NEXT_SIDX + N) mod 2^48
       INIT_PENDING = 1 (code generator fast-forward from CP_IDX at the next load)
       RESUME       = !FIRST

   CAR_FW and CODE_STEP are the state's words (those of the epoch that closed at the park
   boundary); the loop engine's write-back for that epoch stays in the NCO shadow and is
   applied at the channel's first load after the resume, as at every epoch start. SEC_LEN = 0
   means 128. The formulas require EPOCH_CHIPS to be a multiple of CODE_LEN and, when SEC_EN
   is set, ``G * EPOCH_CHIPS / CODE_LEN`` to be a multiple of SEC_LEN (software chooses G
   accordingly, or clears SEC_EN and secondary synchronization restarts); the channel's code
   Doppler over the gap must stay below CODE_LEN chips (else the request reports an error, the
   state is left unchanged and the channel continues from its park boundary, catching up or
   stopping on an overrun). A channel that has not closed an epoch since its start (FIRST = 1)
   is advanced the same way without RESUME: its first epoch is a FIRST epoch as usual.

   After writing the state the channel unit sends the scheduler a CHEV_PROP event (the new
   NEXT_SIDX as ``start``, the channel's BAND and EPOCH_SAMPLES): the scheduler takes START =
   ``start`` and BEST = ``start + epoch_samples`` for a channel of that generation that is not
   OFF or STOPPED. The controller waits until the channel unit reports no request in progress.
5. Resume: ``park_i`` falls. Each channel's first epoch after the resume is partial (it starts
   EP_CHIP chips into the epoch); its close message and record have RESUME = 1; the loop
   engine makes no filter update for it (a, v, ci kept, the NCO words written back unchanged,
   the previous prompt marked invalid) and sets ``overrun`` in its lock request, so the lock
   unit reports the channel's lock state without updating it. The lane clears RESUME in the
   write-back that closes that epoch. Tracking then continues without reacquisition, provided
   the code and carrier Doppler are stable over the gap (software may update AID_FW through a
   commit).

Clearing EN takes effect in the run phase: a park, idle or propagation in progress completes
and releases first. Changing R, G, PWR_REF or PWR_REF_EPS takes effect at the next run phase. If the
reference channel is not running, no epoch is counted and the block never parks.

G of a period: the controller takes PWR_CTRL.G in every cycle of the run phase and holds the
value of the run phase's last cycle through the park, idle, propagation and release that
follow; the idle ends at k = that G and the propagation sends that G. A G written during a
park, idle, propagation or release therefore leaves the idle in progress as it is (its length,
its gap and PWR_GAP) and sets the idle of the next period; a G written during a run phase sets
the idle that ends that run phase (``pwr_g``, unit test of ``acg_pwr_core``, both
configurations).

Budget: the propagation takes one request per running channel, about 8 cycles each (the
reads of one request overlap the computation and writes of the previous one; measured by
``chan_prop``), about 128 x 8 = 1,024 cycles for 128 channels plus the scan of one channel a
cycle, plus one code fast-forward per channel at its first slot (up to 8 chips a cycle, at
most 1,288 cycles from the take for a 10,230-chip code and 136 for C/A, in the lane, beside
the running slot). With every one of 128 channels on a 10,230-chip code the fast-forwards
after a resume take up to about 0.2 ms of each lane's time (64 x 1,288 cycles); the resume
costs less than 0.5 ms of lane time per period.

The RESUME bit is part of ``acg_lane_state_t`` (beat 0, bit 120), ``acg_epoch_close_t``
(lane chapter) and the epoch record (beat 3, bit 17).

Propagate request port (channel unit)
-------------------------------------

=================== ==== ============================ ===============================================
Port                Dir  Type                         Function
=================== ==== ============================ ===============================================
prop_valid_i        in   1                            propagate request (valid/ready)
prop_ready_o        out  1
prop_i              in   ``acg_prop_req_t``           channel, gap in reference epochs (16 bits)
prop_busy_o         out  1                            a request accepted and not yet written and
                                                      announced to the scheduler
prop_err_o          out  1                            one-cycle pulse: a request found
                                                      ``|d| >= CODE_LEN`` (nothing written)
=================== ==== ============================ ===============================================

A request for a channel that is not in RUN is accepted and dropped. The unit reads state
beats 0 and 1 and active configuration beat 0 of the channel (state and configuration read
ports, below the loads and the engine's reads and above a host access that has not waited
its limit), computes the formulas above in 5 register stages (the G products, 16 x 16
partial products, two stages of adds of at most 34 bits, the conditional adds; no divide or
modulo), writes beats 0 and 1 (state write port, after the lanes' write-backs and before a
host write that has not waited its limit) and then sends the CHEV_PROP event (after the
ownership and commit events). The write is dropped if in the meantime the channel has left
RUN or changed its generation. A new request is accepted once the previous one has finished
its reads; at most two are in progress.

Quiesce (Q-Channel)
-------------------

The Q-Channel device (``acg_qch_ctrl``, bus domain; states in the chapter *Registers,
interrupts and Q-Channel*) runs the quiesce in two phases, core first, then the DMA, so that
the DMA is drained only once the core produces no more records.

Sequence, from the device's entry into Q_REQUEST (bus cycle 0 of the request):

1. Core phase. ``quiesce_core`` rises. In the core domain (``acg_pwr_core``): the job queue
   starts no new job (its ``quiesce_i``); a running job completes, or with ``quiesce_abort``
   high (QCH_CTRL.ABORT) is aborted and reports status 5; the scheduler parks at each
   channel's next boundary, so every open epoch completes and its record is written to
   staging; the loop engine and lock unit drain. Then the core raises ``quiesce_done``. The
   DMA keeps running normally in this phase (coalescing included).
2. Settle: once the synchronized ``quiesce_done`` is high, the device waits QCH_SETTLE = 16
   bus cycles, so that the DMA's ``idle_o`` reflects every record presented before
   ``quiesce_done`` rose (it falls within about 6 bus cycles of a record's first beat).
3. DMA phase. The DMA's ``quiesce_i`` rises: every ring flushes without coalescing; an
   errored ring (STOP) still collects its outstanding responses and discards its buffered
   beats, counting its pending records as dropped (DROP.RING), so it does not keep the DMA
   busy; the DMA reports ``idle_o`` and is then drained (no further burst).
4. Accept: in the first cycle of the DMA phase in which ``idle_o`` is high (with
   ``quiesce_done`` still high) the device enters Q_STOPPED: QACCEPTn falls one bus cycle
   later (registered). ``quiesce_core`` and the DMA's ``quiesce_i`` stay high in Q_STOPPED.
5. Exit: QREQn high leads to Q_EXIT, where ``quiesce_core`` and the DMA's ``quiesce_i`` fall
   (the DMA writes anything it holds, the scheduler resumes; the channels continue as after a
   duty-cycle idle of the stopped length). The device stays in Q_EXIT until the synchronized
   ``quiesce_done`` is low, then enters Q_RUN (QACCEPTn high). So every request starts from a
   core that has left its quiesced state.

Core phase in detail (``acg_pwr_core``): the scheduler parks each channel at its next
boundary (``park_i``, as in step 2 of the duty-cycled idle); the loop engine and lock unit
drain (``busy_o`` of the loop engine low: no message, lock request or record beat in flight);
``quiesce_done`` (a core flop) rises when the scheduler is parked, the loop engine is idle,
and neither the job queue nor the acquisition engine is busy (``busy_o`` of both low), and
falls when ``quiesce_core`` falls or a job runs. With ``quiesce_abort`` high the job queue
aborts its running job as a host abort would (status 5), so that ``quiesce_done`` can rise.
``work_pending`` (a core flop) is the OR of the channels' RUN flags, both ``busy_o`` and the
job queue's ``pending_o`` (an entry PENDING, also while JQ_CTRL.HOLD or a quiesce holds it):
a pending job keeps QACTIVE high but does not hold off ``quiesce_done``.
On exit the controller propagates every running channel across the measured gap and then
releases ``park_i``.

Measured gap. From the cycle the scheduler is parked the controller counts reference epochs
on the write index of REF_BAND as in the idle step (k + 1 each time the write index passes
``B + (k + 1) * REF_EPS``, B the write index at the park; B is the reference boundary when
the quiesce arrives during a duty-cycle idle). On exit, and on a denial that comes after the
park, the propagation uses ``G = k`` epochs (saturating at 65,535), the whole reference epochs
that passed: every channel resumes less than one epoch behind the writer and catches up the
rest from the buffer; with k = 0 the controller releases ``park_i`` without a propagation (no
channel moves, PWR_GAP reads 0, PWR_PERIODS does not count), so a request denied within its
first reference epoch leaves the channels as they were. If a quiesce arrives during a
duty-cycle idle the idle ends at the exit or at k = G, whichever is later, and the propagation
uses ``G = k``. A quiesce that arrives during a propagation takes effect after the release. A quiesce
withdrawn before the scheduler is parked (a denial) releases ``park_i`` at once without a
propagation: the channels stopped at their boundaries only briefly and catch up. The gap
counter needs the reference band's writer to run; PWR_REF and PWR_REF_EPS must be programmed
(reset: band 0, 4,092 samples) even when the duty cycle is off. A channel whose band writer
has stopped in the middle of an epoch keeps the scheduler from parking; the device then
denies the request on QCH_TMO.

Deny cases. In every cycle of Q_REQUEST the device checks, in this order:

====== ============ ===========================================================================
Cause  Name         Condition (any cycle of Q_REQUEST)
====== ============ ===========================================================================
1      JOB          ``job_running`` (synchronized) is high while QCH_CTRL.ABORT = 0: an
                    acquisition job is running and may not be aborted
2      RING_FULL    the DMA's ``full_drop_o`` pulses: a ring in RUN dropped a record at its
                    entry by the ring-full rule (results DMA, section 7), so a staged record
                    could not be written
3      TIMEOUT      the request has lasted QCH_TMO bus cycles (count 0 in the entry cycle;
                    QCH_TMO = 0 therefore denies at once) without being accepted
====== ============ ===========================================================================

A cycle with a deny cause goes to Q_DENIED (QDENY high one cycle later) even if the accept
condition holds in the same cycle. QCH_STATUS.DENY_CAUSE keeps the first cause, by the order
above, of the last denial. On the entry into Q_DENIED ``quiesce_core`` and the DMA's
``quiesce_i`` fall, so a denied request leaves every unit running as before (a parked
scheduler resumes, a held job queue starts jobs again, the DMA coalesces again). With QREQn
high the device enters Q_CONTINUE, stays there until the synchronized ``quiesce_done`` is low,
then returns to Q_RUN (QDENY low).

QACTIVE is the registered OR of the synchronized ``work_pending`` and NOT ``idle_o`` of the
DMA: high while any channel runs, a job is pending or running, or a record is staged or in
flight.

Timing: in an idle block the accept takes the synchronizer of QREQn (2 to 3 bus cycles), one
cycle into Q_REQUEST, the core's answer (``quiesce_core`` through two core flops, the core's
decision, ``quiesce_done`` through two bus flops: about 8 bus cycles), QCH_SETTLE (16), the
DMA's idle (1 to 2), and one cycle to QACCEPTn: about 30 bus cycles from QREQn low to
QACCEPTn low. With tracking running it is dominated by the longest open epoch (up to one
epoch, 1 ms at most, 400,000 bus cycles), which is why the reset value of QCH_TMO is
0x0010_0000 (1,048,576 bus cycles, 2.6 ms). The last request's duration is readable in
QCH_REQ_CYCLES.

Corner case: a quiesce that arrives while a ring has an errored burst outstanding and records
pending completes once the errored ring has collected its responses and counted its pending
records as dropped; the other rings' records are written and committed (cover point
cp_quiesce_errored_burst).

Interfaces
----------

Every signal crosses as a one-bit level from a flop of its source domain and is synchronized
(``acg_sync_2ff``) in its destination domain inside ``acg_regs``; ``acg_regs`` therefore has
the core-domain ports named below, and ``acg_pwr_core`` sees only core-domain levels.

==================== ============ =============================================================
Signal               Domain       Function
==================== ============ =============================================================
cg_en_o              per bit      unit clock-gate enables (register map CG_EN), each on the
                                  clock of its gate; bit DMA and ``cg_dma_core_o``: the DMA's
                                  bus-side and core-side gate enables (*DMA gate*)
dma cg_idle_o        bus          DMA: idle and no interrupt-coalescing timer running
dma core_busy_o      core -> bus  DMA: core-side activity (flop), synchronized in the
                                  register block; also a core-side gate enable term
dma rec_valid_o      core         DMA: OR of the record ports' valid bits (combinational),
                                  a core-side gate enable term
quiesce_core_o       bus -> core  level: quiesce requested (high from the entry into Q_REQUEST
                                  to the entry into Q_DENIED or Q_EXIT)
quiesce_abort_o      bus -> core  level: QCH_CTRL.ABORT; with quiesce_core high the core
                                  aborts a running job instead of waiting for it
park_i / parked_o    core         scheduler park request and acknowledge
lane_clk_en_o        core         ``acg_pwr_core``: low while parked for an idle or a
                                  quiesce; an enable term of every lane gate cell
lane_en_i            core         scheduler: CG_EN lane bits (core-domain copies, ones in
                                  test mode); a lane with 0 gets no new grant
jobq quiesce_i       core         start no new job
dma quiesce_i /      bus          DMA drain request and idle (device drives ``quiesce_i`` in
idle_o                            the DMA phase, Q_STOPPED)
dma full_drop_o      bus          one-cycle pulse: a ring in RUN dropped a record at its entry
                                  by the ring-full rule (deny cause RING_FULL)
quiesce_done_i       core -> bus  level: high only while the core sees quiesce_core high and
                                  its lanes are parked, the loop engine and lock unit are
                                  drained and no job runs; it rises at least one core cycle
                                  after the last beat of the last record was presented on the
                                  DMA's record port, and falls after quiesce_core has fallen
work_pending_i       core -> bus  level: any channel in RUN, any job pending or running, any
                                  record staged (with the DMA's idle_o: QACTIVE)
job_running_i        core -> bus  level: the job queue's busy_o (a job started and its last
                                  record beat not yet presented; deny cause JOB)
trk busy_o           core         loop engine: a message, lock request or record in flight
jobq / acq busy_o    core         a job running or a record pending
prop_*               core         propagate request port of the channel unit (above)
==================== ============ =============================================================

Power-controller registers
--------------------------

Core domain, 0x61000 - 0x61FFF (``acg_pwr_core``; the scheduler keeps 0x60000 - 0x60FFF).
Offsets not listed answer err = 1.

====== ============== ==== =========== =============================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== =============================================================
0x000  PWR_CTRL       RW   0           [0] EN: duty-cycled tracking idle; [15:8] R: run epochs
                                       (0 acts as 1); [23:16] G: idle epochs (0 acts as 1)
0x004  PWR_REF        RW   0           [6:0] REF_CHAN (low log2(num_chan) bits used), [9:8]
                                       REF_BAND (below num_ports)
0x008  PWR_REF_EPS    RW   0x0000_0FFC [23:0] REF_EPS: EPOCH_SAMPLES of the reference channel
0x00C  PWR_STATUS     RO/  0           [2:0] PHASE (0 RUN, 1 PARK, 2 IDLE, 3 PROP, 4 RELEASE),
                      W1C              [3] PARKED (``park_i`` and ``parked_o``), [4] QUIESCE
                                       (``quiesce_core``), [5] QUIESCE_DONE, [6] WORK_PENDING;
                                       W1C sticky: [8] PROP_ERR (a propagate request found
                                       ``|d| >= CODE_LEN``)
0x010  PWR_GAP        RO   0           [15:0] G of the last propagation (epochs)
0x014  PWR_PERIODS    RO   0           idle periods completed (duty cycle and quiesce; wraps)
0x018  PWR_PROP_CNT   RO   0           propagate requests sent in the last propagation
====== ============== ==== =========== =============================================================

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_qch_accept                       quiesce request accepted (Q_STOPPED), then exit
cp_qch_deny_job                     request denied: job running with QCH_CTRL.ABORT = 0
cp_qch_deny_ring_full               request denied: a record dropped at a full ring
cp_qch_deny_timeout                 request denied: QCH_TMO reached
cp_quiesce_errored_burst            quiesce during an errored burst with records pending
cp_quiesce_job_running              quiesce with a job running (deny or abort)
cp_cg_gated_access                  register access to a gated unit answered SLVERR
cp_duty_idle_resume                 resume after an idle gap with tracking continuing
cp_lane_idle_gate                   lane datapath gated while idle
cp_dma_gate_deferred                CG_EN.DMA cleared with records staged or in flight: the
                                    DMA's gates stay open until it is idle, then close
cp_dma_gate_wake                    a record presented to the DMA's closed gates opens them
                                    and is written and committed
=================================== =========================================================

Status
------

Built: in the bus domain (``rtl/regs``, ``rtl/dma``, ``acg_top``) the unit clock gates with
their enable synchronizers, reset hold and test mode, the SLVERR answer for gated units, the
Q-Channel device's two-phase sequence with its deny cases and the DMA's ring-full drop pulse;
in the core domain the controller ``acg_pwr_core`` (duty-cycled idle, gap measurement,
propagation requests, quiesce core sequence, ``quiesce_done``, ``work_pending`` and
``job_running``), the job queue's abort on ``quiesce_abort``, the channel unit's propagate
port, the scheduler's boundary park and CHEV_PROP, and RESUME through the lane's close
message; the lane idle gating, the parked gating of the lane and code-generator clocks
(``lane_clk_en_o``), and the scheduler's skip of a lane whose CG_EN bit is 0 with the lane
gate held open while the lane has work; the DMA gate controller (``acg_dma_cg_ctrl``: a clear
of CG_EN.DMA closes the DMA's gates once it is idle, a record opens them again) with CG_STATUS.
Not built: per-channel clock gates.

Tested: the lane idle gating by ``lane_idle_gate`` (lane unit test, both configurations: the
datapath clock's edges counted against the enable timing above, cycle by cycle, none while
idle, every edge in test mode; the context clock's edges present after every cycle with a
transfer into or out of the lane, none while idle, every edge in test mode; results
bit-exact against the lane model); the parked gating by
``pwr_seq`` (unit test of ``acg_pwr_core``, both configurations: ``lane_clk_en_o`` low only
while parked, falling within 3 cycles of ``parked_i``, rising with the fall of ``park_o``,
not falling for a withdrawn quiesce); the lane skip by ``sched_lane_en`` (scheduler unit
test, both configurations) and ``top_pwr_lane_skip`` (top level, smallest configuration: the
only lane gated while tracking, no grant, gate enable low in the window, records bit-exact
after ungating). The release timing of the parked gating at the top level is covered only by
``top_pwr_duty`` and ``top_pwr_qch_track`` passing with the gate in place (a missed first
edge would lose the first grant); no test measures it there. The DMA gate by ``regs_cg``
(both configurations: CG_STATUS 3 with CG_EN.DMA = 1 and 0 once the idle DMA's gates have
closed, the gated DMA clocks stopped) and ``top_pwr_cg_dma`` (top level, both configurations:
CG_EN.DMA cleared with ring-0 bursts outstanding and records presented, the gates open on every
edge while the DMA is not idle, closes between records and a wake-up for each later record,
no gated edge once idle, every record bit-exact against the model with no drop).
