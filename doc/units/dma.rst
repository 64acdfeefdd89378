Results DMA
===========

This chapter specifies the results DMA (``acg_dma``): four record rings in system memory,
written through an AXI4 write manager. The reference model, the testbench and the scoreboard
are written from this chapter, not from the RTL; where the RTL and this chapter differ, the
RTL is wrong.

Notation: ``mod`` is the non-negative remainder; ``[a:b]`` is a bit field; a *beat* is 128
bits (16 bytes), one AXI W transfer; "cycle" without a domain is a bus cycle (``clk_bus_i``).
Ring ``r`` is 0 .. 3.

1. Function
-----------

Producers in the core domain (the loop engine, the acquisition engine, the map dump and the
snapshot reader) hand over *records* of 1 to 16 beats on one port per ring. The DMA:

1. stages each record whole in a per-ring buffer in the core domain, or drops it whole when
   the buffer lacks room, so that no producer ever waits;
2. moves staged beats to the bus domain through one asynchronous FIFO per ring;
3. checks at the bus side that the record fits in the ring in memory, else drops it whole;
4. packs the beats into AXI4 INCR bursts of full 128-bit beats (coalescing up to a programmed
   length or until a programmed timeout), never across a 4 KiB boundary;
5. issues a burst's AW only when all its data is buffered on the bus side, lets AW run ahead
   of W, and sends W data in AW order across rings with no bubble;
6. advances a ring's write index (and raises its threshold event) only over records whose
   every beat is in a burst that has received an OKAY response;
7. stops a ring on SLVERR or DECERR, logs the first failing burst, raises the ring's error
   event, and drops the ring's later records until software restarts it. Other rings are not
   affected.

Rings (``acg_pkg::acg_ring_e``; the ring number is also the AXI ID):

==== ============ ==========================================
Ring Name         Contents
==== ============ ==========================================
0    RING_EPOCH   epoch records (loop engine)
1    RING_ACQ     acquisition results: peak lists, job status
2    RING_MAP     correlation-map dumps
3    RING_SNAP    snapshots (snapshot capture: header, data and end
                  records, ``doc/formats.rst``)
==== ============ ==========================================

The DMA does not interpret record contents; the record formats belong to the producing units.

Block diagram (per ring in the core domain and the bus domain; shared parts on the right)::

   core domain                    |  bus domain
                                  |
   rec_i[r] -> staging r ---------+--> async FIFO r -> entry r -> buffer r --+
               (accept/drop,      |    (8 beats)      (ring-full   (32/16    |
                count drops)      |                    check)       beats,   |
                                  |                                 data in  |
                                  |                                 one RAM  |
                                  |                                 shared   |
                                  |                                 by the   |
                                  |                                 rings)   v
   staging drop counts (gray) ----+--> synchronizers -> registers       W engine --> W
                                  |                                     (order FIFO)
                                  |    ring engine r: burst request ---> AW arbiter -> AW
                                  |                   commit, events <-- B router <--- B

2. Configuration dependence
---------------------------

========================================= ====== ====== =====================================
Item                                      main   small  rule
========================================= ====== ====== =====================================
STAGE_BEATS, core staging per ring        64     16     ``CFG.dma_stage_beats``
staging storage                           RAM    RAM    ``acg_fifo_sync`` with RAM storage
                                                        (``acg_ram_1r1w``) per ring; the wrapper
                                                        keeps arrays of at most 4,096 bits as
                                                        flops, so a smaller store is padded
                                                        in depth (small: 32 words, 16 used)
                                                        to map onto a RAM macro
BUF_BEATS, bus-side buffer per ring       32     16     min(32, STAGE_BEATS)
bus-side buffer data                      RAM    RAM    one ``acg_ram_1r1w`` of 4 x BUF_BEATS
                                                        x 128 bits for the four rings
                                                        (16,384 and 8,192 bits); last flags
                                                        in an ``acg_fifo_sync`` of flops per
                                                        ring
asynchronous FIFO per ring                8      8      fixed
largest burst (BURST.LEN maximum)         16     16     fixed
bursts outstanding per ring (OUT_MAX)     8      8      fixed
order FIFO (bursts whose W is pending)    8      8      fixed, shared by the four rings
========================================= ====== ====== =====================================

Elaboration checks: ``acg_pkg::cfg_ok(CFG)``; STAGE_BEATS is a power of two and at least 16
(``acg_pkg::DMA_REC_MAX_BEATS``).

Fixed figures used below: MAX_REC = 16 beats (``acg_pkg::DMA_REC_MAX_BEATS``); index width 24
bits (ring size up to 16 MiB).

3. Ports
--------

Parameters: ``CFG`` (``acg_pkg::acg_cfg_t``, default ``ACG_CFG_MAIN``); ``axi_req_t`` /
``axi_rsp_t`` (default ``acg_pkg::acg_axi_req_t`` / ``acg_axi_rsp_t``); ``reg_req_t`` /
``reg_rsp_t`` (default ``acg_pkg::acg_reg_req_t`` / ``acg_reg_rsp_t``); ``rec_t`` (record
beat, default ``acg_pkg::acg_rec_beat_t``; also a parameter of ``acg_dma_core`` and
``acg_dma_stage``); ``BASE`` (``logic [19:0]``, byte address of the register range, default
0x01000). A struct type given instead of a default must have the same fields, read and
written by name, and the same widths.

==================== ==== ================================= ====================================
Port                 Dir  Type                              Description
==================== ==== ================================= ====================================
*Core domain*
clk_core_i           in   logic                             core clock (409.2 MHz)
rst_core_ni          in   logic                             core reset, active low, asynchronous
rec_i                in   rec_t [3:0]                       record beat per ring (packed array;
                                                            element r at bits [130r+129:130r]:
                                                            valid [129], last [128], data
                                                            [127:0])
rec_drop_evt_o       out  logic                             one-cycle pulse: records were
                                                            dropped at staging (to IRQB_REC_DROP)
stage_drop_o         out  logic [3:0]                       one-cycle pulse per ring and dropped
                                                            record, one cycle after the record's
                                                            first beat (to the producer; ring 3:
                                                            snapshot capture's DROP count)
core_busy_o          out  logic                             core-side activity (registered; for
                                                            the clock gate, section 14)
rec_valid_o          out  logic                             OR of the record ports' valid bits
                                                            (combinational; for the clock gate)
*Bus domain*
clk_bus_i            in   logic                             bus clock (400 MHz)
rst_bus_ni           in   logic                             bus reset, active low, asynchronous
reg_req_i            in   reg_req_t                         register port request
reg_rsp_o            out  reg_rsp_t                         register port response
axi_req_o            out  axi_req_t                         AXI4 write manager: AW, W, BREADY
axi_rsp_i            in   axi_rsp_t                         AXI4 write manager: AWREADY, WREADY,
                                                            B
ring_thresh_evt_o    out  logic [3:0]                       one-cycle pulse per ring: threshold
                                                            or coalescing timeout (to
                                                            IRQB_RING_THRESH + r)
ring_err_evt_o       out  logic [3:0]                       one-cycle pulse per ring: the ring
                                                            stopped on an AXI error (to
                                                            IRQB_RING_ERR + r)
quiesce_i            in   logic                             quiesce request (bus domain, level)
idle_o               out  logic                             no record staged or in flight, no
                                                            burst outstanding (registered)
full_drop_o          out  logic                             one-cycle pulse (registered): a ring
                                                            in RUN dropped a record at its
                                                            entry by the ring-full rule
                                                            (section 7; quiesce deny cause)
cg_idle_o            out  logic                             idle_o's condition and no
                                                            interrupt-coalescing timer running
                                                            (registered; for the clock gate)
==================== ==== ================================= ====================================

Both resets must be asserted together (they overlap at power-up and at every block reset);
the asynchronous FIFOs and the drop-count synchronizers assume it.

4. Record port and core staging
-------------------------------

Record port (per ring, core clock): a beat is presented when ``valid`` is high; ``last``
marks the final beat of a record. Beats of one record may be separated by idle cycles. A
record has 1 to MAX_REC beats. There is no ready: the DMA takes or discards every beat.

Staging (per ring): a FIFO of STAGE_BEATS beats (data and last flag) in front of a read
queue of 4 beats that feeds the asynchronous FIFO. Let ``count`` be the number of beats in the
STAGE_BEATS storage at the start of a cycle (registered; beats already moved to the read
queue are not counted). Each ring's storage is a RAM of its own: the four record ports are
never back-pressured and may each present a beat in the same cycle, which one RAM write port
could not take (the bus-side buffers, fed through FIFOs, share one RAM: section 7).

* A beat that arrives while no record is open on the port is the *first beat* of a record.
  If ``STAGE_BEATS - count >= MAX_REC`` the record is *accepted*: this beat and all further
  beats up to and including the one with ``last`` are written. Otherwise the record is
  *dropped*: this beat and all further beats up to and including ``last`` are discarded, the
  ring's staging drop count (DROP.STAGE) increments by one, and a drop is signalled on
  ``rec_drop_evt_o``. The decision is taken once per record at its first beat; the length
  is not known in advance, so a record always needs MAX_REC free beats.
* A one-beat record (valid with last) is accepted or dropped the same way.
* Protocol guard: the 16th beat of an accepted record is stored with ``last`` forced to 1 and
  any further beats of that record (up to the producer's ``last``) are discarded without
  counting. A correct producer never triggers this; it is asserted in simulation.
* Staged beats leave in order towards the asynchronous FIFO, one beat per core cycle at most.
  A beat that arrives while the storage is empty (``count == 0``), no storage read is in
  flight and the read queue is not full goes straight to the read queue and is never
  counted; otherwise it is written into the storage and counted until its read is issued
  (the cycle after it was written at the earliest). So while the bus side keeps up,
  ``count`` stays 0 and back-to-back records are all accepted; with STAGE_BEATS = 16 (small)
  a record is accepted only when the storage is empty.

``rec_drop_evt_o`` is a one-cycle pulse, at least 8 core cycles apart: a drop on any ring
raises it two core cycles after the dropped record's first beat if no pulse was given in the
previous 7 cycles; drops during that window are merged into one pulse at its end. The count of drops is in the DROP
registers, not in the number of pulses.

DROP.STAGE (16 bits, wrapping, per ring) counts in the core domain and is carried to the bus
domain as a gray code through two-flop synchronizers, so a read shows the count of 3 to 5
bus cycles earlier.

5. Clock crossing
-----------------

One ``acg_fifo_async`` of 8 beats per ring carries {last, data} from the core staging to the
bus side. The rings do not share a crossing, so a stalled ring (full bus-side buffer) never
holds up another ring's beats. A beat written into the FIFO is visible at the bus side 2 to 3
bus cycles later.

6. Ring layout in memory and indices
------------------------------------

A ring is a contiguous region of system memory of SIZE = 2^SIZE_LOG2 bytes, SIZE_LOG2 = 12
.. 24 (4 KiB to 16 MiB), starting at BASE (40 bits, 4 KiB aligned; BASE need not be aligned
to SIZE). The ring's end BASE + SIZE is therefore a 4 KiB boundary.

* **Index unit: bytes.** WR_IDX and RD_IDX are byte offsets from BASE, 0 .. SIZE - 16,
  always multiples of 16 (bits [3:0] read 0 and are ignored on write; bits at and above
  SIZE_LOG2 are ignored on write and read 0).
* Beat k of the ring stream is written at ``BASE + ((I0 + 16 k) mod SIZE)``, where I0 is
  WR_IDX when the ring was last started (section 12). Records follow one another with no gap
  or padding and a record may wrap from the ring's end to offset 0.
* WR_IDX (hardware) is the offset just after the last *committed* record (section 10):
  records in ``[RD_IDX, WR_IDX)`` (modulo SIZE) are valid for software to read.
* RD_IDX (software) is the offset of the next byte software will read; everything before it
  has been consumed and may be overwritten. Software advances it after reading.
* ``WR_IDX == RD_IDX`` means empty. The hardware always leaves at least one beat (16 bytes)
  unwritten before RD_IDX, so the ring never looks full and empty at once.

7. Bus-side entry and the ring-full rule
----------------------------------------

The entry stage of each ring takes beats from the ring's asynchronous FIFO, one a cycle, into
the ring's bus-side buffer (BUF_BEATS beats). It keeps the *reservation pointer* RES: the ring
offset that the next accepted beat will get. Every accepted beat gets offset RES and RES
advances by 16 (mod SIZE).

At a record's first beat the entry decides, once for the whole record:

* If the ring state is not RUN (OFF, DRAIN or STOP, section 12), the record is dropped.
* Else let ``D = (RD_IDX - RES) mod SIZE``. The record is accepted if ``D == 0`` or
  ``D >= 16 * (MAX_REC + 1)`` = 272 bytes (at least MAX_REC beats free with one beat kept
  unwritten). Otherwise it is dropped.

A dropped record's beats are discarded as they arrive and DROP.RING (16 bits, wrapping)
increments by one. An accepted record's beats are all pushed into the buffer (waiting for
buffer room if needed; the entry then does not take beats from the FIFO) even if the ring
state changes before its last beat.

The buffer holds BUF_BEATS beats. Its data sit in the ring's part of one RAM shared by the
four rings (``acg_dma_buf``: word address {ring, beat position}, one write port and one read
port, one-cycle read latency); its last flags and count are the ring's own (an
``acg_fifo_sync`` of BUF_BEATS one-bit entries). A beat's position is the low bits of its
ring offset RES: the buffered beats occupy the positions just below RES's, the head is
``count`` positions back, and RES is reloaded (section 12) only while the buffer is empty.
The
four entries' pushes share the RAM's write port through a round-robin arbiter: an entry
takes a beat from its FIFO only in a cycle in which it is granted, so the rings together push
at most one beat a cycle, which is the W channel's rate. A pushed beat counts as buffered
from the next cycle. The W engine reads a beat's data from the RAM when it takes the beat
(section 9); a discard (section 13) needs only the last flag and reads nothing. The buffer
takes a beat while it holds fewer than BUF_BEATS.

8. Burst forming and coalescing
-------------------------------

Per ring, ``A`` is the number of buffered beats not yet assigned to a burst, and ISS is the
ring offset of the first of them (the start of the next burst). Bursts of a ring are
contiguous: each starts where the previous one ended.

The ring's burst length limit is ``N = min(BURST.LEN, (4096 - (ISS mod 4096)) / 16)``
(BURST.LEN = 1 .. 16). Since the ring's end is a 4 KiB boundary, no burst crosses a 4 KiB
boundary or the ring's end.

The ring *requests* a burst in a cycle when all of:

* the ring state is RUN or DRAIN;
* ``A > 0``;
* fewer than OUT_MAX = 8 of its bursts are outstanding (AW issued, B not yet received);
* the DMA is not quiesce-drained (section 14);
* and one of

  - ``A >= N``: a *full* burst of N beats;
  - *flush*: the coalescing timer has reached BURST.TMO, or the state is DRAIN, or
    ``quiesce_i`` is high: a burst of ``min(A, N)`` beats.

The coalescing timer counts bus cycles while ``A > 0``; it is cleared when ``A == 0`` and
when a burst of the ring is issued. With BURST.TMO = 0 every buffered beat is sent at once
(no coalescing).

The request is registered: it is evaluated from the ring's registers in cycle c, presented
to the AW arbiter in cycle c + 1 (with the length evaluated in cycle c), and withdrawn for
one cycle after each grant while the ring updates its pointers. So a ring issues at most one
burst every two cycles.

AW arbiter: a round-robin arbiter over the four rings' requests loads the granted burst into
the AW register when the register is empty or its AW is taken in that cycle, and when the
order FIFO has room. The grant assigns the burst's beats (A decreases by the length, ISS
advances by 16 * length), counts the burst outstanding and writes {ring, length} into the
order FIFO.

AW fields: AWID = ring; AWADDR = BASE + ISS (40 bits, beat aligned); AWLEN = length - 1
(0 .. 15); AWSIZE = 3'b100 (16 bytes); AWBURST = INCR; AWLOCK = 0; AWCACHE = 4'b0010
(normal non-cacheable, non-bufferable, so that B comes from the destination); AWPROT =
3'b000; AWQOS = 0. AWVALID, once high, stays high with all AW fields stable until AWREADY.

9. W channel and ordering
-------------------------

* The order FIFO (8 entries) holds {ring, length} of every burst whose AW is loaded and whose
  W data is not yet fully taken from the buffer. The W engine sends the bursts in that order,
  the beats of each from the ring's buffer in order. W data is therefore strictly in AW order
  across all rings, and a burst's W beats never start before its AWVALID.
* Because a burst's AW is loaded only when all its beats are in the buffer, W has no bubble
  inside a burst nor between bursts while the order FIFO is not empty and WREADY is high.
  The engine takes one beat a cycle from the ring's buffer, reading its data from the shared
  buffer RAM; the data enter a three-beat W queue (``acg_fifo_sync``) in the next cycle and
  the W outputs come from that queue. A beat is taken only while the queue has room for it
  and for the beat in flight, which keeps one beat a cycle while WREADY stays high.
* The first W beat of a burst is presented at the earliest two cycles after its AWVALID rises
  and does not wait for AWREADY: W beats may be handshaken before their AW, as AXI4 allows.
  A subordinate model must accept W data ahead of the address.
* WSTRB = all ones (full beats only); WLAST on the final beat of each burst. WVALID, once
  high, stays high with WDATA, WSTRB and WLAST stable until WREADY.
* W data of a burst whose AW has been loaded is always sent, also after the ring has stopped
  on an error (AXI requires the data of every issued AW).
* BREADY is always high.
* With BUF_BEATS = 32 (main), one ring alone can keep W busy at one beat a cycle with 16-beat
  bursts (the next burst fills while the current one is sent); with BUF_BEATS = 16 (small)
  that holds by construction for bursts of up to 8 beats (measured figures: section 18).
* Write-data utilization, the requirements' figure (at least 80% for coalesced epoch
  records): the W beats over the bus cycles from the first to the last W beat while a ring's
  producer presents records faster than the bus takes them, with AWREADY and WREADY high
  (the measure of ``test_dma`` case ``dma_util``).

10. Commit and ordering rule
----------------------------

B responses of one ID return in order (AXI), and a ring's bursts are issued in ring order,
so each B of ring r belongs to the oldest outstanding burst of ring r. The B input is
registered; a B handshake in cycle t is processed in cycle t + 1.

For each burst the DMA records, when its beats leave the buffer, how many record ends
(beats with ``last``) it holds and the offset just after the last of them.

On a B with BRESP = OKAY (or EXOKAY) for ring r in state RUN or DRAIN:

* if the burst holds at least one record end, WR_IDX becomes the offset just after the last
  record end in that burst; otherwise WR_IDX is unchanged;
* the records ending in the burst are *committed*: COMMIT increments by their number and they
  count towards the threshold (section 11).

Since every earlier burst of the ring already has an OKAY (otherwise the ring would be
stopped), **WR_IDX only ever covers records all of whose beats have an OKAY response**. A
record split over several bursts is committed by the B of the burst holding its last beat.
WR_IDX and COMMIT change in cycle t + 2 after the B handshake in cycle t. Nothing else exposes
records: the threshold event (section 11) follows the commit, never precedes it.

B responses that arrive in state STOP never commit (their bursts are after the failing one).

11. Interrupt coalescing (threshold event)
------------------------------------------

Per ring, PEND counts records committed since the last threshold event (16 bits, saturating).
Let ``P' = PEND + (records committed this cycle)``.

* Count rule: if IRQ_COUNT != 0 and ``P' >= IRQ_COUNT``, a threshold event is raised.
* Timeout rule: a timer counts bus cycles while PEND != 0 (cleared while PEND == 0). If
  IRQ_TMO != 0 and the timer reaches IRQ_TMO, a threshold event is raised: the event comes
  IRQ_TMO + 1 cycles after the first cycle in which PEND is non-zero.
* An event pulses ``ring_thresh_evt_o[r]`` for one cycle (registered, so in the same cycle as
  the WR_IDX update of the commit that completed the count) and clears PEND and the timer;
  records committed in the cycle of the decision belong to that event.
* IRQ_COUNT = 0 and IRQ_TMO = 0 disable the respective rule. Both 0: no threshold events.
* Threshold events continue in STOP for records committed before the error.

12. Ring states, errors, stop and restart
-----------------------------------------

Each ring has a state (STATUS.STATE):

===== ===== =========================================================================
Code  State Meaning
===== ===== =========================================================================
0     OFF   disabled; nothing buffered or outstanding; new records are dropped (DROP.RING)
1     RUN   normal operation
2     DRAIN CTRL.EN cleared in RUN: new records dropped, buffered beats flushed to memory,
            commits continue; goes to OFF when nothing is buffered or outstanding
3     STOP  stopped on an AXI error
===== ===== =========================================================================

*Busy* (STATUS.BUSY): the ring's buffer is not empty, or a record is being accepted at the
entry (first beat taken, last not yet), or a burst of the ring is outstanding.

Transitions (evaluated every cycle):

* OFF -> RUN when CTRL.EN = 1. RES, ISS and the acknowledge pointer are loaded from WR_IDX;
  the error log valid bit (ERR_HI.VALID) is cleared.
* RUN -> DRAIN when CTRL.EN = 0.
* DRAIN -> OFF when not busy.
* RUN or DRAIN -> STOP on a B with BRESP = SLVERR or DECERR for the ring (takes precedence).
* STOP -> RUN when software writes CTRL.RESTART = 1 while the ring is not busy (a RESTART
  written while busy, or in any other state, is ignored). Pointers are loaded from WR_IDX as
  for OFF -> RUN.
* STOP -> OFF when CTRL.EN = 0 and not busy.

On the error B (handshake in cycle t, processed in cycle t + 1):

* the ring logs the failing burst: ERR_ADDR = its AWADDR (40 bits), ERR_HI.RESP = BRESP,
  ERR_HI.VALID = 1. Only the first error since the ring last entered RUN is logged;
* ``ring_err_evt_o[r]`` pulses once, in cycle t + 2;
* the ring requests no further bursts: no AW of ring r has AWVALID rising after cycle t + 1
  (an AW already loaded into the AW register in cycle t or earlier completes, as AXI
  requires);
* W data of every already-loaded AW of the ring is still sent;
* the remaining B responses of the ring are collected (BREADY stays high) and never commit;
* beats still in the ring's buffer and not assigned to a burst are discarded, one per cycle,
  after the assigned beats have been sent; each discarded beat with ``last`` increments
  DROP.RING (a record partly written in failed or later bursts is counted here if its last
  beat was not yet assigned);
* records arriving at the entry are dropped and counted (DROP.RING).

Other rings are not affected in any way: their requests, W data, commits and events go on.

Restart sequence (software):

1. On the error interrupt read STATUS until STATE = STOP and BUSY = 0 (all responses
   collected, buffer emptied).
2. Read ERR_LO, ERR_HI (address and response of the first failing burst), COMMIT, WR_IDX
   and DROP; fix the cause.
3. Either write CTRL.RESTART = 1 (with EN = 1), or write CTRL.EN = 0 (to OFF, where BASE,
   SIZE and WR_IDX may be changed) and then CTRL.EN = 1.

**The write index resumes at WR_IDX**, the offset after the last committed record: data
written after it by failed or later bursts was never exposed and is overwritten. Records
that arrived in STOP are not recovered. DROP and COMMIT are not cleared.

Record accounting per ring (scoreboard identity): once the DMA is idle, every record the
producer presented is exactly one of: committed (COMMIT), dropped at staging (DROP.STAGE),
dropped at the bus side (DROP.RING), or, only if the ring stopped on an error, lost in a
failed or later burst (neither committed nor counted). Committed records appear in memory in
producer order, contiguous, exactly as presented (all beats, all bytes).

13. Enable and disable
----------------------

BASE, SIZE and WR_IDX are writable only in state OFF (writes in other states are ignored and
answer OKAY). RD_IDX, BURST, IRQ_COUNT and IRQ_TMO may be written at any time and take effect
within two cycles. Software starts a ring by programming BASE, SIZE, WR_IDX (usually 0) and
RD_IDX (usually equal to WR_IDX), then setting CTRL.EN. Clearing CTRL.EN drains the ring
gracefully (DRAIN); software waits for STATE = OFF before reprogramming it.

14. Quiesce and idle
--------------------

``quiesce_i`` (level, bus domain) asks the DMA to finish what it holds and then start
nothing new:

* While ``quiesce_i`` is high and the DMA is not yet drained, every ring in RUN or DRAIN
  requests bursts with the flush rule (no coalescing wait). Staging, crossing, entry and
  ring-full checks work as usual. A stopped ring discards and collects as in section 12.
* When ``idle_o`` is high while ``quiesce_i`` is high, the DMA becomes *drained*
  (DMA_STATUS.DRAINED = 1): from then on no ring requests a burst until ``quiesce_i`` falls,
  which clears DRAINED. Records that arrive while drained are staged, crossed and buffered
  as usual (idle_o falls) but are not written until ``quiesce_i`` falls.

``idle_o`` (registered) is high when, for every ring, the core staging and its read pipeline
are empty and no beat was handed to the asynchronous FIFO in the last 8 core cycles (carried
as one level through a two-flop synchronizer), the asynchronous FIFO shows no beat, and the
ring is not busy (section 12). It therefore falls within about 6 bus cycles after a record's
first beat is presented and rises only when every accepted record has been written and every
burst has its response. An errored ring does not keep ``idle_o`` low once its responses are
collected and its buffer discarded.

``full_drop_o`` pulses one cycle after the entry of a ring in RUN drops a record because
``D`` is below 272 bytes (section 7); drops in OFF, DRAIN or STOP do not raise it. Several
rings dropping in one cycle give one pulse. The Q-Channel device denies a quiesce request
when it sees the pulse (chapter *Power control*): the record could not be written, so the
block is not drained of it.

Clock gate. The DMA's two clocks (``clk_bus_i`` and ``clk_core_i``) come from clock gates
that the register block closes only once the DMA is idle and opens again for a record
(chapter *Power control*, DMA gate), from three outputs:

* ``rec_valid_o``: the OR of the four record ports' valid bits (combinational);
* ``core_busy_o`` (core domain, registered): high in the cycle after a record port presented a
  beat, and while the staging's ``busy`` condition holds on any ring (a beat staged, being
  read or queued, a record open and accepted, a beat handed to the crossing within the last
  DMA_HOLD_CYC = 8 cycles) or a staging drop event is pending (a ring's drop pulse, the merged
  event's pulse, a remembered drop or the 8-cycle gap after the pulse);
* ``cg_idle_o`` (bus domain, registered): ``idle_o``'s condition in the same cycle, and no
  ring with PEND != 0 and IRQ_TMO != 0 (its interrupt-coalescing timer running).

With its clocks stopped the DMA keeps every register and buffer; ``idle_o`` and ``cg_idle_o``
hold the value they had (high) until the clocks run again.

15. Registers
-------------

Bus domain, byte offsets from ``BASE`` (0x01000). The block-wide access rules of the register
map chapter apply: address bits [1:0] are ignored, WSTRB is honoured per byte, reads have no
side effects, writes to RO registers are ignored and answer OKAY, and offsets in 0x000 -
0xFFF that map to nothing answer err = 1 (SLVERR). The register port answers every access
with ready one cycle after valid rises.

Global registers:

====== ========== ==== =========== ============================================================
Offset Name       Type Reset       Fields
====== ========== ==== =========== ============================================================
0x000  DMA_INFO   RO   see fields  [15:0] STAGE_BEATS, [23:16] BUF_BEATS, [31:24] OUT_MAX (8)
                                   (main 0x0820_0040, small 0x0810_0010)
0x004  DMA_STATUS RO   0x0000_0001 [0] IDLE (idle_o), [1] QUIESCE (quiesce_i), [2] DRAINED,
                                   [7:4] RUN (bit r: ring r in RUN), [11:8] STOP (bit r: ring
                                   r in STOP), others 0
====== ========== ==== =========== ============================================================

Per-ring registers, ring r at offset ``0x100 + 0x40 * r`` (0x100, 0x140, 0x180, 0x1C0); the
table gives the offset inside the ring's block:

====== ========== ==== =========== ============================================================
Offset Name       Type Reset       Fields
====== ========== ==== =========== ============================================================
0x00   CTRL       RW   0x0000_0000 [0] EN: 1 runs the ring; [1] RESTART: W1S, write 1 to
                                   restart from STOP (reads 0)
0x04   STATUS     RO   0x0000_0000 [1:0] STATE (0 OFF, 1 RUN, 2 DRAIN, 3 STOP), [2] BUSY,
                                   [3] ERR (ERR_HI.VALID), [11:8] OUTSTANDING (bursts of the
                                   ring with AW issued and no B yet, 0 .. 8)
0x08   BASE_LO    RW*  0x0000_0000 [31:12] BASE[31:12]; [11:0] read 0
0x0C   BASE_HI    RW*  0x0000_0000 [7:0] BASE[39:32]
0x10   SIZE       RW*  0x0000_000C [4:0] SIZE_LOG2; a written value below 12 is stored as 12,
                                   above 24 as 24
0x14   WR_IDX     RW*  0x0000_0000 [23:4] write index (bytes); see section 6
0x18   RD_IDX     RW   0x0000_0000 [23:4] read index (bytes), written by software
0x1C   BURST      RW   0x0100_0010 [4:0] LEN: largest burst in beats; 0 is stored as 1,
                                   above 16 as 16. [31:16] TMO: coalescing timeout (bus cycles)
0x20   IRQ_COUNT  RW   0x0000_0001 [15:0] records per threshold event (0: count rule off)
0x24   IRQ_TMO    RW   0x0000_0000 [23:0] threshold timeout (bus cycles; 0: timeout rule off)
0x28   ERR_LO     RO   0x0000_0000 [31:0] ERR_ADDR[31:0] of the first failing burst
0x2C   ERR_HI     RO   0x0000_0000 [7:0] ERR_ADDR[39:32], [17:16] RESP (2 SLVERR, 3 DECERR),
                                   [31] VALID
0x30   DROP       RO   0x0000_0000 [15:0] STAGE: records dropped at staging; [31:16] RING:
                                   records dropped at the bus side (both wrap)
0x34   COMMIT     RO   0x0000_0000 [31:0] records committed (wraps)
====== ========== ==== =========== ============================================================

RW*: writable only in state OFF; otherwise the write is ignored (answers OKAY). Offsets 0x38
and 0x3C of each ring block, 0x008 - 0x0FC and 0x200 - 0xFFF answer SLVERR.

SIZE_LOG2 change in OFF also masks RD_IDX and WR_IDX to the new size (the stored index bits
at and above SIZE_LOG2 read 0).

16. Timing and structure
------------------------

Modules (all bus-side logic registered at 400 MHz; adders at most 40 bits between registers):

===================== ============================================================
Module                Function
===================== ============================================================
``acg_dma``           top: instances and wiring
``acg_dma_pkg``       unit-local types, fixed sizes and register offsets
``acg_dma_core``      core domain: four staging instances, drop-event pulse, busy level
``acg_dma_stage``     one ring's staging: accept/drop, storage, read pipeline, drop count
``acg_dma_ring``      one ring's bus side: entry, buffer count and last flags, burst
                      request, commit, threshold, state, error log
``acg_dma_buf``       beat data of the four bus-side buffers in one RAM, write arbiter
``acg_dma_aw``        AW arbiter, AW register, order FIFO write
``acg_dma_w``         order FIFO, W sequencing, W queue, per-burst record-end capture
``acg_dma_b``         B input register and routing to the rings
``acg_dma_regs``      register decode and configuration registers
===================== ============================================================

Latencies (no back-pressure, nothing else in progress; measured in simulation as described
in section 18): a record's first beat is pushed into the bus-side buffer about 4 bus cycles
after it is presented (staging bypass, read queue, crossing). A full burst's AWVALID rises 3
cycles after the cycle in which its last beat is pushed into the buffer (buffer count,
registered request, AW register); its first WVALID two cycles after AWVALID; WR_IDX, COMMIT
and the count-rule threshold event change 2 cycles after the cycle of the B handshake.

17. Assertions (in the RTL, checked by Verilator)
--------------------------------------------------

AXI: AW and W held stable while valid and not ready; AWLEN within 0 .. 15 and no burst across
4 KiB; WLAST exactly on the AWLEN + 1-th beat; W never ahead of the order FIFO. Order FIFO,
buffers, W queue and metadata FIFOs never written full or read empty; the shared buffer RAM's
write grant one-hot and only to a requesting ring, at most one ring read a cycle. Outstanding
counters never above
OUT_MAX and never decremented at zero; no B for a ring with nothing outstanding. A burst
request only with its beats buffered. WR_IDX changes only on an OKAY response in RUN or DRAIN.
Staging never written full; record length at most MAX_REC. One-hot grant.

18. Verification status
-----------------------

The unit testbench and scoreboard are written from this chapter, separately from the RTL.
Run so far on the RTL, both configurations: Verilator -Wall and slang lint, Verible format
check, Yosys elaboration (no latch, loop, undriven or multiply driven net), and an exploratory
simulation outside the committed test suite (random records on four rings, random
AW/W ready and B latency, slow host reads with ring-full drops, DRAIN and re-enable, SLVERR
on one ring with error log and restart, quiesce with and without an errored ring, register
clamps and unmapped offsets, threshold count and timeout rules). It checked record contents
and order in memory, the accounting identity of section 12 and the AXI rules, with all RTL
assertions on. Measured there: W utilization while one ring is fed continuously (16-beat
bursts, subordinate always ready): 99.3% (main), 80.1% (small, BUF_BEATS = 16). These are
design-side figures only; the committed tests measure the targets.

Size of ``acg_dma`` alone (Yosys ``read_slang`` and ``synth -flatten``, generic cells, no
technology mapping; "with macros": ``ACG_ASAP7`` defined, so that RAM wrappers over 4,096 bits
map onto register-file macros, counted as one cell each). Before the shared bus-side buffer
RAM and the padded staging stores:

============================= ============ ============ =================
Configuration                 cells        flops        macros
============================= ============ ============ =================
small                         79,685       27,043       0
small, with macros            79,586       27,043       0
main                          181,761      60,111       0
main, with macros             34,156       10,583       24
============================= ============ ============ =================

With them (current RTL):

============================= ============ ============ =================
Configuration                 cells        flops        macros
============================= ============ ============ =================
small, with macros            33,445       10,345       14
main, with macros             34,064       10,453       14
============================= ============ ============ =================

Before, every per-ring beat store of the small configuration was at most 4,096 bits (staging
and bus-side buffer 16 beats, read queue 4, crossing 8, of 129 bits each), so the wrapper kept
them all as flops and most of the flops were beat storage. Now the four bus-side buffers'
data are one 64 x 128-bit RAM (two 64 x 64 register-file macros) and each ring's staging a
32-word RAM of which 16 words are used (three 32 x 46 macros each); the remaining flops are
mostly the read queues and the crossings (common FIFOs, 12 beats of 129 bits a ring). In the
main configuration the shared buffer RAM (128 x 128 bits, two 128 x 64 macros) replaces four
per-ring buffer RAMs, so the DMA has 14 macros instead of 24. Without
technology mapping Yosys turns the RAM wrappers into flops. After the bus-side buffers' data
moved into the shared RAM, the committed unit tests (test_dma, both configurations) gave the
same W utilization figures as before (ring 0 alone, 16-beat bursts: 100.0% main, 84.3%
small; four rings: 99.7% and 99.6%); the first W beat of a burst now comes one cycle later
after its AW (section 16). After the staging store and the bus-side buffers' last flags and
counts moved onto ``acg_fifo_sync`` (RAM storage for the staging) and the register response
onto ``acg_reg_resp``, test_dma (both configurations, 14 cases) printed the same figures
(main: 100.0% ring 0 alone, 99.7% four rings; small: 84.3%, 99.2% with BURST.LEN 8, 99.6%). The
same generic synthesis of the small configuration with macros (macros read as Liberty
black boxes) gave 33,218 cells, 10,350 flops and 14 macros after that change against 33,673
cells, 10,350 flops and 14 macros for the RTL just before it in the same run (the table above
comes from an earlier run); the main configuration was not re-synthesized.
