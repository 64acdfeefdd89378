Acquisition job queue and handover
==================================

The job queue (``rtl/jobq``, top module ``acg_jobq``) holds the host's acquisition jobs in an
on-chip descriptor ring, starts the highest-priority pending job on the acquisition engine,
writes the job's result record (ring 1), raises the job-done and job-error events, and hands a
confirmed peak over to a free tracking channel in hardware. This chapter fixes the
descriptor, the interfaces and the budgets.

.. contents::
   :local:

Function
--------

* Descriptor ring: JQ_DEPTH descriptors of 16 words (64 bytes), written by the host through
  the register window; a descriptor becomes pending when the host sets its VALID bit.
* Selection: among pending descriptors the highest PRIO, then the oldest (lowest sequence
  number, assigned when VALID is set); per-descriptor priority, age and valid are flops and the
  choice is a comparator tree over JQ_DEPTH entries, never a search of the descriptor RAM.
* Start: the chosen descriptor's fields go to the engine (``acg_acq_job_t``); VALID clears
  and the entry's state becomes RUNNING.
* Result: the engine's result, completed with JOB_ID and the handover result, becomes the
  8-beat acquisition result record on ring 1; JOB_DONE event; JOB_ERR event for statuses 4 to
  6.
* Handover: a confirmed peak of a job with HO_EN becomes an ``acg_ho_req_t`` (channel
  chapter) with the job's template, band, code fields and the engine's start values; the
  channel unit's answer goes into the record (status 3, or 4 with no free channel).

Descriptor
----------

Descriptor i at 0x78000 + 0x40 i (i < JQ_DEPTH; JQ_DEPTH = 16 main, 4 smallest):

====== ============ ======================================================================
Word   Name         Fields
====== ============ ======================================================================
0      CTRL         [0] VALID (write 1 to submit; cleared by the queue at start; a write
                    while RUNNING is refused with err), [3:1] PRIO (7 highest), [4] HO_EN,
                    [5] MAP_DUMP, [6] VERIFY_EN, [8:7] BAND, [10:9] LOG2_SPC (SPC 1, 2,
                    4; 3 reserved), [13:11] GROUP (log2 of sections per code), [15:14]
                    TPL (handover template), [23:16] JOB_ID
1      CODE_CFG     [0] CODE_SRC, [1] BOC_EN, [7:2] MEM_SLOT, [21:8] CODE_LEN
2 .. 5 LFSR         L1_TAPS, L1_INIT, L2_TAPS, L2_INIT (as the channel window)
6      PHASE        [15:0] PHASE_START (1/SPC chip), [31:16] PHASE_COUNT
7      DOP_CENTRE   carrier word of the first pass's centre (band carrier NCO units)
8      DOP_STEP     carrier word between bins
9      DWELL        [7:0] COH (coherent interval in data blocks of ``acq_taps`` decimated
                    samples), [23:8] NONCOH (coherent intervals per pass), [31:24]
                    DOP_PASSES
10, 11 START        start sample index [31:0], [47:32]; all ones: the writer's index at start
12     THRESH       [15:0] detection ratio (2^-8), [31:16] confirmation ratio (2^-8)
13     CODE_STEP    the reader's code-rate NCO step (code NCO units, includes code Doppler)
14     ACQ_CFG      [3:0] RQ_SHIFT (requantization shift, formats chapter); [31:4] reserved
15     STATUS       RO: [1:0] state (0 empty, 1 pending, 2 running, 3 done), [7:4] last STATUS
====== ============ ======================================================================

Descriptor storage: JQ_DEPTH x 16 x 32 bits (main 256 x 32, one ``acg_ram_1r1w``; smallest
64 x 32 in flops). Global registers at 0x7F000: queue status, pending mask, running job,
counters (specified with the unit's design).

Ports
-----

=================== ==== ============================== ==============================================
Port                Dir  Type                           Function
=================== ==== ============================== ==============================================
clk_i, rst_ni       in   1                              core clock (gated by CG_EN.ACQ), reset
job_valid_o         out  1                              job start to the engine
job_ready_i         in   1
job_o               out  ``acg_acq_job_t``              descriptor fields
abort_o             out  1                              abort (software abort of the running job)
res_valid_i         in   1                              engine result
res_i               in   ``acg_acq_res_t``
ho_valid_o          out  1                              handover request (channel unit)
ho_ready_i          in   1
ho_o                out  ``acg_ho_req_t``
ho_rsp_i            in   ``acg_ho_rsp_t``
rec_o               out  ``acg_rec_beat_t``             result records to DMA ring 1
job_done_evt_o      out  1                              IRQB_JOB_DONE pulse
job_err_evt_o       out  1                              IRQB_JOB_ERR pulse
quiesce_i           in   1                              start no new job (power control)
busy_o              out  1                              a job is running or a record pending
reg_req_i           in   req_t                          register port, 0x78000 .. 0x7FFFF
reg_rsp_o           out  rsp_t
=================== ==== ============================== ==============================================

Handover budget
---------------

From the engine's confirmation (result valid with a confirmed peak) to the handover request:
at most 4 cycles. From the request's acceptance to the first prompt accumulation of the new
channel: at most 3,418 cycles (channel chapter). Total at most 3,422 cycles, against the
target of one epoch plus 200 cycles (409,400 cycles for a 1 ms epoch). The channel starts at
the most recent epoch start of the peak's code that is still in the buffer, so its first epoch
is already buffered and the scheduler grants it at once (its deadline is the earliest).

Race with a host release: the ownership arbiter of the channel unit decides (channel chapter);
the result record names the channel and generation the handover got, or status 4.

Cover points
------------

=================================== =========================================================
Name                                Event
=================================== =========================================================
cp_jobq_priority_order              a later higher-priority job starts before an earlier one
cp_jobq_age_order                   equal priorities start oldest first
cp_jobq_write_running               descriptor write refused while RUNNING
cp_handover_ok                      handover into a free channel
cp_handover_vs_release              (with the channel unit) host release racing the handover
cp_handover_no_free                 no free channel: status 4
cp_jobq_quiesce                     quiesce with jobs pending
cp_jobq_rec_drop                    result record dropped at DMA staging
=================================== =========================================================

Status
------

Interfaces, descriptor and budgets are specified here. Not built: no RTL, model or test
exists yet.
