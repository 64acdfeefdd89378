Known issues
============

Each line is one open item: a feature not yet built, a missed target, a failing test or a
weakness found by review or by a test. Nothing here is claimed done anywhere else.

Features not yet built
----------------------

- Snapshot capture: not built; the snapshot read port is idle and ring 3 has no producer.
- Q-Channel: the quiesce sequence (drain the DMA, complete open epochs, park the lanes) is not
  built; every quiesce request is answered with QDENY, which the Q-Channel protocol allows.
- Power: the CG_EN register exists but drives no clock gate; per-channel clock gates and the
  duty-cycled tracking idle (RESUME) are not built; the scheduler's park input is tied low.
- Software register header and driver (sw/) are not written.
- make pnr, coverage, formal and mutants targets are not built.
- Acquisition replica: no secondary-code wipe-off (formats chapter, section Acquisition
  engine); pilot jobs keep the coherent interval within one primary period or take the loss.
- Q-Channel and power: the job queue's ``quiesce_i`` is tied low and the busy outputs of the
  acquisition engine and the job queue have no consumer until the quiesce sequence is built.
- The epoch-close message has no RESUME bit (the lane chapter places one); the loop engine
  takes RESUME on a separate port, tied low at the top level.

Missed targets and measured weaknesses
--------------------------------------

- Slots back to back at the top level: the architecture runs consecutive slots with no idle
  cycle; the lane adds none (test_lane) and a read port now delivers back-to-back streams
  with no gap (test_sbuf, SBUF B2B), but at the top level under the 64 + 64 channel load with
  32 us epochs 1 to 14 idle cycles (mean 4.2 and 4.0 on the two lanes, 424 and 426 slot pairs)
  separate back-to-back slots (test_top_load). Almost all of them wait for the next context
  load and the code generator's fast-forward (short slots of 32 us epochs leave less time than
  a load needs) or for the drain of the words prefetched past an epoch boundary; 14 cycles in
  all wait for sample-buffer data. Two attempts have been made (lane side, read port); the
  figure stays open with this best value.
- The full test run took 15.6 minutes of pytest on 8 workers (``make test``; the top-level
  tracking and load tests simulate several minutes each), over the 10-minute aim for the
  CI; a 2-core machine will take several times longer.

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
- Acquisition engine, last pass: the search after the last pass takes N + 8 B + 8 S + 7 cycles
  (327 main) against the chapter's budget of about 128 cycles for the merge; the busy target
  is met (92.2% on a 64-block C/A pass, test_acq) but only measured on that shortened dwell,
  not on a 20 ms one. A job with MAP_DUMP reads the pass buffers one cell a cycle
  (S x N x B cycles a pass, 16,384 main) and takes about 21,000 cycles instead of 6,000 for
  that pass; no test checks its busy fraction, and ring-2 staging drops with a full staging
  are not tested at the top level.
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
- Test time: test_acq's main configuration simulates about 7.5 minutes; test_top_acq's main
  configuration took 17 minutes and test_top_ho's two cases about 15 minutes (smallest
  configuration) on a loaded machine, so the full make test is well over the 10-minute aim.
  On a machine loaded about four times over, test_top_ho's cases took 70 minutes (top_ho_l1ca
  main), 24 (top_ho_l1ca smallest), 14 (top_ho_race) and 12 (top_ho_multi smallest), and
  top_load_close 30 (main) and 5 (smallest) minutes.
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
- Sample buffer, smallest configuration (one single-port bank): a streaming reader gets at
  most one minus the write rate; measured lane 0.990 words a cycle with a writer at one word
  every 160 cycles (test_sbuf). Its lane takes four samples a cycle (half a word), so the
  lane is not starved, but the one-word-a-cycle figure is not met there.
- Sample buffer, main configuration: the lanes' two-request reads come out of the lower
  priority readers: the snapshot reader gets 0.969 words a cycle with the writer at one word
  every 160 cycles and 0.750 at one every 8 (test_sbuf).
- Lane: a 16-word slot hides the next context load only when the channel unit answers in the
  next cycle; with the real channel unit's first beat two cycles after the request a 16-word
  slot can still cost one cycle (measured only in a private run, not in the committed test).
- Channel unit: the 26-cycle load bound under host traffic is measured for loads without a
  commit (test_chan_traffic); loads with a commit were checked only by a random search of a
  cycle model, and engine configuration reads can still delay a load past the bound.
- Results DMA, smallest configuration: every per-ring beat store is at most 4,096 bits and
  stays in flops; a generic Yosys synthesis of the DMA alone gave about 80,000 cells (27,000
  flops), above the 40,000-cell whole-design limit of the layout flow.
- Code generator, smallest configuration: a generic Yosys synthesis gave about 52,000 cells;
  the smallest configuration as a whole will need the unit-by-unit layout flow.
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
  +233.5 ps; dma core +1,469.2 ps, bus +1,331.4 ps, crossings +2,074.9 ps; regs sample
  +9,544.1 ps, core +1,723.3 ps, bus +1,690.1 ps, crossings +2,264.5 ps. Before the
  channel unit's host RAM requests were registered its worst slack was -1,109.1 ps (total
  -168,818.2 ps over 300 endpoints: the host decode ran into the configuration RAM read
  address, which fans out to 32 macro tiles).
- Timing not measured as a whole: no run times ``acg_top`` whole, so paths that cross unit
  boundaries inside ``acg_top`` are timed only in pieces, each side against a 20% port
  delay. Floorplan-stage timing has no wire parasitics and no buffering of high-fanout nets
  (a 32-tile macro address net is driven by one gate), so placement will change the figures.
- Size (``make synth SYN_CFG=small``, ``acg_top`` whole after synthesis): 444,442 cells for
  the smallest configuration, far above the 40,000-cell limit of a whole-design layout; the
  loop engine alone has 184,704 cells (31,563 flops: its state arrays are at most 4,096 bits
  each and stay in flops).
- Not synthesized: the lock unit, the acquisition engine and the job queue (make synth's
  unit list predates them), so their paths at 409.2 MHz are unchecked; make pnr has not been
  run, and the DMA and code-generator storage of the smallest configuration is not yet
  redesigned.
