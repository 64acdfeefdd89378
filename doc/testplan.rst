Test plan
=========

Every test of the block: what it checks, against what, in which configurations, and its
status. The status column says *built* when the test file exists in ``dv/tests`` and *not yet
built* otherwise; whether a built test passes is recorded by the CI run and in the known
issues list, not here. Cover points are named ``cp_*``; each is defined in the chapter of the
unit it belongs to (or below) and collected by the test that names it.

.. contents::
   :local:

Conventions
-----------

* Framework: pyuvm 5.0 on cocotb 2.1 with Verilator 5.052; cocotbext-axi for the AXI4-Lite
  manager and the AXI4 memory; a cocotb RF-port driver feeding composite signals from the
  Python reference model (``dv/acg_model``): a sum of satellites, each with its own code
  delay, attenuation, Doppler and data bits, plus Gaussian noise, quantized to 2 or 4 bits.
* Each pytest file ``dv/tests/test_<name>.py`` calls ``acg_runner.run_tb``; the cocotb
  modules live in ``dv/tests/<name>/``, one test or class per file.
* Every test: fixed seed; a cycle watchdog (the test fails if it has not finished within its
  stated number of cycles); random initial state (``+verilator+rand+reset+2``); assertions
  on; both shipped configurations where the unit exists; expected values from the reference
  model or an independent implementation, never from the design; a check that cannot run
  fails.
* Throughput and latency figures are measured in cycles by the tests named below and printed
  with the target; a missed target is a failing check.
* Short programmable codes and epochs (for example 63- or 127-chip codes, 0.1 ms epochs)
  keep each test file under about 2 minutes; the full 1,023- and 10,230-chip codes run in
  the unit tests of the code generator.
* SystemVerilog protocol checkers (``dv/sva``) are bound in the top-level wrapper: AXI4
  write manager, AXI4-Lite subordinate, RF sample ports, Q-Channel.
* The testbench wrappers of ``dv/tb`` share their repeated blocks as modules, each wrapper's
  variant a parameter: ``acg_tb_clk_rst`` (clock hold and reset arm of one clock domain),
  ``acg_tb_reg_port`` (flat register port), ``acg_tb_axi_wr_port`` (flat AXI4 write manager
  with its protocol checker) and ``acg_tb_code_ram`` (code RAM with one active read client);
  ``acg_runner`` adds to a build the ones that its wrappers instantiate.
* Visibility: the models are built without ``--public-flat-rw`` (which cocotb's runner adds):
  ``dv/tb/acg_tb_public.vlt`` makes the testbench modules' signals writable and every net
  below them read-only, so the design's combinational logic stays out of the model's
  input-combinational evaluation (the smallest configuration's top_trk_l1ca ran in 102 s
  instead of 405 s). Environments read design nets (hierarchy probes) and never write them;
  a generate-block element is found by its full name (``g_lane[0]``) since a block holding its
  genvar has a scope of its own.

CI targets
----------

============ ====================================================================== ===========
Target       Content                                                                Status
============ ====================================================================== ===========
lint         Verilator -Wall and slang on both configurations; Verible format check built
test         every ``dv/tests/test_*.py``                                           built
elab         Yosys (read_slang): no latch, loop, undriven or multiply driven net    built
coverage     90% of lines and branches, every exclusion with a reason, every cover  built
             point of this plan hit (``make coverage``, section Coverage below)
formal       SymbiYosys proofs of arbiters, FIFOs, the register bridge, the DMA     built
             ordering rule and the channel ownership arbiter (list below), each
             property also as concurrent SVA run in Verilator
mutants      30 one-line RTL faults drawn with shuf across the units, half in       built
             control logic, one table (old text, new text, catching test)
gl           smallest configuration's netlist in Icarus: control outputs known      built; run
             after reset from X, register access through AXI4-Lite (below)          once, reset
                                                                                    check fails
                                                                                    (known
                                                                                    issues)
============ ====================================================================== ===========

``make test`` (the CI's test command) runs every unit test module on both configurations,
every top-level case of the smallest configuration and top_trk_l5_e1 on the main
configuration; the other main-configuration top-level cases are in ``make test-long``
(``dv/tests/conftest.py``, ``_LONG_CASES``) and ``make test-full``. ``make gl`` and
``make perf`` are run by hand, not by CI.

Gate-level simulation (``make gl``, ``dv/gl``): the netlist of
``make synth SYN_CFG=small SYN_UNITS=top`` in Icarus Verilog 13 with the flow's ASAP7 RVT
cell models and the project's RAM macro models. ``gl_reset``: from X (every flop and net
unknown, inputs undriven) the three resets asserted, the clocks started and the other inputs
idle, the resets released on their own clocks; every control output (AXI4-Lite and AXI4
valid, ready and wlast, QACCEPTn, QDENY, QACTIVE, every interrupt line) must be 0 or 1 in
each of the 200 bus cycles that follow. ``gl_regs``: the documented reset values of ID,
VERSION, CONFIG_ID (from its field table), SCRATCH, CG_EN, QCH_STATUS, DMA_STATUS, the
front-end port's DECIM and GAIN and SBUF_CONFIG (bus, sample and core domains), SCRATCH
written and read back with two patterns, every response OKAY with known data. The struct
ports' layouts are typed in from acg_pkg and checked against the netlist's port widths. Not
covered at gate level: a tracking or DMA record case (not tried). One run, on an earlier
tree's netlist: gl_reset failed (WLAST unknown after reset, since forced to 0 without
WVALID), gl_regs passed (known issues).

Unit tests
----------

``test_cc`` (built; configurations: parameter sets of each cell)
   common cells: ``acg_fifo_async`` under random clock ratios (both faster, both slower, near
   equal, jittered) with random valid/ready, order, no loss, full/empty, one-side reset;
   ``acg_fifo_sync`` and ``acg_skid`` full throughput and backpressure; ``acg_reg_bridge``
   random accesses against a register file, destination held in reset answers err, resets of
   either side in transfers, short destination resets just after an access (not repeated);
   ``acg_sync_pulse`` every event once; ``acg_arb_rr`` fairness and one-hot; ``acg_div`` and
   ``acg_cordic_vec`` bit-exact against an independent Python implementation of the documented
   algorithm (random and corner inputs, full throughput, latency measured); RAM wrappers against
   an array, with and without ACG_ASAP7

``test_fe`` (built; configurations: main, small)
   front end bit-exact against the model: 2- and 4-bit inputs, decimation 4, 20 and another
   factor, blanking on pulsed interference, IF translation, saturation counters, AGC windows,
   time capture, full core-side FIFO (drops, disc, counter, event), reset under traffic

``test_fe``, front-end interference (built; configurations: main, small)
   notch cascade, spectrum monitor, jamming indicator, causes and spectrum dump against the
   model ``dv/acg_model/fe_intf.py`` (written from the front-end chapter, sections 16 to 20),
   every case with its words, counters and interference registers bit-exact:
   ``fe_intf_regs`` reset values of every new register, read-back with reserved bits, the
   error answers (MODE 3, K and STEP out of range, zero hysteresis counts, AVG over 4, MON_INT
   off its grid or range, MON_IDX >= N, notch offsets of absent notches, static writes while
   running), RO writes, W1C; ``fe_notch_host`` bypass (every notch OFF, or AUTO with the
   monitor off, identical to the path without notches), notches forced at a host frequency
   with tracking, CMD.APPLY changes at block floor(n0 / 32) + 2, the steady-state attenuation
   at the tone (printed, FE_NOTCH_ATT, target at least 30 dB); ``fe_notch_auto`` engage after
   ENG_CNT detecting groups at the tone's bin word, release REL_CNT groups after the tone
   ends, a second notch never taking a claimed entry; ``fe_notch_stat`` NOTCH_STAT read
   several times a block through an engage and a release against the model's state of each
   block (ENGC and RELC change with E and TH, a decision showing from the block after its
   boundary), kept after a stream stop with ENGC 1 and with RELC 2 also across new host
   values, the stream-start state (ENGC = RELC = 0) from the next enable before its first
   sample; ``fe_notch_sweep`` a tone swept at 100 kHz per millisecond over 0.4 ms, the worst
   attenuation over 1,024-sample windows (printed, FE_NOTCH_SWEEP, target at least 20 dB);
   ``fe_notch_sat`` an input built against the notch's impulse response to pass the 14-bit
   clamp (CNT_NSAT, NSAT; the 2-bit input cannot reach it), with TH off and at the CORDIC's
   tie between quarter turns; ``fe_mon_spectrum`` every bin of the result RAM through
   MON_IDX / MON_BIN, the detector entries; two tones 1 MHz apart and three bins apart: the
   stronger tone's bin the strongest detected entry, the weaker one's the next detected entry
   when the bins are at least two apart and no entry when they are adjacent (1 MHz: three bins
   in the main configuration, adjacent bins in the smallest) (FE_MON); ``fe_jam`` a wideband
   noise burst flagged in the windows inside it and nowhere else; ``fe_intf_irq`` INTF_CAUSE
   set whatever the mask, intf_evt pulses per unmasked event cycle for masks 0, DETECT, ENGAGE
   and all, write-one-to-clear per bit; ``fe_spec_dump`` the records of two dumps at the dump
   port against the formats chapter's layout. Model
   self-check (``test_intf_model_self_check``): the CORDIC against the exponential, the
   transform against numpy.fft and a float transform within the chapter's stage bound, the
   notch's steady-state response against the analytic transfer function; the signal
   generator's tones, sweeps and noise bursts against their definitions
   (``test_interference_generator``).

``test_sbuf`` (built; configurations: main, small)
   sample buffer: random writer and random readers on all ports with random backpressure, every
   word checked against the model; a reader lagging at the wrap flagged overrun exactly as the
   validity rule says; discontinuity; continuation commands (sbuf_cont: start at a segment
   start D with cont 0 and 1, D - 8k with both, unaligned cont = 1 starts around D, segment 0
   at index 0; words and overrun word as the Discontinuity rule gives, RD_OVR_COUNT), and
   random cont with commands aimed at segment starts in sbuf_random; every port's read rate
   with all readers active against its stated guarantee (lanes one word a cycle in the main
   configuration; the acquisition and snapshot ports' minimum share, also while the lanes
   stream) and every lane at 0.98 words a cycle or more with the writer idle and at one word
   every 160 cycles in both configurations.
   Read-port cancel (sbuf_cancel): cancels with only a command offered, before the first word,
   while a stream waits for samples that are never written, while words are delivered and with
   two streams open; the port idle in the next cycle, every word taken before the cancel a
   correct prefix, every later stream whole. Snapshot capture (the unit
   drives the snapshot read port, its records go through one real record staging): every record
   checked field by field and sample by sample against the buffer model; modes NOW, SIDX, TIME
   (future, past, before the segment) and TCAP (negative offset, strobe before START ignored);
   start index and time tag from the model's time mapping; overrun at the first word, at a
   discontinuity and when the writer outruns the capture, with padding; ABORT while running
   and while armed; staging-full drops counted exactly; registers (reset, masks, unmapped,
   read-only); random captures under random traffic on every other port; reset in the middle
   of a capture; a segment start at a later command's first sample and inside a command
   (sbuf_snap_cont: S = D - 240, - 480, - 720, - 248, - 245, - 232 stop at D with END = 1 and
   the whole words before D, S = D completes; cont 0 on the first command, 1 on the others)

``test_dma`` (built; configurations: main, small)
   DMA: four rings at once, random AW/W/B backpressure, SLVERR and DECERR on one ring while the
   others run, index never exposing a record without OKAY, error
   stop/log/interrupt/drop/restart, staging-full and ring-full drops (with the ring-full drop
   pulse), write-data utilization with coalescing (target at least 80%), quiesce flush and
   drained hold, quiesce during an errored burst with records pending (dma_quiesce_err)

``test_codegen`` (built; configurations: main, small)
   code generator: GPS C/A PRNs against typed-in standard codes, L5 and E5a from their
   polynomials, short test codes, memory codes with wrap, BOC, secondary codes, all 16 positions
   at every spacing, every strobe shape; cp_spacing[0..4], cp_weight_*, cp_lfsr_short_cycle,
   cp_lfsr_code_restart, cp_mem_wrap, cp_boc_half_chip, cp_init_fast_forward

``test_lane`` (built; configurations: main, small)
   lane: finger accumulators bit-exact against the model for L1 C/A, E1 BOC(1,1) with pilot
   secondary code, L5 and E5a, every strobe shape, epoch rollover at each position
   (cp_epoch_rollover_pos[0..7], cp_boundary_next_word_start); back-to-back slots of different
   channels, idle cycles counted (design goal 0; cp_ctx_switch_back_to_back); overrun word and
   overrun slot; an overrun word as the first word of a NORMAL slot, on a continuation
   (cont = 1) and on a channel's first slot loaded with INIT_PENDING; the continuation and an
   overrun slot each right after another channel's slot whose code state reaches the
   write-back register after they have ended (the sample-buffer model accepting the next
   command early, lane_overrun); every read command's band, start, words and cont against its
   grant; saturation; close credit stall; RESUME copied into the close message and cleared by
   the closing write-back (about half the channels start with RESUME set); lane idle gating
   (lane_idle_gate, LANE_GATE; cp_lane_idle_gate): the gated datapath clock's edges, counted
   through the gate output, against the power chapter's enable timing cycle by cycle, none in
   an idle stretch, every edge in test mode, ``active_o`` high with every word and low when
   idle, results bit-exact

``test_chan`` (built; configurations: main, small)
   channel unit with lane and engine stubs driven from Python: the shadow rule with an UPDATE
   answered in the boundary capture cycle, the cycle before and after
   (cp_shadow_same_cycle_boundary, cp_shadow_one_cycle_before); refused shadow writes while
   pending; commit with NCO write-back and override on and off; START checks; ownership: claim,
   release, handover, handover racing a release and a claim in the same and adjacent cycles
   (cp_handover_vs_release, cp_handover_vs_claim), no free channel; stale-generation write-backs
   dropped; host accesses against full context traffic (wait bound); RAM contents against a
   model of the state and banks; module chan_load_commit: a load carrying a commit landed
   against the other lane's commit load at every offset of a -20 .. +20-cycle window, with
   back-to-back host reads and an engine configuration read requested every cycle, every
   load's time against the 26-cycle bound and its beats, the engine reads' beats, the host
   reads and the committed banks against ``acg_model.chan`` (CHAN_LOAD_COMMIT); module
   chan_fingers: every finger offset 0x070 .. 0x08C of a claimed channel's window (shadow and,
   after START, active bank) and of every template written and read: OKAY and the value for
   f < ``num_fingers``, err with RDATA 0 and nothing written for the others (smallest
   configuration), and the first load after START and after a handover from each template
   carrying the model's bank (no refused finger word)

``test_chan`` module ``chan_prop`` (built; configurations: main, small)
   propagate requests of the power controller against the power chapter's formulas computed
   in Python: gaps of 1 to 65,535 epochs, code Doppler inside and beyond CODE_LEN (error, no
   write, no event), a request for a channel not in RUN (dropped), CHEV_PROP events, host state
   registers and the whole loaded state (INIT_PENDING, RESUME = !FIRST); cycles per request
   (CHAN_PROP)

``test_pwr`` (built; configurations: main, small)
   core-domain power controller with the surrounding units played by the test: registers,
   two duty-cycle periods (park at the R-th reference close, no request before B + G *
   REF_EPS, one request per running channel, release), a quiesce with a job running
   (QUIESCE_DONE only without a job, gap k + 1 measured on the write index), a quiesce
   withdrawn before the park, PROP_ERR, work pending; with a job pending (pwr_pending):
   work_pending_o one cycle after jobq_pending_i alone, held and random, WORK_PENDING, and a
   quiesce reaching QUIESCE_DONE with a job pending but not with one running; the lane clock
   enable ``lane_clk_en_o`` low only while parked, falling within 3 cycles of parked_i,
   rising with the fall of park_o, not falling for a withdrawn quiesce (PWR_SEQ)

``test_sched`` (built; configurations: main, small)
   scheduler with a band-writer model and lane models: EDF order against a reference scheduler
   in Python, eligibility (SLOT_MIN, boundary in buffer), slot lengths, boundary estimate high
   and low, two lanes taking the same candidate, overrun at grant with a channel lagging at the
   buffer wrap (cp_lag_at_wrap, cp_overrun_at_grant), park; park at each channel's boundary
   with channels in the middle of an epoch granted while parked and parked_o only once every
   epoch is complete (sched_park, SCHED_PARK; cp_park_open_epochs); lane busy counters against
   the models' own count; lane enables (sched_lane_en, SCHED_LANE_EN): no new grant on a lane
   whose lane_en_i is 0, the other lane serving every running channel, none with the only
   lane off; every grant's cont bit against the model (0 for a channel's first slot after
   CHEV_START, including restarts with a new generation, and after CHEV_PROP; 1 for its later
   slots; 0 for OVERRUN grants), with CHEV_PROP events sent to every running channel while
   parked in sched_park (first grants after a propagation counted)

``test_trk`` (built; configurations: main, small, main_trkiter, small_trkpipe)
   loop engine with close messages from the model: E_P, E_F, D, filter states, NCO words and
   records bit-exact for both orders, both banks, overrides, aiding, false-lock correction,
   secondary phase flip, first, overrun and resume messages; initiation interval and latency
   measured (pipelined form: GAP_MIN at least 8, LAT under 300); 128 (8) channels closing
   together: every write-back within 1,500 cycles of its close
   (cp_all_channels_close_together); a profile's first COMMIT timed around the issue of a
   message that uses it: the reset values when the commit's edge ends the issue cycle, the
   new set when the issue cycle starts at the edge or later, at least one issue starting at
   the edge (trk_commit).

   Datapath forms. Every module runs on the two shipped configurations, each with the form
   its ``dp_iter`` selects, and on two test-only configurations of ``dv/tb/acg_tb_cfg_pkg.sv``
   that build the other form (runner names main_trkiter and small_trkpipe; only test_trk
   uses them): small_trkpipe is the smallest configuration with the pipelined form;
   main_trkiter is the main configuration (8 fingers, 2 lanes, 4 ports) with the iterative
   form and 8 channels instead of 128, because the iterative form's elaboration check
   (loop-engine chapter, *Datapath forms*: NCH x 96 + 155 <= DP_ITER_BOUND) refuses 16
   channels or more by design. The model reads each as the shipped configuration of its size
   with those fields. The environment checks each form's schedule from that chapter on every
   message (lock request to write-back 103 pipelined, 116 iterative; the records from the
   write-back's cycle), trk_regs its TRK_INFO, trk_commit its issue point (lock request less
   47 or 71), trk_burst its idle-engine latency (13 + 150 or 13 + 187) and, on the pipelined
   form only, the architecture's initiation interval of 8 and latency under 300.
   ``test_trk_cfg_mirror`` checks that the model's table has the dp_iter of acg_pkg.sv;
   ``test_trk_iter_main_refused`` elaborates the iterative form at the main configuration's
   128 channels (``ACG_CFG_MAIN_TRK_ITER_128``, never simulated) and expects the form's
   DP_ITER_BOUND error, and main_trkiter's 8 channels to elaborate.

   ``trk_close_all``: every channel offered in the same cycle (each lane its share back to
   back), three rounds; each channel's epoch close to NCO write-back (with the lane's 9
   cycles) and the cycles per update (gaps between consecutive write-backs, the round's span
   per channel) printed beside DP_ITER_BOUND (TRK_CLOSE_ALL); fails above the bound.
   ``trk_hazard``: stimulus that a stepwise datapath would get wrong: a channel's next close
   offered in the cycle after its write-back (alone, then three channels), the pessimistic
   lock changing in the lock response's cycle, a second channel's close offered 0 to past
   the write-back cycles after a first one's (one cycle either side of its lock request and
   write-back), and, under random back-to-back traffic, profile staging writes and COMMITs
   of profiles in use (each message uses the whole set active at its issue), channel
   override and aiding changes after a fetch, pessimistic lock toggles of idle channels and
   the loop state readback of a channel before its lock request (cover points b2b_same_chan,
   close_during_update, commit_mid_update, commit_after_lreq, commit_in_update,
   commit_before_issue, cfg_change_in_flight, readback_in_flight, pess_idle_toggle).
   ``trk_rb_race``: the loop state readback aimed at the channel's write-back cycle (-6 to +6
   cycles): each word that of before or after the update, no read of the state RAM address
   written in the same cycle. ``trk_reset``: reset asserted mid-cycle three times under
   traffic (between a lock request and its write-back, during a record, between a
   configuration read and its lock request); no output of an earlier message after it,
   global and profile registers at their reset values, then every channel from FIRST
   bit-exact against a reset model. ``trk_corner``: the prompt over every pair of 13 extreme
   components (0, +-1, +-3, +-(2^23 - 1), +-2^24, +-2^30, +-(2^31 - 1)), early and late from the
   same set with the degenerate pairs forced (E = L = 0, one zero, E = L, opposite full
   scale), consecutive extreme prompts for the FLL, saturation flags, full-scale unused
   fingers; loops on, designed and full-range profiles. ``trk_first_bank``: channels reused
   for five generations each, the FIRST message arriving with ``pess_lock_i`` = 1 from the
   previous generation (the lock responses' flag, in the response's cycle), banks 0 and 1
   different: under BANK_MODE 0 and 1 a FIRST record has BANK = 0 and equals the record with
   bank 0 forced (CODE_CORR, CAR_LOOP, CAR_FW_NEXT, CODE_STEP_NEXT), the later epochs follow
   the lock after the previous epoch, BANK_MODE 2 and 3 hold at FIRST. ``trk_overrun_tag``:
   generations ended by an OVERRUN close of an epoch that took no sample (zero sums, TAG_SIDX
   equal to the previous record's), others by an OVERRUN close that took samples, one by an
   OVERRUN at FIRST, then a FIRST below the old tags: no assertion (``a_tag_monotonic``), the
   environment's tag check (above the previous tag, or equal in an OVERRUN record), records
   bit-exact, loop state unchanged by the OVERRUN messages.

``test_lock`` (built; configurations: main, small)
   lock unit with requests from the model: lock counters at the LO and LP thresholds, C/N0
   bit-exact at several C/N0 values and at the floor and ceiling, a Q-arm-only channel whose
   prompts drop at a block start (the block shift from LQ), false-lock detection, bit
   synchronization found, failed, and waiting for a context, secondary synchronization of CS25,
   NH20, NH10 and CS100 with both polarities, symbols; LOCK_LAT fixed

``test_acq`` (built; configurations: main, small)
   acquisition engine with a sample-buffer model: partial correlations, mixer bank, coherent and
   non-coherent memories and peak list bit-exact against the model; grouping; multi-pass;
   verification dwell; secondary-code wipe-off of a pilot code over coherent intervals of
   several primary periods (acq_sec); map dump with the DMA's ring-2 staging full, records
   dropped and counted (acq_map_full); busy fraction from CYC_BUSY / CYC_JOB on a 64-block
   and on the longest prebuffered dwell (acq_meas, acq_meas_long; target at least 90%, main).
   Distinct peak list, group bests and per-group secondary codes, bit-exact against the model
   (PEAKS, the list with 0 above PEAKS, every group best with 0 for groups at or above NG,
   SRCH_STALL equal to ACQ_SRCH_STALL): several strong cells of one zone give one entry and
   equal MAG is resolved by the key (acq_peaks); exclusion across a section boundary (phases
   N - 1 and N of one group) and across a Doppler-pass bin edge, ZC 5 / ZB 0 and
   ACQ_PEAK_FLOOR (acq_zone); data whose MAG rises along the visiting order so that every cell
   is a candidate, SRCH_STALL > 0 in the result and the register with the list exact, and a
   FLOOR above every MAG with no candidate, SRCH_STALL 0 (acq_stall); every grouping mode
   GROUP 0 .. log2 S (acq_group_modes); two code groups with different secondary codes, each
   finding its satellite only with its own (acq_sec_groups); the new registers' reset values,
   read-back, the group-0 alias and the unmapped offsets around them (acq_regs); a three-pass
   busy measurement, 1 ms coherent, four non-coherent, samples buffered, ACQ_MEAS line, at
   least 90% on both configurations (acq_meas3). Aborts while computing, three cycles after
   the start and while the job waits for samples 2^20 ahead of the writer, each followed by
   a job checked bit-exact (acq_abort; the third hung the engine before the read port had a
   cancel). An abort swept over -2 .. +4 cycles of the datapath's acceptance of the job's first
   pass, one of them in the reader's start cycle (probed): STATUS 5, no read command from the
   abort on, each followed by a job checked bit-exact (acq_abort_start). A band written as two
   segments (the discontinuity bit on the word of X): one-pass reads with X the first sample of
   the reader's second, third or fourth 64-word command, or inside its first, end with STATUS 6
   as the model gives; a two-pass job starting at X is exact; every pass's first read command
   has cont = 0 and every later one cont = 1, each continuing the previous one (acq_seg_cont).
   The model's list is checked without a
   simulator against a slow evaluation of the list definition on noise jobs and hand-built
   MAG arrays (zone, ties, lag DL = 3, shrinking zone replacement, FLOOR, every cell a
   candidate), and its per-group secondary codes against per-cell loops
   (test_acq_model_list_slow, test_acq_model_list_cases, test_acq_model_slow_cells_sec_groups,
   test_acq_model_sec_checks, test_acq_model_record)

``test_jobq`` (built; configurations: main, small)
   job queue with an engine model: priority and age order, refused writes, result records
   of 8 + ceil(S / 2) beats (random PEAKS with the entries above it 0, group bests, SRCH_STALL
   beyond the 15-bit record field: saturated, cp_jobq_stall_saturated), handover requests, no
   free channel; JQ_STATUS under HOLD (HOLD, BUSY, pending count, reserved bits 0);
   ``pending_o`` in every cycle of every case against the model's pending set (within 2
   cycles of a submit, cancel or start), and held under HOLD, behind a running job and under
   quiesce_i, low with only a job running (jobq_pending)

Top-level tests
---------------

All through ``dv/tb/acg_tb_top.sv`` (``acg_top`` as ``u_top`` with flat AXI signals and the
protocol checkers bound).

``test_top_intf`` (built; configurations: small in make test, main in make test-long)
   ``top_intf_cn0``: a tracked GPS L1 C/A channel (55 dB-Hz, 33-chip epochs, C/N0 estimator
   M = 20, K = 1) in one stream of three segments: clean (40 epochs), a CW tone 30 dB above the
   noise in the 4.092 MHz channel band with notch 0 forced on it through CMD.APPLY (60 epochs),
   the same tone with the notch off (60 epochs); every epoch record bit-exact against the model
   (front-end model with the cascade and the two applied updates at their APPLY_IDX samples);
   the segment means of the block's C/N0 estimates printed (TOP_INTF_CN0): clean within 4 dB of
   the generated 55 dB-Hz, without the notch at least 10 dB below clean, with the notch within
   3 dB of clean (the requirement). ``top_intf_dump``: a CMD.DUMP of the port's first monitor
   group, the spectrum records in ring 3 beat by beat against the model and the formats
   chapter's layout, the strongest bin the tone's, DUMP_CNT, no ring-3 drop.

``test_regs`` (built; configurations: main, small)
   registers in all three domains through AXI4-Lite: reset values, write and read-back, W1C
   interrupt status, SLVERR on unmapped addresses in each domain, AW before W, W before AW and
   together, B and R backpressure, interleaving; Q-Channel at the register level
   (regs_qch: accept of an idle block with QCH_STATUS, counters and exit, QCH_TMO denials,
   cp_qch_accept, cp_qch_deny_timeout; regs_qch_job: denial with a job running and ABORT = 0,
   denial on a record dropped at a full ring, accept after a job ends with its record
   committed, cp_qch_deny_job, cp_qch_deny_ring_full, cp_quiesce_job_running); clock gates
   (regs_cg: SLVERR for every gated unit's range and OKAY elsewhere, gate outputs stopped or
   running per CG_EN bit, test mode, CG_EN reset hold on a core or sample reset,
   cp_cg_gated_access)

``test_top_smp`` (built; configurations: main, small)
   a synthetic multi-satellite signal on one port; front end programmed through AXI4-Lite; words
   at the sample buffer's write port against the model; write index register read back

``test_top_trk`` (built; configurations: main, small as listed per module)
   the end-to-end tracking path (front end, sample buffer, lanes, channel unit, scheduler,
   loop engine, ring 0 of the DMA), every epoch record in memory bit-exact against the
   model's top-level orchestration (``dv/acg_model/top.py``):
   ``top_trk_l1ca`` (main, small): L1 C/A at 4.092 Msps, Doppler and data bits, closed loop,
   a host commit mid-run and a refused shadow write while the update is pending;
   ``top_trk_l5_e1`` (main): E1-C with its memory code, BOC(1,1) and CS25 on port 0 and L5 at
   20.46 Msps on port 1, slots on both lanes;
   ``top_trk_shadow_same_cycle`` (main, small): UPDATE aimed at the boundary-capture cycle
   and one cycle before it, checked against the chapter's rule
   (cp_shadow_same_cycle_boundary);
   ``top_trk_lag_wrap`` (small): a stalled channel lagging past the buffer wrap gets one
   OVERRUN record, status, OVR_MASK and the error interrupt, never stale samples, while a
   second channel stays bit-exact (cp_lag_at_wrap);
   ``top_trk_seg_restart`` (small): slots of one buffer word (SLOT_MIN = SLOT_MAX = 1) and a
   stream restart (CTRL.EN 0, then 1) aimed by the write index into an epoch that starts on a
   word boundary, so that the new segment starts exactly at a slot start of the tracked
   channel: the epoch closes as OVERRUN at the segment start (record bit-exact against the
   model with that discontinuity), STATUS OVERRUN, OVR_MASK, CHAN_OVERRUN and SBUF_OVERRUN,
   the lane port's RD_OVR_COUNT 1, the ERROR line, and no record after it;
   ``top_trk_axi_err`` (main, small): SLVERR on ring 0 stops the ring, logs, interrupts and
   counts drops while tracking continues; after restart the records are bit-exact again
   (cp_axi_slverr); ``top_trk_lock_restart`` (small): a channel tracked with BANK_MODE 0
   until PESS_LOCK, CMD STOP, new state registers and CMD START while the lock unit still
   shows the pessimistic lock: the second generation's FIRST record has BANK = 0 and bank 0's
   loop outputs, both generations bit-exact against the model with one lock model. Each
   prints TOP_TRK_MEAS (lane busy, epoch close to write-back, ring-0 utilization) at its
   light load of one or two channels. Not covered here: DECERR on
   ring 0 (covered in test_dma at unit level), a data-bit flip during pull-in at the top level
   (covered by test_trk's closed loop in the model with the RTL bit-exact).

``test_top_load`` (built; configurations: main, small)
   ``top_load_full``: main configuration, scheduler under full load: 64 channels at 20.46 Msps
   and 64 at 4.092 Msps on two bands with short epochs; LANE_BUSY / CYCLE at most 50% per
   lane; no overrun; every epoch-close to write-back at most 1,500 cycles (LAT_MAX); epoch-
   record DMA write-data utilization with coalescing at least 80%.
   ``top_load_close``: every channel (128 main, 8 smallest) on one C/A band started at the
   same sample, so all channels close each epoch in the same window through the real
   scheduler, lanes, loop engine and DMA (cp_all_channels_close_together at the top level);
   the 1,500-cycle close-to-write-back bound checked per channel from the hierarchy, worst
   figure and close-window width printed (TOP_LOAD_CLOSE); the checks of top_load_full. The
   line also names the loop engine's datapath form and prints its worst close to write-back
   beside DP_ITER_BOUND and its cycles per update, the gaps between consecutive write-backs
   whose second message was accepted by the first one's write-back (with the iterative form
   the engine's issue interval; with the pipelined form the lane's close spacing).

``perf_top_load`` (``make perf``, not make test; run once on both configurations, both passed)
   tracking capacity with 1 ms epochs: main 64 L5 channels at 20.46 Msps and 64 C/A channels at
   4.092 Msps (smallest: 8 C/A channels), at least three records per channel, the checks of
   top_load_full (records bit-exact, no overrun, lane busy at most 50%, close to write-back,
   ring-0 utilization); TOP_PERF_MEAS.

``test_top_ho`` (built; configurations as listed per module)
   acquisition job with HO_EN and VERIFY_EN through the job queue, hardware handover into a
   free channel from a template, the ring-1 record and the new channel's ring-0 records
   bit-exact against the models from the first record on. ``top_ho_l1ca`` (main, small: job on
   buffered samples) and ``top_ho_realtime`` (small: job waiting for the writer) measure the
   engine result to first prompt accumulation against one epoch plus 200 cycles
   (cp_handover_latency, TOP_HO_MEAS). ``top_ho_multi`` (main, small): composite signal of
   three satellites, three queued jobs handed over to three channels (lowest free each time),
   all tracking bit-exact. ``top_ho_race`` (main, small): host RELEASE of the channel the handover
   will claim (lowest FREE) and of an IDLE channel when none is free, the release's arrival
   swept one cycle at a time over -3 .. +3 cycles of the handover request, job re-run per
   point: one winner, the result record (STATUS 3 or 4, NO_FREE_CHANNEL), the release never
   applied in INIT, every channel's STATUS, FREE_MASK and the handover counters against the
   arbiter model (cp_handover_vs_release at the top level, TOP_HO_RACE).

``test_top_acq`` (built; configurations: main, small; one case per module and configuration)
   top_acq_peaks: a composite signal of several satellites plus noise searched by one job
   written into the job queue's descriptor ring; the ring-1 result record bit-exact against
   the engine and job-queue models. top_acq_busy: the signal buffered first, then one
   compute-bound 64-block job whose samples are already buffered; its result record against
   the model, partial correlations per busy cycle (from the record's block count and
   CYC_BUSY) against 2,048 and the busy fraction CYC_BUSY / CYC_JOB against 90% (main).
   top_acq_multi: PRN 7 twice far apart in phase and PRN 12 and 21 in other code groups of one
   job, plus noise: each satellite its own entry of the distinct list, the record bit-exact.
   top_acq_mapfull: a map dump while the AXI memory holds AWREADY and WREADY low, so that ring
   2's staging is full: DROP.STAGE > 0, COMMIT + drops equal to the dump's records, the
   committed records exact and in order, the job's record exact and its busy fraction that of
   the same job without the dump. top_acq_abort: JQ_ABORT while the job queue reads the
   descriptor out of its RAM (probed): a STATUS 5 record at once, no engine read command.
   top_acq_abort_pass: JQ_ABORT timed from the probed cycles of the engine so that it reaches
   the engine one cycle after the datapath accepts the job's first pass: a STATUS 5 record with
   CYC_BUSY and BLOCKS 0, no engine read command from the abort on, then the same job's record
   bit-exact (main in make test-long). The
   handover with its latency (cp_handover_latency) and the release race
   (cp_handover_vs_release) are test_top_ho's.

``test_top_lock`` (not yet built; configurations: main, small)
   lock, C/N0 and bit sync on tracked signals: lock flags, C/N0 within tolerance of the model's
   value for the generated C/N0 and bit-exact against the model's integer path, bit
   synchronization on L1 C/A, secondary sync on E1-C (main: L5Q, E5a-Q), symbols against the
   data bits

``test_top_pwr`` (built; configurations: main, small; one case per module and configuration)
   power control and quiesce end to end, the Q-Channel checker on in every case; epoch
   records bit-exact against ``dv/acg_model/top.py`` with the idle gaps of
   ``dv/acg_model/pwr.py`` (the propagation formulas of the power chapter, RESUME epochs with
   no filter update and a lock report without update). The tracked signals are short memory
   codes (32 chips at 10.23 Mchip/s, one code period per epoch) so that EPOCH_CHIPS is a
   multiple of CODE_LEN, as the propagation requires:
   ``top_pwr_qch_idle``: quiesce with no work accepted, QCH_STATUS in Q_STOPPED, exit, a second
   request, then a channel tracks bit-exact;
   ``top_pwr_qch_track``: quiesce under tracking load: open epochs complete, every record
   written before QACCEPTn, lanes parked while stopped, exit, RESUME record and later records
   bit-exact with the measured gap (the gap length is found among the lengths that leave a
   partial epoch before the record's tag);
   ``top_pwr_qch_job``: a running acquisition job: denied with QCH_ABORT = 0 (the job then
   completes bit-exact), accepted with the job aborted (STATUS 5) with QCH_ABORT = 1, a normal
   job after the exit (cp_quiesce_job_running);
   ``top_pwr_qch_pending``: no channel, DMA idle: a job held by JQ_CTRL.HOLD and one submitted
   in Q_STOPPED keep QACTIVE, QCH_STATUS.QACTIVE and PWR_STATUS.WORK_PENDING high while they
   wait and run, up to the record in memory, then low; records bit-exact;
   ``top_pwr_qch_err``: SLVERR on ring 0 with its responses held back and records staged behind
   it when QREQn falls, ring 1's staged record drained and committed, the record accounting
   (committed, dropped, lost in the failed and later bursts), QACCEPTn, then restart and
   tracking across the gap (cp_quiesce_errored_burst);
   ``top_pwr_qch_deny``: denial by QCH_TMO and by a full ring, the channel running as before
   each denial (no RESUME, bit-exact with no gap); the ring-full request is raised in the
   cycle after the scheduler opens a slot of the channel (read-only probe), so that the park
   waits for the slot's end and its record reaches the full ring during Q_REQUEST (the DMA's
   full_drop_o seen in Q_REQUEST); a request between slots finds the channel at its boundary
   and nothing staged, and is accepted (power chapter), so it cannot show this denial;
   ``top_pwr_duty``: duty-cycled idle R = 6, G = 3 on two channels, several periods, RESUME
   spacing and every record bit-exact (cp_duty_idle_resume);
   ``top_pwr_cg``: CG_EN under traffic: the gated unit's register answer, tracking unaffected,
   ungating resumes work (a job after ungating the acquisition path, tracking after ungating
   the tracking units in a stream pause);
   ``top_pwr_cg_test_mode``: test mode with CG_EN = 0: every access passes, tracking
   bit-exact;
   ``top_pwr_cg_dma``: CG_EN.DMA cleared with ring-0 bursts outstanding (responses held) and
   records presented: both DMA gates stay open (every gated edge, CG_STATUS 3, DMA registers
   SLVERR by the CG_EN bit) until the DMA is idle; with the bit still 0 the gates close
   between records and every record opens them again; with the DMA idle CG_STATUS 0 and no
   gated edge; then every epoch's record in ring 0, no drop, bit-exact against the model
   (cp_dma_gate_deferred, cp_dma_gate_wake);
   ``top_pwr_reset_qch``, ``top_pwr_reset_duty``, ``top_pwr_reset_snap``: reset under
   traffic with a quiesce in progress, with the lanes parked in a duty-cycle gap and with a
   snapshot capture running; reset values, then a new run bit-exact (with a quiesce, the duty
   cycle or a capture again);
   snapshot capture (ring 3), every sample against ``dv/acg_model/snap.py`` on the band
   samples of the front-end model: ``top_snap_host`` (MODE SIDX in the buffer and ahead of
   the writer, MODE NOW), ``top_snap_trig`` (MODE TIME, MODE TCAP with positive and negative
   offsets, the strobe's CAP window), ``top_snap_stop`` (abort in ARMED and RUNNING, overrun
   on a stream discontinuity inside the capture), ``top_snap_cont`` (a stream restart at X,
   captures from X - 240, X - 480 and X - 248 stop at X with END = 1 and the samples before
   X bit-exact, OVERRUN, SBUF_OVERRUN), ``top_snap_drop`` (records dropped at a
   full ring-3 staging, DROPS, SNAP_DROP and the DMA's DROP.STAGE).
   ``top_pwr_lane_skip`` (smallest configuration): the only lane gated by CG_EN while a
   channel tracks, no grant and the lane gate enable low through the window, records
   bit-exact after ungating. ``top_pwr_lane_overrun`` (smallest configuration): the only
   lane gated while its channel waits at an epoch start, OVR_MARGIN raised and the writer
   let run past the overrun distance, the lane enabled again: one OVERRUN record of the
   epoch with no sample, TAG_SIDX equal to the previous record's, no assertion, records
   bit-exact, STATUS OVERRUN, OVR_MASK, OVERRUNS, CHAN_OVERRUN without SBUF_OVERRUN.
   Each prints TOP_PWR_MEAS. Not covered: a snapshot overrun by a start index more than the buffer behind the writer
   (it needs a stream longer than the buffer, 16,384 samples in the smallest and 65,536 in
   the main configuration).

Corner cases of the requirements
--------------------------------

================================================= =================================== ===============================
Corner case                                       Cover point                         Tests
================================================= =================================== ===============================
shadow update on the same cycle as an epoch       cp_shadow_same_cycle_boundary       test_chan, test_top_trk
boundary
handover racing a host release of the target      cp_handover_vs_release              test_chan, test_top_ho
channel
lagging channel at buffer wraparound              cp_lag_at_wrap                      test_sbuf (reader), test_sched,
                                                                                      test_top_trk
data-bit flip during PLL pull-in, no Costas slip  cp_bit_flip_pull_in                 test_trk (closed loop, RTL
                                                                                      bit-exact); not yet at top
                                                                                      level
quiesce during an errored burst with records      cp_quiesce_errored_burst            test_dma (DMA alone),
pending                                                                               test_top_pwr
================================================= =================================== ===============================

Measured figures
----------------

========================================== ============================= =====================
Figure                                     Target                        Measured by
========================================== ============================= =====================
lane busy, 64 x 20.46 + 64 x 4.092 Msps    at most 50% per lane          test_top_load, perf
epoch close to NCO write-back              at most 1,500 cycles          test_trk, test_top_load
close to write-back, all at once, per form at most 1,500 cycles          test_trk
                                           (DP_ITER_BOUND); cycles per   (trk_close_all),
                                           update printed                test_top_load
                                                                         (top_load_close)
loop engine initiation interval, latency   at most 8; under 300 cycles   test_trk (pipelined
                                                                         form)
handover to first prompt accumulation      one epoch plus 200 cycles     test_top_ho
acquisition partial correlations           2,048 per core cycle          test_acq
acquisition engine busy                    at least 90% of a job         test_acq, test_top_acq
epoch-record DMA write-data utilization    at least 80% coalesced        test_dma, test_top_load
per-lane sample-buffer read rate           one word a cycle              test_sbuf
sample-buffer background port read rate    guaranteed share (sbuf        test_sbuf
                                           chapter, read priorities)
context switch idle cycles                 0 (design goal)               test_lane
notch attenuation at a CW tone, steady     at least 30 dB                test_fe (fe_notch_host)
notch on a tone swept at 100 kHz/ms        at least 20 dB, worst window  test_fe (fe_notch_sweep)
C/N0 with a 30 dB tone and the notch       within 3 dB of the clean run  test_top_intf
========================================== ============================= =====================

Cover points
------------

The cover points of each unit are listed in its chapter. They are collected by:

* test_codegen, test_lane: cp_epoch_rollover_pos[0..7], cp_code_wrap_in_word, cp_sec_wrap,
  cp_spacing[0..4], cp_weight_pm1, cp_weight_pm2, cp_weight_reserved, cp_lfsr_short_cycle,
  cp_lfsr_code_restart, cp_mem_wrap, cp_mem_rd_collision, cp_init_fast_forward,
  cp_boc_half_chip.
* test_lane: cp_boundary_next_word_start, cp_ctx_switch_back_to_back, cp_slot_short,
  cp_drain_words, cp_overrun_word_mid_slot, cp_overrun_slot, cp_acc_saturation,
  cp_close_credit_stall, cp_wb_stall, cp_two_lanes_same_band.
* test_chan (the first two also in test_top_trk, the handover points also in test_top_acq):
  cp_shadow_same_cycle_boundary, cp_shadow_one_cycle_before, cp_shadow_write_refused,
  cp_commit_with_nco_wb, cp_override_on, cp_override_off, cp_handover_vs_release,
  cp_handover_vs_claim, cp_handover_no_free, cp_release_running, cp_stale_wb_dropped,
  cp_host_vs_ctx_collision, cp_start_refused.
* test_sched (cp_lag_at_wrap also in test_top_trk): cp_lag_at_wrap, cp_overrun_at_grant,
  cp_two_lanes_same_candidate, cp_stale_tree_skip, cp_boundary_in_buffer_grant,
  cp_estimate_low, cp_estimate_high, cp_slot_max_grant, cp_equal_keys, cp_all_channels_ready,
  cp_park, cp_park_open_epochs.
* test_trk (cp_all_channels_close_together also in test_top_load, top_load_close):
  cp_all_channels_close_together, cp_close_fifo_full, cp_first_epoch, cp_fll_prev_invalid,
  cp_fll_fold, cp_costas_q_axis, cp_cordic_zero, cp_dll_den_zero, cp_bank_switch, cp_order2,
  cp_order3, cp_override_carr, cp_override_code, cp_aid_fw, cp_aid_dfw, cp_false_lock_applied,
  cp_sec_phase_flip, cp_code_step_clamp, cp_filter_saturation, cp_profile_commit_midrun,
  cp_overrun_record, cp_first_pess_lock (trk_first_bank), cp_overrun_tag_repeated
  (trk_overrun_tag); the iterative form (smallest configuration, main_trkiter):
  cp_back_to_back (an issue one frame after the previous one), cp_three_in_flight.
* test_lock (and test_top_lock): cp_opt_lock_set, cp_opt_lock_lost, cp_pess_lock_set,
  cp_pess_lock_lost, cp_cn0_floor, cp_cn0_ceiling, cp_cn0_block_realign, cp_false_lock,
  cp_bsync_found, cp_bsync_fail, cp_bsync_ctx_wait, cp_bsync_ctx_release_on_stop,
  cp_ssync_pos, cp_ssync_neg, cp_ssync_len[25, 20, 10, 100], cp_sym_boundary_bsync.
* test_top_trk: cp_tag_monotonic and cp_bit_flip_pull_in are planned there; today the time
  tags are checked only by the bit-exact record comparison, and the monotonic-tag check and
  the pull-in flip are reached in test_trk.
* test_acq (and test_top_acq): cp_acq_group_1, cp_acq_group_16, cp_acq_multi_pass,
  cp_acq_wait_writer, cp_acq_overwritten, cp_acq_detect_no_confirm, cp_acq_confirm,
  cp_acq_abort, cp_acq_map_dump (with ring 2 staging full: acq_map_full), cp_acq_list_full,
  cp_acq_list_short, cp_acq_list_zone and cp_acq_list_tie (acq_peaks), cp_acq_zone_section,
  cp_acq_zone_pass_edge, cp_acq_zone_cfg and cp_acq_floor (acq_zone), cp_acq_srch_stall and
  cp_acq_floor_empty (acq_stall), cp_acq_group_mode_0 .. cp_acq_group_mode_4 (acq_group_modes;
  0 .. 1 in the smallest configuration), cp_acq_sec_groups (acq_sec_groups), cp_acq_meas3
  (acq_meas3). These list, zone and stall points are counted by the test environment
  (dv/acg_env/acq_env.py and the modules); the acquisition chapter does not list them yet.
* test_jobq (and test_top_acq): cp_jobq_priority_order, cp_jobq_age_order,
  cp_jobq_write_running, cp_handover_ok, cp_handover_no_free, cp_jobq_quiesce,
  cp_jobq_rec_drop; test_top_acq: cp_handover_latency.
* test_dma (cp_axi_slverr also in test_top_trk): cp_axi_slverr,
  cp_axi_decerr, cp_dma_ring_full, cp_dma_stage_full, cp_dma_restart, cp_dma_4k_split.
* test_regs: cp_qch_accept, cp_qch_deny_job, cp_qch_deny_ring_full, cp_qch_deny_timeout,
  cp_quiesce_job_running, cp_cg_gated_access. test_dma (dma_quiesce_err, DMA alone):
  cp_quiesce_errored_burst. test_top_pwr: cp_quiesce_errored_burst (top_pwr_qch_err),
  cp_quiesce_job_running (top_pwr_qch_job), cp_duty_idle_resume (top_pwr_duty),
  cp_dma_gate_deferred and cp_dma_gate_wake (top_pwr_cg_dma);
  cp_lane_idle_gate is not collected.

The DMA cover points (cp_axi_slverr: a SLVERR response stops its ring; cp_axi_decerr: the
same for DECERR; cp_dma_ring_full: a record dropped for want of ring space;
cp_dma_stage_full: a record dropped at staging; cp_dma_restart: a ring restarted after an
error; cp_dma_4k_split: a burst shortened at a 4 KiB boundary) follow the chapter *Results
DMA*.

Coverage
--------

``make coverage`` runs the cases of ``make test-full`` (``COV_SUITE=full``, the default;
``ci`` or ``long`` for a part) and ``make perf-quick`` on coverage models, then
``make coverage-report``. A coverage model (``ACG_COVERAGE=1`` in ``dv/tests/acg_runner.py``)
is built with Verilator's ``--coverage-line --coverage-toggle --coverage-user`` under a build
key of its own, and each run writes its own data file ``build/coverage/<run>_<cfg>.dat`` (with
a marker ``<run>_<cfg>.run`` written before the run starts). ``make coverage-report`` merges the
data files with ``verilator_coverage --write`` (``build/coverage/merged.dat``; the sources
annotated with their counts in ``build/coverage/annotated``) and runs
``dv/cov/acg_cov_report.py``, which prints one line per unit (folder ``rtl/<unit>``) and one
line per cover point of this plan. What it counts (Verilator 5.052; a point is merged over
instances, runs and both configurations by file, line, column and kind, and is hit when any
run hit it):

* line: Verilator's line points: each block of statements, each ``else if`` and each case
  arm;
* branch: Verilator's branch points (the then and the else arm of every ``if``, both arms
  of every ``?:``) and the case arms (each arm of a ``case`` is a branch of it);
* toggle: each bit of each signal of the unit, 0 to 1 and 1 to 0 (Verilator leaves out
  signals wider than 256 bits and memories);
* a cover point of this plan (a ``cp_*`` name in this document; ``name[a..b]`` and
  ``name[x, y]`` are elements ``name[k]``): hit when a ``cover property`` of that name (or
  ``name_k`` for an element) counted at least once, or, for a covergroup coverpoint of that
  name, when every one of its bins did (bin ``e<k>`` is element ``k``).

The cover points are written in the RTL's assertion sections (``ifndef SYNTHESIS``) or in
``dv/sva/acg_cov_<module>.sv``: a cover module with a ``bind`` to the design module whose
signals it observes; the runner adds each such file to a coverage build whose sources hold its
bind target (normal builds leave them out). Cover properties inside generate loops are merged
into one point by the coverage data (instances are not kept apart), so
``dv/sva/acg_cov_codegen.sv`` counts the elements of cp_epoch_rollover_pos and cp_spacing as
covergroup bins; cp_axi_slverr and cp_axi_decerr have one bin per ring. A name counted only by
a Python test environment (``self.cov``, ``self.hit``) is not a cover point of the data: the
report lists it as not written.

The target fails, after the whole table, on a run marker without its data file, a data line
it cannot parse, a unit with no points, a unit under 90% line or branch coverage, a cover
point missed, or a cover point of this plan that no cover property or covergroup names, and
when a test of the run fails. Exclusions are only of code that cannot be reached by design,
each between ``verilator coverage_off`` and ``coverage_on`` with its reason beside it. The
figures measured and the suite they came from are in the README (section Measured results);
units under 90% and cover points missed or not written are in the known issues list.

Formal proofs
-------------

``make formal`` runs one SymbiYosys proof per ``.sby`` file in ``dv/formal`` (harness
``acg_fml_<cell>.sv`` beside it) and prints one line per proof: name, kind (``unbounded``
for a proof in ``mode prove``, ``bmc depth N`` for a bounded one), result and seconds. Any
result but PASS fails the target: a counterexample (its trace path is printed), an unbounded
proof left undecided, a tool error, a missing file or a proof over ``FORMAL_TIMEOUT`` (1,800
s). Every ``.sby`` script fails unless the design holds at least one assertion (so that
dropped checks cannot pass). The proved properties are the assertions at the end of each
cell, written as one-expression concurrent assertions (the form the proof flow takes: no
implication or sequence), the same text that Verilator runs in the unit tests (``test_cc``,
``test_dma``, ``test_chan``, ``--assert``). Scoreboards that follow one item through a cell
sit in the cell's assertion section; in a proof the followed item is a free choice of the
solver (an ``anyseq`` input under ``FORMAL``), so the check covers every item; in simulation
each item accepted while none is followed is followed. Free constants of a harness are
registers that hold their value and have no reset (the solver picks their initial value).
Harnesses put the reset in the first step; multiclock proofs step each clock by a free
input, so every clock ratio and phase is covered unless an assumption below bounds it;
synchronizers are modelled as two ideal flops (the one-bit-change property of the gray
pointers is what makes a real capture during a change safe). Engines: ``abc pdr`` or
k-induction (``smtbmc``, boolector) for unbounded proofs, ``abc bmc3`` for the bounded one
(``abc pdr`` does not close it within the time limit). Fault-injection runs (a one-line
fault in a copy of the cell, run by hand, not by the target) failed the round-robin arbiter
(bound lowered), synchronous FIFO (flop storage: write to the read slot, head word taken
from the next slot; RAM storage: a read at every write), asynchronous FIFO (full flag never
raised, read from the next slot), channel arbiter (handover in the cycle of a host command)
and DMA ring (commit on an error response) proofs with a counterexample; the register bridge
proof failed on the bridge before its fix. Cover runs (by hand) reached a followed word of
the synchronous FIFO, and a followed record's commit and an error stop of the DMA ring,
within the bounds.

=============== ======================================== ================ ====================
Proof           Properties (assertions of the cell)      Kind, bound      Assumptions
=============== ======================================== ================ ====================
arb_fixed       one-hot or zero grant; grant only to a   unbounded        none (N = 8)
                requester; a grant for any request;
                lowest request first; index matches
arb_rr          the same for the round-robin arbiter;    unbounded        none (N = 5)
                pointer in range; starvation: per
                requester, the grants taken by others
                while its request is held stay below N
                (and, inductive form, that count plus
                the pointer's distance to it)
fifo_sync_d1,   no write when full, no read when empty;  unbounded        none; flop storage,
fifo_sync_d3,   flags and count agree; count equals the                   DEPTH 1, 3, 4
fifo_sync_d4    pointer distance; pointers in range;
                output held until taken; tracked word:
                leaves after exactly the words ahead of
                it, with its value (no loss, no
                duplication, order)
fifo_sync_ram   the same with RAM storage (read data in  unbounded        DEPTH 3 in 4 words;
                the cycle after the read, held until the                  the RAM wrapper's own
                next); no RAM read of the word written                    checks are left out
                in the same cycle                                         (SYNTHESIS defined)
skid            skid register only behind a full main    unbounded        none
                register; output held until taken; no
                load conflict; input refused only after
                an output stall; tracked word as above
fifo_async      occupancy 0 to DEPTH on both clocks (no  unbounded        two free clocks, one
                overflow, no underflow); gray pointers                    reset for both sides
                one bit a step and equal to their binary                  (overlapping resets,
                pointers; no write when full, no read                     as the cell needs);
                when empty; read word held; tracked word                  DEPTH 4
                labelled with its write count: read when
                the read count reaches it, with its
                value, and unread until then
reg_bridge      four-phase order of the request level;   unbounded        two free clocks with
                exclusive access and sync levels; source                  at most two
                ready one cycle, only to a waiting                        destination edges
                request; error answers err = 1, rdata =                   between two source
                0; destination access held until ready;                   edges (a destination
                access scoreboard from each idle point                    clock up to twice
                after a reset: at most one access in                      the source's, any
                flight, each capture a new access, each                   amount slower: what
                answer a new completion, the answer                       ALIVE_CYCLES = 4 is
                carries the response of the access made                   set for; it covers
                with the payload the requester still                      400 MHz into 409.2
                presents                                                  MHz); two free
                                                                          resets; requester
                                                                          holds its access
                                                                          until ready;
                                                                          responder answers
                                                                          only a presented
                                                                          access
chan_own        one owner per channel (none exactly when unbounded        host command held
                FREE, legal owner, an owner change only                   until answered; the
                through FREE); one operation a cycle                      initialization
                (host command, handover and INIT done                     sequencer model: one
                never together: a handover and a host                     at a time, done only
                release never both win); a handover                       for the requested
                takes a FREE channel with the next                        channel, held until
                generation; no host operation on a                        acknowledged; other
                channel in INIT; no initialization                        inputs free; smallest
                request while busy; event register never                  configuration
                overwritten; APPLY set only at a
                boundary capture; INIT done only in INIT
dma_b           each B response (an error as well)       unbounded        none
                reaches the ring of its BID and only
                that ring, one cycle later, with its
                BRESP (so an error of one ring never
                reaches another ring's pointers)
dma_ring        write index moves only on an OKAY in RUN bmc depth 15     4 KiB ring (the
                or DRAIN, never in STOP; a stopped ring                   logic does not depend
                requests no burst; tracked record end:                    on the size), free
                the write index does not pass it before                   constant burst length
                an OKAY response (from the B input) of                    and coalescing
                the burst holding it with no error                        timeout 0 to 3, no
                response of the ring in between; buffer,                  threshold events; EN,
                request, 4 KiB, outstanding and                           RESTART free; no
                metadata accounting                                       software WR_IDX
                                                                          write; RD_IDX
                                                                          forward, at most to
                                                                          WR_IDX; records of 1
                                                                          to 16 beats held
                                                                          until taken; a W
                                                                          engine model (bursts
                                                                          in grant order,
                                                                          record ends from the
                                                                          popped beats) and B
                                                                          in order after W;
                                                                          smallest
                                                                          configuration
dma_ring_wrap   the same                                 bmc depth 10     the same, and
                                                                          software writes
                                                                          WR_IDX (with RD_IDX
                                                                          to the same value)
                                                                          in OFF, so the ring
                                                                          starts anywhere:
                                                                          bursts cut at the
                                                                          page end and commits
                                                                          across the ring's
                                                                          end come within the
                                                                          bound
=============== ======================================== ================ ====================

Measured: the register bridge proof by the target's command alone, twice, 433 s and 682 s
(359 s and 421 s of CPU), on a shared 8-core machine with simulation builds running beside
it (load average 10 to 14); the other twelve by ``make formal``, one proof at a time on the
same machine (asynchronous FIFO 26 s, DMA ring 24 s and 8 s, channel arbiter 7 s, the others
1 to 3 s each).

Not proved: liveness (that every access is eventually answered; the round-robin bound is a
count of grants taken by others, a safety property); the register bridge with more than two
destination edges between two source edges (without the ratio assumption the proof fails on
the one-access-in-flight check: ALIVE_CYCLES = 4 is not meant for such a ratio; the block's
bridges run 400 MHz into 409.2 MHz and into 81.84 MHz); the DMA ring beyond 15 cycles from
reset (10 with software WR_IDX writes), in rings other than 4 KiB, or with the real W engine
and AXI B path (the proof takes them as the model above); the DMA as a whole (four rings,
staging, AW and W engines). The lane's close credit counter and the DMA's outstanding-burst
counters other than the ring's own are not in a proof.

Mutants
-------

``make mutants`` (``dv/mutants/acg_mutants.py run``) runs the deliberate test bugs of
``dv/mutants/mutants.tsv``: 30 one-line RTL faults, each written into a copy of ``rtl/`` and
``dv/`` under ``build/mutants/<id>`` (never into the product) and run against the pytest case
of its row in the smallest configuration, which has every drawn line. The case is first run
on the unmutated tree and must pass. A mutant is killed when its case fails (an assertion, a
scoreboard check or the testbench's cycle watchdog); it is an error, not a kill, when its old
text is not found, its model does not build or the run passes the wall-clock limit
(``MUT_TIMEOUT``, 3,600 s). The target fails on a survivor, an error, a failing unmutated case
or more than two waivers; it prints one line a mutant and the totals. ``MUT_JOBS`` mutants
run at a time (default 2).

The draw (``acg_mutants.py draw``, at the commit recorded in the table): the candidate lines
are the module-body lines of ``rtl/<unit>/*.sv`` (every unit folder but ``common`` and
``top``; packages left out) that assign or decide, without comments, declarations,
elaboration checks, generate conditions, the reset test or assertions: 3,545 control lines
(naming a handshake, state, counter, pointer, enable or flag, or a next-state assignment) and
4,786 datapath lines in 110 files. Each list is shuffled once by ``shuf`` with a fixed random
source (seed ``acg-mutants``), and the first 15 lines of each are taken in order, at most two
of a kind per unit. No drawn line was passed over. The faults are the usual operators:
inverted or constant conditions, a relational or arithmetic operator replaced, a term
dropped, an operand replaced, an off-by-one.

Each row names the case most related to its line. Rows that name a second case: m06's line is
the scheduler's closed-slot branch, which sched_wrap (the overrun branch beside it) lets
survive and sched_edf kills; m09's line is in the acquisition code feeder, which the codegen
testbench of its first case (codegen_mem, survived) does not contain, so it names acq_ca;
m27 (the unpacker's sample index not cleared while the port is disabled) survived fe_reset
and names fe_if, whose APPLY_IDX check in its third stream sees the index carried over; m23
(C/N0 block realignment at bit synchronization inverted) survived lock_cn0, which declares
no bit synchronization, and names lock_bsync (C/N0 bit-exact after the decision). Checks
added for survivors, expected values from the register tables and the model: m20 (JQ_STATUS
reserved bits read as ones) by jobq_order, which reads JQ_STATUS under HOLD (HOLD set, BUSY
clear, the pending count, bits [7:6], [15:12] and [31:29] 0); m11 (C/N0 shift from the PLL's
LI in place of LQ) by lock_cn0's Q-arm-only channel whose prompts drop 133-fold at a block
start; m13 (the loop engine's forwarding of a profile's first COMMIT dropped) by trk_commit,
a new case that times a profile's first COMMIT around the issue of a message that uses it.
Waived (two, the limit): m02 and m03, each equivalent at the boundary of the unit that reads
the mutated register, with the reason in the table; neither is proved by eqy. m25 (quiesce
seen during a park not recorded) is removed: once acg_pwr_core held the period's G (power
chapter, G of a period) the flop it mutates no longer changed the gap, so the flop was
deleted and the drawn line with it (the reason is in the table's note). The invariant that
made it dead (a duty-cycle idle without a quiesce leaves IDLE only at k = G) is proved by
SymbiYosys, ``dv/mutants/m25.sby``, which ``make mutants`` runs for the row (REMOVED when it
passes, else an error); the equivalence itself is not proved by eqy (an eqy set-up was
undecided).

Measured (``make mutants``, ``MUT_JOBS=1``): the last full run, 1,265 s, killed 24, waived 2,
let m25 survive and gave 3 errors (m05 and m06 not placed, m29's new text naming a removed
signal); after the table's fixes for those three, a run of them alone killed each. On this
tree the rows of acg_pwr_core, ``MUT_IDS=m12,m25``: m12 killed, m25 removed with its proof
passing (66 s); no full run since. Details in doc/known_issues.rst.

Status
------

Built (files exist): test_cc, test_fe, test_sbuf, test_dma, test_codegen, test_lane (with
test_lane_short_slots), test_chan (with test_chan_traffic), test_sched (with
test_sched_regs), test_trk, test_lock, test_acq, test_jobq, test_regs, test_top_smp,
test_top_trk, test_top_load, test_top_ho, test_top_pwr, perf_top_load (make perf), the
formal proofs (make formal), the coverage target (make coverage), the mutation run
(make mutants); the top-level acquisition and handover tests are listed in the
known-issues list with their state. The pass or fail state of each built test is in the CI
log and the known issues list.
