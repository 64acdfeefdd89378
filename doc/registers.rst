Register map
============

This chapter is the register map of Acadia-GNSS as software and the tests see it through the
AXI4-Lite subordinate. The bus-domain registers are given in full. The sample-domain and
core-domain ranges are listed with the unit that owns each; every unit chapter in ``doc/units``
gives the registers of its own range, and the tables here are filled in from them.

The microarchitecture behind the map (AXI4-Lite subordinate, address decoders, register
bridges, interrupt controller, Q-Channel controller) is in the chapter *Registers, interrupts
and Q-Channel* (``doc/units/regs.rst``).

Access rules
------------

These rules hold for every register in the block, in every domain.

* All registers are 32 bits wide at 32-bit aligned byte addresses. The AXI4-Lite address is
  20 bits (byte address 0x00000 to 0xFFFFF). Address bits [1:0] are ignored: an access to
  0x00005 is an access to the register at 0x00004. ``AWPROT`` and ``ARPROT`` are ignored.
* Reads never have side effects. No register is cleared by reading it.
* ``WSTRB`` is honoured per byte on every writable register: a byte lane whose strobe bit is
  0 leaves the register's byte unchanged (for W1C and W1S registers: clears or sets nothing in
  that byte).
* A write to a read-only register (RO) is ignored and answers OKAY.
* A read of a write-only register (WO) returns 0 and answers OKAY.
* Reserved fields (shown as ``-``) read as 0; writes to them are ignored.
* An address that maps to no register answers SLVERR: RRESP = SLVERR with RDATA = 0 for a
  read, BRESP = SLVERR for a write, and the write changes nothing. This covers the unmapped
  gaps between ranges (answered by the address decoder of the domain) and unmapped offsets
  inside a unit's range (answered by the unit).
* A sample- or core-domain register accessed while that domain is held in reset answers
  SLVERR (the register bridge answers on behalf of the domain; a write is discarded, a read
  returns 0).
* The block never answers DECERR or EXOKAY on AXI4-Lite.

Access types used below:

====== ===========================================================================
Type   Meaning
====== ===========================================================================
RW     read/write; reads return the last value written (per byte), or the reset value
RO     read-only; writes ignored
W1C    read returns the status; writing 1 to a bit clears it, writing 0 has no effect
W1S    write-only; writing 1 to a bit sets the corresponding status bit; reads return 0
====== ===========================================================================

Reset values below are the values after the bus-domain reset (``rst_bus_ni``) for the bus
domain, and after the owning domain's reset for the sample and core domains.

Top-level address ranges
------------------------

================= =============== ====================================================
Byte address      Clock domain    Contents
================= =============== ====================================================
0x00000 - 0x0FFFF bus             global, interrupt and power registers; DMA registers
0x10000 - 0x1FFFF sample          front-end port registers, time base
0x20000 - 0xFFFFF core            sample buffer, channels, scheduler, acquisition, code
                                  RAM, loop engine and lock unit
================= =============== ====================================================

Bus domain (0x00000 - 0x0FFFF)
------------------------------

================= ==================================== ==========================
Byte address      Contents                             Owner
================= ==================================== ==========================
0x00000 - 0x000FF global registers                     regs (``acg_regs_global``)
0x00100 - 0x001FF interrupt controller                 regs (``acg_irq_ctrl``)
0x00200 - 0x00FFF unmapped (SLVERR)                    bus-domain decoder
0x01000 - 0x01FFF results DMA (rings, errors)          dma (``doc/units/dma.rst``)
0x02000 - 0x0FFFF unmapped (SLVERR)                    bus-domain decoder
================= ==================================== ==========================

Global registers (0x00000 - 0x000FF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Offsets 0x030 to 0x0FC in this block are unmapped and answer SLVERR.

======= ============== ==== =============== ===================================================
Address Name           Type Reset           Description
======= ============== ==== =============== ===================================================
0x00000 ID             RO   0x4143_4701     block identification: "ACG" and block revision 1
                                            (``acg_pkg::ACG_ID``)
0x00004 VERSION        RO   0x0001_0000     [31:16] major = 1, [15:0] minor = 0
                                            (``acg_pkg::ACG_VERSION``)
0x00008 CONFIG_ID      RO   see below       configuration of this instance
                                            (``acg_pkg::cfg_id(CFG)``)
0x0000C SCRATCH        RW   0x0000_0000     no function; for bus tests and software
0x00010 CG_EN          RW   0x0000_007F     unit clock-gate enables
0x00014 QCH_STATUS     RO   0x0000_0418 (*) Q-Channel device state and signals
0x00018 QCH_DENY_COUNT RO   0x0000_0000     number of quiesce requests denied
0x0001C QCH_CTRL       RW   0x0000_0000     [0] ABORT: a quiesce aborts a running job
0x00020 QCH_TMO        RW   0x0010_0000     [23:0] quiesce time limit in bus cycles
0x00024 QCH_ACC_COUNT  RO   0x0000_0000     number of quiesce requests accepted
0x00028 QCH_REQ_CYCLES RO   0x0000_0000     duration of the last quiesce request
0x0002C CG_STATUS      RO   0x0000_0003     actual state of the DMA's clock gates
======= ============== ==== =============== ===================================================

(*) with the block idle; bits 6, 9, 10 and 11 follow the block's state (see QCH_STATUS).

CONFIG_ID fields (``acg_pkg::cfg_id``):

======= ========== ======================================== ====== ======
Bits    Field      Meaning                                  main   small
======= ========== ======================================== ====== ======
[2:0]   PORTS      RF ports                                 4      1
[3]     SMP4       1: 4-bit samples, 0: 2-bit samples       1      0
[11:4]  CHAN_M1    tracking channels minus 1                127    7
[15:12] FING_M1    fingers per channel minus 1              7      3
[17:16] LANES_M1   correlator lanes minus 1                 1      0
[18]    LANE8      1: 8 samples a cycle per lane, 0: 4      1      0
[23:19] SECT_M1    acquisition sections minus 1             15     1
[27:24] BINS_M1    Doppler bins minus 1                     7      3
[31:28] -          reserved                                 0      0
======= ========== ======================================== ====== ======

CONFIG_ID value: main configuration (``ACG_CFG_MAIN``) 0x077D_77FC; smallest configuration
(``ACG_CFG_SMALL``) 0x0308_3071.

CG_EN fields. Each bit enables the clock of one unit through its clock-gate cells (chapter
*Power control*, section Clock gates). 1 = clock running. Test mode forces every gate open
whatever CG_EN holds. The register is in the bus domain; each bit is synchronized (two flops)
into the domain of the gate it drives, so a change reaches the gate two to three cycles of
that domain after the register is written (the register is written before the write
response is returned).
Software must gate a unit only while it is idle (no stream running, no job, no burst
outstanding, no record on its way); gating a busy unit freezes it in place and is not a
supported use. A lane is gated only while the scheduler is parked or no channel runs. The DMA
is the exception: a clear of CG_EN.DMA takes effect only once the DMA is idle (no record
staged in the core domain, none in a crossing FIFO, no burst outstanding, no interrupt-
coalescing timer running), and a record presented while the DMA's gates are closed opens them
again and is written as usual, so CG_EN.DMA = 0 never loses or drops a record (chapter *Power
control*, DMA gate). CG_STATUS shows the gates' actual state.

Accesses to a gated unit: while a unit's CG_EN bit is 0 and test mode is low, every access to
the unit's register range answers SLVERR (RDATA = 0, the write discarded), as an unmapped
address does, without reaching the unit: FE 0x10000 - 0x17FFF, SBUF 0x20000 - 0x3FFFF, ACQ
0x70000 - 0x7FFFF, TRK 0x90000 - 0x9FFFF, DMA 0x01000 - 0x01FFF. The time base, the channel
windows, the scheduler and the memory-code RAM are never gated. The rule takes effect with
the access after the write to CG_EN.

Reset: a bus-domain reset sets CG_EN to 0x7F. A reset of the sample domain sets FE, a reset of
the core domain sets SBUF, LANE0, LANE1, ACQ, TRK and DMA back to 1, and holds them at 1 (they
read 1 and writes to them have no effect) until the bus domain sees that domain out of reset
(about three bus cycles after its release); every gate is also held open for the first 16
cycles of its domain after a reset. So no unit leaves reset with its clock stopped.

====== ========= ====== ========================================================
Bits   Field     Domain Gated unit
====== ========= ====== ========================================================
[0]    FE        sample front-end conditioners (all ports)
[1]    SBUF      core   sample buffer
[2]    LANE0     core   correlator lane 0 with its code generator
[3]    LANE1     core   correlator lane 1 with its code generator (no effect in a
                        configuration with one lane; the bit is still RW)
[4]    ACQ       core   acquisition engine and job queue
[5]    TRK       core   tracking-loop engine and lock unit
[6]    DMA       bus    results DMA (bus side and core-side staging), closed only
                        once the DMA is idle (see above)
[31:7] -                reserved
====== ========= ====== ========================================================

CG_STATUS fields (read only; writes are ignored and answer OKAY):

====== =========== ==========================================================================
Bits   Field       Meaning
====== =========== ==========================================================================
[0]    DMA_ON      1: the DMA's bus-side clock gate is open (its enable in the cycle of the
                   read: CG_EN.DMA, or the DMA not yet idle, or woken by a record)
[1]    DMA_CORE_ON 1: the DMA's core-side clock gate is open (its enable registered in the
                   core domain and synchronized, 3 to 5 bus cycles old)
[31:2] -           reserved, read 0
====== =========== ==========================================================================

Reset value 0x0000_0003. With CG_EN.DMA = 0 and the DMA idle both bits read 0 within about 10
bus cycles; test mode opens the gates but does not change CG_STATUS (it shows the functional
enables).

QCH_STATUS fields (the Q-Channel device interface, see *Q-Channel* below):

======= =========== ==================================================================
Bits    Field       Meaning
======= =========== ==================================================================
[2:0]   STATE       device state: 0 Q_RUN, 1 Q_REQUEST, 2 Q_STOPPED, 3 Q_EXIT,
                    4 Q_DENIED, 5 Q_CONTINUE (6 and 7 never occur)
[3]     QREQN       QREQn as seen by the device (after the two-flop synchronizer)
[4]     QACCEPTN    QACCEPTn output
[5]     QDENY       QDENY output
[6]     QACTIVE     QACTIVE output (registered: work pending OR the DMA not idle)
[7]     QUIESCE     quiesce request to the core (``quiesce_core``): high in Q_REQUEST and
                    Q_STOPPED
[8]     DMA_QUIESCE quiesce request to the DMA: high in the DMA phase of Q_REQUEST and in
                    Q_STOPPED
[9]     CORE_DONE   the core reports quiesced (``quiesce_done``, synchronized)
[10]    DMA_IDLE    the DMA reports idle (``idle_o``)
[11]    JOB_RUNNING an acquisition job is running (``job_running``, synchronized)
[13:12] DENY_CAUSE  cause of the last denial: 0 none since reset, 1 JOB (a job running with
                    QCH_CTRL.ABORT = 0), 2 RING_FULL (a record dropped at a full ring),
                    3 TIMEOUT (QCH_TMO bus cycles passed)
[31:14] -           reserved
======= =========== ==================================================================

Reset value 0x0000_0418 with the block idle: STATE = Q_RUN, QREQN = 1, QACCEPTN = 1, QDENY = 0,
QACTIVE = 0, QUIESCE = 0, DMA_QUIESCE = 0, CORE_DONE = 0, DMA_IDLE = 1, JOB_RUNNING = 0,
DENY_CAUSE = 0. In Q_STOPPED with the block idle it reads 0x0000_0782 (0x0000_07C2 with
QACTIVE high); in Q_DENIED it reads 0x24 plus the signal bits and the cause. A read returns
the state of the bus cycle in which the access reached the register block.

QCH_DENY_COUNT: [15:0] count of transitions into Q_DENIED since reset, saturating at
0xFFFF; [31:16] reserved.

QCH_CTRL: [0] ABORT (RW): 0: a quiesce request that finds an acquisition job running is
denied (cause JOB); 1: the core aborts the running job (it reports status 5) and the quiesce
goes on. [31:1] reserved. Read by the core through a two-flop synchronizer: write it before
lowering QREQn.

QCH_TMO: [23:0] (RW) time limit of a quiesce request in bus cycles, counted from the entry
into Q_REQUEST (count 0 in that cycle); the request is denied (cause TIMEOUT) in the cycle
the count equals QCH_TMO without an accept, so 0 denies every request that is not accepted in
its first cycle. Reset 0x10_0000 (2.6 ms at 400 MHz), above one 1 ms epoch. [31:24] reserved.

QCH_ACC_COUNT: [15:0] count of transitions into Q_STOPPED since reset, saturating at
0xFFFF; [31:16] reserved.

QCH_REQ_CYCLES: [23:0] bus cycles the last completed request spent in Q_REQUEST (from the
entry cycle, counted as 0, to the cycle that decided accept or deny), saturating at
0xFF_FFFF; 0 after reset. [31:24] reserved.

Interrupt controller (0x00100 - 0x001FF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Offsets 0x114 to 0x1FC in this block are unmapped and answer SLVERR.

======= ============ ==== =========== ==========================================================
Address Name         Type Reset       Description
======= ============ ==== =========== ==========================================================
0x00100 IRQ_STATUS   W1C  0x0000_0000 sticky event status, one bit per source (fields below)
0x00104 IRQ_ENABLE   RW   0x0000_0000 per-bit enable of IRQ_STATUS onto the interrupt outputs
0x00108 IRQ_PENDING  RO   0x0000_0000 IRQ_STATUS AND IRQ_ENABLE
0x0010C IRQ_SET      W1S  (reads 0)   writing 1 sets the IRQ_STATUS bit (software test of
                                      the interrupt path)
0x00110 IRQ_LINES    RO   0x0000_0000 [3:0] the four interrupt output levels, indexed by
                                      ``acg_pkg::acg_irq_e``; [31:4] reserved
======= ============ ==== =========== ==========================================================

Only the defined bits below exist in IRQ_STATUS, IRQ_ENABLE, IRQ_PENDING and IRQ_SET (mask
0xFFFF_01F1); the others are reserved (read 0, writes ignored).

======= ============= ====== ============================================== ==============
Bits    Field         Domain Event (one-cycle pulse in the source domain)   Output line
======= ============= ====== ============================================== ==============
[0]     JOB_DONE      core   an acquisition job finished                    JOB_DONE
[3:1]   -                                                                   
[7:4]   RING_THRESH   bus    ring 0..3 reached its threshold or coalescing  RING_THRESH
                             timeout
[8]     LOCK_CHANGE   core   a channel's lock state changed                 LOCK_CHANGE
[15:9]  -
[19:16] RING_ERR      bus    ring 0..3 stopped on an AXI error              ERROR
[23:20] FE_DROP       sample port 0..3 dropped a word (FIFO full)           ERROR
[24]    CHAN_OVERRUN  core   a channel fell behind the buffer writer        ERROR
[25]    SBUF_OVERRUN  core   a buffer reader read overwritten data          ERROR
[26]    REC_DROP      core   a record was dropped at DMA staging            ERROR
[27]    JOB_ERR       core   acquisition job error                          ERROR
[31:28] FE_INTF       sample port 0..3: unmasked interference cause         ERROR
                             (notch engage or release, detection, jamming,
                             notch saturation; the port's INTF_CAUSE and
                             INTF_MASK, front-end chapter section 19)
======= ============= ====== ============================================== ==============

Bit positions are ``acg_pkg::IRQB_*``.

Behaviour:

* An event sets its IRQ_STATUS bit whatever IRQ_ENABLE holds; the bit stays set until
  software writes 1 to it. If an event arrives in the same bus cycle as the write that clears
  its bit, the bit stays set (the event is not lost).
* Core and sample events reach IRQ_STATUS a few bus cycles after they occur (they cross
  through an asynchronous FIFO; see the unit chapter). Several events of one source merge
  into the one sticky bit.
* Interrupt outputs (``irq_o``, active-high levels, registered in the bus domain):

  =========== ========================= ==========================================
  irq_o index Line                      Level
  =========== ========================= ==========================================
  0           IRQ_JOB_DONE              IRQ_PENDING[0]
  1           IRQ_RING_THRESH           OR of IRQ_PENDING[7:4]
  2           IRQ_LOCK_CHANGE           IRQ_PENDING[8]
  3           IRQ_ERROR                 OR of (IRQ_PENDING AND 0xFFFF_0000)
  =========== ========================= ==========================================

  (0xFFFF_0000 is ``acg_pkg::IRQ_ERROR_MASK``.) Each line is a flop loaded every bus cycle
  from IRQ_STATUS AND IRQ_ENABLE, so it changes one bus cycle after the status or enable bit
  that drives it. IRQ_LINES reads the line outputs.

Results DMA (0x01000 - 0x01FFF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Owned by the results DMA; its registers are in the chapter *Results DMA*
(``doc/units/dma.rst``). Offsets inside the range that map to nothing answer SLVERR.

Q-Channel
~~~~~~~~~

The block is a Q-Channel device on the bus clock (signals QREQn, QACCEPTn, QDENY, QACTIVE).
QREQn may come from an asynchronous controller and is synchronized with two flops. The
device resets into Q_RUN (QACCEPTn HIGH, QDENY LOW): the controller holds QREQn HIGH while
the bus-domain reset is asserted and when it is released.

QREQn LOW starts the quiesce sequence (chapter *Power control*, section Quiesce): the core
stops starting jobs, completes its open epochs and parks, then the DMA writes every staged
record and has no burst outstanding; then QACCEPTn falls (Q_STOPPED). QREQn HIGH again
resumes the block (Q_EXIT), and QACCEPTn rises once the core has left its quiesced state. The
request is denied (QDENY HIGH, Q_DENIED; then on QREQn HIGH Q_CONTINUE and Q_RUN) only in the
three cases of QCH_STATUS.DENY_CAUSE: a job running with QCH_CTRL.ABORT = 0, a record dropped
at a full ring during the request, QCH_TMO bus cycles passed. A denied request leaves the
units running. QCH_ACC_COUNT and QCH_DENY_COUNT count the answers. QACTIVE is HIGH while the
block has work pending (a channel running, a job pending or running, a record staged or in
flight).

Sample domain (0x10000 - 0x1FFFF)
---------------------------------

Reached through the sample-domain register bridge; decoded in the sample domain by an
``acg_reg_demux``. Gaps answer SLVERR.

========================== ====================================== =========================
Byte address               Contents                               Owner
========================== ====================================== =========================
0x10000 + 0x1000 * p       front-end port p registers, p = 0 ..   fe (``doc/units/fe.rst``)
(to 0x10FFF + 0x1000 * p)  ports - 1 (one range per port)
0x1x000 for p >= ports     unmapped (SLVERR)                      sample-domain decoder
0x14000 - 0x17FFF          unmapped (SLVERR)                      sample-domain decoder
0x18000 - 0x18FFF          sample time base and time capture      fe (``doc/units/fe.rst``)
0x19000 - 0x1FFFF          unmapped (SLVERR)                      sample-domain decoder
========================== ====================================== =========================

Front-end port p (0x10000 + 0x1000 * p), filled in from ``doc/units/fe.rst``:

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
0x000 - 0x050 CTRL ..      -    -          stream control, decimation, NCO, blanking,
              CNT_WORD                     gain, AGC windows, counters (section 12.2)
0x004 [2]     CMD.DUMP     WO   -          request a spectrum dump (section 20)
0x054 - 0x060 NOTCH_CFG,   RW   chapter    notch pole contraction K and tracking step;
              ENG_RATIO,                   engage and release thresholds and counts
              REL_RATIO,                   (dynamic, taken by CMD.APPLY)
              HYST_CNT
0x064 - 0x06C MON_CTRL,    RW   chapter    spectrum monitor enable and averaging,
              MON_INT,                     repetition interval, detection threshold
              DET_RATIO                    (static)
0x070 - 0x094 MON_CNT ..   RO/  0          monitor group counts, spectrum bin read
              DET3         RW              (MON_IDX, MON_BIN), detector floor, status
                                           and the four strongest entries
0x098 - 0x0A0 JAM_CTRL,    RW/  chapter    wideband jamming indicator: control (static),
              JAM_E,       RO              window energy, reference
              JAM_REF
0x0A4         INTF_CAUSE   W1C  0x0        interference causes (sticky)
0x0A8         INTF_MASK    RW   0x1F       causes that raise IRQ_STATUS.FE_INTF[p]
0x0AC         INTF_STAT    RO   chapter    engaged notches, jamming, dump busy, NN, L
0x0B0, 0x0B4  CNT_NSAT,    RO   0          notch saturations, completed dumps
              DUMP_CNT
0x100 - 0x17C HIST_IN,     RO   0          AGC histograms
              HIST_OUT
0x180 + 0x10j NOTCH_CTRL,  RW/  chapter    notch j < ``CFG.fe_notches``: mode and tracking,
 .. + 0xC     NOTCH_FREQ,  RO              host frequency (dynamic); status and current
              NOTCH_STAT,                  frequency word
              NOTCH_THETA
0x800 - 0xFFF COEF         RW   undefined  filter coefficient window
============= ============ ==== ========== ============================================

Time base (0x18000), filled in from ``doc/units/fe.rst``:

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
-             -            -    -          see the front-end chapter
============= ============ ==== ========== ============================================

Core domain (0x20000 - 0xFFFFF)
-------------------------------

Reached through the core-domain register bridge; decoded in the core domain by an
``acg_reg_demux``. Gaps answer SLVERR.

================= ========================================== ==================================
Byte address      Contents                                   Owner
================= ========================================== ==================================
0x20000 - 0x20FFF sample buffer (global and band registers)  sbuf (``doc/units/sbuf.rst``)
0x21000 - 0x21FFF snapshot capture                           sbuf (``doc/units/sbuf.rst``,
                                                             section Snapshot capture)
0x22000 - 0x3FFFF unmapped (SLVERR)                          core-domain decoder
0x40000 - 0x47FFF channel windows: 128 channels x 0x100,     chan (``doc/units/chan.rst``)
                  channel c at 0x40000 + 0x100 * c
0x48000 - 0x48FFF channel unit global block (free pool,      chan (``doc/units/chan.rst``)
                  handover control, run mask)
0x49000 - 0x5FFFF unmapped (SLVERR)                          core-domain decoder
0x60000 - 0x60FFF channel scheduler                          sched (``doc/units/sched.rst``)
0x61000 - 0x61FFF power controller, core side (duty-cycled   pwr (``doc/units/power.rst``)
                  idle, quiesce)
0x62000 - 0x6FFFF unmapped (SLVERR)                          core-domain decoder
0x70000 - 0x7FFFF acquisition engine and job queue           acq, jobq (``doc/units/acq.rst``,
                                                             ``doc/units/jobq.rst``)
0x80000 - 0x8FFFF memory-code RAM window                     codegen (``doc/units/codegen.rst``)
0x90000 - 0x9FFFF loop engine and lock unit                  trk, lock (``doc/units/trk.rst``,
                                                             ``doc/units/lock.rst``)
0xA0000 - 0xFFFFF unmapped (SLVERR)                          core-domain decoder
================= ========================================== ==================================

Channel windows exist for channels 0 .. channels - 1 of the configuration (128 in the main
configuration, 8 in the smallest); a window of a channel that does not exist answers SLVERR.

Each table below is filled in from the owning unit's chapter.

Sample buffer (0x20000):

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
-             -            -    -          see the sbuf chapter
============= ============ ==== ========== ============================================

Snapshot capture (0x21000; sbuf chapter, section Snapshot capture, for the fields):

============= ============= ==== ========== ===========================================
Offset        Name          Type Reset      Description
============= ============= ==== ========== ===========================================
0x00          SNAP_CTRL     RW   0x0        MODE [1:0], BAND [5:4]
0x04          SNAP_CMD      WO   (reads 0)  START [0], ABORT [1]
0x08          SNAP_BLOCKS   RW   0x0        capture length in 16-sample blocks [23:0]
0x0C, 0x10    SNAP_SIDX     RW   0x0        start index (MODE SIDX), 48 bits
0x14, 0x18    SNAP_TIME     RW   0x0        start time (TIME) or offset (TCAP), 64 bits
0x1C          SNAP_STATUS   RO   0x0        STATE [1:0], OVERRUN [8], ABORTED [9],
                                            DROPPED [10], TTAG_VALID [11], SNAP_ID [23:16]
0x20, 0x24    SNAP_START    RO   0x0        start index S, 48 bits
0x28, 0x2C    SNAP_TTAG     RO   0x0        start sample time, 64 bits
0x30          SNAP_SAMPLES  RO   0x0        samples received in the capture
0x34          SNAP_DROP     RO   0x0        records of the capture dropped at staging
============= ============= ==== ========== ===========================================

Channel window (0x40000 + 0x100 * c):

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
-             -            -    -          see the chan chapter
============= ============ ==== ========== ============================================

Channel scheduler (0x60000):

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
-             -            -    -          see the sched chapter
============= ============ ==== ========== ============================================

Power controller, core side (0x61000; the power chapter has the fields):

============= ============ ====== =========== ============================================
Offset        Name         Type   Reset       Description
============= ============ ====== =========== ============================================
0x000         PWR_CTRL     RW     0           [0] EN, [15:8] R run epochs, [23:16] G idle
                                              epochs
0x004         PWR_REF      RW     0           [6:0] REF_CHAN, [9:8] REF_BAND
0x008         PWR_REF_EPS  RW     0x0000_0FFC [23:0] EPOCH_SAMPLES of the reference channel
0x00C         PWR_STATUS   RO/W1C 0           [2:0] PHASE, [3] PARKED, [4] QUIESCE,
                                              [5] QUIESCE_DONE, [6] WORK_PENDING, [8] PROP_ERR
                                              (W1C)
0x010         PWR_GAP      RO     0           [15:0] G of the last propagation
0x014         PWR_PERIODS  RO     0           idle periods completed (wraps)
0x018         PWR_PROP_CNT RO     0           propagate requests of the last propagation
============= ============ ====== =========== ============================================

Acquisition engine and job queue (0x70000):

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
-             -            -    -          see the acq and jobq chapters
============= ============ ==== ========== ============================================

Memory-code RAM window (0x80000):

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
-             -            -    -          see the codegen chapter
============= ============ ==== ========== ============================================

Loop engine and lock unit (0x90000):

============= ============ ==== ========== ============================================
Offset        Name         Type Reset      Description
============= ============ ==== ========== ============================================
-             -            -    -          see the trk and lock chapters
============= ============ ==== ========== ============================================

Two-component channels (specified, not built)
---------------------------------------------

Per-channel configuration of the two-component channels (pilot and data component; code
generator, lane, loop-engine and lock chapters, sections *Two-component channels*). These
registers are specified and not built: the channel windows of the present RTL answer err = 1
at 0x0B0 .. 0x0BC and 0x0E0 .. 0x0EC and keep LOOP_CTRL [31:27] at 0.

Channel window (0x40000 + 0x100 c), shadow bank like 0x040 .. 0x0AC (reads return the active
bank with CTRL.RD_ACTIVE), committed whole with the other shadow fields:

====== ============== ==== =========== ==============================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== ==============================================================
0x090  LOOP_CTRL      RW   0x0000_0070 new fields: [28:27] PLL_DISC (0 Costas, 1 four-quadrant, 2
                                       automatic, 3 as 0), [29] FLL_SRC, [30] DLL_SRC (0 pilot, 1
                                       both components); [31] reserved
0x0B0  COMP_CFG       RW   see text    [1:0] COMP_MODE (0 one component, 2 pilot and data, 1 and 3
                                       refused at the commit), [2] CODE2_SRC, [3] BOC2_EN,
                                       [4] SEC2_EN, [9:5] SEC2_LEN (0 means 32), [14:10] SEC2_OFS,
                                       [16:15] DROT, [22:17] MEM_SLOT2, [30:23] FCOMP (bit f: finger
                                       f on the data component)
0x0B4  SEC2_CODE      RW   0           data secondary code, chip k at bit k
0x0B8  DATA_FSEL      RW   see text    [2:0] FSEL_D, [5:3] FSEL_DE, [8:6] FSEL_DL
0x0E0  L1B_TAPS       RW   0           [13:0] L1B FB, [29:16] L1B OUT
0x0E4  L1B_INIT       RW   0           [13:0] L1B INIT, [29:16] L1B SHORT
0x0E8  L2B_TAPS       RW   0           [13:0] L2B FB, [29:16] L2B OUT
0x0EC  L2B_INIT       RW   0           [13:0] L2B INIT, [29:16] L2B SHORT
0x0CC  CP_POS         RW*  0           new state fields: [25:21] SEC2_IDX, [26] SEC2_VALID
====== ============== ==== =========== ==============================================================

Reset values: COMP_CFG 0x7000_0000 in the main configuration (FCOMP = 0xE0, COMP_MODE = 0),
0x0400_0000 in the smallest (FCOMP = 0x08); DATA_FSEL 0x0000_01F5 main (FSEL_D 5, FSEL_DE
6, FSEL_DL 7), 0x0000_0003 smallest (FSEL_D 3, FSEL_DE and FSEL_DL 0). Check: (0xE0 << 23)
= 0x7000_0000; (0x08 << 23) = 0x0400_0000; 5 + (6 << 3) + (7 << 6) = 501 = 0x1F5. The commit
check adds: COMP_MODE 1 or 3; with COMP_MODE = 2, FSEL_D (and with DLL_SRC = 1 FSEL_DE,
FSEL_DL) at or above ``num_fingers``; SEC2_EN with SEC2_OFS at or above SEC2_LEN (0 read as
32); MEM_SLOT2 at or above ``code_slots`` with CODE2_SRC = 1. Each makes the configuration
invalid for the channel chapter's check at START and at a commit (refused START, or a commit
not applied, with STATUS.CFG_ERR). 0x0BC answers err = 1. Templates (global
block, TEMPLATE t at 0x48100 + 0x100 t) cover the same new offsets (0x0B0 .. 0x0B8 and
0x0E0 .. 0x0EC of the template's window), so a handover can start a two-component channel
(job queue chapter).

Word layouts. The fields map onto the channel's words as follows (bit 0 of a word is the
least significant; the field order of a line runs from the low bits up):

=========================== ============ ==================================================
Word                        Bits         Fields
=========================== ============ ==================================================
lane configuration beat 0   [127:77]     SEC2_CODE [108:77], SEC2_LEN [113:109], SEC2_OFS
(``acg_lane_cfg_t``,                     [118:114], SEC2_EN [119], BOC2_EN [120], CODE2_SRC
reserved today)                          [121], COMP_MODE [123:122], DROT [125:124],
                                         reserved [127:126]
lane configuration beat 4   [127:96]     FCOMP [103:96], reserved [127:104]
loop beat 5 (LOOP_CTRL)     [31:27]      PLL_DISC [28:27], FLL_SRC [29], DLL_SRC [30],
                                         reserved [31]
``acg_comp2_cfg_t``         [127:0]      L1B_FB [13:0], L1B_OUT [27:14], L1B_INIT [41:28],
(configuration word 7 of                 L1B_SHORT [55:42], L2B_FB [69:56], L2B_OUT
the bank)                                [83:70], L2B_INIT [97:84], L2B_SHORT [111:98],
                                         MEM_SLOT2 [117:112], FSEL_D [120:118], FSEL_DE
                                         [123:121], FSEL_DL [126:124], reserved [127]
``acg_lane_state2_t``       [127:0]      CHIP_WIN2 [31:0], LFSR1B [45:32], LFSR2B [59:46],
(state word 7 of the                     LFSR1B_CNT [73:60], LFSR2B_CNT [87:74], SEC2_IDX
channel)                                 [92:88], SEC2_VALID [93], reserved [127:94]
=========================== ============ ==================================================

Storage of the two new words: in the main configuration a component-2 RAM of the channel
unit (``acg_ram_1r1w``, 384 x 128, word ``3 c`` the state word and ``3 c + 1 + k`` the
configuration word of bank k), read on its own port during a load (code generator chapter,
*Context-load bound*); in the smallest configuration the unused words 8 c + 7 of the state
and configuration word 7 of each bank in the shared RAM. The reference model packs and
unpacks these layouts (``acg_model.lane``: ``CFG2_LAYOUT``, ``STATE2_LAYOUT``,
``pack_comp2_cfg``, ``pack_state2``).

Acquisition engine and job queue: the descriptor flag HO_DATA (CTRL [24]) and the
per-group companion codes ACQ_COMP g are specified in the job queue chapter, section
*Two-component handover*.

``test_dual_layouts`` (``dv/tests/test_dual_model.py``, both configurations) checks the
model's packers against the bit positions and the reset values above.

The software header (``sw/acg_regs.h``) does not list these registers yet
(doc/known_issues.rst).
