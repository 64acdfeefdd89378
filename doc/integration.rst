Integration
===========

This chapter is for the SoC integrator: clocks, resets, test mode, every clock-domain
crossing, interrupts, the Q-Channel, the AXI4 manager and AXI4-Lite subordinate properties,
the RAM macros of each configuration and the instantiation of ``acg_top``.

.. contents::
   :local:

Clocks
------

============ =========== ========== =================================================================
Clock        Frequency   Period     Use
============ =========== ========== =================================================================
clk_smp_i    81.84 MHz   12.219 ns  sample clock, from the RF front end; the RF ports are synchronous
                                    to it
clk_core_i   409.2 MHz   2.444 ns   core clock (buffers, lanes, loops, acquisition, staging)
clk_bus_i    400 MHz     2.5 ns     bus clock (AXI4-Lite, AXI4 manager, interrupts, Q-Channel)
============ =========== ========== =================================================================

The three clocks are asynchronous to one another; the design makes no assumption on their
ratio or phase (the core clock being five times the sample clock is a frequency plan, not a
design dependency). In the SDC the three clocks are in separate asynchronous clock groups;
the only paths between them are into the first flop of a common synchronizer cell or through
the gray-coded pointers and the held payload of the asynchronous FIFOs and register bridges,
which one bounded delay per direction covers (section *Synthesis*).

Resets
------

One active-low asynchronous reset per domain: ``rst_smp_ni``, ``rst_core_ni``,
``rst_bus_ni``. Each is asserted asynchronously and released through an ``acg_reset_sync`` in
its own domain (two flops; release after two clock edges). The three resets must be asserted
together at power-up and at every block reset: the asynchronous FIFOs and pulse synchronizers
are reset from both sides. The register bridges tolerate a reset of one side alone (a register
access to a domain held in reset answers SLVERR). The Q-Channel controller holds QREQn high
while ``rst_bus_ni`` is asserted and when it is released.

After reset the core domain initializes its configuration RAM (channel unit: 16 x channels
cycles: 2,048 core cycles in the main configuration); core register accesses issued in that
time wait.

Test mode
---------

``test_mode_i`` = 1 forces every clock gate open (``acg_clock_gate`` test enable) and makes
each ``acg_reset_sync`` pass its reset input through unsynchronized, so scan can control the
resets directly. It is static during functional operation.

Clock-domain crossings
----------------------

Every crossing, with the cell used:

================================ ============= ============= ===============================================
Signal                           From          To            Cell
================================ ============= ============= ===============================================
RF samples (rf_valid_i, rf_i_i,  front end     sample        none: synchronous to clk_smp_i
rf_q_i)
time_capture_i                   SoC timebase  sample        ``acg_sync_2ff`` and edge detect (time base)
front-end words (per port)       sample        core          ``acg_fifo_async`` (4 words, ``acg_sword_t``)
snapshot capture time (CAP)      sample        core          ``acg_fifo_async`` (4 entries, 64 bits)
register accesses, bus to sample bus           sample        ``acg_reg_bridge``
register accesses, bus to core   bus           core          ``acg_reg_bridge``
interrupt events, sample         sample        bus           ``acg_irq_sync`` (per bit; two
                                                             ``acg_sync_2ff`` levels, four-phase)
interrupt events, core           core          bus           ``acg_irq_sync``
epoch, acquisition, map and      core          bus           ``acg_fifo_async`` per ring (8 beats)
snapshot record beats
DMA staging drop counts          core          bus           gray-coded counts through ``acg_sync_2ff``
DMA core-side busy level         core          bus           ``acg_sync_2ff``
clock-gate enables (CG_EN)       bus           sample, core  ``acg_sync_2ff`` per bit
DMA gate state ON                bus           core          ``acg_sync_2ff``
DMA core activity (gate)         core          bus           ``acg_sync_2ff`` (free bus clock)
DMA core-side gate enable        core          bus           ``acg_sync_2ff`` (CG_STATUS)
quiesce request level            bus           core          ``acg_sync_2ff``
quiesce done, work pending       core          bus           ``acg_sync_2ff``
QREQn                            SoC           bus           ``acg_sync_2ff``
resets                           SoC           each domain   ``acg_reset_sync`` per domain
================================ ============= ============= ===============================================

Nothing else crosses: no combinational path joins two domains, and every crossing signal
leaves its source domain from a flop. The quiesce and power-control levels (chapter *Power
control*, Interfaces) cross in the register block through ``acg_sync_2ff``.

Interrupts
----------

Four active-high level outputs ``irq_o[3:0]``, indexed by ``acg_pkg::acg_irq_e``, registered
in the bus domain: 0 job done, 1 ring threshold, 2 lock change, 3 error. Each is the OR of
sticky status bits (IRQ_STATUS, write one to clear) AND their enables (register map chapter).
A level stays high until software clears the status bit or the enable; connect them to
level-sensitive inputs of the interrupt controller.

Q-Channel
---------

AMBA Q-Channel device on the bus clock: QREQn (input, may be asynchronous, synchronized by two
flops), QACCEPTn, QDENY, QACTIVE (flop outputs). A request runs the quiesce sequence of the
chapter *Power control*: no new acquisition job (a running one completes, or is aborted with
QCH_CTRL.ABORT), every channel's open epoch completes and the lanes park, the loop engine and
lock unit drain, then the DMA drains (an errored ring collects its responses and counts its
pending records as dropped), and QACCEPTn falls. It is denied only for a running job with
ABORT = 0, a record dropped at a full ring, or the QCH_TMO time limit. QACTIVE is high while
the block has work pending. On exit the channels continue after the gap with propagated NCO
phases.

AXI4 manager
------------

* Write channels only (AW, W, B); the block never reads system memory (no AR/R ports).
* 128-bit data, 40-bit addresses, 2-bit AWID: the ID is the ring number (0 epoch records,
  1 acquisition results, 2 correlation-map dumps, 3 snapshots). Responses of one ID must
  return in order, as AXI requires; different IDs may interleave.
* INCR bursts only, AWSIZE = 16 bytes, 1 to 16 beats (AWLEN 0 .. 15), full write strobes,
  never crossing a 4 KiB boundary; AWLOCK 0, AWCACHE 4'b0010, AWPROT 0, AWQOS 0.
* AW may run ahead of W; W data follow AW order across IDs with no bubble inside or between
  bursts while data is available; at most 8 bursts outstanding per ID.
* SLVERR and DECERR stop the affected ring only (logged, interrupt); other IDs continue.
* BREADY is always high.

Details: chapter *Results DMA*.

AXI4-Lite subordinate
---------------------

32-bit data, 20-bit byte address (the block occupies 1 MiB), AW, W and AR independent, one
read and one write in flight, SLVERR for unmapped addresses and for accesses to a domain held
in reset, never DECERR or EXOKAY. AWPROT and ARPROT are ignored. Details: chapters *Register
map* and *Registers, interrupts and Q-Channel*.

RF sample ports
---------------

Per port: ``rf_valid_i`` and 4-bit sign/magnitude codes ``rf_i_i``, ``rf_q_i`` (sign in bit 3,
magnitude in [2:0]; the 2-bit format uses bits [3:2]), synchronous to ``clk_smp_i``, at most
one sample per sample-clock cycle. The ports are never back-pressured.

RAM macros
----------

Arrays larger than 4,096 bits map onto ASAP7 macros through the RAM wrappers when built with
``ACG_ASAP7`` (chapter *Common cells*, section *RAM wrappers*: the tiling with the fewest macros,
then the fewest unused bits); smaller arrays are flops. The common-cells chapter lists every
RAM of both configurations with its shape and tiles; ``python3 syn/acg_ram_tiles.py --cfg
main`` (or ``small``) prints that list from the elaborated design. Macros per unit, from that
command on the current tree:

================================ ======== ========
Unit                             main     smallest
================================ ======== ========
front end (per port)             14       6
sample buffer                    32       1
memory-code RAM                  4        1
channel unit                     50       4
scheduler                        28       0
loop engine                      74       66
lock unit                        11       10
acquisition (post-integrator)    128      4
job queue                        2        0
DMA                              14       14
whole block                      399      106
================================ ======== ========

The smallest configuration has 36 RAM wrapper instances, 33 of them built from macros (front-end
coefficients 32 x 96, the channel NCO shadow 8 x 66 and the job descriptors 64 x 32 are flops),
not the requirements' eight small RAMs (known issues).

Instantiation
-------------

``acg_top`` takes the configuration and the four bus struct types as parameters; the default
types are those of ``acg_pkg``. The file list is ``rtl/top/acg_top.f`` (every unit list once,
after ``rtl/common/common.f``). Example, main configuration:

.. code-block:: systemverilog

   acg_top #(
       .CFG       (acg_pkg::ACG_CFG_MAIN),
       .axil_req_t(acg_pkg::acg_axil_req_t),
       .axil_rsp_t(acg_pkg::acg_axil_rsp_t),
       .axi_req_t (acg_pkg::acg_axi_req_t),
       .axi_rsp_t (acg_pkg::acg_axi_rsp_t)
   ) u_acg (
       // Clocks, resets, test mode
       .clk_smp_i     (gnss_smp_clk),
       .rst_smp_ni    (gnss_smp_rst_n),
       .clk_core_i    (gnss_core_clk),
       .rst_core_ni   (gnss_core_rst_n),
       .clk_bus_i     (noc_clk),
       .rst_bus_ni    (noc_rst_n),
       .test_mode_i   (dft_test_mode),
       // RF sample ports
       .rf_valid_i    (rf_valid),
       .rf_i_i        (rf_i),
       .rf_q_i        (rf_q),
       // AXI4-Lite subordinate
       .axil_req_i    (gnss_axil_req),
       .axil_rsp_o    (gnss_axil_rsp),
       // AXI4 write manager
       .axi_req_o     (gnss_axi_req),
       .axi_rsp_i     (gnss_axi_rsp),
       // Time capture, Q-Channel, interrupts
       .time_capture_i(soc_time_strobe),
       .qreqn_i       (gnss_qreqn),
       .qacceptn_o    (gnss_qacceptn),
       .qdeny_o       (gnss_qdeny),
       .qactive_o     (gnss_qactive),
       .irq_o         (gnss_irq)
   );

A SoC whose bus structs differ (for example wider AXI IDs or user bits) passes its own types:
they must contain at least the fields of the ``acg_pkg`` structs, with the same names and
widths for the fields the block uses (the block never reads fields it does not know).
``rf_valid_i`` is ``[CFG.num_ports-1:0]``; ``rf_i_i`` and ``rf_q_i`` are
``[CFG.num_ports-1:0][3:0]``; ``irq_o`` is ``[acg_pkg::NUM_IRQ-1:0]``.

The configuration for builds of the block itself is selected with the macro ``ACG_CFG``
(``-DACG_CFG=acg_pkg::ACG_CFG_SMALL``): ``acg_top``'s default CFG is the macro's value, and
the macro defaults to ``acg_pkg::ACG_CFG_MAIN``.

Software start-up
-----------------

After reset: program and enable the front-end ports (decimation, coefficients, gain), set the
sample buffer's TMAP and the scheduler's band timing (BAND_DECIM, BAND_T0) from the segment
registers once each band is active, program loop profiles and handover templates, program and
start the DMA rings, enable interrupts, then claim and start channels or submit acquisition
jobs. The register map chapter lists every register.

Software header and driver (sw/)
--------------------------------

``sw/acg_regs.h`` is the register map as C99 macros (``stdint.h`` only), written by hand from
the register map chapter and the register sections of the unit chapters: a base per register
block (``ACG_<BLK>_BASE`` or ``ACG_<BLK>_BASE(i)`` for repeated blocks such as
``ACG_RING_BASE(r)``, ``ACG_FE_BASE(p)``, ``ACG_CHAN_BASE(c)``), the offset of every register
from its block's base with its access type in the comment after it, ``_RESET`` values
(``_RESET_MAIN`` / ``_RESET_SMALL`` where the value depends on the shipped configuration),
``_SHIFT`` / ``_MASK`` per field (``ACG_FIELD_GET`` and ``ACG_FIELD_PREP`` use them) and the
enumerated field values. It also gives the record layouts of the numeric formats chapter as
bit positions in the record (``ACG_EREC_*`` epoch record, ``ACG_AREC_*`` acquisition result,
``ACG_MREC_*`` correlation-map dump, ``ACG_SREC_*`` snapshot records). The header includes
the power controller (0x61000), the Q-Channel settings and counters (QCH_CTRL, QCH_TMO,
QCH_ACC_COUNT, QCH_REQ_CYCLES, the extended QCH_STATUS) and snapshot capture (0x21000) as
the power and sample-buffer chapters specify them.

``sw/acg_drv.h`` and ``sw/acg_drv.c`` are a small driver over three caller-supplied hooks:
32-bit register read and write (returning non-zero for SLVERR) and a system-memory read for
ring contents. It allocates nothing and never waits; a call that needs the hardware to
progress returns ``ACG_E_AGAIN`` and is repeated by the caller. Functions:

* ``acg_init``: checks ID and VERSION, decodes CONFIG_ID, checks that the sample and core
  domains answer (they answer SLVERR while held in reset), disables and clears interrupts.
* Rings: ``acg_ring_setup`` (in state OFF: BASE, SIZE, both indices 0, BURST, IRQ_COUNT,
  IRQ_TMO, then CTRL.EN), ``acg_ring_avail`` (reads WR_IDX), ``acg_ring_next`` (copies the
  record at the software read index, in two pieces when it wraps at the ring's end, and
  advances the index modulo the power-of-two size by masking), ``acg_ring_release`` (writes
  RD_IDX), ``acg_ring_disable``, ``acg_ring_error`` and ``acg_ring_restart`` (the restart
  sequence of the DMA chapter).
* Channels: ``acg_chan_claim``, ``acg_chan_configure`` (shadow bank and state registers, in
  IDLE or OVERRUN), ``acg_chan_start``, ``acg_chan_update`` (shadow bank, then CMD.UPDATE;
  refused while an update is pending) with ``acg_chan_update_done`` (applied, pending or
  rejected with CFG_ERR), ``acg_chan_stop``, ``acg_chan_release``.
* Jobs: ``acg_job_submit`` (words 1 to 14, then CTRL with VALID; refused for a PENDING or
  RUNNING entry), ``acg_job_cancel``, ``acg_job_abort``.
* Records: ``acg_parse_epoch``, ``acg_parse_acq``, ``acg_parse_map`` with ``acg_map_mag``,
  and ``acg_parse_snap`` with ``acg_snap_sample`` check TYPE and length and return every
  field, signed fields sign-extended.
* Interrupts: ``acg_irq_enable``, ``acg_irq_pending``, ``acg_irq_clear`` (W1C).
* Quiesce: ``acg_quiesce_prepare`` (QCH_CTRL.ABORT, or JQ_CTRL.HOLD and wait for the
  running job; refuses while a running ring lacks room for a whole record),
  ``acg_quiesce_status``, ``acg_quiesce_resume``.

Checks: ``dv/tests/test_sw.py`` compiles ``sw/*.c`` and the header alone with ``gcc -std=c99
-Wall -Wextra -Werror -pedantic`` and runs a host-side program (``dv/tests/sw``) that drives
the ring and record functions over a register stub and ring images built from the reference
model's records. ``dv/tests/regs/regs_header.py`` (in ``test_regs.py``) parses the header
and reads and writes its registers on ``acg_top`` through AXI4-Lite. The channel, job and
quiesce functions are compiled but not yet run against the RTL (known-issues chapter).

Synthesis
---------

``make synth`` runs the stock OpenROAD flow scripts (``FLOW_HOME``, platform asap7) from
``syn/config.mk`` and ``syn/acg_top.sdc`` and prints a per-unit report. The flow works in
``build/syn/<cfg>``.

* ``make synth`` (``SYN_CFG=main``): each unit on its own, with the parameters ``acg_top``
  gives it and a repeated unit once (``SYN_UNITS``, default ``fe timebase sbuf lane code_ram
  chan sched trk lock jobq dma regs pwr_core`` and the acquisition engine's submodules
  ``acq_sec acq_rot acq_pi acq_peak acq_rd acq_code acq_ctl acq_ho acq_blk``; the lane
  includes its code generator, reported as its own unit; ``pwr_core`` is the core-domain
  power controller that ``acg_top`` places beside the register block), through synthesis and
  floorplan-stage timing (before placement: ideal clocks, no
  wire parasitics, no buffering of high-fanout nets yet). It prints per unit the cells,
  flops and RAM macros and, per unit and clock, the worst and total negative setup slack at
  the slow corner (WC). Only data endpoints count: resets are not buffered before placement,
  so recovery and removal checks are left out. ``SYN_UNITS=top`` times ``acg_top`` whole;
  a whole run of the main configuration was stopped after 87 minutes of Yosys, with
  technology mapping not half done, hence the unit runs.
* ``make synth SYN_CFG=small``: ``acg_top`` whole in the smallest configuration, through
  synthesis, and the cells, flops and macros per unit from the Yosys statistics.
* ``make -j2 synth`` runs two flows at a time; ``SYN_CORES`` (default 3) sets the threads of
  each OpenROAD step. The largest unit, the scheduler, took 1 h 44 min in Yosys (80 minutes
  of it technology mapping) and 1.8 GB of memory; the others 8 to 23 minutes. A unit is
  synthesized again only when its own sources, the common cells or the SDC change.

A unit synthesized alone has input and output delays of 20% of its clock period on every
port, as ``acg_top`` has on its ports; paths that cross a unit boundary inside ``acg_top``
are timed only in pieces that way.

The sample buffer and the DMA are synthesized in a harness (``syn/rtl``, not part of the
design file lists) that adds what ``acg_top`` puts around them: ``acg_syn_sbuf`` is the
sample buffer on its gated core clock with snapshot capture on its last read port (on the
free-running clock, as in ``acg_top``), ``acg_syn_dma`` the DMA with its core and bus clocks
gated. With ``ACG_ASAP7`` each ``acg_clock_gate`` is the ASAP7 integrated clock-gate cell
ICGx1_ASAP7_75t_R, so the flow times its enable (a setup check at the cell, on the clock it
gates) and the gated clock reaches the unit's flops through it (ideal before clock-tree
synthesis). The enables are harness ports with the 20% input delay of their clock; in
``acg_top`` they come from the register block's CG_EN logic (synchronized CG_EN bits ORed
with the reset hold; the DMA's core-side enable is the core-domain copy of its bit).

Every exception of the SDC and its reason:

``set_clock_groups -asynchronous -allow_paths``, one group per clock
   The three clocks come from independent sources: no crossing can be timed as a
   synchronous transfer. ``-allow_paths`` keeps the crossing paths for the bounds below
   (OpenSTA otherwise drops them ahead of any exception).

``set_max_delay -ignore_clock_latency`` per ordered pair of clocks, the smaller period
   Every crossing goes through a common cell: gray-coded FIFO pointers into two-flop
   synchronizers, FIFO storage read only after its pointer has crossed, bridge payload held
   while the request or acknowledge level crosses. The data path (clock latency ignored, as
   ``-datapath_only`` elsewhere) is bounded by one destination period and no more than one
   source period, so two gray-code steps cannot overtake each other and held data settles
   before the level that qualifies it.

``set_false_path -hold`` between the clocks
   No hold relation exists between asynchronous clocks; a synchronizer accepts any arrival
   time.

``set_false_path -from time_capture_i``
   Asynchronous strobe; it drives only the two-flop synchronizer of the time base.

``set_false_path -from qreqn_i``
   Asynchronous by the Q-Channel protocol; it drives only the two-flop synchronizer of the
   Q-Channel controller.

``set_false_path -from`` the three reset inputs
   The reset requests assert asynchronously and drive only the asynchronous clear of the
   reset synchronizers, which re-time the release.

``set_case_analysis 0 test_mode_i``
   Functional mode: test mode is tied low in operation (scan timing is a separate mode,
   not constrained here).

Measured per unit by ``make synth SYN_CFG=main SYN_UNITS=<unit>`` (one run each, on the
tree of its time; the lane and acq_pi rows predate later changes of those units): cells after
the floorplan stage, flops, RAM macro tiles and the worst setup slack per clock at the slow
corner in ps (total negative slack 0 unless stated). The paths that fail and the sizes over
their targets are in the known-issues chapter; the README gives the summary.

==========  =======  ======  ======  ===================================================
unit        cells    flops   macros  worst setup slack (ps)
==========  =======  ======  ======  ===================================================
fe          127,734  8,021   18      sample +7,584, core +1,723, crossings +2,165
timebase    1,134    197     0       sample +9,387
sbuf        67,611   8,171   32      sample +9,464, core +608, crossings +1,362,
                                     gate enable +1,900
lane        69,787   6,146   0       core +572, gate enables +1,531 and +2,286
codegen     52,944   3,535   0       core -1.8 (total -4.0), inside the lane run
code_ram    930      170     4       core +1,323
chan        133,060  12,033  50      core +404
sched       81,092   10,936  24      core +524
trk         125,063  18,075  94      core +421
lock        76,009   10,391  11      core +784
jobq        11,225   2,064   2       core +1,140
dma         61,953   10,490  14      core +1,493, bus +1,251, crossings +2,020,
                                     gate enables +1,900 (core) and +1,945 (bus)
regs        4,585    1,057   0       sample +9,544, core +1,697, bus +1,525,
                                     crossings +1,855
pwr_core    3,270    364     0       core +1,263
acq_sec     9,103    247     0       core +1,178 (one of 16)
acq_rot     22,816   800     0       core +932 (one of 16)
acq_code    168,747  14,120  0       core +813
acq_ctl     48,480   5,816   0       core +806
acq_blk     10,783   2,293   0       core +1,162
acq_ho      13,379   730     0       core +832
acq_rd      33,815   2,689   0       core +593
acq_peak    77,923   7,092   0       core +412
acq_pi      491,478  78,477  1,216   core +366 (before the read bank was selected by the
                                     caller)
acq_pi_sec  31,293   4,901   76      core +366 (one of 16)
acq_dump    18,505   2,336   0       core +1,257
acq_regs    21,120   2,965   0       core +1,223
==========  =======  ======  ======  ===================================================

Layout
------

``make pnr UNIT=<unit> SYN_CFG=small`` runs the stock OpenROAD flow scripts (``FLOW_HOME``,
platform asap7) on one unit of the smallest configuration from synthesis to the final
reports: floorplan, placement, clock-tree synthesis, global and detailed routing, fill and
parasitic estimate. It reads the same ``syn/config.mk`` (its layout settings are in
``syn/pnr.mk``, which it includes) and the same ``syn/acg_top.sdc`` as ``make synth``: the
three clocks at their stated periods and delays of 20% of the period on every port. The
flow works in ``build/pnr/small``; ``PNR_CORES`` (default 4) sets the threads of each
OpenROAD step. ``UNIT=top`` lays out ``acg_top`` whole.

Layout settings and their reasons are in ``syn/pnr.mk``: core utilization 40%, placement
density 0.55, RAM macros placed by the flow's macro placer with a 2 um halo. The flow
repairs and reports setup and hold at both corners, slow (WC: SS libraries, 0.63 V, 100 C)
and fast (BC: FF libraries, 0.77 V, 25 C).

After the flow, ``syn/acg_pnr_report.py`` prints, per path group (one per clock,
``asynchronous`` for the recovery and removal checks of the reset flops, ``cdc`` for the
bounded crossings) and corner, the worst and total negative setup and hold slack, then the
cells, cell area and utilization, the detailed router's DRC count, the antenna violations
and the total power at each corner (the flow's default switching activity). The target fails
on a missing report or an unparsed line, and exits non-zero when a slack is negative or a
DRC or antenna violation remains. Netlists, layouts and logs stay in ``build/``.

Measured figures per unit are in the README (section *Measured results*) and the units not yet
laid out are listed in the known-issues chapter.

Status
------

``acg_top`` (``rtl/top``) instantiates the reset synchronizers, the time base, the front-end
conditioners, the band buffers, the register block with its interrupt and Q-Channel
controllers, and the results DMA, in both shipped configurations. The units listed as not
built in the known-issues chapter are not in it yet. The top-level tests that run today are
test_top_smp (sample path) and test_regs (registers in the three domains).
