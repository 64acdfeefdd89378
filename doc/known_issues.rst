Known issues
============

Each line is one open item: a feature not yet built, a missed target, a failing test or a
weakness found by review or by a test. Nothing here is claimed done anywhere else.

Features not yet built
----------------------

- Lock unit (phase lock, C/N0, false-lock, bit and secondary synchronization, symbols): not
  built; the loop engine runs with ``LOCK_PRESENT = 0``, so the lock-derived record fields are
  0 and no lock-change interrupt is raised.
- Acquisition engine, job queue and hardware handover: not built; the acquisition read port of
  each band buffer is idle, the code feeder ``acg_code_feed`` has no user (and, not being in
  ``acg_top``, is not covered by ``make lint``), the channel unit's handover port has no
  requester, and rings 1 and 2 of the DMA have no producer.
- Snapshot capture: not built; the snapshot read port is idle and ring 3 has no producer.
- Q-Channel: the quiesce sequence (drain the DMA, complete open epochs, park the lanes) is not
  built; every quiesce request is answered with QDENY, which the Q-Channel protocol allows.
- Power: the CG_EN register exists but drives no clock gate; per-channel clock gates and the
  duty-cycled tracking idle (RESUME) are not built; the scheduler's park input is tied low.
- Software register header and driver (sw/) are not written.
- make pnr, coverage, formal and mutants targets are not built.
- The epoch-close message has no RESUME bit (the lane chapter places one); the loop engine
  takes RESUME on a separate port, tied low at the top level.

Missed targets and measured weaknesses
--------------------------------------

- Slots back to back at the top level: the architecture runs consecutive slots with no idle
  cycle; the lane adds none (test_lane), but at the top level 8 to 13 idle cycles (mean 9.3)
  separate back-to-back slots on each lane under the 64 + 64 channel load (test_top_load).
  About half waits for the next stream's first sample-buffer word (a read port accepts a new
  command only after the previous stream's last word, then needs 7 or 8 cycles), the rest for
  the stream command and the next context. Lane busy stays at 30% against the 50% target.
- The full test run took 15.6 minutes of pytest on 8 workers (``make test``; the top-level
  tracking and load tests simulate several minutes each), over the 10-minute aim for the
  CI; a 2-core machine will take several times longer.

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
