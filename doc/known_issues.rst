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
- Acquisition secondary code: one job searches one secondary phase (SEC_START) and one
  secondary code (ACQ_SEC_CODE) serves every code group of the job, so groups of satellites
  with different secondary codes (E5a-Q) need one job per code; the handover start values
  carry no secondary index (the channel starts with SEC_EN = 0 and synchronizes). The
  wipe-off is tested with a 150-chip memory code and a 13-chip secondary code (acq_sec), not
  with E1-C or L5-Q signals over several 4 ms or 1 ms periods (too long a simulation).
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
- Top-level acquisition tests: test_top_acq checks search jobs through the register window
  and ring 1 bit-exactly on both configurations with 0.25 ms dwells (one Doppler pass, no
  verification, no map dump); its busy fraction (27% main) is dominated by the fixed
  per-job overheads of a 2-block job and is not the target measurement (test_acq). The
  handover test test_top_ho (acquisition job with HO_EN and VERIFY_EN, handover into a free
  channel from a template, the new channel's epoch records bit-exact from its first record,
  183 cycles from confirmation to the first prompt accumulation against one epoch plus 200)
  runs in the smallest configuration only; the main configuration and the host release
  racing the handover at the top level are not tested there (the race is covered at the
  channel unit, test_chan).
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
- Not synthesized: the lock unit and the job queue (make synth's unit list predates them), so
  their paths at 409.2 MHz are unchecked; make pnr has not been run, and the DMA and
  code-generator storage of the smallest configuration is not yet redesigned.
