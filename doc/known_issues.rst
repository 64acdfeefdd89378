Known issues
============

Each line is one open item: a feature not yet built, a missed target, a failing test or a
weakness found by review or by a test. Nothing here is claimed done anywhere else.

Features not yet built
----------------------

- Snapshot capture: built and unit-tested (test_sbuf, both configurations).
- Snapshot capture: an ABORT cannot withdraw a read command already offered to the read port;
  the capture ends once that command's samples have been read (they are written when it is
  offered, so this takes at most two 30-word streams).
- Snapshot capture: the capture's own error interrupt is the read port's overrun event
  (IRQ_STATUS bit SBUF_OVERRUN, shared with every read port); there is no separate snapshot
  bit, and a dropped snapshot record raises only the DMA's REC_DROP.
- Quiesce: the request reaches the core controller through the register block's synchronizer
  (``quiesce_core``); ``acg_pwr_core`` answers ``quiesce_done``, ``work_pending`` and
  ``job_running`` from core flops, synchronized in the register block. The job queue aborts
  its running job on ``quiesce_abort`` (QCH_CTRL.ABORT) as a host abort would.
- Power: lane idle gating covers stages 2 to 5 only (``acg_lane_wipe``, the table and stage-4
  registers of ``acg_lane_mix``, ``acg_lane_acc``); the context registers of
  ``acg_lane_ctx`` and ``acg_lane_load`` (next, active and write-back contexts, about 2,400
  flops), stage 1 and the code generator stay on the lane clock while a lane is clocked (they
  hold by their enables: clock-tree power only). Records presented to a gated DMA are lost
  uncounted.
- Power: the lane gate enable is ``(CG_EN.LANE and lane_clk_en) or active_o or
  grant_valid``; ``active_o`` is logic of lane flops (including the code generator's
  ``mem_req_o``), not a single flop: its setup to the gate cell's low phase is not timed
  (no synthesis run with it).
- Power: the release of the parked lane gating (lane clocked one cycle before the first grant
  after the park can be offered) is checked at the unit level (``pwr_seq``: ``lane_clk_en_o``
  rises with the fall of ``park_o``); at the top level it is covered only by the duty-cycle
  and quiesce tests passing with the gate in place, not measured there.
- Power: a lane gated by CG_EN is skipped by the scheduler; the two-lane case (the other lane
  serves every channel) is tested in the scheduler unit test (``sched_lane_en``, main) but
  not at the top level; ``top_pwr_lane_skip`` runs the smallest configuration only.
- Power: with the lane gating and the scheduler's lane enables in place, the top-level tests
  were run in the smallest configuration only (top_trk_l1ca, top_load, top_pwr_duty,
  top_pwr_qch_track, top_pwr_cg, top_pwr_cg_test_mode, top_pwr_lane_skip, regs_cg); the
  main-configuration top-level cases have not been run with them.
- Clock gates: simulated with the behavioural ``acg_clock_gate`` (falling-edge enable flop
  and AND); no synthesis or timing run has included the gate cells yet (clock-tree and enable
  timing unmeasured).
- Duty-cycled idle and quiesce: unit-level tests in ``test_pwr`` (scheduler, lanes, writer,
  loop engine and channel unit played by the test) and ``chan_prop`` (propagation
  arithmetic); register-level quiesce tests in test_regs. ``test_sched`` (module
  ``sched_park``) checks the boundary park with the channels' epoch state tracked by the test
  itself, because the scheduler model of dv/acg_model models neither the boundary park nor
  CHEV_PROP; CHEV_PROP is not exercised in ``test_sched``.
- Software driver: ``acg_ring_error``, ``acg_ring_restart``, ``acg_chan_start``, ``acg_chan_stop``
  and ``acg_job_abort`` are compiled and not yet run against the RTL (test_sw_driver runs
  the others); the record functions run on records of the reference model (test_sw_records;
  snapshot records are encoded by the test from the formats chapter, the model has no
  snapshot producer), not yet on records the RTL wrote into a ring.
- make pnr, coverage, formal and mutants targets are not built.
- Acquisition secondary code: one job searches one secondary phase (SEC_START) and one
  secondary code (ACQ_SEC_CODE) serves every code group of the job, so groups of satellites
  with different secondary codes (E5a-Q) need one job per code; the handover start values
  carry no secondary index (the channel starts with SEC_EN = 0 and synchronizes). The
  wipe-off is tested with a 150-chip memory code and a 13-chip secondary code (acq_sec), not
  with E1-C or L5-Q signals over several 4 ms or 1 ms periods (too long a simulation).
- Propagation across an idle gap uses the state's CAR_FW and CODE_STEP (the words of the
  epoch that closed at the park), not the loop engine's write-back for that epoch, which is
  applied only at the first load after the resume: the carrier phase after a gap of N
  samples is off by N times the last carrier correction, the code phase likewise (specified
  so in the power chapter; the PLL pulls the phase in again).
- A channel whose band writer stops in the middle of an epoch keeps the scheduler from
  parking: a duty-cycle park then waits, and a quiesce can only be denied on QCH_TMO.
- The quiesce gap is measured on the reference band of PWR_REF and PWR_REF_EPS, which must
  be programmed (with a running writer) even when the duty cycle is off.
- ``make synth`` has not been run with the power-control logic (``acg_pwr_core``,
  ``acg_chan_prop``, the scheduler's park terms, the Q-Channel sequence): its timing at
  409.2 MHz is not measured.

Failing tests
-------------

- test_top_pwr, state of the runs on the integrated design (CI pre-check on a clean clone,
  ``make test``, smallest configuration and the main-configuration idle quiesce and test-mode
  cases): every case passes but top_pwr_qch_deny (next item). Its main-configuration cases
  other than those two run in ``make test-long`` and were run on main only for top_pwr_duty,
  against the power controller before its integration.
- top_pwr_qch_deny (smallest configuration; kept in the suite as an expected failure,
  xfail): the time-out denial passes (denied 12 bus cycles after QREQn low, no epoch lost since
  a gap of 0 reference epochs releases without a propagation), but the ring-full request is
  accepted 29 bus cycles after QREQn low instead of denied. Reading of the scheduler (not
  yet confirmed by a probe): a channel is "in the middle of an epoch" only while its slot runs;
  with 64-sample epochs and SLOT_MIN above an epoch, a channel waits at its boundary until the
  whole next epoch is buffered and then closes it in one short slot, so a request raised
  between slots parks at once and no record arrives during it; the accept is then what the
  power chapter specifies and the test's timing assumption is wrong. The test needs a request
  that lands during a slot (or a staged record) to reach the ring-full denial; until then that
  denial is tested at the register level only (test_regs regs_qch_job).

Missed targets and measured weaknesses
--------------------------------------

- Power tests, what they do not check: the quiesce gap G is read from PWR_GAP and checked
  only against a window from the write index read over AXI4-Lite around the accept and the
  exit (the bus reads take tens of bus cycles, so the window is a few epochs wide); the time
  tag of a snapshot start uses SEG_TIME read from the sample buffer, not an independent time
  base model; a stopped capture whose last received word is the first of a beat is modelled
  with its record opened and padded (the chapter presents a record's header with its first
  beat's two words); in the one run of top_snap_drop the end
  record was dropped too, so its DROPS, SAMPLES and RECORDS fields were not compared (the
  test then checks SNAP_DROP and the DMA's DROP.STAGE only); a snapshot overrun by a start
  index more than the buffer behind the writer is not tested (it needs a stream longer than
  the buffer).

- Slots back to back at the top level: the architecture runs consecutive slots with no idle
  cycle; the lane adds none (test_lane) and a read port now delivers back-to-back streams
  with no gap (test_sbuf, SBUF B2B), but at the top level under the 64 + 64 channel load with
  32 us epochs 1 to 14 idle cycles (mean 4.2 and 4.0 on the two lanes, 424 and 426 slot pairs)
  separate back-to-back slots (test_top_load). Almost all of them wait for the next context
  load and the code generator's fast-forward (short slots of 32 us epochs leave less time than
  a load needs) or for the drain of the words prefetched past an epoch boundary; 14 cycles in
  all wait for sample-buffer data. Two attempts have been made (lane side, read port); the
  figure stays open with this best value.
- Test-suite time: ``make test`` builds each testbench model once per configuration in a
  build-only pass (every model side by side: 11 minutes on 8 cores for the 42 models) and then
  runs one pytest case per cocotb module and configuration, longest first. The whole-block
  simulations of the main configuration are slow (a profile of one showed 89% of its time in
  the model's input-combinational region, which ``--public-flat-rw``, as cocotb's runner
  builds, fills with most of the design's combinational logic; a build with read-only
  visibility lost the hierarchy that the environments probe and was not pursued further), so
  the main-configuration cases of test_top_pwr (except the idle quiesce and test mode),
  test_top_ho and top_load_close run in ``make test-long``, not in ``make test`` or CI. The
  CI command (``make lint elab test``) took 61.5 minutes on a clean clone with 8 workers
  (lint and elab 11, model builds 11, cases 40; 419 CPU minutes), well over the 10-minute aim;
  the longest cases are the main configuration's top_trk and top_load (25 to 35 minutes
  each), and a 2-core machine would take about 3.5 hours, beyond the CI's two.

- Lock unit storage: the formats chapter's per-channel fields need about 540 bits packed
  plainly; the unit keeps 512 RAM bits a channel by narrower widths that the value ranges
  allow (LI/LQ 39 bits, WB 36, MU_SUM 22), one shared counter for C_OPT/C_PESS and six lock
  flags in per-channel flops (896 flops main); the split state costs a ninth 64-bit macro
  tile in the main configuration. The fill count of the secondary search assumes SEC_LEN does
  not change during a search.
- Lock unit, top level: the closed-loop lock test (top_trk_lock) runs a 32-chip test code at
  10.23 Mchip/s with 5-epoch data bits and 66 dB-Hz, not 1 ms L1 C/A epochs at 45 and 35
  dB-Hz; its 2 dB C/N0 check has 0.6 to 0.7 dB to spare after the front end's 1.2 dB (main)
  and 1.9 dB (smallest) loss. Secondary-code synchronization (E1-C, L5-Q, E5a-Q) is tested in
  the unit test only. The top-level model runs one lock model per channel, so channels whose
  bit searches compete for the shared search contexts are not modelled there (the tests stay
  within the number of contexts).
- Lock unit: points the formats chapter leaves open are decided in the lock chapter (the bit
  synchronization scale from LI/LQ after the epoch's update, detectors held while disabled,
  the false-lock window running whatever FL_EN, symbol and block alignment epochs); the
  formats chapter does not state them yet.
- Acquisition engine, last pass: the search after the last pass takes N + 8 B + 8 S / 4 + 32
  + 9 = 265 cycles (main; was 327): the scan of the pass buffer (N) is not overlapped, and the
  merge (8 B + 8 S / 4 + 32 = 128 cycles) meets the chapter's merge budget only with the
  scan counted apart (the chapter now lists both). Busy measured on prebuffered dwells only:
  92.9% on 64 blocks and 98.0% on 240 blocks (15 ms of 4.092 Msps data: the sample buffer
  holds 16 ms, so a 20 ms dwell runs only real-time bound, with waits), test_acq.
- Acquisition map dump: a dump pass reads S (N / 4) (1 + B) = 4,608 cycles (main) at the
  ring-2 record rate, one beat a cycle, so any ring-2 stall drops records; the last search
  pass's dump is exposed once per job: a 2-pass, 48-block C/A job with MAP_DUMP measured
  76.3% busy (main, 89.6% smallest; acq_map_full), below the 90% target. Ring-2 staging full
  is tested at the unit with the DMA's acg_dma_stage in the bench (1,024 records, 328
  dropped and counted, main), not at the top level.
- Acquisition engine: the sample-buffer port has no stream cancel; after a pass ends or is
  aborted its open stream is drained, and with a decimation step that is not a power of two
  the last stream can reach up to about 6% past the last needed word: if the writer stops
  there, the next pass waits until it writes again. ACQ_GRP_L2 and ACQ_CAR_AID are read during
  a job and must be written only while the engine is idle. The handover trackers process 8
  samples a cycle, so the result can wait up to about 8,192 cycles (main) when the writer is
  far ahead at the verification start. The integrate-and-dump sums are exact for dumps of up
  to about 800,000 input samples. NC_SAT is modelled but not tested (it needs about 100,000
  coherent intervals); L5 and E1 handover start values are checked only as HO_VALID = 0 (no
  code-period start in their short test data); C/A covers the valid case.
- Acquisition engine, spec points read by the tests: the SAT flag counts clamps in every
  computed cell (also invalid cells and the verification pass); verification ties at ph = 0
  follow the candidate order; a list with fewer than eight valid cells is not specified and
  not tested; the peak group's code overrides are checked only for the job's own code source.
- Job queue: abort_o rises only once the engine has taken the job (a job being read out is
  handed to the engine first and aborted there); busy_o timing, register access times,
  JQ_HO_LAT and a handover answer with a wrong JOB_ID are not tested; resets under traffic
  never fell with a handover outstanding.
- Test time: test_acq's main configuration took 30 minutes with two workers on a loaded
  machine (19 cases: the long-dwell measurement, the map dump with a full staging and the
  secondary-code test added about 5 minutes of simulation); test_top_acq's main
  configuration took 17 minutes and test_top_ho's two cases about 15 minutes (smallest
  configuration) on a loaded machine, so the full make test is well over the 10-minute aim.
  On a machine loaded about four times over, test_top_ho's cases took 70 minutes (top_ho_l1ca
  main), 24 (top_ho_l1ca smallest), 14 (top_ho_race) and 12 (top_ho_multi smallest), and
  top_load_close 30 (main) and 5 (smallest) minutes; the main cases of test_top_ho and
  top_load_close are in ``make test-long``.
- Top-level acquisition tests: test_top_acq checks search jobs through the register window
  and ring 1 bit-exactly on both configurations with 0.25 ms dwells (one Doppler pass, no
  verification, no map dump); its busy fraction (27% main) is dominated by the fixed
  per-job overheads of a 2-block job and is not the target measurement (test_acq).
- Top-level handover (test_top_ho): top_ho_l1ca runs on both configurations (the job is one code
  group of 128 taps, 256-sample coherent intervals; on the main configuration the satellites'
  Doppler and the bin step are 2 kHz, since 8 bins of 8 kHz alias over its 128-sample blocks);
  top_ho_realtime runs in the smallest configuration only. Measured from the engine's result to
  the new channel's first prompt accumulation: 187 core cycles (main) and 183 (smallest) against
  one epoch (13,200 cycles) plus 200. The composite case top_ho_multi (three satellites, three
  queued jobs, three handed-over channels): passes in the smallest configuration (channels 0, 2
  and 3 by the lowest-free rule, 17, 20 and 18 records bit-exact, 183 cycles from each result to
  the first prompt accumulation); the main-configuration case is in make test but its only run
  was stopped unfinished at 671 us of about 1 ms simulated (the deadline; it had passed the
  three ring-1 records, the handover answers and the three channels' active configurations
  without an error, the ring-0 record comparison had not run). The race of a host RELEASE with
  the handover (top_ho_race) runs in the smallest configuration only: 26 points after a
  calibration run reached every arrival offset -3 .. +3 cycles of the release at the channel
  unit from the handover request in both scenarios, with one winner each time: releasing the
  lowest FREE channel, a release at -3 .. -1 is served first (no effect) and at 0 .. +3 the
  handover takes the channel first and the release then stops and frees it after INIT; with no
  FREE channel, a release at -3 .. -1 frees channel 2 for the handover and at 0 .. +3 the
  handover is refused (STATUS 4, NO_FREE_CHANNEL) before the release; a release reaching the
  arbiter in the cycle of the handover request is served first; 27 ring-1 records bit-exact,
  every channel's STATUS, FREE_MASK and the handover counters as the arbiter model after each
  point. The main configuration is not run (each NO_FREE point claims and releases all 128
  channels). The race is swept against the cycle the release enters the channel unit's register
  port; a release of the channel in INIT reaches the arbiter only after INIT (17 cycles after
  the handover), so at the arbiter the offsets +2 .. +16 do not occur for that case.
- Tracking capacity with 1 ms epochs (perf_top_load, make perf): built, not run to the end. The
  model of the main case takes about 45 minutes of Python alone (42 s per 1 ms L5 channel, 7.5 s
  per C/A channel, measured) and the simulation about 4.5 ms of the whole block, several hours
  at the main configuration's measured speed (test_top_ho's main case, 0.9 ms, took 70 minutes);
  only the smallest case's model precomputation was run (8 channels, 5 or 6 epochs each, 289 s
  with two workers). The 1 ms-epoch capacity targets (no overrun, lane busy at most 50%, records
  bit-exact over at least three epochs) are therefore not yet measured at the top level.
- All channels closing in the same window at the top level (top_load_close): passes on both
  configurations, every channel started at the same sample on satellites at the same code phase
  within the epoch. Main: 128 channels, the closes of each epoch over all channels within 1,519
  to 6,163 core cycles over 10 epochs (two lanes work the 128 slots in turn), worst close to NCO
  write-back 170 cycles per channel (median of the channels' worst 163; bound 1,500), 1,280
  records bit-exact, no overrun; smallest: 8 channels, windows 245 to 724 cycles over 11 epochs,
  worst 159 cycles, 88 records bit-exact. The epochs are 33 chips (32.3 us), not 1 ms.
- Sample buffer, smallest configuration (one single-port bank): the ageing limit is 255 there
  (15 with two or more banks) so that the lane keeps 0.98 words a cycle with every port
  streaming (measured 0.993 with the writer idle and 0.982 with a writer at one word every 160
  cycles, test_sbuf); the acquisition and snapshot ports' guaranteed share is then about one
  access in 257 cycles (0.0039 words a cycle), below the write rate of a band decimated by 4
  to 6 (up to one word in 160 cycles). While the lane reads one word every cycle, a snapshot
  capture following such a writer can fall behind it and overrun. No single-bank limit gives
  both the lane's 0.98 and a background share above 1/160 with margin (sample-buffer chapter,
  read priorities); a share that grows when a background port lags its writer (from the word
  distance the port already keeps) is not built.
- Sample buffer and snapshot capture: synthesis timing not re-run after the read priorities
  (port order multiplexers around each bank arbiter) and snapshot capture were added; the
  last figure (+186 ps at the floorplan stage) predates them.
- Sample buffer: the background ports' guarantee (0.051 to 0.058 words a cycle in the main
  configuration, 0.0034 to 0.0039 in the smallest) is a worst-case bound from the ageing
  limit; in the main configuration they measure 0.83 to 1.0 words a cycle, but only the bound
  is checked.
- Sample buffer: the background order alternates every cycle, so a lane that requests in
  exactly every other cycle (as the smallest configuration's lane can at its datapath rate)
  leaves all its free cycles to the same background port, and the other then reads only in
  its aged cycles; not tested.
- Lane: a 16-word slot hides the next context load only when the channel unit answers in the
  next cycle; with the real channel unit's first beat two cycles after the request a 16-word
  slot can still cost one cycle (measured only in a private run, not in the committed test).
- Channel unit: the 26-cycle load bound under host traffic is measured for loads without a
  commit (test_chan_traffic); loads with a commit were checked only by a random search of a
  cycle model, and engine configuration reads can still delay a load past the bound.
- Results DMA, smallest configuration: the beat stores are RAM macros now (generic Yosys
  synthesis of the DMA alone with the ASAP7 mapping: 33,445 cells, 10,345 flops, 14 macros,
  against 79,586 cells and 27,043 flops before). The core staging stays one RAM per ring,
  padded from 16 to 32 words to reach a macro (three 32 x 46 macros a ring, half unused): the
  four record ports are never back-pressured and can present four beats in one cycle, which
  one shared RAM write port cannot take. The read queues and crossings (common FIFOs, 6,192
  flops) stay in flops.
- Code generator, smallest configuration: a generic Yosys synthesis gave about 52,000 cells;
  the smallest configuration as a whole will need the unit-by-unit layout flow. Its storage
  was not redesigned: it holds two context banks only (active and next), has no RAM array,
  and its cells are the LFSR fast-forward, NCO and window logic of both banks, so holding
  less per bank is a logic change that has not been made.
- Results DMA, smallest configuration: ring 0 alone with 16-beat bursts reaches 84.3%
  write-data utilization (test_dma), close to the 80% target, because a 16-beat staging
  accepts a record only when empty.
- Front end: pulse blanking decides on a window of the current and preceding samples, so up
  to W-1 leading samples of a pulse can pass unblanked (stated in the front-end chapter).
- Register bridge: answers err for a short time (ALIVE_CYCLES destination cycles) after a
  common reset release, until the destination domain is seen alive.
- ``acg_ram_1r1w``'s same-address assertion is not disabled by reset (the wrapper has no
  reset input), so a testbench must hold the clock or the enables quiet until reset acts.
- Timing (``make synth``, main configuration, each unit synthesized alone with 20% port
  delays, floorplan stage before placement, slow corner, data endpoints): no unit fails
  setup at the stated clocks, so no unit has a failing-path line here. Worst setup slack
  per clock: fe sample +8,641.8 ps, core +1,625.8 ps, crossings +1,747.6 ps; timebase
  sample +9,387.1 ps; sbuf core +909.0 ps; lane core +589.6 ps, its code generator
  +554.7 ps; code_ram core +1,322.9 ps; chan core +285.4 ps; sched core +372.7 ps; trk core
  +233.5 ps; lock core +707.8 ps; jobq core +1,139.5 ps; dma core +1,469.2 ps, bus
  +1,331.4 ps, crossings +2,074.9 ps; regs sample
  +9,544.1 ps, core +1,723.3 ps, bus +1,690.1 ps, crossings +2,264.5 ps. Before the
  channel unit's host RAM requests were registered its worst slack was -1,109.1 ps (total
  -168,818.2 ps over 300 endpoints: the host decode ran into the configuration RAM read
  address, which fans out to 32 macro tiles).
- Timing not measured as a whole: no run times ``acg_top`` whole, so paths that cross unit
  boundaries inside ``acg_top`` are timed only in pieces, each side against a 20% port
  delay. Floorplan-stage timing has no wire parasitics and no buffering of high-fanout nets
  (a 32-tile macro address net is driven by one gate), so placement will change the figures.
- Size (``make synth SYN_CFG=small``, ``acg_top`` whole after synthesis, before the lock
  unit, the acquisition engine and the job queue joined ``acg_top`` and before the storage
  changes below): 444,442 cells for the smallest configuration, far above the 40,000-cell
  limit of a whole-design layout; the loop engine alone had 184,704 cells (31,563 flops: its
  state arrays were at most 4,096 bits each and stayed in flops).
- Size after the storage changes (``make synth SYN_CFG=small``, ``acg_top`` whole after
  synthesis, with the lock unit, acquisition engine and job queue): 741,449 cells; per unit
  acquisition engine 207,666, lock unit 122,733, loop engine 120,329 (19,320 flops, 51
  macros), DMA 56,400 (10,287 flops, 14 macros), front end 47,395, code generator 43,160,
  channel unit 41,997, scheduler 33,797, lane 33,406, job queue 17,780. Only the register
  block, time base, code RAM and sample buffer are under the layout flow's 40,000 cells;
  the lock unit (19,060 flops) and the acquisition engine (23,466 flops) were not part of
  this storage work.
- Loop engine, smallest configuration: the six slot RAMs and the loop-state RAM are now
  padded in depth to a RAM macro (32 words, 8 used), which takes their 17,344 bits out of
  flops (the unit has 19,320 flops now, 31,563 in the earlier run) at the cost of macro
  words never addressed (seven RAMs of 32 x 46 macro tiles, 51 tiles). Still in flops: the four fetch buffers and the close FIFO (about 7,400 bits, read
  combinationally at the issue and written in parts as configuration beats arrive) and the
  CORDIC and filter pipelines. A denser layout (one shared slot RAM) needs a different
  issue schedule, since the slot words are written and read at cycles that differ by
  amounts other than multiples of the initiation interval, and the acceptance-to-issue
  bound of 13 cycles leaves no room for aligning issues; not done.
- Main-configuration timing not re-run after the storage changes: the DMA (shared bus-side
  buffer RAM, W queue) and the loop engine (carrier and code result slot RAMs padded to 40
  words, now macros) were last timed by ``make synth`` before them; their README rows are
  the earlier figures.
- make pnr has not been run.

- Acquisition engine timing (``make synth SYN_CFG=main SYN_UNITS=<unit> SYN_CORES=2``, one
  submodule at a time, floorplan stage, slow corner): one section (acq_sec) 9,103 cells, 247
  flops, core +1,178.4 ps; one section's bin rotations (acq_rot) 22,816 cells, 800 flops,
  core +932.2 ps; the code chain (acq_code: 16 feeders, holding registers, secondary
  wipe-off) 168,747 cells, 14,120 flops, core +812.9 ps; the control (acq_ctl, with the
  pass-command builder and the secondary-index additions) 48,480 cells, 5,816 flops, core
  +805.6 ps; the data block (acq_blk) 10,783 cells, 2,293 flops, core +1,161.6 ps; the
  handover trackers (acq_ho) 13,379 cells, 730 flops, core +831.9 ps; no failing path in
  what was run.
  The whole engine was not run (about 16 x 32,000 cells for the sections and rotations
  alone; the bin mixer as one unit spent over an hour in technology mapping on the shared
  machine and was stopped, hence acq_rot). Not run for lack of time: the post-integrator
  (stopped in technology mapping after 5 minutes to let smaller units through), the search
  and the reader, so their paths at 409.2 MHz are unchecked.

Software header against the RTL
-------------------------------

- Unspecified: in the smallest configuration the channel bit-mask words above the channel
  count (FREE_MASK1..3, RUN_MASK1..3; likewise OVR_MASK and CHG_MASK) answer SLVERR; the
  chapters list four words in every configuration. regs_header visits only the words that
  hold existing channels.
- regs_header visits the first and last instance of repeated blocks and indexed registers
  (ports, rings, bands, channels 0, 1 and the last, profiles, descriptors, code-RAM words),
  not every instance.

