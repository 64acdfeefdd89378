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

* Unit gates: CG_EN (register map) drives one ``acg_clock_gate`` per unit (FE, SBUF, LANE0,
  LANE1, ACQ, TRK with the lock unit, DMA). Test mode forces every gate open.
* Lane idle gating: inside each lane the datapath registers after stage 1 are clocked through
  an ``acg_clock_gate`` enabled while the lane has a word in its pipeline or a context
  transfer in progress, so an idle lane draws no datapath clock power.
* Per-channel enables: a channel that is FREE, IDLE, OVERRUN or stopped is never granted a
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
   flight). The lanes then have no slot; their datapath clocks are gated by the lane idle
   gating (*Clock gates* above).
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

Budget: the propagation takes one request per running channel, about 8 cycles each (the
reads of one request overlap the computation and writes of the previous one; measured by
``chan_prop``), about 128 x 8 = 1,024 cycles for 128 channels plus the scan of one channel a
cycle, plus one code fast-forward per channel at its first slot (at most 1,283 cycles, in the
lane); the resume costs less than 0.5 ms of lane time per period.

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

Present behaviour of the Q-Channel device (``rtl/regs``): every quiesce request is denied
(QREQn low leads to QDENY high; QREQn high returns to Q_RUN) and QACTIVE follows the block's
work-pending level. The core side below (``acg_pwr_core``) is built; the device's accept path
and the DMA drain are not.

Specified sequence, started when the Q-Channel device enters Q_REQUEST (the device raises
its quiesce request; the core domain sees it as ``quiesce_core`` through ``acg_sync_2ff``):

1. The job queue starts no new job (``quiesce_i`` = ``quiesce_core``); a running job
   completes (or, with QCH_ABORT set, is aborted and reports status 5).
2. The scheduler parks at each channel's next boundary (``park_i``, as in step 2 of the
   duty-cycled idle): every open epoch completes, its record is written to staging.
3. The loop engine and lock unit drain (``busy_o`` of the loop engine low: no message, lock
   request or record beat in flight).
4. Core side done: ``quiesce_done`` (a core flop) rises when the scheduler is parked, the loop
   engine is idle, and neither the job queue nor the acquisition engine is busy (``busy_o``
   of both low); it falls when ``quiesce_core`` falls or a job runs.
5. The DMA drains (``quiesce_i`` of the DMA chapter): every staged record is written and
   acknowledged; an errored ring collects its outstanding responses and its pending records
   are counted as dropped; the DMA reports ``idle_o``.
6. QACCEPTn falls (Q_STOPPED). On exit (QREQn high, ``quiesce_core`` low) the controller
   propagates every running channel across the measured gap and releases ``park_i``.

Measured gap. From the cycle the scheduler is parked the controller counts reference epochs
on the write index of REF_BAND as in the idle step (k + 1 each time the write index passes
``B + (k + 1) * REF_EPS``, B the write index at the park; B is the reference boundary when
the quiesce arrives during a duty-cycle idle). On exit the propagation uses ``G = k + 1``
epochs (saturating at 65,535), so every channel resumes at most about one epoch behind the
writer and at most one epoch ahead of it. If a quiesce arrives during a duty-cycle idle the
idle ends at the exit or at k = G, whichever is later, and the propagation uses ``G = k +
1``. A quiesce that arrives during a propagation takes effect after the release. A quiesce
withdrawn before the scheduler is parked (a denial) releases ``park_i`` at once without a
propagation: the channels stopped at their boundaries only briefly and catch up. The gap
counter needs the reference band's writer to run; PWR_REF and PWR_REF_EPS must be programmed
(reset: band 0, 4,092 samples) even when the duty cycle is off. A channel whose band writer
has stopped in the middle of an epoch keeps the scheduler from parking; the device then
denies the request on QCH_TMO.

Deny cases: a job is running and QCH_ABORT = 0; a ring is full so that its staged records
cannot be written (the DMA would never become idle); the sequence does not complete within
QCH_TMO bus cycles. A denied request leaves every unit running as before.

Corner case: a quiesce that arrives while a ring has an errored burst outstanding and records
pending completes once the errored ring has collected its responses and counted its pending
records as dropped; the other rings' records are written and committed (cover point
cp_quiesce_errored_burst).

Interfaces
----------

=================== ============ ===============================================================
Signal              Domain       Function
=================== ============ ===============================================================
cg_en_o[6:0]        bus          unit clock-gate enables (register map CG_EN), synchronized
                                 into the gate's domain
quiesce_core        bus -> core  level through ``acg_sync_2ff`` (in ``acg_pwr_core``): quiesce
                                 requested (``quiesce_req_o`` of the register block)
park_i / parked_o   core         scheduler park request (park each channel at its boundary)
                                 and acknowledge
jobq quiesce_i      core         start no new job (``quiesce_core``)
trk busy_o          core         loop engine: a message, lock request or record in flight
jobq / acq busy_o   core         a job running or a record pending
prop_*              core         propagate request port of the channel unit (above)
dma quiesce_i /     bus          DMA drain request and idle
idle_o
quiesce_done        core -> bus  core flop, to ``acg_sync_2ff`` on the bus side: lanes parked,
                                 engine and lock drained, no job running
work_pending        core -> bus  core flop, to ``acg_sync_2ff`` on the bus side: any channel in
                                 RUN, any job pending or running (job queue or acquisition
                                 ``busy_o``); the bus side ORs the DMA's records staged (QACTIVE)
=================== ============ ===============================================================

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
cp_qch_deny                         quiesce request denied (present behaviour)
cp_quiesce_errored_burst            quiesce during an errored burst with records pending
cp_quiesce_job_running              quiesce with a job running (deny or abort)
cp_duty_idle_resume                 resume after an idle gap with tracking continuing
cp_lane_idle_gate                   lane datapath gated while idle
=================================== =========================================================

Status
------

Clock-gate enables and the Q-Channel device are built in ``rtl/regs`` (bus side). The
core-side controller ``acg_pwr_core`` (duty-cycled idle, gap measurement, propagation
requests, quiesce sequence, ``quiesce_done`` and ``work_pending``), the channel unit's
propagate port, the scheduler's boundary park and CHEV_PROP, and RESUME through the lane's
close message are built. The gating of the lane and code-generator clocks by ``parked_o``
beyond the lane idle gating is not built.
