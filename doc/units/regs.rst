Registers, interrupts and Q-Channel (rtl/regs)
==============================================

This chapter describes the microarchitecture of the register block: the AXI4-Lite
subordinate, the address decoders, the register bridges into the sample and core domains,
the global registers, the interrupt controller and the Q-Channel device. The register map
itself (addresses, reset values, access types) is in the chapter *Register map*
(``doc/registers.rst``); this chapter does not repeat it.

Files (``rtl/regs/regs.f``, after ``rtl/common/common.f``):

=================== =====================================================================
File                Contents
=================== =====================================================================
acg_regs_pkg.sv     bus-domain ranges, register word offsets, clock-gate bit map, interrupt
                    source masks per domain, Q-Channel states and status record
acg_axil_sub.sv     AXI4-Lite subordinate to register port
acg_reg_demux.sv    register-port address decoder, N targets
acg_irq_sync.sv     interrupt event crossing (per bit, four-phase handshake)
acg_irq_ctrl.sv     interrupt controller with its registers
acg_reg_cg_guard.sv SLVERR answer for accesses to clock-gated units
acg_dma_cg_ctrl.sv  DMA gate controller: the DMA's clocks stop only once it is idle
acg_qch_ctrl.sv     Q-Channel device state machine and quiesce sequence
acg_regs_global.sv  global registers (ID, VERSION, CONFIG_ID, SCRATCH, CG_EN, Q-Channel
                    status, control, time limit and counters)
acg_regs.sv         the block: instantiates all of the above and two acg_reg_bridge cells
=================== =====================================================================

Block diagram
-------------

::

                     bus clock                                      | sample clock
   AXI4-Lite  +--------------+  reg  +-----------+ 0x10000-0x1FFFF  |
   ---------->| acg_axil_sub |------>| top demux |-----[acg_reg_bridge]----> smp_reg_req_o
   <----------|  AW/W/AR     |<------| (3 ports) |                  |        (sample-domain
              |  holding,    |       |           | 0x20000-0xFFFFF  | core    demux outside)
              |  RR arbiter, |       |           |-----[acg_reg_bridge]----> core_reg_req_o
              |  B/R regs    |       +-----------+                  |        (core-domain
              +--------------+             | 0x00000-0x0FFFF        |         demux outside)
                                           v
                                     +-----------+ 0x01000-0x01FFF
                                     | bus demux |------------------------> dma_reg_req_o
                                     | (3 ports) |
                                     +-----------+
                               0x00000 |       | 0x00100
                      +-----------------+     +-----------------+
   qreqn_i ---------->| acg_qch_ctrl    |     | acg_irq_ctrl    |<-- irq_evt_bus_i
   qacceptn_o,qdeny_o |  (sync, FSM)    |     |  STATUS/ENABLE  |<-- irq_evt_core_i (sync)
   qactive_o <--------|                 |     |  lines          |<-- irq_evt_smp_i  (sync)
                      +-----------------+     +-----------------+--> irq_o[3:0]
                             | status
                      +-----------------+
                      | acg_regs_global |--> CG_EN --[acg_sync_2ff]--> cg_en_o (per domain)
                      +-----------------+

Ports of acg_regs
-----------------

Parameters: ``CFG`` (``acg_pkg::acg_cfg_t``, default ``ACG_CFG_MAIN``), ``axil_req_t`` /
``axil_rsp_t`` (default ``acg_pkg::acg_axil_req_t`` / ``acg_axil_rsp_t``), ``reg_req_t`` /
``reg_rsp_t`` (default ``acg_pkg::acg_reg_req_t`` / ``acg_reg_rsp_t``).

==================== ====== ============ ==========================================================
Port                 Dir    Clock        Meaning
==================== ====== ============ ==========================================================
clk_bus_i            in     -            bus clock (400 MHz)
rst_bus_ni           in     async        bus reset, active low, released synchronously to
                                         clk_bus_i (through acg_reset_sync outside this block)
clk_smp_i            in     -            sample clock (81.84 MHz)
rst_smp_ni           in     async        sample reset, released synchronously to clk_smp_i
clk_core_i           in     -            core clock (409.2 MHz)
rst_core_ni          in     async        core reset, released synchronously to clk_core_i
axil_req_i           in     bus          AXI4-Lite AW, W, AR channels and BREADY, RREADY
axil_rsp_o           out    bus          AXI4-Lite AWREADY, WREADY, B, ARREADY, R
smp_reg_req_o        out    sample       register request into the sample domain
smp_reg_rsp_i        in     sample       its response
core_reg_req_o       out    core         register request into the core domain
core_reg_rsp_i       in     core         its response
dma_reg_req_o        out    bus          register request to the DMA (0x01000-0x01FFF)
dma_reg_rsp_i        in     bus          its response
irq_evt_bus_i[32]    in     bus          interrupt events of the bus domain (IRQB_* positions)
irq_evt_core_i[32]   in     core         interrupt events of the core domain
irq_evt_smp_i[32]    in     sample       interrupt events of the sample domain
irq_o[4]             out    bus          interrupt levels, indexed by ``acg_pkg::acg_irq_e``
qreqn_i              in     async        Q-Channel QREQn
qacceptn_o           out    bus          Q-Channel QACCEPTn (flop output)
qdeny_o              out    bus          Q-Channel QDENY (flop output)
qactive_o            out    bus          Q-Channel QACTIVE (flop output)
test_mode_i          in     static       test mode: every access passes to its unit (gates open)
quiesce_core_o       out    core         quiesce request to the core (synchronized here)
quiesce_abort_o      out    core         QCH_CTRL.ABORT (synchronized here)
quiesce_done_i       in     core         the core is quiescent (synchronized here)
work_pending_i       in     core         the core has work pending (synchronized here)
job_running_i        in     core         an acquisition job is running (synchronized here)
dma_quiesce_o        out    bus          drain request to the DMA (its ``quiesce_i``)
dma_idle_i           in     bus          the DMA's ``idle_o``
dma_full_drop_i      in     bus          the DMA's ``full_drop_o`` (deny cause RING_FULL)
dma_cg_idle_i        in     bus          the DMA's ``cg_idle_o`` (idle, no coalescing timer)
dma_core_busy_i      in     core         the DMA's ``core_busy_o`` (core-side activity, flop)
dma_rec_valid_i      in     core         the DMA's ``rec_valid_o`` (a record beat presented)
cg_en_o[CG_W]        out    per bit      clock-gate enables, bit map below (bit DMA: the
                                         DMA's bus-side gate enable)
cg_dma_core_o        out    core         the DMA's core-side gate enable
==================== ====== ============ ==========================================================

The meaning of the quiesce levels and their rules are in the chapter *Power control*, section
Interfaces.

Every interrupt event is a one-cycle pulse in its own domain. Only the bits a domain can raise
are built (``acg_regs_pkg::IRQ_BUS_MASK``, ``IRQ_CORE_MASK``, ``IRQ_SMP_MASK``); an event on
another bit is ignored and flagged by an assertion.

==================== ====================== ===========================================
Domain               Bits                   Sources
==================== ====================== ===========================================
bus                  [7:4], [19:16]         DMA ring threshold, DMA ring error
core                 0, 8, 24, 25, 26, 27   job done, lock change, channel overrun,
                                            buffer overrun, record drop, job error
sample               [23:20]                front-end word dropped, per port
==================== ====================== ===========================================

acg_axil_sub: AXI4-Lite subordinate
-----------------------------------

Holding registers. AW, W and AR each have a one-entry holding register with a valid flag.
``AWREADY``, ``WREADY`` and ``ARREADY`` are the inverted valid flags: ready never depends on
a valid in the same cycle, and each channel is taken as soon as its holding register is
empty, whatever the other channels do. AW may arrive before, with or after W; both halves
stay held until the write completes.

Issue. A write is a candidate when AW and W are both held and no B is waiting; a read is a
candidate when AR is held and no R is waiting. When the register port is idle and a
candidate exists, ``acg_arb_rr`` (N = 2) grants one; the grant is taken at once (``ack_i`` =
issue), so the arbiter's pointer alternates between read and write whenever both wait: a
stream of reads cannot starve a write and the reverse. The request register (valid, write,
addr, wdata, wstrb; wdata and wstrb are zero for a read) is loaded at the issue edge and held
until the register port's ready.

Completion. In the cycle the register port raises ready, the response is captured in the B
register (BRESP = SLVERR if err, else OKAY) or the R register (RRESP likewise; RDATA = 0 when
err, else rdata), the access's holding registers are freed and the request valid drops. B and
R stay valid with stable payload until BREADY or RREADY. While B or R waits, the next AW/W or
AR is already taken into the freed holding register, but not issued until that response is
accepted. So at most one register access is in flight, and one write and one read can wait.

AxPROT is ignored. The address is passed unchanged (bits [1:0] included); targets ignore
bits [1:0].

Timing. All AXI4-Lite outputs come from flops. The issue decision is a 2-input arbiter plus
a few gates on flop outputs; the response capture is one register-port ready and a 2:1
selection.

acg_reg_demux: address decoder
------------------------------

Parameters: ``N`` (targets, at least 1), ``BASES`` and ``LASTS``
(``logic [N-1:0][REG_ADDR_W-1:0]``, target i owns byte addresses ``BASES[i]`` to
``LASTS[i]`` inclusive), ``reg_req_t``, ``reg_rsp_t``. Elaboration fails if a range ends
before it starts or two ranges overlap. Ports: ``clk_i``, ``rst_ni``, ``req_i`` / ``rsp_o``
(upstream), ``req_o[N]`` / ``rsp_i[N]`` (downstream, unpacked arrays).

Cycle by cycle:

1. A request is started when ``req_i.valid`` is high, no access is open and no response is
   being presented (in the cycle of ``rsp_o.ready`` the requester still drives the old
   request). The N range comparators on ``req_i.addr`` give a one-hot hit vector. With a
   hit, the select register loads it and the access is open from the next cycle. With no
   hit, the demux answers by itself: ``rsp_o.ready`` = 1, ``err`` = 1, ``rdata`` = 0 in the
   next cycle.
2. While open, the selected ``req_o[i]`` has ``valid`` = 1 and carries ``req_i``'s payload
   unchanged; every other ``req_o`` has ``valid`` = 0 (and the same payload).
3. In the cycle the selected target raises ready, its err and rdata are captured; the access
   closes (``req_o[i].valid`` falls in the next cycle) and ``rsp_o.ready`` is high for one
   cycle in the next cycle with the captured err and rdata.

Latency: one decode cycle plus the target's latency plus one response cycle; an address in
no range is answered one cycle after valid. A target may answer at the earliest one cycle
after it sees valid (ready in the first cycle of valid is also accepted).

Timing: the comparators run from the requester's address flops into the select register;
the response is registered, so nested decoders (for example the top decoder, the bus
decoder, then a unit's own decode) add no combinational path across levels.

The sample and core domains each need one ``acg_reg_demux`` in front of their units (placed
outside this block). With the ranges of the register map:

* sample domain: ``N`` = ports + 1; target p (p < ports) ``0x10000 + 0x1000 * p`` to
  ``0x10FFF + 0x1000 * p``; the time base ``0x18000`` to ``0x18FFF``.
* core domain: sample buffer ``0x20000``-``0x3FFFF``, channel windows ``0x40000`` to
  ``0x40000 + 0x100 * channels - 1``, scheduler ``0x60000``-``0x6FFFF``, acquisition and job
  queue ``0x70000``-``0x7FFFF``, memory-code RAM ``0x80000``-``0x8FFFF``, loop engine and
  lock unit ``0x90000``-``0x9FFFF``.

Register bridges
----------------

The sample and core ports go through ``acg_reg_bridge`` (common cells, chapter *Common
cells*): a four-phase request/acknowledge crossing with the payload held stable in the source
domain. While the destination domain is held in reset the bridge answers err = 1 with
rdata = 0 in one cycle, which reaches AXI4-Lite as SLVERR; after a reset of either side it
resynchronizes before taking the next access, so no access hangs.

acg_regs_global: global registers
---------------------------------

One 256-byte block at ``0x00000``. The block compares address bits [19:8] with its base and
decodes bits [7:2] (``acg_greg_e``); any other offset answers err = 1. An access is answered
one cycle after valid (ready for one cycle, registered rdata and err); a write takes effect
at the edge that raises ready. SCRATCH and CG_EN honour WSTRB per byte; ID, VERSION,
CONFIG_ID, QCH_STATUS and QCH_DENY_COUNT ignore writes and answer OKAY. A write answers
rdata = 0. ID, VERSION and CONFIG_ID are elaboration constants (``acg_pkg::ACG_ID``,
``ACG_VERSION``, ``cfg_id(CFG)``).

Clock-gate enables
~~~~~~~~~~~~~~~~~~

CG_EN is a bus-domain register (reset all ones: every unit clocked). Each bit leaves
``acg_regs`` on the clock of the gate it drives, through ``acg_sync_2ff`` (reset value 1):

======= ============= ======== ======================================================
Bit     Name          Clock    acg_sync_2ff
======= ============= ======== ======================================================
0       CGB_FE        sample   one bit, ``rst_smp_ni``
1       CGB_SBUF      core     one 5-bit instance for bits 1 to 5, ``rst_core_ni``
2       CGB_LANE + 0  core     (bits are independent enables; a write that changes
3       CGB_LANE + 1  core     several may reach the gates one core cycle apart)
4       CGB_ACQ       core
5       CGB_TRK       core
6       CGB_DMA       bus      none (same domain); through ``acg_dma_cg_ctrl``
======= ============= ======== ======================================================

The DMA bit goes through the DMA gate controller ``acg_dma_cg_ctrl`` (bus domain, chapter
*Power control*, DMA gate): its state ON closes the gates only once the DMA is idle. ON is
synchronized into the core domain (``acg_sync_2ff``, reset value 1, ``rst_core_ni``) and ORed
there with the core reset hold, the DMA's core activity ``dma_core_busy_i`` and its record
valid ``dma_rec_valid_i`` into ``cg_dma_core_o``, the enable of the gate of the DMA's record
staging; ``dma_core_busy_i`` is also synchronized into the bus domain (``acg_sync_2ff``) for
the controller. CG_STATUS (global registers) shows the bus-side enable and the core-side
enable, the latter registered in the core domain and synchronized back. The clock-gate cells themselves
(``acg_clock_gate``, with test mode forcing them open) sit in ``acg_top`` (chapter *Power
control*, section Clock gates).

Reset hold. A flop in each of the sample and core domains, reset to 0 by that domain's reset
and set to 1 at its first clock edge after the release, crosses to the bus domain through
``acg_sync_2ff`` as the domain's "out of reset" level. While the level reads 0 the domain's
CG_EN bits are held at 1 (FE for the sample domain; SBUF, LANE0, LANE1, ACQ, TRK, DMA for the
core domain). In the sample and core domains a 5-bit down counter, reset to 16, forces the
synchronized enables to 1 until it reaches 0. So every gate is open during a reset and after
it until software writes CG_EN again.

Gated-unit answer (``acg_reg_cg_guard``). Between the subordinate and the top decoder a
guard compares each new request's address with the ranges of the gated units (FE, SBUF, ACQ,
TRK, DMA; table in the chapter *Power control*). If the range's CG_EN bit (bus-domain value)
is 0 and test mode is low, the guard answers the access itself one cycle after valid with
err = 1 and rdata = 0, and the decoders never see it; otherwise the request passes in the same
cycle (valid from the requester, gated only in the decision cycle), so the latencies of the
table below are unchanged. A gated access is answered one cycle after it leaves the
subordinate, before any decoder, so it is no slower than an unmapped bus-domain address (not
measured separately).
The decision is kept until the access ends, so a CG_EN change during an access (only the
reset hold can cause one) does not cut it.

The duty-cycled tracking idle is built in the core domain (``acg_pwr_core``, chapter *Power
control*); per-channel clock gates are not built (a channel not in RUN is never scheduled or
loaded, which is its enable).

acg_irq_ctrl: interrupt controller
----------------------------------

Registers (block at ``0x00100``, decode as for the global block): IRQ_STATUS (W1C),
IRQ_ENABLE (RW), IRQ_PENDING (RO), IRQ_SET (W1S, reads 0), IRQ_LINES (RO). Only the defined
bits (``IRQ_DEFINED_MASK`` = 0xFFFF_01F1) have flops.

Status update, every bus cycle::

    set     = (irq_evt_bus_i AND IRQ_BUS_MASK) OR core_events OR smp_events OR w1s_bits
    status' = ((status AND NOT w1c_bits) OR set) AND IRQ_DEFINED_MASK

``w1c_bits`` and ``w1s_bits`` are the write data masked by the byte strobes, in the cycle of
an accepted write to IRQ_STATUS or IRQ_SET. An event in the cycle of a W1C write to its bit
leaves the bit set.

Lines: ``pending = status AND enable``; each ``irq_o`` bit is a flop loaded every cycle with
its function of ``pending`` (JOB_DONE: bit 0; RING_THRESH: OR of bits [7:4]; LOCK_CHANGE:
bit 8; ERROR: OR of ``pending AND IRQ_ERROR_MASK``). A line therefore changes one bus cycle
after the status or enable bit that drives it, and never glitches.

Event crossing (acg_irq_sync)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Core and sample events cross into the bus domain through ``acg_irq_sync``, one instance per
source domain, one handshake per built bit. ``acg_sync_pulse`` is not used here because it
needs its source pulses spaced by about four cycles of both clocks, and these sources can
raise the same event on consecutive cycles (for example a record dropped on each of several
back-to-back records). The handshake, per bit:

1. Source: an event sets ``pend``. When ``req`` and the synchronized acknowledge are both low
   (and the start-up wait below is over), ``pend`` (or the event of this cycle) raises
   ``req`` and clears ``pend``.
2. Destination: ``req`` passes ``acg_sync_2ff``; its rising edge (synchronized value high, the
   previous one low) is one event cycle into IRQ_STATUS.
3. The destination's registered level passes back through ``acg_sync_2ff`` as the
   acknowledge; the source lowers ``req`` when it sees the acknowledge high, and starts the
   next crossing only after the acknowledge is low again.

Events arriving while a crossing is open collect in ``pend`` and go as one further event:
the status bit is sticky, so merging loses nothing that software can see. Every signal
crosses as a single-bit level through ``acg_sync_2ff``; no clock ratio is assumed.

Latency: an event on an idle bit reaches IRQ_STATUS 3 to 4 bus edges after its source edge;
a merged event follows after the open handshake completes (about 6 source plus 6 bus
cycles, that is under 20 bus cycles for the core domain and under 10 sample cycles plus
6 bus cycles for the sample domain).

Reset. After a source-domain reset no request is raised for 3 source cycles, until the
acknowledge synchronizer holds the destination's real level. With this rule a reset of
either side alone neither creates an event nor blocks later ones. An event still pending in
the source when the source is reset is lost (it belonged to logic that is being reset). A
bus-domain reset clears IRQ_STATUS; an event whose request was still high then is reported
once after the bus domain leaves reset.

acg_qch_ctrl: Q-Channel device
------------------------------

The Q-Channel follows the AMBA Low Power Interface specification (Q-Channel interface).
``qreqn_i`` passes ``acg_sync_2ff`` (reset value 1); the device state ``acg_qch_state_e``
is one register, and QACCEPTn, QDENY, QACTIVE, ``quiesce_core`` and the DMA drain request are
separate flops loaded from the next state, so every output changes in the same cycle as the
state and comes straight from a flop (no glitch towards an asynchronous controller). In
Q_REQUEST a phase register (``acg_qch_phase_e``) follows the sequence of the chapter *Power
control*: PH_CORE (wait for the synchronized ``quiesce_done``), PH_SETTLE (QCH_SETTLE = 16
cycles), PH_DMA (DMA drain request high, wait for ``dma_idle_i``).

============== ===== ======== ===== ============================================ ==========
State          QREQn QACCEPTn QDENY Leaves when (device view)                    To
============== ===== ======== ===== ============================================ ==========
Q_RUN (0)      1     1        0     synchronized QREQn low                       Q_REQUEST
Q_REQUEST (1)  0     1        0     a deny cause (job, ring full, timeout)       Q_DENIED
                                    else PH_DMA with dma_idle_i and done high    Q_STOPPED
Q_STOPPED (2)  0     0        0     synchronized QREQn high                      Q_EXIT
Q_EXIT (3)     1     0        0     synchronized quiesce_done low                Q_RUN
Q_DENIED (4)   0     1        1     synchronized QREQn high                      Q_CONTINUE
Q_CONTINUE (5) 1     1        1     synchronized quiesce_done low                Q_RUN
============== ===== ======== ===== ============================================ ==========

``quiesce_core`` is high in Q_REQUEST and Q_STOPPED; the DMA drain request in PH_DMA and
Q_STOPPED. The request counter counts bus cycles in Q_REQUEST from 0 at the entry; the
timeout compares it with QCH_TMO, and its value at the decision is kept in QCH_REQ_CYCLES.
QACTIVE is (``work_pending`` synchronized OR NOT ``dma_idle_i``) registered. QCH_DENY_COUNT
and QCH_ACC_COUNT count the transitions into Q_DENIED and Q_STOPPED (16 bits, saturating).
A QREQn change the protocol does not allow in the current state is ignored (and flagged by an
assertion).

Reset: the device resets into Q_RUN with QACCEPTn HIGH, QDENY LOW, QACTIVE LOW; the
controller must hold QREQn HIGH during the bus-domain reset and at its release.

QDENY for a cause present in the first cycle of Q_REQUEST (QCH_TMO = 0, or a job running with
ABORT = 0 already synchronized) rises at the fourth bus edge after QREQn falls (two
synchronizer edges, one into Q_REQUEST, one into Q_DENIED), plus one edge when the
synchronizer's first flop resolves late. On QREQn HIGH the device goes to Q_CONTINUE (at the
third edge) and, once the core's done level is low, to Q_RUN.

Latencies
---------

Bus cycles, measured with Verilator 5.052 in a directed simulation of ``acg_regs`` with
responders that raise ready one cycle after valid (sample and core responders on their own
clocks at 81.84 MHz and 409.2 MHz), from the AXI handshake (the later of AW and W for a
write) to BVALID or RVALID:

=================================================== ======== =========
Access                                              Read     Write
=================================================== ======== =========
global registers, interrupt controller, DMA port    8        8
bus-domain address in no range (0x00200, 0x02000)   6        6
core domain (bridge)                                13       12
sample domain (bridge)                              37       33
sample or core domain held in reset                 6        6
=================================================== ======== =========

The bridge figures depend on the clock phases and vary by a few cycles. One register access
is in flight at a time, so back-to-back accesses are spaced by these latencies.

Assertions
----------

Each module ends with concurrent assertions (checked by Verilator with ``--assert``):

* acg_axil_sub: B and R held with stable payload until BREADY/RREADY; register request held
  stable until ready; ready only with a request; one-hot arbiter grant matching its index;
  a write issued only with AW, W and a free B, a read only with AR and a free R; the
  manager's AW, W and AR held stable until ready.
* acg_reg_demux: one-hot hit vector; one-hot select while open and zero while idle; ready
  a one-cycle pulse; upstream request held stable until ready and not dropped while open;
  per target: request held until ready, ready only with a request, request withdrawn after
  ready.
* acg_irq_sync: only masked bits raise events; four-phase order (request rises with the
  acknowledge low, falls with it high); an event is sent or left pending.
* acg_irq_ctrl: ready a one-cycle pulse and only with a request; request held; a status bit
  rises only with an event or IRQ_SET and falls only with a W1C write; bus events only on
  bus bits; lines follow the pending bits one cycle later.
* acg_reg_cg_guard: a request passed downstream only when not blocked, a blocked request never
  reaches the decoders; answer a one-cycle pulse; decision held for the whole access.
* acg_qch_ctrl: the core and DMA requests match the state and phase; Q_STOPPED only with the
  DMA drained and the core done; outputs match the state; legal state; never QACCEPTn LOW
  with QDENY HIGH;
  QACCEPTn falls only in Q_REQUEST and rises only with QREQn high; QDENY rises only in
  Q_REQUEST and falls only with QREQn high; QACCEPTn and QDENY never change together; the
  controller lowers QREQn only in Q_RUN and raises it only in Q_STOPPED or Q_DENIED.
* acg_regs_global: ready pulse and request hold; SCRATCH and CG_EN change only on a write.
* acg_regs: the sample, core and DMA register requests leaving the block are held stable
  until ready on their own clocks.

Checks run
----------

* Verilator 5.052 ``--lint-only -Wall`` and slang (``-Werror``) on each module and on
  ``acg_regs`` in the main and smallest configurations: clean apart from warnings that
  come from the shared package (unused package parameters and function-variable bits) and
  ``SYNCASYNCNET`` on the resets, which Verilator raises because the assertions'
  ``disable iff`` reads the asynchronous resets.
* Yosys ``read_slang``, ``proc``, ``flatten``, ``check -assert`` and the no-latch selection on
  ``acg_regs`` in both configurations: no latch, loop, undriven or multiply driven net.
* The directed simulation above (reset values, SCRATCH with byte strobes and unaligned
  addresses, RO writes, SLVERR in each domain and gap, sample and core domains held in reset,
  interrupt events from all three domains with enable, W1C with strobes, IRQ_SET, lines, a
  core event every cycle for 100 cycles while being cleared, and 200 concurrent read/write
  pairs with random B and R backpressure), both configurations, three seeds, all assertions
  on, run on the block before the quiesce sequence and the guard were added. Two deliberate
  faults (R released without RREADY; an event request raised before the acknowledge fell)
  were each reported by the corresponding assertion in that simulation. These simulations are
  not part of the repository. The committed tests of this block are ``dv/tests/test_regs.py``
  (test plan).
* Quiesce sequence, clock gates and the guard: ``make lint`` and ``make elab`` on ``acg_top``
  in both configurations; the committed tests regs_qch, regs_qch_job and regs_cg of
  test_regs with the earlier test_regs modules, test_dma (with the ring-full drop pulse and a
  quiesce during an errored burst) and the top-level tracking test top_trk_l1ca (smallest
  configuration), which runs with every gate open. The Q-Channel protocol checker
  (``dv/sva/acg_qch_chk.sv``) stays on in every top-level test; the sequence adds no rule at
  the interface (its rules are the assertions of ``acg_qch_ctrl`` above), so the checker is
  unchanged.

The core-domain controller of the quiesce and of the duty-cycled idle is ``acg_pwr_core``
(chapter *Power control*). Not built: per-channel clock gates.
