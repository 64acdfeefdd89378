Channel state
=============

The channel unit (``rtl/chan``, top module ``acg_chan``) holds every tracking channel's
dynamic context and configuration, serves the lanes' context loads and write-backs, applies
configuration and NCO updates at epoch boundaries through shadow registers, owns the channel
free pool and the ownership arbiter (host claim and release, hardware handover), and gives
the host its channel windows. It runs on the core clock.

.. contents::
   :local:

Function
--------

* State RAM: the dynamic context of every channel (``acg_lane_state_t``, lane chapter).
* Configuration RAM: per channel an *active* bank and a *shadow* bank of the lane
  configuration (``acg_lane_cfg_t``) and the loop configuration (``acg_trk_cfg_t``, loop
  engine chapter). The host writes the shadow bank; the lanes and the loop engine read the
  active bank.
* NCO shadow: per channel the loop engine's last write-back (carrier word, code step,
  half-turn, secondary reset), applied at the start of the next epoch.
* Context loader: for each lane load request, reads the state and the active lane
  configuration and streams them to the lane; at an epoch start it first applies the host
  commit (if captured) and the NCO shadow.
* Write-back: takes the lanes' write-back beats into the state RAM; the first beat of a
  write-back that closed an epoch is the channel's *boundary capture* point. An accepted beat
  is held in a write register and written from the next cycle (Throughput and latency).
* Engine configuration reads: 4 beats of the active bank per epoch close.
* Ownership: per channel FREE, host-owned or hardware-owned; atomic claim, release, start,
  stop and handover; channel generation.
* Templates: the configurations that a hardware handover copies into a free channel.
* Host access: channel windows (0x40000 + 0x100 * c) and the unit's global block (0x48000).

Modules
-------

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_chan           top: ownership arbiter, initialization sequencer and host access instances,
                   the INIT length checks; connects them to the context path
acg_chan_ctx       context path: state, configuration and NCO shadow RAMs (with the loop
                   engine's write-back acceptance), port arbitration, loaders, write-back,
                   propagation, event multiplexer to the scheduler
acg_chan_flags     per-channel EP_START mirror, NCO shadow valid and shadow check flags
acg_chan_cfg_rd    the loop engine's configuration read sequencer (active words 0, 1, 5, 6)
acg_chan_arb       RAM port arbitration (Port arbitration, below): host priority and wait
                   count, load age, the four RAM ports' multiplexers
acg_chan_own       ownership arbiter: per-channel owner, run state and generation; free pool
                   with lowest-free priority encoder; one operation a cycle
acg_chan_ld        context loader: lane load queue, epoch-start apply (commit copy, NCO
                   shadow), beat streaming
acg_chan_wb        write-back acceptance, boundary capture, update-pending capture
acg_chan_init      start and handover initialization sequencer (state and configuration writes)
acg_chan_regs      channel windows, global block, templates, host RAM access; answers through
                   acg_reg_resp (a command in the arbiter's cycle)
acg_chan_prop      propagate requests of the power controller: state and configuration reads,
                   pipelined advance of the NCO phases across an idle gap, state write-back
================== ==============================================================================

Parameters
----------

``CFG``; the request and response structs of the ports as type parameters, each defaulting
to the ``acg_pkg`` type of the same name with the ``acg_`` prefix: ``ctx_req_t``,
``ctx_beat_t``, ``ctx_wb_t``, ``cfg_rd_req_t``, ``nco_wb_t``, ``chan_ev_t``, ``ho_req_t``,
``ho_rsp_t``, ``prop_req_t``; ``req_t``, ``rsp_t`` (register port); ``BASE_ADDR``
(20'h4_0000); derived ``NCH = CFG.num_chan``, ``TPL = (NCH >= 64) ? 4 : 2`` templates. Every
``acg_chan_*`` submodule takes the types of its own ports the same way, and ``acg_chan``
passes its own down by name.

Ports
-----

=================== ==== ============================ ================================================
Port                Dir  Type                         Function
=================== ==== ============================ ================================================
*Clock and reset*
clk_i               in   1                            core clock
rst_ni              in   1                            active-low asynchronous reset
*Lane context*
ctx_req_valid_i     in   [NL-1:0]                     load request
ctx_req_ready_o     out  [NL-1:0]
ctx_req_i           in   ``acg_ctx_req_t`` [NL-1:0]   channel, generation
ctx_beat_o          out  ``acg_ctx_beat_t`` [NL-1:0]  beats to the lane (valid only)
wb_valid_i          in   [NL-1:0]                     write-back beat
wb_ready_o          out  [NL-1:0]
wb_i                in   ``acg_ctx_wb_t`` [NL-1:0]
*Loop engine*
cfg_rd_valid_i      in   1                            configuration read request
cfg_rd_ready_o      out  1
cfg_rd_i            in   ``acg_cfg_rd_req_t``         channel
cfg_rd_beat_o       out  ``acg_ctx_beat_t``           4 beats, index 8, 9, 13, 14 (valid only)
nco_wb_i            in   ``acg_nco_wb_t``             NCO write-back (valid only; always taken)
*Scheduler*
chan_ev_o           out  ``acg_chan_ev_t``            start, stop, configuration events (valid only)
sched_idle_i        in   [NCH-1:0]                    the scheduler has no slot of the channel open or
                                                      reserved and no write-back outstanding
*Handover*
ho_valid_i          in   1                            handover request
ho_ready_o          out  1
ho_i                in   ``acg_ho_req_t``
ho_rsp_o            out  ``acg_ho_rsp_t``             result (valid only)
*Register port*
reg_req_i           in   req_t                        channel windows and global block
reg_rsp_o           out  rsp_t
*Power control*
prop_valid_i        in   1                            propagate request (power chapter)
prop_ready_o        out  1
prop_i              in   ``acg_prop_req_t``           channel, gap in reference epochs
prop_busy_o         out  1                            a propagate request in progress
prop_err_o          out  1                            pulse: a request found ``|d| >= CODE_LEN``
*Status*
run_o               out  [NCH-1:0]                    channel in RUN (to the lock unit and power
                                                      control)
=================== ==== ============================ ================================================

NL = ``CFG.num_lanes``.

Storage
-------

=============== ======================= ================ ================ =====================
Array           Contents                main             smallest         cell
=============== ======================= ================ ================ =====================
state RAM       ``acg_lane_state_t``,   1024 x 128       64 x 128         ``acg_ram_1r1w``
                word 8 c + b, b < 7     (131,072 bits)   (8,192 bits)
config RAM      bank k (0 active,       2048 x 128       128 x 128        ``acg_ram_1r1w``
                1 shadow), word         (262,144 bits)   (16,384 bits)
                8 (NCH k + c) + b:
                b 0 .. 4 lane config,
                5 .. 6 loop config,
                7 reserved
NCO shadow      per channel: valid,     128 x 68         8 x 68           ``acg_ram_1r1w`` main,
                car_fw, code_step,                                        flops smallest
                flip, sec_reset, gen
templates       TPL x 7 beats           4 x 7 x 128      2 x 7 x 128      flops
per channel     owner (2), run state    flops            flops
flags           (3), generation (4),
                UPD_PENDING, APPLY,
                flags (START_ERR, ...)
=============== ======================= ================ ================ =====================

The state and configuration arrays are two RAMs in every configuration, also in the smallest
one. One shared ``acg_ram_1r1w`` of 192 x 128 (state at words 0 .. 8 NCH - 1, configuration
from 8 NCH) saves nothing there and costs port bandwidth:

* macros: the ASAP7 wrapper tiles each array with one shape (least area with the placement
  halo, ``acg_asap7_pkg``): 64 x 128 takes 2 fakeregfile_64x64 and 128 x 128 takes 2
  fakeregfile_128x64, 4 macros; 192 x 128 takes 4 fakeregfile_128x64 (256 words, 64 unused),
  4 macros with about 8% more macro area;
* storage: the bits are the same (24,576), and the shared RAM adds the address offset and
  the merging of the two arrays' requests in front of its ports;
* ports: one read port would carry the state and configuration reads of the load, the
  initialization, the engine's configuration reads, the host and the propagation, and one
  write port the write-backs together with the commit copies (which never wait) and the
  initialization; the initialization's steps, which read or write both arrays in one cycle,
  would have to be split, and the reset fill would take 24 NCH cycles instead of 16 NCH.

(The integration chapter's table of the smallest configuration's RAM instances still lists
one shared RAM; known issues.)

Port arbitration. Each RAM port is granted every cycle to the first requester in this order
(*forced host*: the host's register access has waited ``HOST_WAIT_MAX`` cycles in all, 6 with
two or more lanes, 3 with one; cycles of INIT and of the reset fill are not counted):

================== ==========================================================================
Port               Order
================== ==========================================================================
state read         forced host, loads (oldest first), initialization, propagate, host
state write        initialization, forced host, write-backs, propagate, host
config read        forced host, loads with their commit reads (oldest first),
                   initialization, engine configuration reads, propagate, host
config write       commit copies (never wait), initialization, host shadow writes
================== ==========================================================================

A host read also waits in a cycle in which a writer asks for the same word. The engine
configuration reads take the configuration read port only in a cycle in which no load (and
no initialization or forced host access) asks for it, so they never delay a load, with or
without a commit; they are not in a round robin with the loads. The initialization sequencer's reads (START
and UPDATE outside RUN read the shadow bank, START state word 0) likewise take a read port
only in a cycle in which no load asks for it, and its configuration writes wait for the
commit copies, so an INIT never delays a load; the INIT takes longer instead (Throughput and
latency). A load's bound therefore counts only the other lane's load and the host (below,
Throughput and latency). A host access is answered within 8 cycles plus INIT and its own
access time (Clarifications).

Channel states
--------------

========== =====================================================================================
State      Meaning
========== =====================================================================================
FREE       no owner; in the free pool; never scheduled
IDLE       owned, stopped: state and shadow registers writable, not scheduled
INIT       a start or handover is writing the channel's state and configuration (24 cycles
           of its own plus the cycles loads take from it, Throughput and latency); every
           other operation on the channel waits
RUN        scheduled by the scheduler
STOPPING   a stop or release was accepted in RUN; the scheduler finishes the open or reserved
           slot and the outstanding write-back, then the channel becomes IDLE (stop) or FREE
           (release); the open epoch is abandoned without a record
OVERRUN    stopped by an overrun (the last record has OVERRUN); like IDLE, with STATUS.OVERRUN
========== =====================================================================================

Owner: 0 none (FREE), 1 host, 2 hardware (handover). Generation GEN (4 bits) increments at
every START and every handover; lane, engine and lock messages carry it, and a message whose
generation differs from the channel's is dropped (a write-back or slot end of an abandoned
generation never touches the new one).

Ownership arbiter
-----------------

One operation per cycle, applied atomically at the end of the cycle, in fixed priority:

1. a host command from the channel window's CMD register (the register access is answered in
   the cycle the operation is applied; an operation on a channel in INIT waits, with the
   register response, until INIT ends);
2. the handover request (if the host used the cycle, the handover is served in a later
   cycle and sees the host's result);
3. internal completions (INIT done, STOPPING -> IDLE or FREE when ``sched_idle_i``).

Operations:

=========== ===================== =========================================================
Operation   Allowed in            Effect
=========== ===================== =========================================================
CLAIM       FREE                  owner host, IDLE; otherwise refused (err; no sticky bit)
RELEASE     IDLE, OVERRUN, RUN    IDLE/OVERRUN: FREE at once; RUN: STOPPING, then FREE;
                                  FREE: no effect, answered without error
START       IDLE, OVERRUN         checks the shadow configuration; INIT: copy shadow to
                                  active, initialize the state flags; then RUN, GEN + 1,
                                  start event to the scheduler; refused (err, START_ERR)
                                  in other states or with an invalid configuration
STOP        RUN                   STOPPING, then IDLE; in IDLE or OVERRUN no effect; FREE:
                                  refused (err)
UPDATE      RUN                   sets UPD_PENDING (commit at the next boundary, below);
            IDLE, OVERRUN         copies shadow to active at once (through INIT)
handover    -                     lowest FREE channel: owner hardware, INIT from the
                                  template and the request, RUN, GEN + 1; none free, or
                                  HO_CTRL.HO_EN = 0: refused (result ok = 0)
=========== ===================== =========================================================

Handover racing a host release: whichever the arbiter takes first wins and the other sees its
result. A release that reaches the arbiter after the handover has chosen channel c waits
until c has left INIT and then stops and frees a fully initialized channel (its result record
names c and the generation); a release served before the handover's cycle frees c, which the
handover may then pick. A channel is never left half-initialized, and no operation sees a
channel in INIT.

Configuration check at START and at a commit. A START with an invalid shadow configuration
is refused (err, START_ERR and CFG_ERR set). A commit in RUN whose shadow is invalid is not
applied: at the apply step UPD_PENDING and APPLY clear, STATUS.CFG_ERR is set and the channel
keeps its active configuration. Invalid means: CODE_LEN below 32, EPOCH_CHIPS below 32,
CODE_SRC = 1 with CODE_LEN above ``code_chips`` or MEM_SLOT at or above ``code_slots``,
CODE_STEP_HOST = 0 when OVR_CODE, BAND at or above ``num_ports``, a finger select (FSEL) at
or above ``num_fingers``.

Start
-----

Software claims a channel, writes its shadow configuration and its state registers (allowed
in IDLE and OVERRUN only: NEXT_SIDX, CP_FRAC, CP_POS, EP_CHIP, CAR_PHASE, CAR_FW, CODE_STEP),
then writes CMD.START. INIT copies the shadow bank to the active bank (7 beats) and sets in
the state: accumulators and SAT 0, EPOCH_CNT 0, FIRST 1, INIT_PENDING 1, EP_START 0, CFG_ERR
from the check, GEN + 1. The scheduler receives the start event (band, start sample index
NEXT_SIDX, EPOCH_SAMPLES). UPD_PENDING is cleared.

Shadow rule
-----------

Host updates of a running channel take effect only at that channel's epoch boundary, whole:

1. The host writes the shadow bank (offsets 0x040 .. 0x0AC of the window), then writes
   CMD.UPDATE, which sets UPD_PENDING from the cycle after the write is answered.
2. While UPD_PENDING is set, writes to the shadow bank are refused (err = 1, nothing
   written, STATUS.SHADOW_ERR set); reads are allowed. So no shadow field changes between
   the request and the copy.
3. **Boundary capture.** The boundary of channel c is the cycle t in which the channel unit
   accepts the first write-back beat with ``closed = 1`` for c. In that cycle the unit sets
   APPLY[c] = UPD_PENDING[c] as registered at the start of cycle t. **A CMD.UPDATE whose
   register access is answered in cycle t, the same cycle as the boundary, is therefore
   applied at the next boundary of c, not this one**; one answered in cycle t - 1 or
   earlier is applied at this boundary. The request stays pending either way and is never
   applied in part.
4. Apply. At the next context load of c (the first slot of the epoch that starts at the
   boundary), the loader, if APPLY[c]: reads the 7 shadow beats, writes them into the active
   bank and uses them as the lane configuration of that load; clears UPD_PENDING and APPLY.
   Then it applies the NCO shadow (below). The engine read the epoch's configuration before
   this copy (the channel is not scheduled again until its write-back is in), so the closed
   epoch is processed with the configuration that was active during it.

NCO write-back and epoch start
------------------------------

The loop engine's write-back (``acg_nco_wb_t``) for the epoch that closed at boundary B is
stored in the NCO shadow of the channel (dropped if its generation is stale). At the next
context load of the channel, with EP_START = 1 in the state, the loader applies in this
order (chapter *Numeric formats and record layouts*, NCO write-back rule):

1. the host commit, if APPLY is set (above);
2. ``CAR_FW = OVR_CARR ? CARR_FW_HOST : wb.car_fw`` and ``CODE_STEP = OVR_CODE ?
   CODE_STEP_HOST : wb.code_step`` with the active configuration after step 1;
3. ``CAR_PHASE = CAR_PHASE + 2^31`` if ``wb.phase_flip``; ``SEC_IDX = 0`` if
   ``wb.sec_reset``;
4. EP_START = 0.

The state beats sent to the lane carry the result; the state RAM is updated by the lane's
write-back at the end of the slot. A write-back with ``no_update`` (overrun close) is
ignored: the channel is in OVERRUN.

Handover
--------

A handover request (``acg_ho_req_t``) from the job queue carries the template index, band,
start sample index, code phase (CP_FRAC, CP_IDX = 0 at the most recent epoch start), carrier
word, aided code step and the code fields of the job (code source, memory slot, BOC, code
length, LFSR fields). In the arbiter's cycle the lowest FREE channel c becomes
hardware-owned and enters INIT:

* active and shadow configuration = template (7 beats) with the code fields replaced by the
  request's;
* state = NEXT_SIDX start, CP_FRAC, CP_IDX, SEC_IDX 0, EP_CHIP 0, CAR_PHASE 0, CAR_FW,
  CODE_STEP from the request; accumulators 0, EPOCH_CNT 0, FIRST 1, INIT_PENDING 1;
* GEN + 1, RUN, start event to the scheduler, ``ho_rsp_o`` = {ok, c, GEN, job id}.

INIT takes 14 configuration RAM writes and 7 state RAM writes in parallel with the host slot
reserved: 14 cycles, plus one for each cycle in which a load's commit copy holds the
configuration write port (Throughput and latency).

Handover latency budget (from the request's acceptance to the first prompt accumulation),
main configuration, worst case:

==================================================== ===============
Step                                                 Cycles
==================================================== ===============
arbiter (host operation in the same cycle)           2
INIT: 14 steps, plus 7 for each commit load that     14 + 4 x 7 = 42
meets it (Throughput and latency; two per lane)
scheduler: eligibility refresh and EDF tree          16 + 9
both lanes' active and next slots finish (the new    2 x (1024 + 10)
channel is the earliest deadline and is granted as
a next slot; SLOT_MAX = 1024 words)
context load (hidden) and code fast-forward          1,288 (10230-chip code,
                                                     up to 8 chips a cycle)
first word to accumulation                           7 + 9 (stream start)
total                                                3,441
==================================================== ===============

The target is one epoch (409,200 cycles at 1 ms) plus 200 cycles; the job queue chapter adds
its confirmation-to-request time.

Host window
-----------

Channel c at 0x40000 + 0x100 c (c < ``num_chan``; other windows answer err). Offsets not
listed answer err = 1. Block access rules as in the register map chapter.

====== ============== ===== =========== ==============================================================
Offset Name           Type  Reset       Fields
====== ============== ===== =========== ==============================================================
0x000  CMD            WO    -           [0] CLAIM, [1] RELEASE, [2] START, [3] STOP, [4] UPDATE
                                        (write 1; one operation per write, the lowest set bit)
0x004  CTRL           RW    0x0000_0000 [0] RD_ACTIVE: reads of 0x040 .. 0x0AC return the active
                                        bank instead of the shadow bank
0x008  STATUS         RO/   0x0000_0000 [1:0] OWNER, [4:2] STATE (0 FREE, 1 IDLE, 2 INIT, 3 RUN,
                      W1C               4 STOPPING, 5 OVERRUN), [5] UPD_PENDING, [6] APPLY,
                                        [11:8] GEN; W1C sticky: [16] START_ERR, [17] SHADOW_ERR,
                                        [18] CFG_ERR, [19] OVERRUN
0x00C  EPOCH_CNT      RO    0           epochs closed in this generation (state RAM, live)
0x010  LAST_TAG_LO    RO    0           TAG_SIDX of the last closed epoch [31:0]
0x014  LAST_TAG_HI    RO    0           [15:0] TAG_SIDX [47:32]
0x040  CODE_CFG       RW    0           [1:0] BAND, [2] CODE_SRC, [3] BOC_EN, [4] SEC_EN,
                                        [7:5] SPACING, [13:8] MEM_SLOT, [20:14] SEC_LEN
0x044  CODE_LEN       RW    0x0000_03FF [13:0] CODE_LEN
0x048  EPOCH_CHIPS    RW    0x0000_03FF [17:0] EPOCH_CHIPS
0x04C  EPOCH_SAMPLES  RW    0x0000_0FFC [23:0] EPOCH_SAMPLES (scheduler's estimate)
0x050  L1_TAPS        RW    0           [13:0] L1 FB, [29:16] L1 OUT
0x054  L1_INIT        RW    0           [13:0] L1 INIT, [29:16] L1 SHORT
0x058  L2_TAPS        RW    0           [13:0] L2 FB, [29:16] L2 OUT
0x05C  L2_INIT        RW    0           [13:0] L2 INIT, [29:16] L2 SHORT
0x060  SEC_CODE0..3   RW    0           four words: bit k of the code at word k / 32, bit k mod 32
0x070  FINGER0..7     RW    0           0x070 + 4 f, f < ``num_fingers``: tap t at [7 t + 6 : 7 t]
                                        ([7 t + 3 : 7 t] POS, [7 t + 6 : 7 t + 4] WEIGHT)
0x090  LOOP_CTRL      RW    0x0000_0070 [3:0] PROFILE, [4] PLL_EN, [5] FLL_EN, [6] DLL_EN,
                                        [7] FLL_FOLD, [9:8] BANK_MODE, [10] OVR_CARR,
                                        [11] OVR_CODE, [12] AID_EN, [13] BS_EN, [14] SC_EN,
                                        [15] FL_EN, [16] CN0_EN, [17] SYM_EN, [20:18] FSEL_P,
                                        [23:21] FSEL_E, [26:24] FSEL_L
0x094  CODE_STEP_NOM  RW    0x4000_0000 nominal code step
0x098  CAR_AID        RW    0x0002_A8E5 [23:0] code-to-carrier ratio * 2^28 (reset 1/1540)
0x09C  IF_FW          RW    0           carrier word of zero Doppler
0x0A0  AID_FW         RW    0           carrier aiding word
0x0A4  AID_DFW        RW    0           carrier rate aiding (2^-48 turn per sample per epoch)
0x0A8  CARR_FW_HOST   RW    0           host carrier word (override)
0x0AC  CODE_STEP_HOST RW    0x4000_0000 host code step (override)
0x0C0  NEXT_SIDX_LO   RW*   0           state: next sample index [31:0]
0x0C4  NEXT_SIDX_HI   RW*   0           [15:0] next sample index [47:32]
0x0C8  CP_FRAC        RW*   0           state: code phase fraction
0x0CC  CP_POS         RW*   0           [13:0] CP_IDX, [20:14] SEC_IDX
0x0D0  EP_CHIP        RW*   0           [17:0] EP_CHIP
0x0D4  CAR_PHASE      RW*   0           state: carrier phase
0x0D8  CAR_FW         RW*   0           state: carrier word in use
0x0DC  CODE_STEP      RW*   0           state: code step in use
====== ============== ===== =========== ==============================================================

Offsets 0x040 .. 0x0AC are the shadow bank (reset values apply to both banks at reset;
the RAM itself is not reset: the unit writes the reset values into every channel's banks in
the first ``16 * num_chan`` cycles after reset, during which host accesses wait). RW*: state
registers, writable in IDLE and OVERRUN; in other states a write is refused (err) and a read
returns the live state RAM value. The fingers' reset value 0 makes every finger 0 until
configured; software programs at least the P, E and L fingers. LOOP_CTRL's reset enables
PLL, FLL and DLL with FSEL_P = 0, FSEL_E = 0, FSEL_L = 0 (software sets them).

The shadow fields map one to one onto ``acg_lane_cfg_t`` (0x040 .. 0x08C) and
``acg_trk_cfg_t`` (0x090 .. 0x0AC): CODE_CFG [20:0] = lane beat 0 [20:0], and so on in the
order of the structs.

Global block (0x48000, proposed; the register map chapter lists 0x48000 .. 0x5FFFF as
unmapped and should add it):

====== ============== ==== =========== =============================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== =============================================================
0x000  CHAN_INFO      RO   see fields  [7:0] num_chan - 1, [11:8] num_fingers - 1, [13:12] TPL - 1
0x004  HO_CTRL        RW   0x0000_0001 [0] HO_EN: handovers may take free channels
0x010  FREE_MASK0..3  RO   all free    bit i of word j: channel 32 j + i is FREE
0x020  RUN_MASK0..3   RO   0           bit i of word j: channel 32 j + i is in RUN
0x030  HO_COUNT       RO   0           handovers done (wraps)
0x034  HO_FAIL        RO   0           handovers refused, for want of a free channel or with
                                       HO_CTRL.HO_EN = 0 (wraps)
0x100  TEMPLATE t     RW   as window   t < TPL at 0x100 + 0x100 t: offsets 0x40 .. 0xAC as the
                                       channel window's shadow fields (FINGER f only for
                                       f < ``num_fingers``; other offsets answer err = 1)
====== ============== ==== =========== =============================================================

Proposed shared types
---------------------

.. code-block:: systemverilog

   // Context load request, lane -> channel unit (valid/ready).
   typedef struct packed {
     logic [CHAN_ID_W-1:0] chan;
     logic [GEN_W-1:0]     gen;
   } acg_ctx_req_t;

   // Context beat, channel unit -> lane or loop engine (valid only).
   typedef struct packed {
     logic                  valid;
     logic                  last;
     logic [3:0]            idx;       // 0 .. 6 state beats; 8 + b lane config beat b;
                                       // engine reads: 8, 9 (lane beats 0, 1), 13, 14 (loop)
     logic [CTX_BEAT_W-1:0] data;
   } acg_ctx_beat_t;

   // Write-back beat, lane -> channel unit (valid/ready).
   typedef struct packed {
     logic [CHAN_ID_W-1:0]  chan;
     logic [GEN_W-1:0]      gen;
     logic [2:0]            idx;       // state beat 0 .. 6, in order
     logic                  last;
     logic                  closed;    // the slot closed an epoch (boundary capture on idx 0)
     logic                  overrun;   // the channel stopped on an overrun
     logic [CTX_BEAT_W-1:0] data;
   } acg_ctx_wb_t;

   // Engine configuration read request (valid/ready).
   typedef struct packed {
     logic [CHAN_ID_W-1:0] chan;
   } acg_cfg_rd_req_t;

   // Channel events, channel unit -> scheduler (valid only).
   typedef enum logic [1:0] {
     CHEV_START = 2'd0,                // channel enters RUN at 'start'
     CHEV_STOP  = 2'd1,                // stop or release accepted: no new slot
     CHEV_EPS   = 2'd2,                // a commit changed EPOCH_SAMPLES or BAND
     CHEV_PROP  = 2'd3                 // propagated across an idle gap: START = 'start'
   } acg_chan_ev_e;

   // Propagate request, power controller -> channel unit (valid/ready).
   typedef struct packed {
     logic [CHAN_ID_W-1:0] chan;
     logic [15:0]          epochs;     // G: gap in reference epochs
   } acg_prop_req_t;

   typedef struct packed {
     logic                 valid;
     acg_chan_ev_e         kind;
     logic [CHAN_ID_W-1:0] chan;
     logic [GEN_W-1:0]     gen;
     logic [PORT_ID_W-1:0] band;
     logic [SIDX_W-1:0]    start;
     logic [EPSMP_W-1:0]   epoch_samples;
   } acg_chan_ev_t;

   // Handover request, job queue -> channel unit (valid/ready).
   typedef struct packed {
     logic [7:0]            job_id;
     logic [1:0]            tpl;
     logic [PORT_ID_W-1:0]  band;
     logic [SIDX_W-1:0]     start;     // most recent epoch start of the peak's code
     logic [NCO_W-1:0]      cp_frac;
     logic [NCO_W-1:0]      car_fw;
     logic [NCO_W-1:0]      code_step;
     logic                  code_src;
     logic                  boc_en;
     logic [5:0]            mem_slot;
     logic [CODE_IDX_W-1:0] code_len;
     logic [13:0]           l1_fb, l1_out, l1_init, l1_short;
     logic [13:0]           l2_fb, l2_out, l2_init, l2_short;
   } acg_ho_req_t;

   // Handover result (valid only).
   typedef struct packed {
     logic                 valid;
     logic                 ok;
     logic [CHAN_ID_W-1:0] chan;
     logic [GEN_W-1:0]     gen;
     logic [7:0]           job_id;
   } acg_ho_rsp_t;

Error behaviour
---------------

Refused operations answer err = 1 on the register port and set the operation's sticky status
bit, where it has one; they change nothing. Stale-generation messages are dropped silently
(counted nowhere; asserted never to touch a channel of another generation). A host access
never waits more than 8 cycles plus INIT and its own RAM access.

Throughput and latency
----------------------

Context load: 12 reads (7 state words, 5 lane-configuration words) and 12 beats; at an epoch
start 14 reads (loop words 5 and 6 with the NCO shadow first); with a commit the same 14
reads come from the shadow bank and the 7 words are written into the active bank in the
cycles after their reads (the commit copy, which never waits). Load time, from the cycle in
which the request is accepted to the cycle of its last beat, both counted: 15 cycles without
contention (17 at an epoch start or with a commit), at most 19 alone, and at most 26 with the
other lane's load (with or without a commit) and the host interleaved, whatever the engine
configuration reads and an INIT (a START, an UPDATE outside RUN, a handover) do: neither takes
a port from a load (above). Write-back: 7 beats, one per cycle; an accepted beat
is held in a write register and requests the state write port from the cycle after its
acceptance (so the write-back inputs never reach the RAM port arbitration in the cycle they
arrive), and the register takes the next beat in the cycle its beat is written. The boundary
capture, the overrun mark and the generation check stay at the acceptance; the held beat is
checked again when it is written and dropped if its channel's generation changed (a START
or handover in between, whose INIT it must not overwrite). LAST_TAG is written in the cycle
after the last beat's write, and no beat is accepted from the last beat's acceptance until
then (one cycle more than with the write at acceptance). A host state read waits in a cycle
in which the held beat, the tag, the initialization or a propagation write (taken before its
channel check) holds the same word; every one of these is a register, so the state RAM's
read address depends on no input port in the same cycle.

INIT: its 8 (START, UPDATE outside RUN) or 14 (handover) steps each take one cycle in which
every port the step needs is granted: the state write port always (the initialization is
first there), a read port when no load reads it, the configuration write port when no commit
copy writes it. INIT therefore takes at most 24 cycles of its own plus one cycle for each
cycle in which a load's read or commit copy, or a host access forced before the INIT began,
holds a port the current step needs. One load holds ports in at most 21 cycles (14 reads and
7 copies), a forced host access in at most 2, so an INIT met by n loads (accepted before its
end and not finished before its start) ends within 24 + 21 n + 2 cycles (asserted in
``acg_chan``). A handover's INIT writes only, so only commit copies delay it, at most 7
cycles per load. A lane starts one load per slot, so n is small in operation (one or two per
lane); with loads back to back on every lane, each with a commit (a test pattern), an INIT has
no closed-form bound beyond this count. The host waits during INIT (host bound above).

Engine configuration read: 4 reads and 4 beats. From the request's acceptance to the last
beat it takes 7 cycles when no load reads configuration words, plus one cycle for each
configuration read of a load and each forced host read granted while it waits: with both
lanes' loads in progress, each carrying a commit, that is at most 14 + 2 cycles more. A lane
starts one load per slot; with loads back to back on every lane (a test pattern, not an
operating one) the engine read has no bound of its own. The loop engine's budget (epoch
close to NCO write-back) is 1,500 cycles.

Measured by ``test_chan`` (module ``chan_load_commit``, line CHAN_LOAD_COMMIT): a load with a
commit landed against the other lane's load with a commit at every offset -20 .. +20 cycles,
host reads back to back (configuration RAM, state RAM or alternating, four start phases)
and engine reads requested in every cycle: main 492 rounds, worst load 25 cycles (commit
loads 17 .. 25), worst engine read 20 cycles; smallest (one lane, eight host phases) 24
rounds, worst load 18 cycles, worst engine read 13 cycles. ``test_chan_traffic`` measures
loads without a commit (Clarifications). The module's INIT case (line CHAN_LOAD_INIT) lands
a host START, an UPDATE outside RUN or a handover of another channel at every even offset
-24 .. +24 cycles from commit loads (both lanes' in the main configuration): main 75 rounds,
worst load 21 cycles, longest INIT 28 (START), 24 (copy) and 28 (handover) cycles with at
most 2 loads met; smallest 75 rounds, worst load 17 cycles, longest INIT 21, 14 and 21 with
1 load met. ``top_load_init`` (test_top_load, smallest) times the loads at the top level
(README).

Per slot on each RAM: at most 14 reads and 7 writes, against slots of at least 16 cycles that
overlap loads; RAM port load at the target (about 450 slots per lane per ms): below 5%.

Assertions
----------

Context beats only for an accepted request, in order; a write-back only for a channel in RUN,
STOPPING or OVERRUN of the same generation (else dropped, asserted not written); a held
write-back beat written within 40 cycles and never read before it is written; no load of a
channel whose write-back is not complete (the scheduler guarantees it); the shadow bank never
written while UPD_PENDING; APPLY set only at a boundary capture; one ownership operation per
cycle; the free pool's one-hot lowest-free select; INIT's length at most 24 cycles plus
those the loads took from it, and those at most 21 per load that met it plus 2; the
initialization's reads and configuration writes waiting only for the loads, their commit
copies or a forced host access, and a load's read never waiting for the initialization; the
lowest-free encoder's result is FREE.

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_shadow_same_cycle_boundary       CMD.UPDATE answered in the boundary capture cycle
cp_shadow_one_cycle_before          CMD.UPDATE answered in the cycle before the capture
cp_shadow_write_refused             shadow write while UPD_PENDING
cp_commit_with_nco_wb               commit and NCO write-back applied at the same load
cp_override_on, cp_override_off     OVR_CARR or OVR_CODE set / cleared by a commit
cp_handover_vs_release              host RELEASE of the channel the handover takes, in the
                                    same and in adjacent cycles
cp_handover_vs_claim                host CLAIM of the lowest free channel in the handover's
                                    cycle
cp_handover_no_free                 handover with no free channel
cp_release_running                  RELEASE in RUN with a slot open
cp_stale_wb_dropped                 write-back or slot end of an old generation dropped
cp_host_vs_ctx_collision            host RAM access waits behind context traffic
cp_start_refused                    START with an invalid configuration
=================================== =========================================================

Status
------

Built (``rtl/chan``), wired into ``acg_top`` and tested by ``test_chan`` and
``test_chan_traffic`` against the reference model. The handover port has no requester until
the job queue is built.

Propagation
-----------

The power controller's propagate requests (power chapter, duty-cycled tracking idle, step 4)
advance a parked channel's state across an idle gap with the formulas given there. The
state's RESUME flag (beat 0 bit 120) is set by a propagation of a channel with FIRST = 0 and
cleared by INIT (START and handover) and by the lane's write-back that closes the RESUME
epoch. Host reads see the propagated state; a host state write (IDLE or OVERRUN only) never
meets a propagation, which writes only a channel in RUN of the generation it read.

Clarifications
--------------

Readings chosen where the text above leaves a choice:

* Types. The context types and ``acg_trk_cfg_t``, ``acg_nco_wb_t``, ``acg_cfg_rd_req_t``,
  ``acg_chan_ev_t``, ``acg_ho_req_t`` and ``acg_ho_rsp_t`` are in ``acg_pkg`` (shared with the
  lane, the scheduler and the loop engine); ``acg_chan_pkg`` keeps the unit's own types.
* Modules. ``acg_chan_ld`` is one loader per lane; the loop engine's configuration reads are a
  small sequencer, ``acg_chan_cfg_rd``; the port arbitration is ``acg_chan_arb``; the RAMs,
  the loaders, the write-back, the propagation and the event multiplexer are in the context
  path ``acg_chan_ctx``, which ``acg_chan`` connects to the ownership arbiter, the
  initialization sequencer and the host access.
* Same-cycle rule. A CMD register access is answered in the cycle the arbiter applies it;
  UPD_PENDING is set at the end of that cycle. The boundary capture takes UPD_PENDING as
  registered at the start of its cycle, so an UPDATE answered in the capture cycle is applied at
  the next boundary, one answered a cycle earlier at this one.
* Configuration check. The unit keeps per channel the check result of the shadow bank (updated
  at every write of shadow words 0, 5 and 6 and at a handover), so START and a commit decide in
  one cycle. An UPDATE outside RUN with an invalid shadow is refused (err, CFG_ERR) and copies
  nothing.
* UPD_PENDING and APPLY are also cleared by START, by a handover and when a stop or release
  completes.
* Shadow and state writes to a FREE channel are refused (err). Handovers wait while a host
  access is in progress, so a handover never meets a half-done read-modify-write.
* CHEV_EPS is sent at every applied commit with the new BAND and EPOCH_SAMPLES, whether or not
  they changed.
* A handover replaces BAND as well as the code fields of the template.
* LAST_TAG is kept in state RAM word 7 of the channel, written in the cycle after the last
  beat's write of a write-back with ``closed = 1`` (the beat is written the cycle after its
  acceptance or later, Throughput and latency).
* Overrun. The write-back beat 0 with ``overrun = 1`` marks the channel; RUN becomes OVERRUN
  when ``sched_idle_i`` is high (the scheduler has stopped it). A stop that completes with the
  mark set sets STATUS.OVERRUN.
* A STOPPING channel completes no earlier than 4 cycles after its CHEV_STOP left the unit, so
  ``sched_idle_i`` already reflects the event.
* Port priority: see the header of ``acg_chan_arb``. Between the lanes the older load (accepted
  first; the lower lane in the same cycle) goes first on both read ports, so a younger load
  reads its state beats while the older one reads its configuration beats instead of the two
  alternating beat by beat; the engine's configuration reads come after the loads (Port
  arbitration). A host RAM access takes a port that no load or
  engine read asks for, and goes ahead of them only once its register access has waited 6
  cycles in all, 3 with a single lane (its reads and writes together; cycles of INIT and the
  reset fill, in which host accesses wait, are not counted). The host bound
  stays 8 cycles per access: 6, plus at most one cycle per word read while a write-back or
  commit copy writes that word (asserted); a shadow write also waits behind commit copies,
  which never wait. Taking a port from a load only after those waiting cycles keeps a context
  load within 26 cycles with the other lane's load and the host interleaved; the engine's
  reads (4 per epoch close) wait behind the loads and add nothing. Measured by ``test_chan_traffic`` (loads without a
  commit), main: 15 cycles alone, 22 with both lanes, 23 with the host interleaved (22 with
  the stimulus before RESUME was added to the state layout), host worst access 10 cycles
  against 4 uncontended. Loads with a commit (14 reads and 7 copy writes) under contention:
  ``chan_load_commit`` (Throughput and latency).
* The NCO shadow uses ``acg_ram_1r1w`` in both configurations; the wrapper keeps arrays of at
  most 4,096 bits (the smallest configuration's 8 x 66) in flops.
* Load order: state beats 0 .. 6, then configuration beats 8 .. 12. At an epoch start the loader
  first reads loop words 5 and 6 and the NCO shadow (14 reads in all).
* INIT takes 8 steps (START, UPDATE outside RUN) or 14 (handover), one per cycle in which
  its ports are free of the loads (Throughput and latency); the length is asserted in
  ``acg_chan`` against the loads that met it. A commit read does not wait for an INIT: the
  INIT's configuration writes wait for the commit copies instead.
