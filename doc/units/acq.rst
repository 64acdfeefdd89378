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
  width.
* Data block register of 128 samples (``acq_taps`` in general), double-buffered, shared by all
  sections.
* Code chain: one code holding register per section, fed by a code feeder
  (``acg_code_feed``, code generator chapter) per section group; the replica shifts one
  sample a cycle; phases are swept in descending order so the chain runs continuously from
  one block to the next (same thesis, section 4.4.1).
* Sections: ``acq_sections`` x ``acq_taps`` taps; each section produces one partial
  correlation (the sum of ``acq_taps`` sample-by-chip products) a cycle. Grouping: one code
  over all phases of all sections, or up to ``acq_sections`` codes over ``acq_taps`` phases
  each (group sizes 1, 2, 4, ... sections).
* Doppler mixer bank: ``acq_bins`` bin NCOs shared by all sections, one rotation per bin and
  section a cycle.
* Post-integrator: coherent accumulation per phase and bin over the coherent interval, then
  amplitude detection and non-coherent accumulation; two pass buffers, so one pass computes
  while the previous one is searched and dumped.
* Peak search: top-eight list (section lists merged after the pass), noise floor sum,
  detection by a ratio to the floor, confirmation by an automatic verification dwell around
  the peak.
* For a confirmed peak with handover: the most recent code epoch start of the peak that is
  still in the buffer, tracked incrementally as the writer advances, with the peak's carrier
  word and the aided code step, for the job queue's handover request.
* Optional correlation-map dump on ring 2.

Modules
-------

==================== ===========================================================================
Module               Function
==================== ===========================================================================
acg_acq              top: datapath, post-integrator, search, control, registers
acg_acq_dp           datapath wrapper: reader, data block, code registers, sections, bin mixers
acg_acq_rd           input reader: read commands (64-word streams, tail drained), levels,
                     coarse carrier removal, integrate and dump, requantization, compaction of
                     up to 8 decimated samples a cycle into the block loader
acg_acq_blk          double-buffered data block (N complex 4-bit samples) with the block's
                     ``theta1``; swaps when the computing block ends and the next one is full
acg_acq_code         S code feeders (``acg_code_feed``), the code holding registers (N replica
                     samples each, one shift a cycle) and the feeders' code-RAM arbiter
acg_acq_sec          one section: N products of a 4-bit sample by a replica sign, pipelined
                     adder trees for I and Q (one partial correlation a cycle)
acg_acq_bin          bin phases ``beta * theta1`` and the S x B rotations with the 64-entry table
acg_acq_pi           post-integrator: per section two parity banks per pass buffer (main), the
                     read-modify-write pipeline, the search read port
acg_acq_peak         pass search: per-section top-eight and noise sums over valid cells, merge
                     into the job's list; map-dump record beats
acg_acq_ho           three handover trackers (epoch start of the candidate phases)
acg_acq_ctl          job checks, pass sequencing, section feeder starts, verification dwell,
                     noise and ratio divisions, result, cycle counters, abort
acg_acq_regs         engine registers
==================== ===========================================================================

Internal interfaces (``rtl/acq/acg_acq_pkg.sv``):

* Pass command, control to datapath (``acg_acq_pass_t``, valid/ready; ready only while the
  datapath is idle): band, first input sample, decimation residue and step, carrier word,
  bin step, RQ_SHIFT, COH, NONCOH, pass buffer and one ``acg_feed_init_t`` per section (code
  fields with the group's overrides, SPC and the section's first replica sample).
* Datapath result: ``pass_done`` (one cycle, after the pass's last partial correlation) with
  the reader's end state (next input sample and residue after the last dump), ``overrun``
  (one cycle: a word with overrun was read; the job ends with STATUS 6), ``wait`` (level:
  the reader waits for the writer), ``abort`` input (flushes the datapath in a few cycles).
* Post-integrator stream (``acg_acq_pi_t`` plus the S x B rotated values, valid only): within
  a block valid is high on N consecutive cycles, j = 0 .. N - 1; a block starts only in a
  cycle in which the free-running parity toggle of ``acg_acq_dp`` is 0, so phase j is always
  presented in a cycle of parity j mod 2 and the post-integrator's single-port parity banks
  read on one parity and write on the other (write latency odd). Flags per block: first and
  last block of a coherent interval, first and last interval of the pass, pass buffer.
* Post-integrator to search: ``pi_done`` (the pass buffer's last write is done); the search
  reads a pass buffer cell by cell (one cell a cycle per section, a RAM word every B cycles)
  while the other pass buffer computes (main), or after the pass (smallest, both buffers in
  one bank).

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
res_o               out  ``acg_acq_res_t``              status, best peak, top eight, noise,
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
(organization)      proposed: one bank per section, phase   64 banks of 64 x 512    4 banks of
                    parity and pass buffer                                          64 x 256 (both
                                                                                    pass buffers in
                                                                                    each bank)
data block          2 x taps x complex sample               flops                   flops
code holding regs   sections x taps samples                 flops                   flops
peak lists          sections x 8 entries, merged list       flops                   flops
=================== ======================================= ======================= ==============

Throughput and busy budget
--------------------------

* Partial correlations: ``acq_sections * acq_taps`` = 16 x 128 = 2,048 sample-by-chip
  products per core cycle (838 G products per second at 409.2 MHz), the target.
* Busy: the engine is busy in a cycle in which the sections compute partial correlations of
  the job (including the verification dwell); the job's cycles run from its start to its
  result. Cycles in which the reader waits for samples not yet written are counted separately
  and excluded (a job whose samples are buffered runs compute-bound; a job that outruns the
  writer is real-time bound and reports the wait). The target is at least 90%.
* Overheads that are not overlapped: the code feeders' start (fast-forward to the sweep's
  first phase: at most 1,283 cycles for a 10,230-chip code, 132 for C/A), the first chain
  preload (``acq_taps`` = 128 cycles), the pipeline fill (about 40 cycles) and the last pass's
  peak merge (16 lists of 8: about 128 cycles). Block loads, later chain preloads, pass
  buffer clears and the searches of earlier passes overlap computation.
* Example, GPS C/A, SPC = 2 (2,046 phases in one pass of 2,048), 8 bins, 20 ms of data:
  40,920 compute cycles and about 430 overhead cycles: 99.0% busy. Example, GPS L5, SPC = 2,
  a 2,048-phase window per pass, 2 ms of data per pass, 10 passes: 409,200 compute cycles
  and about 10 x (1,283 + 128) + 170 = 14,280 overhead cycles: 96.6% busy.
* Data of all passes of a job must stay in the buffer (the sample buffer holds 3.2 ms at
  20.46 Msps and 16 ms at 4.092 Msps in the main configuration); a job whose samples are
  overwritten ends with status 6.
* The acquisition result record's CYC_BUSY and CYC_JOB report the measurement per job.
* Smallest configuration: with both pass buffers in each of the 4 banks the peak search of a
  pass cannot overlap the next pass's computation (every bank is busy every cycle with the
  read-modify-write), so a pass ends with a search of 2 x 64 x 4 entries; the 90% target is
  the main configuration's.

Registers
---------

0x70000 .. 0x77FFF (the job queue has 0x78000 .. 0x7FFFF). Unlisted offsets answer err = 1.

====== ============== ==== =========== ==========================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== ==========================================================
0x000  ACQ_INFO       RO   see fields  [4:0] S - 1, [15:8] log2 N, [19:16] B - 1
0x004  ACQ_STATUS     RO   0           [0] BUSY, [1] WAIT (reader waits for the writer), [2]
                                       SEARCH, [3] VERIFY, [15:8] current pass, [23:16] JOB_ID
0x008  ACQ_CAR_AID    RW   174309      [23:0] CAR_AID for HO_STEP (formats chapter)
0x010  ACQ_JOBS       RO   0           jobs finished (wraps)
0x014  ACQ_CYC_BUSY   RO   0           CYC_BUSY of the last job
0x018  ACQ_CYC_JOB    RO   0           CYC_JOB of the last job
0x01C  ACQ_CYC_WAIT   RO   0           CYC_WAIT of the last job
0x100  ACQ_GRP_L2 g   RW   0           at 0x100 + 4 g, 1 <= g < S: [13:0] LFSR 2 INIT, [29:16]
                                       LFSR 2 OUT of code group g (dual-LFSR jobs)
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

Interfaces, module split, formats and budgets are specified. Secondary-code wipe-off is not
part of the acquisition replica (pilot jobs keep the coherent interval within one primary
period or accept the loss).
