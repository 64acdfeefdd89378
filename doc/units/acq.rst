Group-correlator acquisition engine
===================================

The acquisition engine (``rtl/acq``, top module ``acg_acq``) searches code phase and Doppler
for the jobs that the job queue starts. It is a group correlator (Eerola, Design and Silicon
Area Optimization of Time-Domain GNSS Receiver Baseband Architectures, section 4.4, Figures 24
to 29) followed by a Doppler mixer bank and a post-integrator with coherent and non-coherent
memories (same thesis, sections 4.1 and 4.3.4, Figures 10 and 21), a peak list and a
verification dwell. This chapter fixes the interfaces, the module split and the budgets; the
numeric formats are in the chapter *Numeric formats and record layouts*, section *Acquisition
engine*.

.. contents::
   :local:

Function
--------

* Input reader (sample-buffer read port ``num_lanes``): reads the job's band from its start
  sample as fast as the engine computes, up to the writer; decimates to SPC samples per chip
  with a code-rate NCO (integrate-and-dump: same thesis, section 4.3.5, Figure 22); removes
  the pass's Doppler centre with a coarse carrier NCO; requantizes to the correlator's sample
  width. A pass is read as read commands of up to 64 words; every command of a pass after its
  first is a continuation (``cont = 1``, ``acg_pkg``, sample-buffer read ports), so a segment
  start at a later command's first sample ends the read with an overrun word as one inside a
  command does, and the job ends with STATUS 6 wherever a discontinuity lies in the read. The
  first command of each pass has ``cont = 0``: a pass that starts at a segment base is not
  affected.
* Data block register of 128 samples (``acq_taps`` in general), double-buffered, shared by all
  sections.
* Code chain: one code holding register per section, fed by a code feeder
  (``acg_code_feed``, code generator chapter) per section group; the replica shifts one
  sample a cycle; phases are swept in descending order so the chain runs continuously from
  one block to the next (same thesis, section 4.4.1). With SEC_EN each section wipes its
  feeder's samples by the secondary chip of their primary period (formats chapter, section
  *Acquisition engine*, secondary code), so a coherent interval may span several primary
  periods of a pilot code. Each code group has its own secondary code, length and start chip
  (group 0 from the descriptor and ACQ_SEC_CODE 0, group g >= 1 from ACQ_SEC_CFG g and
  ACQ_SEC_CODE g), so one job can search groups of satellites with different secondary codes
  (E1-C, L5-Q and E5a-Q).
* Sections: ``acq_sections`` x ``acq_taps`` taps; each section produces one partial
  correlation (the sum of ``acq_taps`` sample-by-chip products) a cycle. Grouping: one code
  over all phases of all sections, or up to ``acq_sections`` codes over ``acq_taps`` phases
  each (group sizes 1, 2, 4, ... sections).
* Doppler mixer bank: ``acq_bins`` bin NCOs shared by all sections, one rotation per bin and
  section a cycle.
* Post-integrator: coherent accumulation per phase and bin over the coherent interval, then
  amplitude detection and non-coherent accumulation; two pass buffers, so one pass computes
  while the previous one is searched and dumped.
* Peak search: the distinct peak list L of the job (at most eight entries, no two in one
  exclusion zone), built from the cells at or above each step's threshold in visiting order
  (section *Peak search* below), the group bests, the noise floor sum, detection by a ratio to
  the floor, confirmation by an automatic verification dwell around the peak.
* For a confirmed peak with handover: the most recent code epoch start of the peak that is
  still in the buffer, tracked incrementally as the writer advances, with the peak's carrier
  word and the aided code step, for the job queue's handover request.
* Optional correlation-map dump on ring 2, read from a pass buffer by a dump unit beside the
  search (section *Map dump* below): the last search pass's dump runs after the job's result,
  while the next job computes into the other pass buffer.

Modules
-------

==================== ===========================================================================
Module               Function
==================== ===========================================================================
acg_acq              top: datapath, post-integrator, search, control, registers
acg_acq_dp           datapath wrapper: reader, data block, code registers, sections, bin mixers
acg_acq_rd           input reader, 8 pipeline stages: read commands, code-rate NCO, coarse carrier
                     removal, integrate and dump; up to 8 decimated samples a cycle, compacted,
                     into the block loader
acg_acq_rd_cmd       (in acg_acq_rd) read-command sequencer: pass state, 64-word streams (shorter
                     near the pass end, from a bound of the samples still needed), every one
                     after the pass's first a continuation, at most two open, cancelled at every
                     pass end; the reader's wait for the writer
acg_acq_rd_nco       (in acg_acq_rd) code-rate NCO, stages 0 to 2: dumps (one at most per input
                     sample), their ranks in the word, block count and the next block's theta1,
                     the pass end with its end state, overrun of a needed word
acg_acq_rd_car       (in acg_acq_rd) coarse carrier removal, stages 0 to 2: sample levels,
                     carrier phase, the 64-entry COS/SIN table, mixing
acg_acq_rd_iad       (in acg_acq_rd) integrate and dump, stages 3 to 7: prefix sums in the word,
                     sums across words, requantization, compaction, output register
acg_acq_blk          double-buffered data block (N complex 4-bit samples) with the block's
                     ``theta1``; swaps when the computing block ends and the next one is full
acg_acq_code         S code feeders (``acg_code_feed``), the code holding registers (N replica
                     samples each, one shift a cycle), the secondary-code wipe-off (a copy
                     of each feeder's position, its secondary index and the chips of the
                     present and next index, renewed by one shared round-robin lookup into
                     the group's code row) and the feeders' code-RAM arbiter
acg_acq_sec          one section: N products of a 4-bit sample by a replica sign, pipelined
                     adder trees for I and Q (one partial correlation a cycle)
acg_acq_bin          bin phases ``beta * theta1`` and the S x B rotations with the 64-entry table
acg_acq_pi           post-integrator: the S sections, the clamp flags per pass buffer and
                     ``pi_done`` (section *Post-integrator* below)
acg_acq_pi_sec       (in acg_acq_pi) one section: its own copy of the beat control, its banks
                     (two parity banks per pass buffer, main), bank requests and addresses,
                     read-modify-write pipeline and search read data; a synthesis unit of
                     its own (acq_pi_sec)
acg_acq_post         post-integrator, pass search and map dump, and the pass-buffer read port
                     they share (the search first)
acg_acq_peak         pass search: sequencing, section phase offsets, fold; it ignores
                     MAP_DUMP (the map is acg_acq_dump's)
acg_acq_peak_scan    (in acg_acq_peak) read port, step filter against the step threshold half
                     a word a cycle, candidate queue, threshold FIFO, SRCH_STALL
acg_acq_peak_ins     (in acg_acq_peak) inserter of the distinct peak list L
acg_acq_peak_sum     (in acg_acq_peak) noise sums SUM and CNT
acg_acq_peak_best    (in acg_acq_peak) section bests, group bests, the job's best entry
acg_acq_peak_vfy     (in acg_acq_peak) winner of the verification search
acg_acq_dump         map dump of one search pass: reads one section's words, four (one record)
                     every 1 + B cycles, section after section, pausing while the search holds
                     the read port
acg_acq_map          map-dump records: 1 + B beats per four words
acg_acq_ho           three handover trackers (epoch start of the candidate phases)
acg_acq_ctl          control: job latch, job set-up, pass sequencing, final computations, job
                     sequencer, handover selection and result
acg_acq_jlat         (in acg_acq_ctl) job latch: the descriptor, its start sample and the
                     settings registers the job reads, latched at acceptance; the job's peak list
                     settings in the search command
acg_acq_jseq         (in acg_acq_ctl) job sequencer: the job state (``acg_acq_jst_e``), the
                     verification dwell's steps, abort and overrun to the drain, STATUS
acg_acq_hosel        (in acg_acq_ctl) handover selection: tracker start and stop, the wait for
                     the trackers, the winner's tracker values, HO_VALID
acg_acq_res          (in acg_acq_ctl) result record, cycle counters, status outputs
acg_acq_pseq         (in acg_acq_ctl) pass and search sequencing: pass buffers, the pass
                     bookkeeping, the search passes' window and carrier recurrences, the pass
                     and search commands
acg_acq_jset         (in acg_acq_ctl) job checks, derived sizes (LC, DS, NW, G N, pass count),
                     N mod LC and G N mod LC, the MP mod LC count; per code group SL,
                     SEC_START and the quotients modulo SL
acg_acq_pcmd         (in acg_acq_ctl) pass-command builder: section feeder starts and their
                     secondary indices, one section a cycle, the group's code overrides
acg_acq_fin          (in acg_acq_ctl) noise and ratio divisions (one ``acg_div_iter`` unit), carrier
                     words of the peaks, verification start phases, HO_STEP product
acg_acq_regs         engine registers
==================== ===========================================================================

Internal interfaces (``rtl/acq/acg_acq_pkg.sv``):

* Pass command, control to datapath (``acg_acq_pass_t``, valid/ready; ready only while the
  datapath is idle): band, first input sample, decimation residue and step, carrier word,
  bin step, RQ_SHIFT, COH, NONCOH, pass buffer, one ``acg_feed_init_t`` per section (code
  fields with the group's overrides, SPC and the section's first replica sample) and the
  secondary code (``acg_acq_sec_t``: SEC_EN; the job's latched code rows, 128 bits per code
  group; per section its code group, that group's SL and the secondary index of its first
  replica sample). The code rows are the control's per-job latch, unchanged from the job's
  acceptance to its result, so the code chain reads them during the pass instead of copying
  them.
* Datapath result: ``pass_done`` (one cycle, after the pass's last partial correlation) with
  the reader's end state (next input sample and residue after the last dump), ``overrun``
  (one cycle: a word with overrun was read; the job ends with STATUS 6), ``wait`` (level:
  the reader waits for the writer), ``abort`` input (flushes the datapath in a few cycles; the
  control never raises it together with a pass command, asserted in ``acg_acq_dp``).
* Post-integrator stream (``acg_acq_pi_t`` plus the S x B rotated values, valid only): within
  a block valid is high on N consecutive cycles, j = 0 .. N - 1; a block starts only in a
  cycle in which the free-running parity toggle of ``acg_acq_dp`` is 0, so phase j is always
  presented in a cycle of parity j mod 2 and the post-integrator's single-port parity banks
  read on one parity and write on the other (write latency odd). Flags per block: first and
  last block of a coherent interval, first and last interval of the pass, pass buffer.
* Post-integrator to search: ``pi_done`` (the pass buffer's last write is done); the search
  reads a pass buffer word by word (one word of B cells a cycle per section, all sections at
  once) while the other pass buffer computes (main), or after the pass (smallest, both buffers
  in one bank). The map dump reads the same port (one section's words, four every 1 + B
  cycles) in the cycles the search leaves free.
* Map dump to control: ``dump_busy`` and the dump's pass buffer ``dump_pbuf`` (no pass is
  issued into it while busy; into no buffer while busy with shared banks); to the registers:
  ``dump_busy`` and ``dump_done`` (one cycle, with the dump's JOB_ID and PASS).
* Inside the input reader: a word in stage 2 (``acg_acq_rd_tag_t``, from ``acg_acq_rd_nco`` to
  ``acg_acq_rd_iad``: its dumps, their ranks, the block end and the next block's theta1),
  beside the carrier-removed samples of ``acg_acq_rd_car``; every stage moves with the output
  register's ``adv`` (no valid/ready between the parts).
* Inside the control: the job state (``acg_acq_jst_e``) of ``acg_acq_jseq``, decoded by the
  other parts.

Control
-------

Job start. ``acg_acq_ctl`` takes a job while idle and latches (``acg_acq_jlat``) START_SIDX
(for START all ones the writer's ``wr_sidx`` of the job's band in the accepting cycle; with
BAND at or above ``num_ports`` the STATUS 7 record's START_SIDX is then undefined). The
job checks take two cycles (``acg_acq_jset``); a refused job gives its STATUS 7 result in the
next cycle without any read command. Then ``N mod LC`` and ``G N mod LC`` are formed by
restoring subtraction (7 cycles main, 3 smallest), and MP mod LC is counted (``N mod LC``
added once per block of a pass, one block a cycle, with a conditional subtraction) while the
first pass runs. Beside them, for every code group g, the quotients ``N div LC`` and
``G N div LC`` modulo SL_g (the group's SEC_LEN, 1 without SEC_EN) come from the restoring
steps' quotient bits (one conditional subtraction of SL_g per step and group), and
``floor(MP / LC) mod SL_g`` from the MP count's wraps (one per block and group): S small
reductions each, no divide. The secondary check (SEC_START_g >= SL_g for a group g < NG,
STATUS 7) is one of the job checks.

Passes. Pass p (``p = d NW + w``) uses pass buffer ``P0 xor (p mod 2)``, where ``P0`` is the
buffer after the previous job's last search pass (0 after reset), so a job starts in the buffer
that the previous job's last map dump does not read. The pass-command builder
(``acg_acq_pcmd``) forms each section's first replica sample ``(PHASE_START + W + r N) mod LC``
one section a cycle (``u = u_prev + (N mod LC)``, one conditional subtraction) while the
previous pass computes, and holds the command; the window start advances by ``G N mod LC`` and
the carrier word by ``B DOP_STEP`` (no multiply, no modulo operator). The secondary index of
each first replica sample follows the same recurrences, per code group g: the window's index
of every group (S registers, each from SEC_START_g at window 0) advances by ``(G N div LC) mod
SL_g`` plus one if the window start wraps past LC, a section's by ``(N div LC) mod SL_g`` plus
one if its start wraps (one conditional subtraction of SL_g each, the group's terms selected
by the section being built); the verification pass's index is that of ``PHASE_START + ph -
1`` in the best entry's group g (SEC_START_g - 1, SEC_START_g or SEC_START_g + 1 modulo
SL_g) plus ``floor(MP / LC) mod SL_g`` plus the wrap of U0, and every section runs that
group's code row and SL_g. A pass is issued as soon
as the datapath is ready and its buffer is free: with ``split_pbuf`` the search of pass p - 2
is done (the search of pass p - 1 may run) and no dump reads the buffer, otherwise every
earlier search is done and no dump runs, so a search or a dump never overlaps a computation of
the same banks. The search of a pass is issued when its ``pi_done`` has come and
the previous search is done. The control asserts that no computation into a buffer overlaps
its search.

After the last search: NOISE, then RATIO of the best entry (35 cycles each, one ``acg_div_iter`` unit
with a 65-bit dividend), the entry's carrier word ``FW(p) + BIN DOP_STEP`` (``p div NW`` by
repeated subtraction, at most d cycles). Detection is ``RATIO >= DET``, which is exactly
``MAG * 256 >= DET * NOISE`` (DET is an integer; RATIO saturates only above 2^32 - 1).
Verification: start phases (4 cycles), the pass with all sections as one group running the
best entry's group code, its search, RATIO of the winner, confirmation ``RATIO_v >= CONF``.
Confirmed: the writer index is taken, the control waits until the trackers' position
(``pos_o`` of ``acg_acq_ho``) reaches it and forms HO_STEP (shift and add, 24 cycles), then
checks HO_VALID and gives the result. Overhead after the last search: about 75 cycles without
verification, about 120 cycles plus the verification pass with it.

Result fields. STATUS 0 and 1: the search's best entry with its CAR_FW and RATIO, the list L
with PEAKS, the group bests, SRCH_STALL, NOISE, SAT, NC_SAT; no handover values (HO_VALID 0,
values 0). STATUS 2: the best peak fields of the verification cell (SECTION stays the code
group of the search's best entry), the group's code in HO_MEM_SLOT, HO_L2_INIT and HO_L2_OUT
(memory code: slot MEM_SLOT + g and the descriptor's LFSR 2 fields; dual LFSR: MEM_SLOT and,
for g >= 1, ACQ_GRP_L2 g), and with HO_VALID the start values (otherwise HO_SIDX, HO_CP_FRAC,
HO_STEP and HO_FW are 0). STATUS 5, 6 and 7: STATUS, START_SIDX, CYC_BUSY, CYC_JOB and BLOCKS
only; every other field is 0. The map dump covers the search passes, not the verification pass.

Abort and overrun. ``abort_i`` during a job (not in the result cycle) aborts the datapath and
the search; a datapath overrun aborts the search (the datapath drops its pass itself). The
control then waits until the datapath is ready, every pass whose last partial correlation went
out has its ``pi_done``, the search is ready and the divider is empty, and gives the STATUS 5 or
6 result (the first cause wins; abort wins over an overrun in the same cycle). Every wait of the
control ends by a datapath, post-integrator or divider event that always comes, or by an abort;
there is no time-out.

Start and abort in one cycle. An abort or overrun wins over any start that meets it in its
cycle, in every part of the engine, so that the datapath, the reader and its read port, the
search and the divider are idle by the STATUS 5 or 6 result (a map dump already running
completes, section *Map dump*):

* the control issues no pass command and no search command in the cycle of an abort or
  overrun event, and the search and the map dump take no command in an abort cycle;
* the datapath registers the reader's start (one cycle after it accepts a pass), so an abort
  in the cycle after the acceptance reaches the reader together with that start: no part of
  the reader (``acg_acq_rd``) then loads the pass and its read-command sequencer stays idle;
  a pass start that waits in the sequencer's drain state is dropped by an abort as well
  (asserted: after an abort the sequencer neither prepares nor reads a pass);
* a final computation whose go meets an abort or overrun starts no division
  (``acg_acq_fin``), so the drain does not wait for it.

Cycle counters. CYC_BUSY counts the job's cycles with ``pi.valid`` (BLOCKS x N for a finished
job, asserted); CYC_WAIT the cycles with the reader's ``wait``, in which an open read stream
past the port's first-word latency delivers no word while the reader has room for one:
samples not yet written, or, with a single bank (smallest configuration), the bank serving
the writer or another port; CYC_JOB the cycles after the accepting cycle up to the cycle
before the result, less CYC_WAIT.

Settings latched per job. ACQ_GRP_L2, ACQ_SEC_CODE (all groups), ACQ_SEC_CFG, ACQ_CAR_AID,
ACQ_PEAK_CFG and ACQ_PEAK_FLOOR are latched in the cycle that accepts a job; the job's checks,
pass commands, its search, its result and HO_STEP use the latched values, so software may
write them for the next job while a job runs.

Secondary-code wipe-off in the code chain. A section's secondary index changes only when its
replica position wraps from LC - 1 to 0, at most once every LC >= 32 shifts. Each section keeps
the chip of its present index and of the next one; the feeder's sample is wiped by the present
chip (one flop on the feeder path), and at the wrap the next chip becomes the present one. One
lookup shared by all sections reads, for one section a cycle in round robin, the section's
group row of the job's codes (an S:1 multiplexer of 128 bits) and both chips (two 128:1
multiplexers); it renews a section within S <= 16 cycles, so before its next wrap (asserted:
no shift uses a chip the lookup has not read, no wrap finds its next chip stale). A result is
not written in a cycle in which that section wraps. After a pass command the code chain is
ready when the feeders are and, with SEC_EN, the lookup has visited every section (at most S
cycles, overlapped with the feeders' start).

Ports
-----

=================== ==== ============================== ==============================================
Port                Dir  Type                           Function
=================== ==== ============================== ==============================================
clk_i, rst_ni       in   1                              core clock (gated by CG_EN.ACQ), reset
sb_cmd_*, sb_data_* -    sample-buffer read port        port ``num_lanes`` of ``acg_sbuf``
wstat_i             in   ``acg_sbuf_wstat_t`` [NP-1:0]  writer status (waiting, overwrite check)
mem_*               -    code RAM client                acquisition port of ``acg_code_ram``
job_valid_i         in   1                              job start (job queue)
job_ready_o         out  1                              engine idle
job_i               in   ``acg_acq_job_t``              descriptor fields (job queue chapter)
abort_i             in   1                              abort the running job
res_valid_o         out  1                              job finished (valid only)
res_o               out  ``acg_acq_res_t``              status, best peak, list L and PEAKS,
                                                        group bests, SRCH_STALL, noise,
                                                        handover start values, cycle counters
map_o               out  ``acg_rec_beat_t``             correlation-map dump records (DMA ring 2)
reg_req_i           in   req_t                          register port, 0x70000 .. 0x77FFF
reg_rsp_o           out  rsp_t
=================== ==== ============================== ==============================================

``acg_acq_res_t`` carries the fields of the acquisition result record (formats chapter)
except JOB_ID and the handover fields that the job queue fills in.

Storage
-------

=================== ======================================= ======================= ==============
Array               Organization                            main                    smallest
=================== ======================================= ======================= ==============
integration memory  per section: 2 pass buffers x taps      16 x 2 x 128 x 8 x 64   8 KiB in
                    phases x bins x (coherent I, Q 2 x 16   bits = 256 KiB,         total
                    bits + non-coherent 32 bits); even and  single-port banks
                    odd phases in separate banks so that
                    one read-modify-write a cycle is
                    sustained with single-port RAMs
(organization)      built: per section one bank per phase   64 banks of 64 x 512,   4 banks of
                    parity and (more than two sections)     each 2 fakeram7_64x256  64 x 256 (both
                    pass buffer; a word is the B cells of   (128 macros)            pass buffers in
                    one phase (section *Post-integrator*)                           each bank), each
                                                                                    1 fakeram7_64x256
                                                                                    (4 macros)
data block          2 x taps x complex sample               flops                   flops
code holding regs   sections x taps samples                 flops                   flops
secondary codes     registers: S groups x 128 bits and      main 2,048 + 210 flops  256 + 14
                    SEC_CFG (7 + 7 bits, g >= 1); per-job   each (registers, latch) flops each
                    latch of the same; code chain: per      code chain 16 x 16
                    section group, SL, index, two chips,    flops; one 16:1 x 128
                    two flags; one shared lookup            and two 128:1
                                                            multiplexers
peak list           8 entries, candidate queue of 2 section flops                   flops
                    entries, threshold FIFO of 4, section
                    and group bests
=================== ======================================= ======================= ==============

Throughput and busy budget
--------------------------

* Partial correlations: ``acq_sections * acq_taps`` = 16 x 128 = 2,048 sample-by-chip
  products per core cycle (838 G products per second at 409.2 MHz), the target.
* Busy: the engine is busy in a cycle in which the sections compute partial correlations of
  the job (including the verification dwell); the job's cycles run from its start to its
  result. Cycles in which the reader waits for a word (CYC_WAIT, section *Control*) are
  counted separately and excluded (a job whose samples are buffered runs compute-bound; a job
  that outruns the writer is real-time bound and reports the wait). The target, at least 90%,
  is for a one-pass job of 64 blocks or more with noise-like data whose code feeders start
  within the C/A figure below.
* Overheads that are not overlapped: the code feeders' start (fast-forward to the sweep's
  first phase: at most 1,283 cycles for a 10,230-chip code, 132 for C/A), the first chain
  preload (``acq_taps`` = 128 cycles), the pipeline fill (about 40 cycles) and the last pass's
  search (section *Peak search*: at least 2 N + S + 7 = 279 cycles, main, plus the cycles its
  candidates need). Block loads, later chain preloads, pass buffer clears and the searches of
  earlier passes overlap computation: one search per job is exposed, not one per pass.
* A pass in which every cell is a candidate (all MAG equal, for example every decimated
  sample 0 after RQ_SHIFT) adds its candidates' search time: each section entry takes a
  cycle, so the scan takes S cycles a step, about N S = 2,048 a pass (main) instead of at least
  2 N = 256, and about 16,409 when every candidate is also inserted (section *Peak search*).
  A one-pass 64-block job of such data (acq_meas's job with RQ_SHIFT 15) is then about 77%
  busy (an estimate from these counts, not measured).
* Example, GPS C/A, SPC = 2 (2,046 phases in one pass of 2,048), 8 bins, 20 ms of data:
  40,920 compute cycles and about 570 overhead cycles: 98.6% busy. Example, GPS L5, SPC = 2,
  a 2,048-phase window per pass, 2 ms of data per pass, 10 passes: 409,200 compute cycles
  and about 10 x (1,283 + 128) + 310 = 14,420 overhead cycles: 96.6% busy.
* Map dump: see *Map dump* below. It is off the busy path: the search of a pass with
  MAP_DUMP scans at its full rate (N cycles) and the dump of the pass follows from the pass
  buffer, overlapping the next pass's computation or, for the last pass, the job's end and the
  next job.
* Data of all passes of a job must stay in the buffer (the sample buffer holds 3.2 ms at
  20.46 Msps and 16 ms at 4.092 Msps in the main configuration); a job whose samples are
  overwritten ends with status 6.
* The acquisition result record's CYC_BUSY and CYC_JOB report the measurement per job.
* Smallest configuration: with both pass buffers in each of the 4 banks the peak search of a
  pass cannot overlap the next pass's computation (every bank is busy every cycle with the
  read-modify-write), so a pass ends with a search of 2 x 64 x 4 entries; the 90% target is
  the main configuration's.

Post-integrator
---------------

``acg_acq_pi`` holds S sections (``acg_acq_pi_sec``). A beat of the post-integrator stream
(phase j of a block, the S x B rotated values) is a read-modify-write of the word of phase j,
buffer ``pbuf``, in every section: a word holds the B cells of one phase (formats chapter,
section *Acquisition engine*, for the sums and the clamps).

* Pipeline of a section, counted from the cycle t of the beat (parity j mod 2): c0 (t + 1)
  the section's input register of the beat control; the bank of the beat's parity (and pass
  buffer) is read. c1 read data and the coherent sums CI, CQ (the old values count as 0 at the
  first block of an interval); c2 the magnitudes; c3 the amplitude A; c4 the non-coherent sum
  at the interval's last block (the old NC counts as 0 in the pass's first interval); c5
  (t + 6) the write of the word. The read is in a cycle of parity j + 1 and the write
  WR_LAT = 5 cycles later, in a cycle of parity j: every bank is read on one parity and
  written on the other, so the one port of a single-port bank suffices. A cell is read
  again N cycles later (the next block), and N > WR_LAT, so a read never precedes the write
  of the same cell: there is no forwarding path. ``pi_done`` comes the cycle after the write
  of the pass's last beat (7 cycles after it).
* Memory. A word holds the B cells of one phase, cell b at [64 b +: 64] = {NC (32 bits), CQ,
  CI (16 bits each)}: 512 bits (main, B = 8), 256 bits (smallest, B = 4). Each section has one
  single-port bank (``acg_ram_sp``) per phase parity and, with more than two sections
  (``split_pbuf``), per pass buffer: main 4 banks {pass buffer, parity} of N / 2 = 64 words,
  word address j >> 1; smallest 2 banks (parity) of 64 words, word address {pass buffer,
  j >> 1}. The RAM wrapper's rule (common-cells chapter, section *RAM wrappers*: fewest macros,
  then fewest unused bits) builds a 64 x 512 bank from 2 fakeram7_64x256 side by side and a
  64 x 256 bank from one, with no unused bit: 8 macros per section and 128 for the 16
  sections (main), 2 per section and 4 in all (smallest); each bank's request, write enable
  and address nets drive 2 macros (main). Figures: ``python3 syn/acg_ram_tiles.py --cfg main``
  and ``--cfg small`` (elaboration), and ``make synth SYN_CFG=main SYN_UNITS=acq_pi_sec
  SYN_CORES=2`` on this tiling (one section: 31,005 cells after synthesis, 4,901 flops,
  8 macros, core worst setup slack +1,114.0 ps at the floorplan stage, slow corner; the worst
  path runs from a bank wrapper's read flag through its read-hold multiplexer to the section's
  search read data output).
* The bank and word layout, the accesses per cycle and the pipeline are those of the earlier
  64 x 28 tiling (19 macros per bank, 1,216 in all); only the wrapper's tiling changed, so the
  2,048 partial correlations per cycle and the busy figures stay: ``test_acq`` (all 64 cases,
  both configurations) passes, ``acq_meas`` main 2,048 per busy cycle, CYC_BUSY 8,192 of
  CYC_JOB 8,946 (91.6%); ``test_top_acq_busy[main]`` 2,048 per busy cycle, CYC_BUSY 8,192 of
  CYC_JOB 8,967 (91.4%, SRCH_STALL 54). These simulations use the behavioral RAMs; the cases
  ``acq_ca``, ``acq_sat``, ``acq_meas``, ``acq_peaks`` and ``acq_map_full`` of ``test_acq`` also
  pass in the smallest configuration on the mapped banks (``ACG_ASAP7`` with the macro models,
  a run outside the test suite), and ``acq_ca``, ``acq_sat`` and ``acq_meas`` in the main
  configuration (``acq_meas``: the same CYC_BUSY 8,192 of CYC_JOB 8,946). The
  reorganizations that a poorly tiling word would need (coherent and non-coherent sums in
  separate banks, packed bins, deeper and narrower banks) are not used: the 512-bit word
  tiles exactly.
* Stage control. Each section registers the beat control itself (valid, bank, word
  address, first and last flags) in its c0 register and carries it through its own stage
  registers; its bank requests, write enables, addresses, read-data select and datapath
  enables come from those registers. The sections share only the beat and the search read
  request (inputs with one load per section), so no register drives the macros of more than
  one section (2 macros per bank, 8 per section, main). One set of stage registers in
  ``acg_acq_pi`` for all sections would fan its requests and addresses out to every section's
  macros. The section's copy replaces the shared input register instead of following it, so
  the pipeline keeps its latency (read at t + 1, write at t + 6) and its parity rule. The
  module is kept as its own hierarchy in synthesis (attribute ``keep_hierarchy``): the
  sections' stage registers have the same inputs, and merged they would again drive every
  section's macros (checked with a generic Yosys run of ``acg_acq_pi`` on the earlier tiling of
  19 macros of 64 x 28 per bank: with the attribute each request and address net drove 19
  macro pins, without it 304).
* ``acg_acq_pi`` keeps its own short copy of the stage valid, buffer and first and last beat
  of the pass for the clamp flags of each pass buffer (SAT from c2, NC_SAT from c5, cleared by
  the first beat of a pass into the buffer) and for ``pi_done``, and checks that no beat of a
  searched buffer is in the pipeline while its search runs.
* Search read port. A search read of (``pbuf``, j) requests the bank of j's parity in every
  section in the same cycle; its data is on that bank's output one cycle later and stays
  there until the bank's next read (the caller keeps computations and other reads off the
  searched banks). The read data shown on the port is the output of the bank that the caller
  selects (buffer and parity, ``srch_sel_pbuf_i``, ``srch_sel_par_i``), not the bank of the
  last read, so that the search can read the word of one parity while it scans the word of
  the other. Every request into the sections comes from registers or a decode of registers:
  the search's ``rd_o`` and ``rd_j_o`` are registers (see *Peak search*), the map dump's
  request is a compare of its cycle counter gated by the search's state, and the port's
  multiplexer between them selects on the search's state. ``acg_acq_post`` registers, in
  the cycle of a dump read, the dump's buffer and parity, and shows that bank in the next
  cycle (the dump's data cycle, in which the search is at most preparing); otherwise the
  bank of the search's presented word is shown.

Peak search
-----------

``acg_acq_peak`` builds the distinct peak list L, the group bests and the noise sums of a job
(formats chapter, sections *Peak list and noise* to *Distinct peak list L*) from the pass
buffer after each search pass's last write (``pi_done``): the choice of a scan after the pass,
not of a selection while the post-integrator writes the last non-coherent sums, keeps the
post-integrator free of back-pressure; with ``split_pbuf`` the scan of pass p overlaps the
computation of pass p + 1, so only the last pass's search adds to the job's cycles.

The search is split into ``acg_acq_peak`` (sequencing, section phase offsets, fold counter,
SAT flags), ``acg_acq_peak_scan`` (read port, step filter, candidate queue, threshold FIFO,
SRCH_STALL), ``acg_acq_peak_ins`` (inserter and list L), ``acg_acq_peak_sum`` (SUM and CNT),
``acg_acq_peak_best`` (section bests, group bests, the job's best entry) and
``acg_acq_peak_vfy`` (verification winner).

* Read ahead. The read request ``rd_o`` (and ``rd_j_o``) is a register: a read decided in
  cycle c is requested in c + 1, and its data is in the bank from c + 2. Words of even and odd
  j are in different banks, each holding its read data until its next read, so the scan reads
  word j + 1 while it scans word j: a read is decided whenever at most one word stays read and
  unused at the end of the cycle, that is, the read of word j + 2 (into word j's bank) is
  decided in the cycle in which word j is used, or later, and its data replaces word j after
  that cycle. The first read is decided in the preparation cycle (``ST_PREP``), so word 0 is
  presented in the second cycle after it, as with an unregistered request in the first scan
  cycle; the read of word j + 1 is decided no later than the cycle in which word j - 1 is
  used (word 1 in the first scan cycle), so its data is in its bank by the cycle after word j
  is used, since a word takes at least one cycle (one in verification, two in a search). The scan
  therefore presents the same halves in the same cycles as with an unregistered request: the
  pass's cycle count, SRCH_STALL and the busy figures are unchanged, and no cycle of read
  latency is added. ``rd_sel_o`` (the presented word's parity, a register) selects the bank
  shown. Assertions check at most two words read and unused, the presented flag against that
  count, and that no read goes into the bank of an unused presented word.
* Step filter. A search word (phase j of every section, S x B cells) is presented from its
  bank while it is scanned (see *Read ahead*). The word is
  scanned half a word a cycle: sections 0 .. S/2 - 1, then S/2 .. S - 1, so the visiting
  order (section, then bin) is kept with S x B / 2 comparators. Each valid cell of the half is
  compared with the step threshold T_t; the half's sections with candidates go, in section
  order, one a cycle, into the candidate queue as section entries (B MAG values, candidate
  mask, phase, group). The second half of a step ends with an entry flagged last (a marker
  entry, mask 0, when no candidate of that half remains). A half is used when its last entry is
  queued (one cycle for a half with at most one section of candidates); the word is used with
  its second half. The test "at most one section left" is a tree of (any, two or more) pairs,
  beside the priority choice, so that the decision that the word is used waits on the
  compares and an eight-input tree only; this decision now ends in the scan's registers
  (the read request register among them), not at the read port.
* Threshold FIFO (``acg_fifo_sync``, DL + 1 = 4 entries). When the inserter releases a step's
  last entry, ``max(FLOOR, MAG of L[7])`` (0 while L has fewer than eight entries) of the list
  as that entry left it enters the FIFO. The job's first DL + 1 steps are filtered with FLOOR;
  step t >= DL + 1 takes the FIFO's head, which is the value after step t - 1 - DL, so the
  list does not depend on timing (nor on the scan rate). Both halves of a step see one
  threshold: the head and the FLOOR count change only when a word is used. At most DL + 1
  values are ever held (asserted).
* Inserter. It holds one section entry. In each cycle every remaining candidate of the entry
  is decided against L as it stands (zone test against the eight entries: same group,
  ``|ph_c - ph_e| <= ZC``, ``|x_c - x_e| <= ZB``; key compares; B x 8 of each): the
  candidates before the first one L takes are dropped, as the sequential rule would drop them
  against the same list, and that one is inserted (the entries of its zone, or L[7] when L is
  full and no entry shares its zone, are removed; the kept entries keep their order and the
  candidate goes after those that beat it). The entry is released in the cycle in which no
  candidate remains, and the next one is taken from the queue in the same cycle. Each key
  compare is one compare of the MAG with a tie bit appended (the candidate's lower pass, group,
  phase or bin). The bin zone of an entry is the lane range ``dx - ZB .. dx + ZB`` with
  ``dx = x_e - d B`` (14-bit signed: x has 8 + log2 B bits, ZB <= 3); its two ends are
  classified once per entry (below lane 0, above lane B - 1, or a lane number of log2 B bits),
  so each lane compares log2 B bits instead of 14.
* Stall. The scan waits when the candidate queue is full or the step's threshold is not yet
  in the FIFO; never is a candidate dropped for room. SRCH_STALL (record beat 6, register
  ACQ_SRCH_STALL, full count) counts the cycles in which a presented search half waits for
  either; the second cycle of a step is the scan's rate, not a wait, so a job whose steps
  have no candidate still counts 0.
* Sums and bests. They take the presented half from the read port: their first stage (pairs
  of bins: sums of two MAG values, and the larger of two with its bin) loads in each cycle a
  half is presented, so that its enable is a flop; a flag that the half was used follows it.
  Then the section sums, the sum over the half's sections, SUM (two 32-bit halves) and CNT;
  the word's best cell per section (a tree of the pairs, lower b on equal MAG) replaces the
  section's best of the pass when its MAG is strictly larger (later steps have the higher
  phase). After the pass's drain, S cycles fold section s's best into BEST[s >> GROUP] and into
  the job's best entry (full key compare: the earlier pass wins a tie). The job's best entry
  gives detection, RATIO and the verification's code group. The verification search reads
  three words of section 0 (first half only: each word is used in its first cycle) and keeps
  the three cells of beta -1 .. 1 in a register.
* Widths. MAG is NC, 32 bits (``usat_32``: NONCOH has 16 bits, so a cell reaches the clamp),
  so the threshold, best and key compares stay 32 bits wide.

Cycle counts (main, S x B / 2 = 64 cells a cycle; smallest 4):

* A pass: N steps of two halves; at least one cycle per half, one more cycle per further
  section entry of a half and per further insertion within an entry; then up to 4 cycles of
  drain (the last entry and threshold push, three sum stages, carry) and S fold cycles: at
  least 2 N + S + 7 = 279 cycles (main; 137 smallest; counted from the RTL's stages) from the
  command to ``srch_done``; a verification search 8 cycles. The registered read request
  (*Read ahead*) adds no cycle to either.
* Worst case: every cell a candidate and every candidate inserted one by one, S x B cycles a
  step, about N S B + S + 9 = 16,409 cycles a pass (main; 523 smallest). The queue holds two
  section entries (S B cells); the scan then waits on the queue, and those cycles are
  SRCH_STALL.
* The job's first DL + 1 = 4 steps are filtered with FLOOR (0 by default): every valid cell is
  a candidate; each non-empty section entry takes at least one cycle (the dropped candidates
  of an entry cost nothing), so such a step takes S cycles plus its insertions beyond the
  first one of each entry. Afterwards the threshold is the eighth distinct peak's MAG and few
  cells pass it. Measured figures: acquisition chapter, status, and the README.

Map dump
--------

A search pass of a job with MAP_DUMP sends S N / 4 records on ring 2 (formats chapter,
correlation-map dump). When the search of the pass is accepted, ``acg_acq_dump`` takes the pass
buffer and reads it one section's words at a time, four (one record) every 1 + B cycles, the
rate at which a record's 1 + B beats leave: S (N / 4) (1 + B) = 4,608 cycles a pass (main; 160
smallest). The search has the read port first: while it reads (its scan, at least N + 1
cycles, longer while it waits on its candidate queue) the dump pauses, and records never come closer than 1 + B cycles. Ordering and hazards:

* The search of a pass with MAP_DUMP waits while the previous pass's dump runs (one dump at a
  time); the verification search, and any search without MAP_DUMP, runs during a dump.
* No pass is issued into the pass buffer being dumped (main), or into any buffer while a dump
  runs (smallest: both pass buffers share the banks). A dump always completes; abort and
  overrun do not stop it (it only reads its own buffer, which nothing writes).
* The job's result does not wait for the last search pass's dump. With ``split_pbuf`` that
  dump runs during the verification pass and after the result; the next job is accepted at
  once and computes its first pass into the other buffer (``P0`` above). With shared banks
  (smallest) the verification pass, or the next job's first pass, waits for the dump.
* Order the host sees for a job with MAP_DUMP (main): the result record on ring 1 and the
  job-done interrupt come from the result; the last pass's last map record leaves the engine
  later: the dump starts after the search's scan (at least N + 1 cycles) and takes S (N / 4)
  (1 + B) cycles, while the search's drain and fold and the final computations take about 100
  cycles without verification, so the last record leaves about 4,500 cycles after the result
  (4,537 measured, main, with the earlier search; later if searches of the next job hold the read port; with verification the
  dump runs beside the verification pass). Software knows that a job's dump is
  complete when ACQ_MAP_DONE shows the job's JOB_ID with PASS equal to its last search pass
  (or a later dump): every record of the job has then been offered to ring 2's staging, which
  takes or drops whole records (the DMA counts the drops) and never stalls the engine; the
  records taken are in ring 2 once the DMA's write index covers them. ACQ_STATUS.MAP is 1
  while a dump runs.
* A dump overlaps the next pass's computation completely when that pass computes for at least
  S (N / 4) (1 + B) cycles (36 blocks of 128, main); with shorter passes the next pass's
  search waits for the dump.

Registers
---------

0x70000 .. 0x77FFF (the job queue has 0x78000 .. 0x7FFFF). Unlisted offsets answer err = 1.

====== ============== ==== =========== ==========================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== ==========================================================
0x000  ACQ_INFO       RO   see fields  [4:0] S - 1, [15:8] log2 N, [19:16] B - 1
0x004  ACQ_STATUS     RO   0           [0] BUSY, [1] WAIT (reader waits for a word, CYC_WAIT), [2]
                                       SEARCH, [3] VERIFY, [4] MAP (a map dump runs, possibly
                                       of the last finished job), [15:8] pass last issued,
                                       [23:16] JOB_ID (both 0 while idle)
0x008  ACQ_CAR_AID    RW   174309      [23:0] CAR_AID for HO_STEP (formats chapter)
0x010  ACQ_JOBS       RO   0           jobs finished by the engine, STATUS 7 results and aborts
                                       of a taken job included (wraps); jobs that ended in the
                                       queue before the engine took them are not counted
0x014  ACQ_CYC_BUSY   RO   0           CYC_BUSY of the last job
0x018  ACQ_CYC_JOB    RO   0           CYC_JOB of the last job
0x01C  ACQ_CYC_WAIT   RO   0           CYC_WAIT of the last job
0x020  ACQ_SRCH_STALL RO   0           SRCH_STALL of the last job: cycles its search waited on
                                       the candidate queue (formats chapter, peak list)
0x024  ACQ_MAP_DONE   RO   0           [15:0] pass dumps completed (wraps), [23:16] JOB_ID and
                                       [31:24] PASS of the last completed dump
0x028  ACQ_PEAK_CFG   RW   0x00000102  [2:0] ZC, exclusion zone in code cells; [9:8] ZB,
                                       exclusion zone in bins (formats chapter, peak list)
0x02C  ACQ_PEAK_FLOOR RW   0           FLOOR: a cell below it is never a candidate of the list
0x040  ACQ_SEC_CODE w RW   0           at 0x040 + 4 w, w = 0 .. 3: secondary-code chips 32 w ..
                                       32 w + 31 of code group 0 (chip k is bit k; formats
                                       chapter, secondary code); the same storage as
                                       ACQ_SEC_CODE 0 w at 0x200 + 4 w
0x100  ACQ_GRP_L2 g   RW   0           at 0x100 + 4 g, 1 <= g < S: [13:0] LFSR 2 INIT, [29:16]
                                       LFSR 2 OUT of code group g (dual-LFSR jobs)
0x200  ACQ_SEC_CODE   RW   0           at 0x200 + 16 g + 4 w, 0 <= g < S, w = 0 .. 3:
       g w                             secondary-code chips 32 w .. 32 w + 31 of code group g
0x300  ACQ_SEC_CFG g  RW   0           at 0x300 + 4 g, 1 <= g < S: [6:0] SEC_LEN (0 means 128),
                                       [14:8] SEC_START of code group g (group 0: descriptor)
====== ============== ==== =========== ==========================================================

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_acq_group_1, cp_acq_group_16     one code over all sections; one code per section
cp_acq_multi_pass                   more than one pass over the same samples
cp_acq_wait_writer                  reader waits for samples
cp_acq_overwritten                  job samples overwritten (status 6)
cp_acq_detect_no_confirm            detection rejected by the verification dwell
cp_acq_confirm                      confirmed peak
cp_acq_abort                        job aborted while computing
cp_acq_map_dump                     map dump with ring 2 staging full
=================================== =========================================================

Status
------

Built: every module of the table. ``acg_acq`` with its control (``acg_acq_ctl``,
``acg_acq_jset``, ``acg_acq_pseq``, ``acg_acq_pcmd``, ``acg_acq_fin``), trackers (``acg_acq_ho``) and registers
(``acg_acq_regs``) lints with Verilator ``-Wall`` and slang and elaborates in Yosys (no latch,
loop, undriven or multiply driven net) on both configurations with ``acg_acq`` as the top; the
only Verilator warnings left there are one on ``split_pbuf`` in the package and the
code-generator package's parameters that this top does not use. ``acg_acq_ho`` has one output
beyond the internal interface list, ``pos_o`` (the first sample the trackers have not
processed), which the control needs to wait for the trackers.

Tested (``test_acq``, 18 modules: registers, descriptor errors, C/A, E1, L5, code groups,
straddled peaks, bin edge, verification and handover, saturation, waiting for the writer,
overrun, abort, measurement, secondary code, long-dwell measurement, map dump with ring-2
staging full, settings written during a job; the engine with ``acg_sbuf``, ``acg_code_ram``
and the DMA's ring-2 staging ``acg_dma_stage``, compared bit for bit with the model; the model
self-checks of ``test_acq``, including a per-cell evaluation with the secondary code): all 18
pass on both configurations with the map dump in ``acg_acq_dump``. The secondary-code test fails
with the wipe-off removed from the RTL (checked once by hand, before the change).

Start and abort precedence and the reader's continuation commands (sections *Function* and
*Control*): ``test_acq`` (26 modules) passes on both configurations, among them
``acq_abort_start`` (an abort swept over the cycles around the first pass's acceptance, one in
the reader's start cycle: its STATUS 5 record has CYC_JOB 29 main, 11 smallest; each followed
by a job exact against the model) and ``acq_seg_cont`` (a segment start at the first sample of
the reader's second, third and fourth read command and inside its first: STATUS 6; a two-pass
job from the segment base exact; the continuation bit of every command). The smallest
configuration's ``test_top_acq`` cases pass, ``top_acq_abort_pass`` among them (the host abort
timed to the reader's start cycle, CYC_JOB 11, then a job's record bit-exact); in the main
configuration ``top_acq_abort_pass`` (CYC_JOB 29) and ``top_acq_abort`` pass, the other main
``test_top_acq`` cases were not run again. Measured
(compute-bound C/A pass, SPC 2, one window): main 2,048 partial
correlations per busy cycle; 64 blocks: CYC_BUSY 8,192 of CYC_JOB 8,822, busy 92.9%; 240
blocks (15 ms of 4.092 Msps data): 30,720 of 31,350, busy 98.0% (target at least 90%);
smallest 128 per busy cycle, busy 93.5% and 96.4% (120 blocks). With MAP_DUMP (acq_map_full,
48-block passes): before the change main 76.3% busy (two passes and the verification); with
the dump off the busy path main 93.6% with the verification (CYC_BUSY 18,432 of CYC_JOB
19,686) and 93.3% without it (12,288 of 13,174, the same CYC_JOB as the search without
MAP_DUMP; its last record 4,537 cycles after the result, the next job accepted 5 cycles after
the result); 328 of 2,048 records dropped at a staging whose drain stopped for 3,000 cycles;
smallest 90.0% and 89.7% (the last record 38 cycles after the result).

Secondary code per code group: the registers ACQ_SEC_CODE g w and ACQ_SEC_CFG
g, their per-job latch, the per-group job check, the per-group quotients and recurrences in
``acg_acq_jset``, ``acg_acq_pseq`` and ``acg_acq_pcmd``, the best group's terms for the
verification pass, and the round-robin chip lookup of the code chain. ``make lint`` and
``make elab`` pass on both configurations; ``test_acq`` on both configurations with the
per-group model: ``acq_sec`` (one 13-chip code in group 0, the other groups on the reset
ACQ_SEC_CFG) and ``acq_sec_groups`` (two code groups with a 13-chip and an 11-chip code, and
the codes exchanged) pass bit for bit, as does every other case of ``test_acq`` (main and
smallest; run before the search's post-integrator split was merged, after which
``acq_group_modes`` main and ``acq_sec`` and ``acq_sec_groups`` on both configurations were run
again, and passed). ``make synth`` of the code chain with the lookup was started and not completed
(no figures). Cost against the previous single code:
the registers and the per-job latch each grow by 15 x 128 + 15 x 14 bits of flops (main); the
control's per-group terms (SL, SEC_START, the three quotients modulo SL, the window's index)
and the pass command's per-section SL and window indices add about 1,000 flops and S copies
of the 8-bit conditional subtractions; the code chain replaces its copy of the 128-bit code
and 16 per-section 128:1 multiplexers by 16 x 16 flops, one shared 16:1 x 128 multiplexer and
two 128:1 multiplexers, so no 128-bit multiplexer per section sits on the feeder path (a copy
of each section's group row would have cost 2,048 flops and 16 x 128-bit 5:1 multiplexers).
Not yet synthesized.

Post-integrator with the per-section stage control (section *Post-integrator*): ``test_acq``
(24 modules) passes on both configurations, as do the smallest configuration's
``test_top_acq`` (5 cases) and ``test_top_ho`` (4 cases); the busy figures are those of the
search below (acq_meas main 91.6%, acq_meas3 95.5%, acq_meas_long 97.6%, acq_map_full 93.6%
and 93.2%; top_acq_busy smallest 91.7%). Search latency from the command to ``srch_done``,
measured once by a probe of ``acg_acq_post``'s search handshake (not part of the suite) on
the jobs of acq_meas and acq_verify: main 383 to 388 cycles a search pass
(lower bound 2 N + S + 7 = 279 without candidates), 8 a verification search; smallest 156 to
163 (lower bound 137) and 8.

Distinct peak list (``acg_acq_peak``, section *Peak search*): ``test_acq`` with the model's
list, group bests, PEAKS and SRCH_STALL: all 24 modules pass on both configurations with the
split search (scan half a word a cycle). Measured with it: one 64-block pass, main CYC_JOB
8,946 for CYC_BUSY 8,192, busy 91.6% (smallest 92.6%); three Doppler passes (acq_meas3) main
CYC_JOB 25,733 for 24,576, 95.5%, SRCH_STALL 53 (smallest 94.0%, SRCH_STALL 24); 240 blocks
(acq_meas_long) main 97.6% (smallest 95.9%); with the map dump (acq_map_full) main 93.6% with
the verification and 93.2% without it, smallest 88.7% and 88.4%. The search of a word a cycle
before it measured 92.8%, 96.0%, 97.9% and 94.2% (main). Synthesis: see the integration chapter
and the known issues (acq_peak, target at most 60,000 cells).

Top level (``test_top_acq``, case ``top_acq_busy``): one compute-bound job through the job
queue's descriptor ring with its samples buffered first (64 blocks, GPS C/A code at a test
chip rate of 10.225 Mcps on a 20.46 Msps band, SPC 2), the ring-1 record bit-exact against the
models: main 2,048 partial correlations per busy cycle, CYC_BUSY 8,192 of CYC_JOB 8,823, busy
92.8% (targets 2,048 and at least 90%); smallest 128 per busy cycle, CYC_BUSY 4,096 of CYC_JOB
4,422, busy 92.6%; no wait. With the split search (half a word a cycle): smallest CYC_JOB
4,468, busy 91.7%, SRCH_STALL 28; main not rerun (known issues).

Synthesis (``make synth SYN_CFG=main``, floorplan-stage timing): the engine's submodules are
make synth units, a repeated one once (one section ``acg_acq_sec``, one section's bin
rotations ``acg_acq_rot``, the post-integrator whole ``acg_acq_pi`` and its section
``acg_acq_pi_sec``, the search, the reader, the code chain, the control, the trackers, the
data block, the map dump ``acg_acq_dump`` and the registers ``acg_acq_regs``). Run so far with
positive slack at 409.2 MHz: the section, the rotations, the code chain, the control, the data
block, the trackers, the split search with its registered read request (core +411.8 ps, 77,923
cells, over its 60,000-cell target) and the post-integrator whole (core +366.2 ps, 491,478
cells, 1,216 macro tiles, with the per-section stage control; its section unit alone +366.2 ps,
31,524 cells), the map dump (core +1,257.1 ps, 18,505 cells) and the registers (core +1,222.5
ps, 21,120 cells). Figures in the integration chapter's Synthesis table and the known issues.

Two-component handover (specified, not built)
---------------------------------------------

For handovers into two-component channels the engine gets one register per code group,
ACQ_COMP g (0x70400 + 4 g, 0 <= g < S: [13:0] COMP_L2_INIT, [19:14] COMP_MEM_SLOT), the
companion code of the group's code (the other component of the same satellite), and copies
the peak's group companion into its result beside ``ho_l2_init`` and ``ho_mem_slot``. The
search itself is unchanged: one code per group, pilot or data (the job queue chapter's
section *Two-component handover* has the descriptor flag HO_DATA and the channel
initialization). Not built.
