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
  acquisition result record of 8 + ceil(S / 2) beats (main 16, smallest 9) on ring 1; JOB_DONE
  event; JOB_ERR event for statuses 4 to
  7.
* Handover: a confirmed peak of a job with HO_EN becomes an ``acg_ho_req_t`` (channel
  chapter) with the job's template, band, code fields and the engine's start values; the
  channel unit's answer goes into the record (status 3, or 4 when refused: no free channel,
  or HO_CTRL.HO_EN = 0).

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
13     CODE_STEP    the reader's code-rate NCO step (code NCO units, includes code Doppler);
                    0 is not allowed (the reader never dumps; the job runs until aborted)
14     ACQ_CFG      [3:0] RQ_SHIFT (requantization shift, formats chapter); [4] SEC_EN,
                    [11:5] SEC_LEN (0 means 128), [18:12] SEC_START (secondary code of the
                    acquisition replica, formats chapter); [31:19] reserved
15     STATUS       RO: [1:0] state (0 empty, 1 pending, 2 running, 3 done), [7:4] last STATUS
====== ============ ======================================================================

Descriptor storage: JQ_DEPTH x 16 x 32 bits (main 256 x 32, one ``acg_ram_1r1w``; smallest
64 x 32 in flops). Global registers at 0x7F000: queue status, pending mask, running job,
counters (section *Registers* below).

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
pending_o           out  1                              some entry is PENDING (QACTIVE); the pending
                                                        count's flop, changing with the entry states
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

Modules
-------

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_jobq           top: entry table, selection tree, run sequencer, registers, descriptor RAM
acg_jobq_pkg       descriptor word numbers and fields, writable bits, entry states, register
                   offsets, ``jq_depth()``
acg_jobq_ent       entry table: per entry state, PRIO, age rank (sequence number), last STATUS;
                   submit, cancel, start, done; pending count, FULL; selection freshness
acg_jobq_sel       pipelined comparator tree over the JQ_DEPTH entries
acg_jobq_run       run sequencer: descriptor read-out into ``acg_acq_job_t``, job handshake,
                   abort, result capture, handover request and answer, record beats, events
acg_jobq_rec       record formatter (combinational): the 8 + ceil(S / 2) beats of the result record
acg_jobq_regs      descriptor windows (RAM access with read-modify-write for byte strobes), global
                   registers, counters, RAM clear after reset
================== ==============================================================================

Parameters: ``CFG``; ``req_t``, ``rsp_t`` (register port), ``job_t``, ``res_t``, ``ho_req_t``,
``ho_rsp_t`` (``acg_pkg`` types as defaults); ``BASE_ADDR`` (20'h7_8000). Derived: JQ_DEPTH =
``acg_jobq_pkg::jq_depth(CFG.num_chan)``: 16 with at least 64 channels (main), 4 otherwise
(smallest).

Entries
-------

Each entry is in one of four states (descriptor STATUS [1:0]):

========= ================================================================================
State     Meaning
========= ================================================================================
EMPTY     free; never used since reset, or cancelled
PENDING   submitted (VALID written 1), waiting to be started
RUNNING   chosen: from the start (descriptor read-out) to the last beat of its record
DONE      free; holds the STATUS of the record of the last job that ran in it ([7:4])
========= ================================================================================

Host rules (register access answers):

* EMPTY and DONE entries are free: all their words may be written (byte strobes honoured;
  reserved bits stored as 0; word 15 ignored). A CTRL write with VALID = 1 (byte 0 strobed)
  submits the entry: PENDING, with the PRIO of that write and the next sequence number. Other
  writes leave the state unchanged.
* PENDING and RUNNING entries are locked: every write to any of their 16 words answers err = 1
  and changes nothing (JQ_REFUSED counts it). To change a pending job the host cancels it
  first.
* Reads are allowed in every state. CTRL [0] VALID reads 1 while PENDING. Words 1 .. 14 read
  the stored value; word 15 reads ``[1:0]`` state, ``[7:4]`` last STATUS.
* Full ring: no entry is EMPTY or DONE. JQ_STATUS.FULL reads 1; every entry is locked, so any
  submit (indeed any descriptor write) answers err = 1.
* Cancel (JQ_CANCEL): a PENDING entry becomes EMPTY without a record; the request is ignored
  (answered OKAY) for an entry in another state.
* Abort (JQ_ABORT): aborts the running job if it is in the named entry, from the start cycle
  (the cycle in which the entry leaves PENDING) to the engine's result. It takes effect in the
  cycle of the request (the cycle of its register answer, or a cycle of the quiesce abort):

  - Before the engine has taken the job (start cycle, descriptor read-out, or the job offered
    and not yet taken): the job ends in the queue. The read-out stops (an abort in the start
    cycle still reads the CTRL word, in the first read-out cycle), the offer ``job_valid_o``
    is withdrawn in the request cycle, so the engine never takes the job and issues no
    sample-buffer read command for it. The queue then reads the two START words again (the
    only descriptor reads after the abort) and writes the record at once, its first beat five
    cycles after the request: STATUS 5, JOB_ID of the descriptor's CTRL word, START_SIDX the
    descriptor's START field as written (all ones for START all ones: no start sample was
    taken), every other field 0 (CYC_BUSY, CYC_JOB and BLOCKS included); JOB_DONE and
    JOB_ERR are raised, the entry becomes DONE with STATUS 5 and the next job may start as
    after any record. ``job_valid_o`` falls without ``job_ready_i`` only in the cycle of such
    an abort (the engine's ready does not depend on valid); at the top level the offer lasts
    one cycle, since the engine is idle whenever the queue offers.
  - Once the engine has taken the job: the queue raises ``abort_o`` from then until the
    engine's result; the engine ends the job with STATUS 5 (acquisition chapter, abort) and
    the record is written as usual.

  An abort that names another entry, or arrives after the engine's result, is ignored.
  JQ_STATUS.ABORT reads 1 from the cycle after the request to the record (or the result).

Sequence numbers are kept as the age rank among the pending entries (0 the oldest): a
submitted entry gets the number of entries already pending, and an entry leaving PENDING
(start or cancel) lowers the rank of every younger pending entry by one. The order is that of
submission; ranks stay unique and never wrap.

Selection and start
-------------------

The comparator tree (``acg_jobq_sel``) takes per entry {pending, PRIO, inverted rank} from the
flops and returns the largest: highest PRIO, then oldest. It has log2 JQ_DEPTH levels with a
register after every second level and after the root: a latency of 2 cycles (main) or 1
(smallest), a result every cycle. A job starts only when the tree's result is current: no
submit, cancel or start in the last LAT cycles and no host command in the start cycle. So the
job started is always the highest-priority, oldest entry pending in the start cycle (asserted).

A job starts when no job is running (the queue runs one job at a time: read-out, engine,
handover, record), JQ_CTRL.HOLD is 0 and ``quiesce_i`` is low. A quiesce request leaves pending
entries pending and lets the running job finish, with its record.

Read-out: the run sequencer reads descriptor words 0 .. 14 in 15 consecutive cycles (the
host's RAM reads wait, at most 16 cycles) and offers ``acg_acq_job_t`` to the engine 17 cycles
after the start. A submit takes effect in the cycle of its register answer; with no job
running the job starts LAT + 1 cycles later (main 3, smallest 2).
Fields as the descriptor table; ``start_now`` = (START [47:0] all ones), with
``start_sidx`` the START value.

Result, handover and record
---------------------------

The engine's result is captured in the cycle ``res_valid_i`` is high. Then:

* a result with STATUS 2, HO_VALID = 1 and a job with HO_EN raises ``ho_valid_o`` in the next
  cycle (1 cycle after the result, against the budget of 4; asserted). The request: JOB_ID,
  TPL, BAND, CODE_SRC, BOC_EN, CODE_LEN and the LFSR fields of the descriptor, with MEM_SLOT,
  L2_INIT and L2_OUT of the peak's group from the result (``ho_mem_slot``, ``ho_l2_init``,
  ``ho_l2_out``), ``start`` = HO_SIDX, ``cp_frac`` = HO_CP_FRAC, ``car_fw`` = HO_FW,
  ``code_step`` = HO_STEP. The request is held until ``ho_ready_i``; the answer
  (``ho_rsp_i.valid``, in the acceptance cycle or later) gives STATUS 3 with HO_CHAN = chan and
  HO_GEN = gen (``ok`` = 1) or STATUS 4 (``ok`` = 0);
* otherwise the engine's STATUS stands (a confirmed peak without HO_EN or without valid start
  values stays STATUS 2).

The record follows one cycle after the answer (or after the result, without a handover): 8 +
ceil(S / 2) beats (16 main, 9 smallest) on consecutive cycles, ``last`` on beat 7 + ceil(S /
2), bit-exact to the formats chapter: beat 0 carries PEAKS, beat 6 SRCH_STALL (saturated to 15
bits), beats 8 and up the group bests. Ring 1's staging (``dma_stage_beats``: 64 main, 16
smallest) holds a whole record in both configurations. HO_CHAN
and HO_GEN are 0 unless STATUS is 3. Beat 6 and HO_CP_FRAC (beat 7 [127:96]) carry the
engine's start values when it reported them valid for a confirmed peak (STATUS 2 to 4), else
they are 0. ``job_done_evt_o`` pulses with the last beat of every record and
``job_err_evt_o`` with it for statuses 4 to 7; the entry becomes DONE with the record's STATUS
in the same cycle. A record that finds ring 1's staging full is dropped whole by the DMA
(counted there); the queue does not wait.

``busy_o`` is high from the start to the last record beat.

Registers
---------

Descriptor i at 0x78000 + 0x40 i (table above); descriptors i >= JQ_DEPTH and unlisted offsets
answer err = 1. After reset the queue writes 0 into every descriptor word (JQ_DEPTH x 16
cycles: 256 main, 64 smallest); register accesses wait until it is done. Access time (ready
after the request's first cycle): 1 cycle for global registers, word 15, refused writes and
writes of words 0 .. 14 with all four byte strobes; 3 cycles for reads and strobed writes of
words 0 .. 14, plus at most 15 cycles while a descriptor read-out holds the RAM read port.

Global registers (0x7F000):

====== ============== ==== =========== ==============================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== ==============================================================
0x000  JQ_INFO        RO   JQ_DEPTH    [7:0] JQ_DEPTH
0x004  JQ_CTRL        RW   0           [0] HOLD: no new job starts while 1 (the running job
                                       continues)
0x008  JQ_STATUS      RO   0           [0] BUSY (``busy_o``), [1] FULL (no entry EMPTY or DONE),
                                       [2] QUIESCE (``quiesce_i``), [3] HOLD, [4] ABORT (abort
                                       raised, result not yet in), [5] HO_WAIT (handover request or
                                       answer outstanding), [11:8] ENTRY (running entry, with
                                       BUSY), [23:16] JOB_ID (of the running job once its CTRL word
                                       has been read), [28:24] pending entries; ENTRY and JOB_ID
                                       keep the last job's values while BUSY is 0
0x00C  JQ_PENDING     RO   0           bit i: entry i is PENDING
0x010  JQ_CANCEL      WO   -           write [0] = 1 with [11:8] = i: cancel pending entry i
0x014  JQ_ABORT       WO   -           write [0] = 1 with [11:8] = i: abort the running job if it
                                       is in entry i
0x020  JQ_SUBMITTED   RO   0           entries submitted (wraps)
0x024  JQ_STARTED     RO   0           jobs started (wraps)
0x028  JQ_FINISHED    RO   0           records written (wraps)
0x02C  JQ_CANCELLED   RO   0           pending entries cancelled (wraps)
0x030  JQ_REFUSED     RO   0           descriptor writes refused (wraps)
0x034  JQ_HO_OK       RO   0           handovers that got a channel (STATUS 3, wraps)
0x038  JQ_HO_FAIL     RO   0           handovers refused (STATUS 4, wraps)
0x03C  JQ_HO_LAT      RO   0           last handover: [15:0] cycles from the engine's result to the
                                       request, [31:16] to its acceptance (saturating)
====== ============== ==== =========== ==============================================================

In JQ_CANCEL and JQ_ABORT an unstrobed byte 1 reads as entry 0; bits [11:8] above
log2 JQ_DEPTH are ignored.

Assertions
----------

At most one of submit, cancel and start a cycle; submit only of an EMPTY or DONE entry, start
only of a PENDING one, done only of the RUNNING one; pending ranks unique and below the pending
count; the started entry is the best pending entry of its cycle; no host write to a locked
entry and no host RAM read in a read-out cycle; job and handover requests held stable until
taken; a result only while the engine runs, never with STATUS 3 or 4; a handover answer only
for an accepted request of the same JOB_ID; the request within 4 cycles of the result; record
beats consecutive; register-port protocol (``acg_reg_port_chk``).

Status
------

Built (``rtl/jobq``), lint-clean (Verilator -Wall, slang) and elaborated on both configurations,
and wired into ``acg_top``: job, abort and result with the acquisition engine, handover with the
channel unit, records on ring 1, JOB_DONE and JOB_ERR events; ``quiesce_i`` from the power
controller's quiesce sequence, ``busy_o`` and ``pending_o`` into its ``work_pending``.
``test_jobq`` (model ``dv/acg_model/jobq.py``, the testbench playing the engine and the
channel unit) passes on both configurations: start order by priority and age, job fields,
cancel and abort, full ring and refused writes, records of every STATUS bit-exact, handover
requests within 4 cycles (measured 1), quiesce hold, reset under traffic. The cover points are
written as SystemVerilog cover properties in the RTL (``cp_jobq_rec_drop`` is the DMA's
staging drop counter; ``cp_handover_vs_release`` is in the channel unit's tests).

Abort before the engine (the rule under *Host rules*): built in ``acg_jobq_run`` with
assertions (no job offered in or after the abort's cycle, no descriptor read after it but the
START words, a STATUS 5 record follows, no engine abort for a job the engine never took) and
cover points ``cp_jobq_abort_read`` and ``cp_jobq_abort_offer``. The JQ_ABORT request is
registered in ``acg_jobq`` (the register block decodes it one cycle before its answer), so it
acts in the cycle of its register answer. ``test_jobq`` passes on both configurations
(``jobq_cancel_abort`` with an abort during the read-out) and ``test_top_acq``'s
``top_acq_abort`` on the smallest configuration (main not run).

Clarifications
--------------

* JOB_ERR is raised for statuses 4 to 7: a descriptor error (7) is an error of the job as much
  as an abort or an overrun.
* Writes to a PENDING entry are refused as well as those to a RUNNING one: a pending
  descriptor may start in any cycle, and a write racing its read-out would start a job with a
  mix of old and new words.
* DONE entries are free: the host need not release them before reuse; their STATUS keeps the
  last job's STATUS until the next submit starts and finishes a job.
* TPL selects the channel unit's template TPL (mod the template count: 4 main, 2 smallest).
* ``quiesce_i`` is in the core domain, from the power controller (``acg_pwr_core``).

Two-component handover (specified, not built)
---------------------------------------------

A confirmed peak of a search for a pilot code, or for a data code, starts a two-component
channel (code generator chapter, section *Two-component channels*) when the job's handover
template asks for it: the template's COMP_CFG has COMP_MODE = 2 (register chapter, section
*Two-component channels*; templates cover the new channel-window offsets). With a template
of COMP_MODE = 0 the handover is the one of section *Result, handover and record*, unchanged.
This is specified and not built in ``rtl/jobq``, ``rtl/acq`` or ``rtl/chan``.

Which component was searched. Descriptor CTRL [24] HO_DATA (reserved today, reset 0): 0 the
job's code is the template's pilot (component P), 1 its data component (D). The two codes of
one satellite share phase and Doppler, so either search gives the channel's start values
(HO_SIDX, HO_CP_FRAC, HO_FW, HO_STEP) for both; searching the pilot is usual (no data-bit
sign changes in the coherent interval), searching the data code is allowed.

Companion code. The template holds what both components of a signal share (LFSR feedback and
output taps, short cycles, the secondary codes, DROT, FCOMP, the loop selects); what differs
per satellite is the companion code's identity: the other register-2 INIT of an LFSR pair
(GPS L5 XB of I5 against Q5, Galileo E5a register 2 of E5a-I against E5a-Q) or the other
memory slot (Galileo E1-B against E1-C). The acquisition engine gets one register per code
group for it:

====== ============== ==== =========== ==========================================================
Offset Name           Type Reset       Fields
====== ============== ==== =========== ==========================================================
0x400  ACQ_COMP g     RW   0           at 0x70400 + 4 g, 0 <= g < S: [13:0] COMP_L2_INIT,
                                       [19:14] COMP_MEM_SLOT: the companion of code group g's
                                       code (group 0: the descriptor's code)
====== ============== ==== =========== ==========================================================

The engine copies the peak's group companion into its result (``ho_comp_l2_init``,
``ho_comp_mem_slot``) as it does ``ho_l2_init`` and ``ho_mem_slot``; the job queue passes them
with HO_DATA in the handover request. ``acg_ho_req_t`` grows by ``ho_data`` (1 bit),
``comp_l2_init`` (14) and ``comp_mem_slot`` (6).

Channel initialization with a COMP_MODE = 2 template (the channel chapter's INIT, extended):

* HO_DATA = 0: the pilot's code fields (CODE_SRC, BOC_EN, MEM_SLOT, CODE_LEN, L1_*, L2_*) are
  the request's, as today; the data component's are the template's, with L2B_INIT =
  ``comp_l2_init`` and MEM_SLOT2 = ``comp_mem_slot``.
* HO_DATA = 1: the data component's code fields (CODE2_SRC = ``code_src``, BOC2_EN =
  ``boc_en``, MEM_SLOT2, L1B_*, L2B_*) are the request's, CODE_LEN the request's; the pilot's
  are the template's, with L2_INIT = ``comp_l2_init`` and MEM_SLOT = ``comp_mem_slot``.
* The state starts with SEC_IDX = 0, SEC2_IDX = 0, SEC2_VALID = 0 and INIT_PENDING = 1 (both
  LFSR pairs fast-forwarded in parallel); the channel synchronizes its pilot's secondary code
  like a one-component channel (the secondary index of a search is not handed over; see the
  known issues of the acquisition secondary code).

Budget. INIT writes the configuration word 7 of both banks and the state word 7 beside the
present 14 and 7 writes; in the main configuration these go to the component-2 RAM on its own
write port, so INIT stays within 24 cycles and the handover budget (the channel chapter's
3,423 cycles, this chapter's total of 3,422) is unchanged; in the smallest configuration the three
writes share the one RAM, 27 cycles (+3). The channel-start run of the longer pair sets the
code fast-forward term (1,288 cycles for a 10,230-chip code), as before. Against the target
of one epoch plus 200 cycles nothing changes.

Cover points to add: cp_handover_dual_pilot, cp_handover_dual_data (a two-component start from
each kind of search), cp_handover_dual_memory (E1 B/C: both codes from memory slots).
