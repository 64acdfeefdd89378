Architecture
============

Acadia-GNSS is a multi-constellation, dual-band GNSS receiver baseband: GPS L1 C/A and
Galileo E1 OS BOC(1,1) on the first band, GPS L5 and Galileo E5a on the second. It takes
2- or 4-bit complex samples from up to four RF ports, tracks up to 128 channels of eight
correlator fingers on time-multiplexed correlator lanes, acquires signals with a 2,048-tap
group correlator and hands confirmed peaks to free channels in hardware, closes the carrier
and code loops in hardware, detects lock, C/N0, data-bit and secondary-code timing, and writes
its results to system memory through an AXI4 DMA. Navigation software runs on the host.

The signal processing follows two reference documents, cited by title and section:

* V. Eerola, *Design and Silicon Area Optimization of Time-Domain GNSS Receiver Baseband
  Architectures* (the correlator thesis): post-correlation integration (section 4.1), the
  rearranged time-multiplexed correlator (4.2.3), correlator finger functions (4.2.4, Tables
  9 and 10), post-integration and input decimation to a multiple of the chip rate (4.3.4,
  4.3.5) and the group correlator (4.4, Figures 24 to 29).
* J. G. Leon Huaca, *Doppler-effect mitigation algorithm for GPS receivers on FPGA* (the
  tracking-loop thesis, in Spanish): integration, Costas and frequency discriminators, the
  FLL-assisted loop filter, the DLL, lock and C/N0 detectors, the false-lock detector,
  bit-transition energy search and demodulation (chapter III, sections 3.3 to 3.9).

This chapter is the block's architecture. Bit-exact formats are in *Numeric formats and
record layouts*, unit internals in the unit chapters, registers in *Register map*, and
integration rules in *Integration*.

.. contents::
   :local:

Block diagram
-------------

::

   sample 81.84 MHz   | core 409.2 MHz                                          | bus 400 MHz
                      |                                                         |
   RF port p          |                    +----> [lane 0] <--- [codegen]       |
   --> [fe] p --------+-FIFO--> [sbuf] ----+----> [lane 1] <--- code RAM        |
       unpack, blank  |         band       |        |  |  ^                     |
       IF mix         |         buffers    | slot   |  |  | context             |
       decimate       |                    | [sched]+  |  +----- [chan]         |
       requantize     |                    |    ^      |           ^  ^         |
       AGC, pack      |                    |    |      v close NCO |  | handover|
   tcap               |                    |    +--- [trk] --------+  |         |
   --> [timebase]     |                    |           |  <--> [lock] |         |
                      |                    |           | records      |         |
                      |                    +--> [acq] --> [jobq] -----+         |
                      |                    +--> snapshot                        |
                      |                                                         |
                      | records (trk, jobq, acq, snapshot) -> staging 0..3 -----+-FIFO--> [dma] --> AXI4
                      |                                                         |
   registers <--------+-bridge-------------------------------------- bridge ----+- [regs] <-- AXI4-Lite
                      |                                                         |  irq, Q-Channel

Clock domains and crossings
---------------------------

============ ====================== ===============================================================
Domain       Clock (ASAP7 target)   Holds
============ ====================== ===============================================================
sample       81.84 MHz, from the    front-end conditioners, sample time base, time capture, AGC
             front end              histograms
core         409.2 MHz              sample buffer, code generators, lanes, scheduler, channel
                                    state, loop engine, lock unit, acquisition, job queue,
                                    handover, record staging, core power controller
bus          400 MHz                AXI4-Lite subordinate and register decode, DMA engine and AXI4
                                    manager, interrupt controller, Q-Channel device
============ ====================== ===============================================================

The three clocks are asynchronous to one another (the core clock is five times the sample
clock nominally, but no design relies on it). Every crossing uses a common cell: gray-coded
asynchronous FIFOs (sample words into the core, record beats into the bus domain), two-flop
level synchronizers (static configuration, status, clock-gate enables, quiesce levels),
pulse synchronizers (events) and register bridges (one register access at a time from the bus
into the sample or the core domain). Each domain has its own active-low asynchronous reset,
released through a reset synchronizer in the domain. The full crossing list is in the chapter
*Integration*.

Units
-----

=============== =================================================== ==============================
Folder          Unit                                                Chapter
=============== =================================================== ==============================
rtl/common      package, CDC cells, FIFOs, arbiters, RAM and clock- Common cells
                gate wrappers, CORDIC, divider, leading-zero count
rtl/fe          front-end conditioner (one per port), time base     Front-end conditioner and
                                                                    sample time base
rtl/sbuf        sample buffer: band buffers, readers                Sample buffer
rtl/codegen     code generators (one per lane, one per acquisition  Code generator
                code group), memory-code RAM
rtl/lane        correlator lanes                                    Correlator lane
rtl/chan        channel state, shadow banks, ownership, handover    Channel state
                target
rtl/sched       channel scheduler                                   Channel scheduler
rtl/trk         tracking-loop engine, epoch records                 Tracking-loop engine
rtl/lock        lock, C/N0, bit and secondary-code sync, symbols    Lock, C/N0 and bit-sync unit
rtl/acq         group-correlator acquisition engine                 Group-correlator acquisition
                                                                    engine
rtl/jobq        job queue and handover                              Acquisition job queue and
                                                                    handover
rtl/dma         results DMA                                         Results DMA
rtl/regs        registers, interrupts, Q-Channel, power control     Registers, interrupts and
                                                                    Q-Channel; Power control
rtl/top         ``acg_top``: instances and wiring only              Integration
=============== =================================================== ==============================

Top-level ports
---------------

``acg_top`` (chapter *Integration* for the instantiation):

=================== ==== ======================================= ==============================
Port                Dir  Type / width                            Function
=================== ==== ======================================= ==============================
clk_smp_i           in   1                                       sample clock
rst_smp_ni          in   1                                       sample-domain reset
clk_core_i          in   1                                       core clock
rst_core_ni         in   1                                       core-domain reset
clk_bus_i           in   1                                       bus clock
rst_bus_ni          in   1                                       bus-domain reset
test_mode_i         in   1                                       forces clock gates open,
                                                                 resets pass through
rf_valid_i          in   [NUM_PORTS-1:0]                         sample valid per port
rf_i_i, rf_q_i      in   [NUM_PORTS-1:0][3:0]                    sign/magnitude I and Q (2-bit
                                                                 format on bits [3:2])
axil_req_i          in   ``axil_req_t``                          AXI4-Lite subordinate, 32-bit
axil_rsp_o          out  ``axil_rsp_t``
axi_req_o           out  ``axi_req_t``                           AXI4 manager, write channels
axi_rsp_i           in   ``axi_rsp_t``                           only, 128-bit data, 40-bit
                                                                 address, 2-bit ID
time_capture_i      in   1                                       time-capture strobe
                                                                 (asynchronous)
qreqn_i             in   1                                       Q-Channel QREQn
qacceptn_o          out  1                                       QACCEPTn
qdeny_o             out  1                                       QDENY
qactive_o           out  1                                       QACTIVE
irq_o               out  [3:0]                                   level interrupts: job done,
                                                                 ring threshold, lock change,
                                                                 error (``acg_pkg::acg_irq_e``)
=================== ==== ======================================= ==============================

The bus ports are request/response structs passed as type parameters; the configuration is
one struct parameter ``CFG``.

Configurations
--------------

From ``acg_pkg`` (``ACG_CFG_MAIN``, ``ACG_CFG_SMALL``):

=========================== ============================== ==============================
Parameter                   main (handset dual-band)       smallest (wearable L1)
=========================== ============================== ==============================
RF ports, band buffers      4, 4-bit samples               1, 2-bit samples
band buffer                 8,192 words of 8 samples, 4    2,048 words, 1 bank
                            banks (3.2 ms at 20.46 Msps,
                            16 ms at 4.092 Msps)
front-end filter taps per   16, decimation up to 32        8, decimation up to 32
phase
channels x fingers          128 x 8                        8 x 4
lanes x samples a cycle     2 x 8                          1 x 4
memory-code slots           64 x 4,096 chips               4 x 4,096 chips
acquisition                 16 sections x 128 taps, 8      2 sections x 64 taps, 4 bins
                            Doppler bins
integration memory          256 KiB                        8 KiB
DMA staging per ring        64 beats                       16 beats
RAM macros (arrays above    399 (Integration chapter)      106 in 33 RAMs (the requirements
4,096 bits)                                                name eight; known issues)
=========================== ============================== ==============================

Both configurations are shipped, linted, elaborated and tested; the main configuration is
synthesized and timed, the smallest goes through place and route.

Sample path
-----------

The sample path is never back-pressured. Each port's conditioner (sample clock) unpacks the
samples, blanks pulses, translates the IF, decimates with a polyphase filter to the run-time
channel rate (81.84 Msps divided by 4 .. 32: 20.46 Msps for L5/E5a, 4.092 Msps for L1/E1),
requantizes to the stored width, collects AGC histograms and packs eight samples into a word
with the time tag of its first sample. Words cross into the core through an asynchronous
FIFO; a word that finds the FIFO full is dropped, counted, and marks the stream discontinuous.

Interference. Between blanking and the IF mixer each port has a cascade of adaptive complex
notch filters (two in the main configuration, one in the smallest), first-order with a zero on
the unit circle and a programmable pole contraction, each tracking its tone with a block
sign-LMS loop on its 32-bit frequency word and a serial CORDIC for the coefficient. A spectrum
monitor beside them (an N-point radix-2 transform of the blanked samples over one RAM, N = 256
main, 64 smallest, power averaged over a programmable count) reports the four strongest local
maxima against the floor; notches in automatic mode engage on a detected bin and release with
hysteresis, or are forced by the host. A wideband jamming indicator watches the output
histogram's power against a slow reference. Each port raises an interference cause on the
error interrupt, and a spectrum dump crosses into the core through an asynchronous FIFO and
goes out as records on the snapshot ring. With no notch engaged the sample path is
bit-identical to the path without notches.

Each band buffer (core clock) keeps a 48-bit write sample index, wider than the buffer, so a
sample index is never ambiguous. Readers (lanes, acquisition, snapshot) address samples by
index at any offset; a word not yet written is waited for, a word overwritten or spanning a
discontinuity comes back as overrun and ends the stream. The SRAM is single-port, banked by
word address, with absolute write priority and per-reader prefetch. The time base counts
sample-clock cycles in 64 bits; the time-capture strobe latches it; each band records its
segment base time and decimation so that any band sample index maps to sample-clock time.

Tracking path
-------------

Slot. The scheduler grants a lane a *slot*: one channel, its band, a start sample index and a
number of buffer words. A channel is eligible when its estimated epoch boundary is already in
the buffer, or at least SLOT_MIN words wait; among eligible channels the scheduler picks the
earliest epoch deadline (the sample-clock time at which the channel's boundary sample
arrived), with a pipelined comparator tree over per-channel deadline registers, one slot
ahead of each lane. A slot holds at most SLOT_MAX words and ends one margin word after the
estimated boundary; the lane ends it exactly at the boundary. A channel that falls more than
the buffer depth minus a margin behind its writer receives an overrun slot instead: its epoch
closes with the OVERRUN flag and it stops. It is never fed stale samples (the buffer also
checks every word).

Context. Each lane holds an active context, a prefetched next context and a write-back
context. The channel unit's state RAM holds every channel's dynamic context (NCO phases and
words, code-generator window and LFSR states, secondary index, finger accumulators, read
pointer); its configuration RAM holds the active configuration and a shadow bank per
channel. The next context is loaded while the active slot runs, so consecutive slots of
different channels run with no idle cycle in the lane; the sample buffer's stream restart
(about 9 cycles per slot) is the only gap, and is part of the busy budget.

Lane pipeline, five stages, one word a cycle (8 samples in the main configuration, 4 in the
smallest):

1. sample alignment (in the buffer's reader) and replica generation for the word's sample
   instants: code NCO, chip window, 16-position delay line, BOC and secondary signs, finger
   functions with weights 0, +-1, +-2 over up to four positions (three cycles in the code
   generator);
2. code wipe-off: every finger's replica multiplies every sample;
3. pre-integration over the word per finger: decimation by 8 (or 4);
4. carrier mixing of each finger's sum by one sin/cos value from the carrier NCO at the
   word's centre;
5. per-finger accumulation (32-bit, saturating).

The code epoch can roll over inside a word: the code generator finds the boundary sample,
the samples from it on are masked, the epoch closes and the slot ends there; the channel's
next slot starts at the boundary sample.

Epoch close. The lane sends the epoch-close message (channel, generation, finger sums, NCO
words, and the time tag: the boundary sample index with the code phase at that sample) to the
loop engine and writes the context back. The channel is not eligible again until the engine
has written back its NCO words. The engine is one pipeline with an initiation interval of 8
cycles and 150 cycles from issue to write-back, so every channel's write-back lands within
1,188 cycles of its epoch close even when all 128 channels close together (target 1,500).
Division and atan2 are pipelined common cells. The engine hands the prompt and the DLL output
to the lock unit (fixed latency 96 cycles), joins its result, writes the NCO words back and
emits the epoch record.

Shadow rule. NCO and configuration updates take effect only at the channel's epoch boundary,
through shadow registers:

* The host writes a channel's shadow bank and requests the update (CMD.UPDATE). While the
  request is pending the shadow bank refuses writes, so the bank cannot change between the
  request and its application.
* The boundary of a channel is the cycle in which the channel unit accepts the first
  write-back beat of the slot that closed the epoch. In that cycle the unit captures the
  pending flag as registered at the start of the cycle. **An update request answered in the
  same cycle as the boundary is applied at the next boundary**; one answered in any earlier
  cycle is applied at this boundary.
* A captured request is applied whole at the channel's next context load, which starts the
  epoch that begins at the boundary sample: the shadow bank is copied to the active bank,
  then the engine's NCO words (or the host's words under override) are applied.
* The loop engine's write-back goes to the channel's NCO shadow and is applied at the same
  epoch start. The engine processes the closed epoch with the configuration that was active
  during it.

Ordering. A channel has at most one epoch in the engine at a time; records of a channel are
emitted in epoch order and their time tags (boundary sample indices) never decrease within a
channel generation: each record's tag is above the previous one's, except that an OVERRUN
record of an epoch that took no sample repeats the previous tag. A generation starts with
every start or handover and is carried in every record; a channel reused after a release
starts a new generation at a start index that software or the handover chooses.

Acquisition
-----------

Jobs are descriptors in an on-chip ring (codes, code-phase range, Doppler centre and range,
dwell, coherent and non-coherent counts, start sample, priority, flags such as handover on
confirmation and map dump), written by the host through the register window. The engine reads
a band buffer from the job's start sample as fast as it computes, up to the writer; it
decimates to a programmed number of samples per chip with a code-rate NCO (integrate and
dump) and removes the pass's Doppler centre with a coarse carrier NCO. A data block of 128
samples, double-buffered, is shared by all sections; the code replica shifts one sample a
cycle through one code holding register per section, with phases swept in descending order so
the chain runs continuously from block to block. Each of the 16 sections produces one partial
correlation a cycle: 2,048 sample-by-chip products per core cycle. Sections are grouped: one
code over 2,048 phases, or up to 16 codes over 128 phases each.

Each section's partial correlation goes through the Doppler bin mixer bank (8 bins) into the
post-integrator: coherent accumulation per phase and bin, then amplitude detection and
non-coherent accumulation. The integration memory (256 KiB) is two pass buffers, so one pass
computes while the previous one is searched and dumped. Peak search keeps a list of the
eight highest distinct peaks (at most one entry per programmable exclusion zone of code cells
and bins), each code group's best cell and a noise-floor sum; a peak above the programmed
ratio is confirmed by an automatic verification dwell. The engine is busy at least 90% of a job's cycles (block loads, chain
preloads and peak searches overlap the computation).

Job queue and handover
----------------------

The job queue starts the highest-priority pending job, oldest first among equals. A confirmed
peak with handover enabled takes the lowest free channel from the free pool in one atomic step
of the channel unit's ownership arbiter, which also serves host claim and release, so a
handover racing a host release has one defined winner and never leaves a channel
half-initialized. The channel starts at the most recent epoch start of the peak's code still
in the buffer, with the peak's carrier word and the aided code rate; its first prompt
accumulation follows confirmation within at most 3,422 cycles, against a target of one epoch
plus 200 cycles.

Results DMA and records
-----------------------

Four rings in system memory, one AXI ID each: 0 epoch records (8 beats each), 1 acquisition
results (8 beats), 2 correlation-map dumps, 3 snapshots. Producers write whole records into
per-ring staging in the core domain; a record that does not fit is dropped whole and counted,
so no producer waits on the bus. The bus side packs records into INCR bursts (never across a
4 KiB boundary or the ring's end), keeps several bursts outstanding per ring, lets AW run
ahead of W, and sends W data in AW order with no bubble. A ring's write index, and anything
that exposes it, advances only over records whose bursts all have an OKAY response. SLVERR or
DECERR stops that ring only: it logs the failing burst, raises the error interrupt, collects
its outstanding responses and drops its later records until software restarts it.

Registers, interrupts and power
-------------------------------

The AXI4-Lite subordinate decodes in the bus domain; bus-domain registers answer directly,
core and sample registers go through the register bridges; unmapped addresses answer SLVERR.
Channel registers are windows onto the channel RAMs, arbitrated against context traffic.
Interrupts are four level outputs from sticky status bits with enables and write-one-to-clear.

Clock gates (wrapper cells) exist per unit and per lane; a channel that is not running is
never loaded. The duty-cycled tracking idle parks the lanes for a programmed number of epochs
and propagates every channel's NCO phases across the gap so tracking resumes without
reacquisition. Q-Channel quiesce: the sequence starts no new job, lets every open epoch
complete, parks the lanes, drains the DMA (an errored ring collects its responses and counts
its pending records as dropped) and then accepts.

Status
------

Built and wired into ``acg_top`` (see the test plan for what has been tested and the known
issues for what fails): common cells, front end and time base, sample buffer, code generator
with the memory-code RAM, correlator lanes, channel unit, scheduler, loop engine, results
DMA (rings 0 to 3), registers with the interrupt controller and the Q-Channel device, the
unit clock gates, the core power controller (duty-cycled idle and the core side of the
quiesce, with the parked lane gating), the lane idle gating, lock unit, acquisition engine,
job queue and handover, and snapshot capture. The reference model covers the sample path, the
code generator, the lane, the channel unit, the scheduler, the loop engine, the lock unit, the
acquisition engine, the job queue, the power controller's propagation and snapshot capture.
