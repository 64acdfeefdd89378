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
        and core (``clk_core_i``), both from the one bit
======= ======== ========================================================================

Never gated: the register block (subordinate, decoders, bridges, interrupt controller,
Q-Channel device), the sample-domain and core-domain register decoders, the time base, the
channel unit, the scheduler, the memory-code RAM and the reset synchronizers.

* Enable path: each CG_EN bit leaves the register block synchronized (``acg_sync_2ff``) into
  the clock domain of its gate cells (the DMA bit twice: as the bus-domain flop for the bus
  side, synchronized into the core domain for the staging). A write reaches the gate two to
  three cycles of its domain after the register is written.
* Test mode: ``test_mode_i`` is the test enable of every gate cell and forces every gate open
  whatever CG_EN holds; the register block then also passes every access to the unit (below).
* Use: software gates a unit only while it is idle (no stream, no job, no burst, no record on
  its way). Gating a busy unit freezes it in place and is not a supported use; in particular
  a gated lane is not skipped by the scheduler, so a lane is gated only while the scheduler is
  parked or no channel runs, and records presented to a gated DMA are lost uncounted.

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

Lane idle gating: inside each lane the datapath registers after stage 1 are to be clocked
through an ``acg_clock_gate`` enabled while the lane has a word in its pipeline or a context
transfer in progress, so an idle lane draws no datapath clock power (lane chapter; not built).

Per-channel enables: a channel that is FREE, IDLE, OVERRUN or stopped is never granted a
slot and its context is never loaded (scheduler chapter); it costs no lane, RAM or engine
activity.

Duty-cycled tracking idle
-------------------------

Software programs a period of R epochs of tracking followed by G epochs of idle (core-domain
registers of ``acg_pwr_core``, proposed at 0x61000 in the scheduler's range: PWR_CTRL with
EN, R and G). Sequence:

1. Run: the scheduler grants normally for R epochs of the reference channel (software picks
   one; all channels share the 1 ms epoch grid).
2. Park: ``park_i`` of the scheduler is raised at the reference channel's boundary; running
   slots finish at their boundaries (every channel is left with EP_START = 1, EP_CHIP = 0);
   when ``parked_o`` rises the lane and code-generator clocks are gated.
3. Idle: G epochs of the reference channel's band time pass (counted on the band's write
   index: G x EPOCH_SAMPLES samples). The sample path keeps running.
4. Propagate: for every channel in RUN the controller asks the channel unit to advance the
   state by ``N = G * EPOCH_SAMPLES`` samples (one request per channel, 8 cycles each):

   ::

       CAR_PHASE = (CAR_PHASE + N * CAR_FW) mod 2^32
       A         = CP_FRAC + N * CODE_STEP                    # 56-bit
       c         = A >> 32;  CP_FRAC = A mod 2^32
       d         = c - G * EPOCH_CHIPS                        # small, signed
       CP_IDX    = (CP_IDX + d) mod CODE_LEN                  # |d| < CODE_LEN: one add, one compare
       EP_CHIP   = d >= 0 ? d : EPOCH_CHIPS + d
       NEXT_SIDX = NEXT_SIDX + N
       INIT_PENDING = 1 (code generator fast-forward), RESUME = 1

   This requires EPOCH_CHIPS to be a multiple of CODE_LEN and ``G * EPOCH_CHIPS / CODE_LEN`` a
   multiple of SEC_LEN when SEC_EN is set (software chooses G accordingly; otherwise it
   clears SEC_EN and secondary synchronization restarts). SEC_IDX is unchanged.
5. Resume: ``park_i`` falls. Each channel's first epoch after the resume is partial; its
   record has RESUME = 1; the loop engine makes no filter update for it (a, v, ci kept, the
   NCO words written back unchanged, the previous prompt marked invalid) and the lock unit
   reports without updating. Tracking then continues without reacquisition, provided the code and
   carrier Doppler are stable over the gap (software may update AID_FW through a commit).

Budget: the propagation of 128 channels takes about 128 x 8 = 1,024 cycles plus one code
fast-forward per channel at its first slot (at most 1,283 cycles, in the lane); the resume
costs less than 0.5 ms of lane time per period.

The RESUME bit is part of the proposed ``acg_lane_state_t`` (beat 0, bit 120) and
``acg_epoch_close_t`` (lane chapter) and of the epoch record (beat 3, bit 17); the propagate
request port of the channel unit is to be added with the controller.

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
                                  clock of its gate; ``cg_dma_core_o``: the DMA bit in the
                                  core domain
quiesce_core_o       bus -> core  level: quiesce requested (high from the entry into Q_REQUEST
                                  to the entry into Q_DENIED or Q_EXIT)
quiesce_abort_o      bus -> core  level: QCH_CTRL.ABORT; with quiesce_core high the core
                                  aborts a running job instead of waiting for it
park_i / parked_o    core         scheduler park request and acknowledge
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
==================== ============ =============================================================

Until the core-domain controller is built, ``acg_top`` drives the core side directly:
``quiesce_core_o`` to the scheduler's ``park_i`` and the job queue's ``quiesce_i``,
``quiesce_done_i`` from ``quiesce_core_o`` AND ``parked_o`` AND NOT ``busy_o`` of the job
queue, ``work_pending_i`` from the job queue's ``busy_o`` OR any channel in RUN,
``job_running_i`` from the job queue's ``busy_o``; ``quiesce_abort_o`` has no consumer. This
stand-in does not wait for the loop engine and lock unit to drain and does not abort a job.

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
=================================== =========================================================

Status
------

Built in the bus domain (``rtl/regs``, ``rtl/dma``, ``acg_top``): the unit clock gates with
their enable synchronizers, reset hold and test mode, the SLVERR answer for gated units, the
Q-Channel device's two-phase sequence with its deny cases, the DMA's ring-full drop pulse.
The core-domain controller (``acg_pwr_core``: duty-cycled idle, propagation, job abort, loop
engine drain), lane idle gating and per-channel gating are not built; ``acg_top`` uses the
stand-in above for the core side of the quiesce.
