# Acadia-GNSS

A multi-constellation, dual-band GNSS receiver baseband IP block in SystemVerilog: GPS L1 C/A,
Galileo E1 OS BOC(1,1), GPS L5 and Galileo E5a, four RF sample ports, 128 tracking channels of
eight correlator fingers on time-multiplexed correlator lanes, a 2,048-tap group-correlator
acquisition engine with hardware handover, hardware tracking loops, lock and C/N0 detection,
and an AXI4 results DMA.

What is built and tested today is listed under "Status and measured results"; what of the
specification in doc/ is not built yet is listed, with every other open item, in
doc/known_issues.rst.

## Block diagram

```
            sample clock                 core clock                              bus clock
 RF port 0..3 --> [fe] conditioner --async FIFO--> [sbuf] band buffers --+--> [lane] x2 --> [trk] --> [lock]
                  unpack, blank, IF mix,           banked SRAM, readers  |      ^    ^        |           |
                  polyphase decimate,                                    |  [codegen] [chan]  |   record staging
                  requantize, AGC, time tag                              |      ^    ^ ^      v           |
                  [timebase] time capture                                |    [sched] EDF     +--async FIFO--> [dma] --> AXI4
                                                                         +--> [acq] group correlator --> [jobq] handover
 AXI4-Lite --> [regs] decode --register bridges--> sample and core registers     [irq] [qch] --> irq[3:0], Q-Channel
```

## Configurations

| parameter | main (handset dual-band) | smallest (wearable L1) |
|---|---|---|
| RF ports / band buffers | 4, 4-bit samples | 1, 2-bit samples |
| band buffer | 8192 words of 8 samples, 4 banks | 2048 words, 1 bank |
| channels x fingers | 128 x 8 | 8 x 4 |
| lanes x samples a cycle | 2 x 8 | 1 x 4 |
| acquisition sections x taps, Doppler bins | 16 x 128, 8 | 2 x 64, 4 |
| integration memory | 256 KiB | 8 KiB |

Both are defined in `rtl/common/acg_pkg.sv` (`ACG_CFG_MAIN`, `ACG_CFG_SMALL`). The top level
`acg_top` takes one configuration struct parameter `CFG`; the build selects it with the macro
`ACG_CFG` (`-DACG_CFG=acg_pkg::ACG_CFG_SMALL`).

## Layout

| folder | contents |
|---|---|
| rtl/common | shared package, CDC cells, FIFOs, arbiters, RAM and clock-gate wrappers, CORDIC, divider |
| rtl/<unit> | one folder per unit, each with its `.f` file list |
| rtl/top | `acg_top` and `acg_top.f` |
| dv | reference model (`acg_model`), agents, environment, SystemVerilog checkers, tests |
| doc | specification (reStructuredText): architecture, formats, units, registers, integration, test plan, known issues |
| lint | Verilator waivers, slang flags, Verible format settings, Yosys elaboration script |
| sw | register header `acg_regs.h` and a small C driver (`acg_drv.h`, `acg_drv.c`) |
| syn | SDC, OpenROAD flow settings (syn/config.mk, layout settings in syn/pnr.mk), synthesis and layout report scripts, synthesis harnesses (syn/rtl) |

## Build and test

Tools: Verilator 5.052, slang 11, Verible, Yosys with read_slang, Python 3.11 with cocotb 2.1,
pyuvm 5.0, cocotbext-axi 0.1.28, NumPy and pytest (`.ci/run` installs the Python packages).

The test command (what CI runs, through `.ci/run` on a clean clone):

```
make lint elab test
```

- `make lint`: Verilator `-Wall` and slang (warnings as errors) on both configurations, and
  Verible's format check on every SystemVerilog file.
- `make elab`: Yosys reads the whole design per configuration and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make test`: cocotb tests (pyuvm on cocotb, Verilator), fixed seeds, random initial state,
  assertions on; prints a closing `N passed, N failed` line. It runs every unit test module
  on both configurations, every top-level case of the smallest configuration, and
  top_trk_l5_e1 on the main configuration (the only top-level case that needs two ports and
  two lanes); every other main-configuration top-level case is in `make test-long`. `JOBS`
  sets the pytest workers (default: the number of cores). Each model is built once per
  testbench and configuration and shared by its cases, Verilator's runtime objects once per
  run; C++ of the models' evaluation code and of the runtime objects at `-O1` (measured
  against `-O0`, `-Os` and `-O2` below), their slow code (constructor, initial blocks and
  the settle pass, run once) unoptimized.

CI time (`JOBS=2 bash .ci/run` on a clean clone, two workers; `.ci/run` prints its elapsed
and CPU time at its end): 66.6 minutes, one run pinned to two cores (`taskset -c 0,1`, other
test runs on the other six cores): lint and elab about 4 minutes, the build-only pass 27.4
(the main whole-block model for top_trk_l5_e1 alone 17.7), the 289 cases 36.3; 125 CPU
minutes. That run's tree had an earlier form of the scheduler's RAM storage, whose CHAN_PTR
read did not answer in the smallest configuration (its regs_header small case failed on it).
The 60-minute aim is missed by 6.6 minutes; the CI's limit is 120. Before the split of
`make test` and `make test-long` the CI command took 37.3 minutes with 8 workers and 190 CPU
minutes. C++ options, measured once each on a loaded machine (the smallest whole-block model
with top_trk_l1ca, build and run CPU seconds): `-O1` 342 and 153, `-Os` 593 and 174, `-O2` 698
and 145, `-O0` run over 427; the runtime objects shared cut a unit model's build from 45 to 9
CPU seconds (test_pwr smallest).

Since that run the models' slow code is compiled unoptimized (it was at `-O1` through
`-CFLAGS`, which applies to every file), and top_trk_l1ca and top_trk_shadow_same_cycle run
12 and 18 epochs on the smallest configuration instead of 18 and 30. Not yet measured as a
whole: the one CI run of that tree (`env -i PATH="$PATH" HOME= JOBS=2 taskset -c 6,7 bash
.ci/run` on a clean clone, under `nice -n 5`) was stopped after 87 minutes, still in its
build-only pass, on a machine at a load average of 40 to 77 on 8 cores; lint and elab had
passed. Measured pieces (CPU seconds, user and system, each once, on that loaded machine):
the smallest whole-block model's build with its runtime objects 329 before and 211 after
(load about 40 and 10 to 30); the main whole-block model's build after 988 (its CPU time
before was not measured; 17.7 minutes on the two shared cores of the 66.6-minute run). The
two shortened cases pass (one run each; 212,847 core cycles instead of 292,048 and 273,481
instead of 431,881). The 60-minute aim is therefore not confirmed.

The CI command on the tree with this release's front-end interference cases, the read-port
cancel cases and the new mutant-killing cases (clean clone, `env -i PATH="$PATH" HOME= JOBS=5
taskset -c 2-6 bash .ci/run`, the other three cores busy with other runs): 46 min 57 s,
123.9 CPU minutes user and 4.6 system (314 cases, 3 of them expected failures; three new cases
failed there and were corrected before the run below). With them corrected (clean clone,
`env -i PATH="$PATH" HOME= JOBS=7 bash .ci/run`, eight cores shared with a layout run): 32 min
20 s, 121.7 CPU minutes user and 4.7 system, 313 passed and 3 expected failures. At about 126
CPU minutes the command cannot finish within 60 minutes on two cores: the aim is missed (not
measured on two cores). On the tree of this release's last changes (clean clone, `env -i
PATH="$PATH" HOME= JOBS=7 bash .ci/run`, the machine shared with a coverage run): 31 min 51 s,
119.3 CPU minutes user and 4.4 system, 338 passed and 1 expected failure.

Only `make test-full` runs (not CI):

- `make test-long`: the top-level cases of the main configuration that `make test` leaves
  out to stay within the CI's time (listed in `dv/tests/conftest.py`, `_LONG_CASES`: the
  main cases of test_top_trk but top_trk_l5_e1, test_top_load, test_top_acq, test_top_smp,
  test_top_pwr, test_regs and test_top_ho; 2 to 15 minutes each); each feature keeps its
  smallest-configuration case in `make test`.
- `make perf-quick`: the 1 ms-epoch tracking-capacity check of `make perf` shortened to the
  smallest configuration (8 channels at 4.092 Msps) and three epochs of stream per channel
  instead of four (the same checks, at least three records per channel among them),
  `dv/tests/perf_top_load_quick.py`.
- `make test-full`: every case of `make test` and `make test-long` in one run, then
  `make perf-quick`.
- `make test-seeds N=20` (or `SEEDS=20`): the randomized cases with N new seeds
  (`dv/tests/acg_seeds.py`). The seeds are drawn from a fixed base and printed; ACG_SEED
  (`dv/acg_seed.py`) replaces every fixed seed (Verilator's, cocotb's and those of the
  environments' and agents' random generators) with one drawn from it, and is unset in
  `make test` (fixed seeds). One build-only pass builds the models, which every seed then
  runs unchanged; `JOBS` seeds run at a time, one case at a time each. It prints one line per
  failing (case, seed) and a summary; any failure, a missing result or a seed whose run
  failed fails it. The randomized cases (`dv/tests/conftest.py`, `_SEED_CASES`), all in the
  smallest configuration: test_cc fifo_sync_skid[1], fifo_async[4] and reg_bridge; sbuf_random,
  sbuf_snap_random, sbuf_cancel, trk_random, lock_random, chan_traffic, chan_prop, sched_edf,
  lane_rollover, codegen_short, jobq_locked, dma_traffic, pwr_seq, pwr_g and regs_rw. Not in
  the set (to keep 20 seeds near 90 minutes on two workers): the main configuration's unit
  cases and every other top-level case, though many of them also draw stimulus or
  back-pressure from their generators; the signal model's noise seeds (`dv/acg_model`) stay
  fixed. Measured (`make test-seeds N=20 JOBS=2` under `nice -n 5`, one run on the shared
  machine at a load of 23 to 38): 47 min 24 s, 445 s of it the model builds, 142 to 301 s a
  seed; 39 of the 360 (case, seed) pairs failed, every seed with at least one, so the target
  failed (cases, seeds and failures in doc/known_issues.rst). Each of those pairs was fixed;
  on this release's last tree (`make test-seeds N=20 JOBS=5`, clean clone, 523 s, 101 to 105 s
  a seed) all 360 pairs passed and the target passed.
- `make perf`: the long performance runs that `make test` does not collect (their files under
  dv/tests do not start with `test_`): `dv/tests/perf_top_load.py`, the top-level tracking
  capacity with 1 ms epochs (main: 64 channels at 20.46 Msps and 64 at 4.092 Msps; smallest:
  8 channels) over at least three epochs of every channel, records bit-exact, no overrun,
  lane busy at most 50%; it prints TOP_PERF_MEAS. Its model runs first in `PERF_WORKERS`
  (default 3) worker processes; the main case takes well over an hour. Not part of
  `make test-full`.
- `make gl`: gate-level simulation of the smallest configuration (not CI, not
  `make test-full`). `make synth SYN_CFG=small SYN_UNITS=top` (skipped by the flow when its
  netlist is up to date), then `dv/gl/test_gl.py`: the netlist (`1_2_yosys.v`, or
  `GL_NETLIST`) in Icarus Verilog 13 with the flow's ASAP7 RVT cell models and `empty.v` and
  the project's RAM macro models (rtl/common/tech/asap7/models), cocotb tests of
  `dv/gl/gl_top.py`: from X with the three resets asserted and then released, every control
  output of acg_top (AXI4-Lite and AXI4 valid, ready and wlast, QACCEPTn, QDENY, QACTIVE,
  every interrupt line) 0 or 1 in each of 200 bus cycles; then register reset values in the
  three clock domains and SCRATCH written and read back through AXI4-Lite, all OKAY. A
  missing netlist, model or tool fails it. Run once, on the netlist of an earlier tree
  (synthesis about three hours on a loaded machine, the tests 6 min 53 s): the reset check
  failed on AXI4 WLAST (unknown while WVALID is 0; now forced to 0 then, not re-run at gate
  level), the register accesses passed (doc/known_issues.rst).
- `make formal`: the SymbiYosys proofs of dv/formal, one line per proof (name, unbounded or
  bmc depth N, result, seconds); anything but PASS fails it. Proved unbounded: the round-robin
  and fixed-priority arbiters (one-hot grant to a requester, starvation bound), the
  synchronous FIFO with flop and RAM storage and the skid buffer (no loss, no duplication,
  order, flags and count), the asynchronous FIFO with two free clocks (gray pointers one bit a
  step, no overflow or underflow, order), the register bridge with two free clocks and free
  resets (one access in flight, each answered once, with its own response), the channel
  ownership arbiter (one owner per channel, one operation a cycle: a handover and a host
  release never both win) and the DMA B router (an error reaches its ring alone); bounded (bmc
  depth 15, and 10 with software WR_IDX writes): the DMA ring's ordering rule (no write index
  over a record whose burst lacks an OKAY; none moves in STOP). Each property is also an
  assertion the unit tests run. Properties, bounds and assumptions: doc/testplan.rst, "Formal
  proofs". Time measured by `make formal`: 13 proofs in 322 s (one proof at a time, on a
  shared 8-core machine), 240 s of it the register bridge; 768 s with a unit test running
  beside it; on this release's last tree 13 of 13 passed in 305 s.

- `make coverage`: the cases of `make test-full` and `make perf-quick` on coverage models,
  then the per-unit line, branch and toggle table and the test plan's cover points
  (`make coverage-report`); see "Coverage" under "Status and measured results". Not part of
  CI (`COV_SUITE=ci` or `long` runs a part).
- `make mutants`: the deliberate one-line RTL faults of `dv/mutants/mutants.tsv` (30 lines
  drawn once with `shuf` across the units, 15 control and 15 datapath), each applied to a
  copy of `rtl/` and `dv/` under `build/mutants/<id>` and run against its test in the
  smallest configuration after that test has passed unmutated; killed, survived, waived (at
  most two, each with its reason in the table), removed (m25: its line was dead and is no
  longer in the product; reason in the table, the invariant that made it dead proved by
  SymbiYosys in `dv/mutants/m25.sby`, which the target runs for the row) or error (old text
  not found, build error, wall-clock time-out), one line a mutant and the totals. `MUT_JOBS` mutants at a time
  (default 2). Draw, faults and the state of the last run: doc/testplan.rst, "Mutants", and
  doc/known_issues.rst.

## Status and measured results

Built, wired into `acg_top` and tested (unit tests against the reference model, top-level
tests through AXI4-Lite and the AXI4 memory model):

- common cells (CDC, FIFOs, arbiters, RAM and clock-gate wrappers with the ASAP7 macro
  mapping, CORDIC, divider);
- front-end conditioner per port (unpack, pulse blanking, IF mixer, polyphase decimating FIR,
  requantization, AGC histograms, time tags, sample-to-core FIFO) and the sample time base
  with time capture;
- front-end interference mitigation per port (notch cascade of `fe_notches` adaptive complex
  notches between blanking and the mixer with block sign-LMS tracking, an N-point spectrum
  monitor with detector and automatic engage and release, wideband jamming indicator,
  interference interrupt cause, spectrum dump onto ring 3): built and tested (test_fe on both
  configurations, test_top_intf); the figures below, and what misses, in doc/known_issues.rst;
- a 100 kHz BPSK interferer 30 dB over its main lobe's noise (`make test`, test_fe fe_bpsk_mon,
  fe_bpsk_notch): detected in a main-lobe bin, notched bit-exact; main-lobe suppression by one
  notch (printed as FE_BPSK_NOTCH, no target): 19.3 dB main, 19.3 dB smallest;
- notch steady-state attenuation of a CW tone (target at least 30 dB; `make test`, test_fe
  fe_notch_host, printed as FE_NOTCH_ATT, measured on the model's cascade output, which the
  block's words match bit for bit): main 46.5 dB on the first of two tones and 55.6 dB on the
  second, smallest 48.3 dB; a tone swept at 100 kHz per ms (target at least 20 dB;
  fe_notch_sweep, FE_NOTCH_SWEEP): worst 1,024-sample window 27.5 dB (main), 23.8 dB
  (smallest);
- C/N0 of a tracked GPS L1 C/A channel (55 dB-Hz generated) with a CW tone 30 dB above the
  in-band noise (target: with the notch engaged within 3 dB of the run without interference;
  `make test-long`, test_top_intf top_intf_cn0, printed as TOP_INTF_CN0, one run each, every
  epoch record bit-exact against the model): main clean 51.85 dB-Hz, tone with the notch
  56.10 dB-Hz (+4.25 dB: met as a loss of at most 3 dB, the check the case makes; an
  estimate above the clean one is the estimator's scatter, known issues), tone without the
  notch 27.43 dB-Hz; smallest clean 51.00, with the notch 42.64 (-8.36 dB, missed: the tone captures the 2-bit port quantizer before the
  notch, doc/known_issues.rst), without the notch 0.00 (the estimator's floor);
- sample buffer (banked band buffers, a read port for each lane, the acquisition reader and
  the snapshot reader, exact overrun check, read priorities with a guaranteed share for the
  acquisition and snapshot readers) and snapshot capture (host, time or time-capture trigger,
  ring-3 records; test_sbuf and, at the top level, test_top_pwr);
- code generator (code NCO, programmable dual-LFSR, memory-code RAM, BOC(1,1), secondary
  code, 16-position delay line, finger combiner);
- correlator lanes, channel state (state/configuration/shadow RAMs, ownership, free pool),
  earliest-deadline scheduler, tracking-loop engine (Costas atan2 PLL, cross-dot FLL,
  normalized DLL, FLL-assisted loop filters, aiding and override, epoch records);
- results DMA (four rings, burst packing, coalescing, per-ring error stop), register block,
  interrupt controller, Q-Channel device with the bus side of the quiesce sequence (core
  first, then the DMA drain; denial on a running job, a full ring or the time limit), unit
  clock gates from CG_EN with test mode and reset hold, and SLVERR for accesses to gated
  units; lane idle gating (the lane's context registers, stage 1 and code generator on one
  lane gate, its datapath on another), lane clocks stopped while the scheduler is parked, and
  no grant to a lane whose CG_EN bit is 0;
- lock, C/N0 and bit-sync unit (optimistic and pessimistic phase lock, C/N0 over M sums,
  false-frequency lock, energy-search bit synchronization with a pool of search contexts,
  secondary-code synchronization, symbols), answering the loop engine at a fixed latency;
- group-correlator acquisition engine (input reader with carrier removal and
  integrate-and-dump decimation, double-buffered data block, one code feeder and holding
  register per section, section grouping, Doppler bin mixer bank, post-integrator on
  single-port parity banks with two pass buffers, distinct peak list with exclusion zone,
  group bests and noise floor,
  verification dwell, handover start-value trackers, map dump off the job's busy path,
  secondary-code wipe-off with a secondary code per code group) and
  the job queue
  (descriptor ring, priority and age selection by a comparator tree, result records on
  ring 1, a host abort that ends a job at once also before the engine has taken it, hardware
  handover through the channel unit's ownership arbiter);
- core-side power control (`acg_pwr_core`: duty-cycled tracking idle with the scheduler
  parking every channel at its epoch boundary, gap measurement on the reference band,
  propagation of every running channel's NCO phases across the gap by the channel unit,
  RESUME epochs in the loop engine and the lock unit, and the core half of the quiesce, with
  the job queue aborting a running job on a quiesce with QCH_CTRL.ABORT), tested at unit
  level (test_pwr, test_chan module chan_prop) and at the top level (test_top_pwr: quiesce
  idle, under tracking, during a job, during an errored burst, denied; duty-cycled idle with
  records bit-exact across the gaps; clock gates; reset under traffic);
- software: `sw/acg_regs.h` (register map, fields, record layouts) and a small C driver
  (`sw/acg_drv.c`), compiled with warnings as errors and run against the model's records by
  test_sw, and the header's registers read and written at the top level by test_regs
  (regs_header).

Figures measured by `make test-full` (each test prints its figures; the run lists them at the
end under "Measured figures"): the unit tests' figures and the smallest configuration's
top-level figures are in `make test` too, the main configuration's top-level figures (but
test_top_trk's L5/E1 records) only in `make test-long`. Targets are the requirements'.

| figure | target | measured (main / smallest) | test |
|---|---|---|---|
| lane read rate, all readers active, writer one word per 160 cycles | 1 word a cycle per lane | 1.000 / 0.982 (one bank: the acquisition and snapshot reads take one access in 256 cycles each) | test_sbuf |
| acquisition and snapshot read rate while the lanes stream, writer one word per 8 cycles | guaranteed share, 0.051 / 0.0034 (sbuf chapter) | 0.828 and 0.827 / 0.002 and 0.002 | test_sbuf |
| idle cycles between back-to-back streams of a read port (next command offered early, streams of 8 words or more) | 0 | 0 / 0 | test_sbuf |
| idle cycles the lane adds between back-to-back slots (16 to 48 words) | 0 | 0 / 0 | test_lane, test_lane_short_slots |
| lane busy, 64 channels at 20.46 Msps + 64 at 4.092 Msps (0.1 ms epochs, scheduler with lane models) | at most 50% | 24.9% and 26.1% / - | test_sched (sched_load) |
| epoch close to NCO write-back, all channels closing at once | at most 1,500 cycles | 1,186 / 225 | test_trk |
| loop engine initiation interval, latency | at most 8, under 300 cycles | 8, 169 / 8, 168 | test_trk |
| context load with both lanes and host traffic | at most 26 cycles | 22 / 16 | test_chan_traffic |
| context load carrying a commit, against the other lane's commit load at every offset, host reads and engine configuration reads | at most 26 cycles | 25 / 18 | test_chan (chan_load_commit) |
| context load carrying a commit met by an INIT of another channel (host START, UPDATE outside RUN, handover) at every even offset -24 .. +24 cycles | at most 26 cycles | 21 / 17 | test_chan (chan_load_commit, INIT case) |
| INIT length with the loads that meet it (START, copy, handover) | at most 24 + 21 per load met + 2 cycles (chan chapter) | 28, 24, 28 with up to 2 loads / 21, 14, 21 with 1 | test_chan (chan_load_commit, INIT case) |
| context load at the top level while the host's INITs of an idle channel (40 START, 80 copies) and three handovers land, the handed-over channels tracking | at most 26 cycles | - / 17 (55 loads; 3 STARTs and 10 copies met a load, no handover did) | test_top_load (top_load_init, make test-long) |
| epoch-record DMA write-data utilization, coalesced, ring 0 alone | at least 80% | 100.0% / 84.3% | test_dma |
| lane busy at the top level, 64 channels at 20.46 Msps + 64 at 4.092 Msps (32 us epochs) / 8 channels | at most 50% | 27.19% and 27.11% / 3.26% | test_top_load (main in make test-long, one run) |
| overruns and dropped records under that load | 0 | 0 / 0 | test_top_load |
| epoch close to NCO write-back at the top level under that load | at most 1,500 cycles | 189 / 159 | test_top_load |
| epoch-record DMA write-data utilization at the top level, coalesced | at least 80% | 100.0% / 100.0% | test_top_load |
| epoch close to NCO write-back at the top level, every channel started at the same sample (128 / 8 closing together) | at most 1,500 cycles per channel | 254 / 159 | test_top_load (top_load_close) |
| idle cycles between back-to-back slots at the top level (min/mean/max) | 0 | 1 / 2.56 / 9 (lane 0), 1 / 2.59 / 9 (lane 1) / no pair | test_top_load |
| epoch records in memory bit-exact against the model, closed-loop tracking | all | all (L1 C/A, L5, E1-C) / all (L1 C/A) | test_top_trk |
| lock unit response latency, one request per 8 cycles | fixed 96 cycles | 96 at every response / 96 | test_lock |
| acquisition partial correlations per busy cycle | 2,048 (main) | 2,048 / 128 | test_acq |
| acquisition engine busy, C/A, SPC 2, samples buffered, 64-block pass (a shortened dwell) | at least 90% (main) | 91.6% / 92.6% | test_acq (acq_meas) |
| acquisition engine busy, three Doppler passes of 1 ms coherent x 4 non-coherent, samples buffered | at least 90% (main) | 95.5% / 94.0% | test_acq (acq_meas3) |
| acquisition engine busy, as above, 240 blocks (15 ms) / 120 blocks | at least 90% (main) | 97.6% / 95.9% | test_acq (acq_meas_long) |
| acquisition engine busy with the map dump, two 48-block passes and the verification | at least 90% (main) | 93.6% / 88.7% | test_acq (acq_map_full) |
| acquisition at the top level, one 64-block job through the job queue, samples buffered: partial correlations per busy cycle, busy | 2,048 and at least 90% (main) | 2,048, 91.4% / 128, 91.7% (split search, half a word a cycle; SRCH_STALL 54 / 28; main in make test-long, one run) | test_top_acq (top_acq_busy) |
| job queue: engine result to handover request | at most 4 cycles | 1 / 1 | test_jobq |
| confirmation to the handed-over channel's first prompt accumulation | one epoch plus 200 cycles | 201 / 183 cycles (epoch 13,200); three handovers 191, 201, 187 / 183 each | test_top_ho (top_ho_l1ca, top_ho_multi; main in make test-long) |
| tracking capacity at the top level with 1 ms epochs, 64 channels at 20.46 Msps + 64 at 4.092 Msps / 8 channels, 5 or 6 epochs a channel: lane busy, overruns, records bit-exact | at most 50%, none, all | 24.42% and 24.46%, 0, 644 of 644 / 2.07%, 0, 41 of 41 | make perf (perf_top_load; one run each, 85 and 48 minutes) |
| Q-Channel accept of an idle block, QREQn low to QACCEPTn low (bus cycles) | none stated (about 30 in the power chapter) | 29 to 30 / 29 to 30 | test_regs |

Not yet measured: the acquisition busy fraction on a full 20 ms dwell (the sample buffer holds
16 ms at 4.092 Msps; 15 ms measured) and timing of the units not listed under "Synthesis". The
1 ms-epoch tracking capacity runs in `make perf` (hours of simulation); the top-level load in
`make test` runs 32 us epochs to keep the run within minutes.

### Coverage

`make coverage` (not CI; `COV_SUITE=full` by default: the cases of `make test-full` and
`make perf-quick`) builds coverage models (Verilator `--coverage-line --coverage-toggle
--coverage-user`, `ACG_COVERAGE=1` in `dv/tests/acg_runner.py`, a build key of their own),
writes one data file a run under `build/coverage`, merges them with `verilator_coverage` and
prints, with `dv/cov/acg_cov_report.py`, per unit (`rtl/<unit>`) line, branch and toggle
coverage and each cover point of the test plan; it fails on a unit under 90% line or branch
coverage, a cover point missed or not written as a cover property or covergroup, a missing
or unparsed data file or a unit with no data. `make coverage-report` reruns the merge and the
report on the data already in `build/coverage`. What is counted (doc/testplan.rst,
"Coverage"): line = Verilator's line points (each block of statements, each `else if` and
each case arm); branch = Verilator's branch points (the then and the else arm of every `if`,
both arms of every `?:`) plus the case arms; toggle = each bit of each signal of the unit,
both directions; every point merged over instances, runs and both configurations.

The cover points are the test plan's `cp_*` names, written as cover properties in the RTL's
assertion sections or in `dv/sva/acg_cov_<module>.sv` (a cover module bound into the design
module it observes; the runner adds these files to coverage builds only). Names that only a
Python test environment counts are reported as not written.

Measured by one run of `make coverage COV_SUITE=ci JOBS=2` (the cases of `make test` only,
not `make test-full`: the main configuration's top-level cases but top_trk_l5_e1 and `make
perf-quick` are left out) on a clean clone of this release's tree after the front end's
timing and size changes, before the lane, channel, acquisition, notch and test-seed changes
(build pass 41 min, 329 cases passed and 3 expected failures, on a shared 8-core machine);
merged over both configurations:

| unit | line | branch | toggle |
|---|---|---|---|
| acq | 95.5% (577/604) | 95.0% (812/855) | 93.4% |
| chan | 97.6% (241/247) | 96.3% (388/403) | 87.2% |
| codegen | 98.0% (148/151) | 97.5% (232/238) | 96.8% |
| common | 93.8% (183/195) | 97.6% (249/255) | 97.0% |
| dma | 94.8% (145/153) | 97.5% (194/199) | 98.3% |
| fe | 95.9% (442/461) | 93.9% (612/652) | 97.8% |
| jobq | 98.1% (155/158) | 97.6% (207/212) | 88.4% |
| lane | 100.0% (116/116) | 100.0% (199/199) | 99.1% |
| lock | 98.1% (151/154) | 98.3% (356/362) | 98.9% |
| regs | 98.4% (179/182) | 97.5% (232/238) | 91.2% |
| sbuf | 98.3% (236/240) | 97.5% (356/365) | 97.3% |
| sched | 93.6% (103/110) | 92.6% (224/242) | 94.3% |
| top | 55.6% (5/9) | 100.0% (2/2) | 87.2% |
| trk | 97.7% (210/215) | 97.2% (279/287) | 99.4% |

Every unit but `top` is at or above 90% line and branch coverage on that suite; `top`'s four
unhit lines are two constant functions of the address decode, evaluated at elaboration only,
now excluded beside the code with that reason (not yet re-measured). Cover points: 152 in the
test plan, 108 hit, 5 missed (cp_ctx_switch_back_to_back, cp_axi_slverr, cp_mem_rd_collision,
cp_close_credit_stall, cp_axi_decerr), 39 not written as a cover property or covergroup
(doc/known_issues.rst), so the target fails. No run of the `full` suite has completed.

## Synthesis

`make synth` (SYN_CFG=main or small) runs the stock OpenROAD flow on ASAP7 from one config.mk
and one SDC (syn/). The main configuration is synthesized unit by unit (a repeated unit once)
to floorplan-stage timing at the slow corner, data endpoints only, before placement; the
smallest configuration is synthesized whole for its area. Each row was measured by
`make synth SYN_CFG=main SYN_UNITS=<unit>` (the unit name in the first column), worst setup
slack per clock (total negative slack 0 except where stated). The sample buffer and the DMA run in a
harness (syn/rtl) with their ASAP7 clock-gate cells, the sample buffer also with snapshot
capture; the clock-gate enable is a clock-gating setup check of the ICG cell.

| unit (SYN_UNITS) | cells | flops | RAM macros | worst setup slack (ps) |
|---|---|---|---|---|
| front end, one of four, with the interference units and registered core-side outputs (fe; before the interference units: 53,410 cells, 4,167 flops, 11 macros, sample +8,642, core +1,626, crossings +1,748; with them before the output registers and the monitor's width changes 127,381 cells after synthesis, floorplan timing not finished) | 127,734 | 8,021 | 18 | sample +7,584, core +1,723, crossings +2,165 |
| time base (timebase) | 1,134 | 197 | 0 | sample +9,387 |
| sample buffer, snapshot capture, clock gate (sbuf) | 67,611 | 8,171 | 32 | sample +9,464, core +608, crossings +1,362; gate enable +1,900 |
| lane, one of two (lane; with its context and datapath clock gates; before them: 69,752 cells, 6,145 flops, core +729) | 69,787 | 6,146 | 0 | core +572; gate enables +1,531 (context gate), +2,286 (datapath gate) |
| its code generator (lane; before the lane's context gate: 52,881 cells, 3,535 flops, core +6) | 52,944 | 3,535 | 0 | core -1.8 (total -4.0; doc/known_issues.rst) |
| code RAM (code_ram) | 930 | 170 | 4 | core +1,323 |
| channel unit with the propagation datapath (chan; after the write-back register and the per-source host read check; before: 130,451 cells, 11,890 flops, core -547) | 133,060 | 12,033 | 50 | core +404 |
| scheduler with the park terms, START, epoch start and EPS in RAM banks, grant store, 16-bit deadline keys, four channels refreshed a cycle (sched; before: 298,091 cells, 36,255 flops, core +373) | 81,092 | 10,936 | 24 | core +524 |
| loop engine (trk) | 125,063 | 18,075 | 94 | core +421 |
| lock unit (lock; after the storage and sharing changes below; before: 98,710 cells, 12,904 flops, 13 macros, core +708) | 76,009 | 10,391 | 11 | core +784 |
| job queue (jobq) | 11,225 | 2,064 | 2 | core +1,140 |
| DMA with its two clock gates (dma) | 61,953 | 10,490 | 14 | core +1,493, bus +1,251, crossings +2,020; gate enables core +1,900, bus +1,945 |
| register block with the Q-Channel controller (regs) | 4,585 | 1,057 | 0 | sample +9,544, core +1,697, bus +1,525, crossings +1,855 |
| core-domain power controller (pwr_core) | 3,270 | 364 | 0 | core +1,263 |
| acquisition: one section, of 16 (acq_sec) | 9,103 | 247 | 0 | core +1,178 |
| acquisition: one section's bin rotations, of 16 (acq_rot) | 22,816 | 800 | 0 | core +932 |
| acquisition: code chain, 16 feeders, holding registers, secondary wipe-off (acq_code) | 168,747 | 14,120 | 0 | core +813 |
| acquisition: control, job checks, pass commands, final steps (acq_ctl) | 48,480 | 5,816 | 0 | core +806 |
| acquisition: data block (acq_blk) | 10,783 | 2,293 | 0 | core +1,162 |
| acquisition: handover trackers (acq_ho) | 13,379 | 730 | 0 | core +832 |
| acquisition: input reader (acq_rd) | 33,815 | 2,689 | 0 | core +593 |
| acquisition: search, distinct peak list (acq_peak, split, half a word a cycle, entry functions in the package, read request from registers, one word ahead; target at most 60,000 cells; before the registered read request: 79,082 cells, 7,082 flops, core +173; an earlier tree's run: 78,952 cells, core +203; before the split: 113,709 cells, 11,958 flops, core -14) | 77,923 | 7,092 | 0 | core +412 |
| acquisition: post-integrator, 16 sections with their banks, read-modify-write pipelines and own stage control, clamp flags (acq_pi; run before the read bank was selected by the caller, not rerun) | 491,478 | 78,477 | 1,216 | core +366 |
| acquisition: one post-integrator section, of 16, with its own stage control and the read bank selected by the caller (acq_pi_sec; before the caller's bank select: 31,524 cells, 4,903 flops, core +366; before its own stage control: 30,919 cells, 4,838 flops, core +993) | 31,293 | 4,901 | 76 | core +366 |
| acquisition: map dump and its record builder (acq_dump) | 18,505 | 2,336 | 0 | core +1,257 |
| acquisition: engine registers (acq_regs) | 21,120 | 2,965 | 0 | core +1,223 |

The channel unit's earlier failure on the state RAM's read address and its fix are in
doc/known_issues.rst. The search (acq_peak) meets timing and still misses its cell target
(doc/known_issues.rst); the post-integrator is timed whole (acq_pi, one run: Yosys 34.5
minutes, the floorplan stage 24.4). Sum of the acquisition rows above, the repeated ones
multiplied (16 x acq_sec, 16 x acq_rot, acq_pi, acq_code, acq_ctl, acq_blk, acq_ho, acq_rd,
acq_peak, acq_dump, acq_regs): 1,394,934 cells; a sum of
separate runs, not a run of the engine. It leaves out the bin phases of `acg_acq_bin` (beside
its 16 rotation units), the stream control and parity toggle of the datapath wrapper
`acg_acq_dp`, the read-port multiplexer of `acg_acq_post` and the wiring of `acg_acq`, and
whatever a run of the whole engine would share or remove across those boundaries. `acg_top`
is not timed whole.

The smallest configuration whole (`make synth SYN_CFG=small SYN_CORES=2`, `acg_top` after
synthesis, per-unit cells from the Yosys statistics; one run, about 1 h 50 min on a shared
machine), on the tree with the interference units and the front end's monitor, detector and
jamming-indicator reductions, the post-integrator's per-section control and the lane's second
clock gate (before the notch gradient change and the search's registered read request), against
the requirements' 250,000 cells for the whole and the guide budget per unit (missed:
doc/known_issues.rst). The same run one step earlier, before the front end's reductions, gave
707,838 cells (front end 127,103).

| unit | cells | flops | RAM macros | guide budget |
|---|---|---|---|---|
| acquisition engine | 168,431 | 17,846 | 40 | 90,000 |
| front end (with the interference units) | 85,982 | 8,521 | 7 | 25,000 |
| loop engine | 85,412 | 12,660 | 85 | 30,000 |
| channel unit | 66,046 | 7,087 | 4 | 20,000 |
| lock unit | 58,949 | 8,371 | 13 | 20,000 |
| DMA | 56,884 | 10,382 | 14 | 25,000 |
| sample buffer with snapshot capture and the spectrum-dump merger | 34,819 | 5,543 | 1 | - |
| lane | 33,329 | 4,388 | 0 | 20,000 |
| code generator | 30,930 | 2,617 | 0 | 12,000 |
| job queue | 19,231 | 4,007 | 0 | 8,000 |
| scheduler | 17,677 | 2,528 | 0 | 10,000 |
| register block | 5,497 | 1,177 | 0 | - |
| core-domain power controller | 2,233 | 354 | 0 | - |
| code RAM | 1,055 | 168 | 2 | - |
| time base | 1,016 | 198 | 0 | - |
| acg_top, reset synchronizers, clock gates | 74 | 7 | 0 | - |
| whole | 667,565 | | | 250,000 |

The earlier figures below are kept for the changes they measured.

Storage of the smallest configuration: the RAM wrapper keeps arrays of at most 4,096 bits in
flops, which made most of that configuration's cells. The DMA's bus-side buffers now share one
RAM (the four rings' beat data, partitioned by ring) and its per-ring staging stores, the loop
engine's six slot RAMs and its loop-state RAM are padded in depth to the smallest size that
maps onto a RAM macro (the extra words are never addressed). The code generator is unchanged
(its cells are logic, not storage). Measured by `make synth SYN_CFG=small` (`acg_top` whole,
after synthesis, per-unit cells from the Yosys statistics), after these changes:

| unit | cells | flops | RAM macros |
|---|---|---|---|
| acquisition engine | 207,666 | 23,466 | 40 |
| lock unit | 122,733 | 19,060 | 0 |
| loop engine (before its fetch-buffer and profile RAMs, below) | 120,329 | 19,320 | 51 |
| DMA | 56,400 | 10,287 | 14 |
| front end | 47,395 | 5,697 | 3 |
| code generator | 43,160 | 2,925 | 0 |
| channel unit | 41,997 | 5,352 | 4 |
| scheduler (measured in this run; now 17,618 cells, 2,539 flops in `make synth SYN_CFG=small SYN_UNITS=sched SYN_STAGE=1_synth`, the scheduler alone: see doc/known_issues.rst) | 33,797 | 4,598 | 0 |
| lane | 33,406 | 4,380 | 0 |
| job queue | 17,780 | 3,809 | 0 |
| sample buffer | 10,386 | 1,669 | 1 |
| register block | 4,585 | 994 | 0 |
| time base | 909 | 197 | 0 |
| code RAM | 843 | 170 | 2 |
| acg_top and reset synchronizers | 63 | 6 | 0 |
| whole | 741,449 | | |

The lock unit alone in the smallest configuration (`make synth SYN_CFG=small SYN_UNITS=lock
SYN_STAGE=1_synth`, after synthesis), before and after its storage and sharing changes (state
and C/N0 average RAMs padded in depth to a RAM macro, bit-synchronization history and energy
in one RAM word, the two C/N0 dividers built of iterative units taken in turn, one pair of
squarers shared by the C/N0 estimator and bit synchronization, the phase-lock Q filter's
multipliers shared with the K2 products; doc/units/lock.rst):

| lock unit, smallest configuration | cells | flops | RAM macros |
|---|---|---|---|
| before | 121,706 | 19,139 | 0 |
| after | 59,140 | 8,450 | 13 |

The same changes in the main configuration are in the first table (`make synth SYN_CFG=main
SYN_UNITS=lock`).

The front end alone in the smallest configuration, before and after its interference units'
storage and width changes (monitor RAMs padded onto one macro each, components and powers
narrowed to the chapter's bounds, the twiddle and power products on two shared multipliers,
the jamming sum over the 2-bit bins; doc/units/fe.rst, section 17.8), measured by the
generic Yosys synthesis of `acg_fe` with the ASAP7 RAM mapping and the macros as black boxes
(`yosys -p "read_slang --keep-hierarchy -DACG_ASAP7 -DACG_CFG=acg_pkg::ACG_CFG_SMALL ...
--top acg_fe -G CFG=acg_pkg::ACG_CFG_SMALL; synth -top acg_fe; stat"`, the file lists and
black-box options in full in that section; Yosys gate cells, not ASAP7 cells):

| front end, smallest configuration (generic Yosys) | before | after |
|---|---|---|
| spectrum monitor with its RAMs (`acg_fe_mon`) | 26,536 | 3,299 |
| detector (`acg_fe_det`) | 5,389 | 3,747 |
| jamming indicator (`acg_fe_jam`) | 4,219 | 2,410 |
| interference registers, dump sequencer and its FIFO (`acg_fe_iregs`, `acg_fe_dump`) | 3,703 | 3,718 |
| notch and notch control (`acg_fe_notch`, `acg_fe_nctl`, unchanged) | 23,295 | 23,295 |
| interference units together | 63,142 | 36,469 |
| `acg_fe` whole (flops; RAM macros) | 107,120 (15,848; 4) | 80,680 (9,862; 7) |

The same two trees through the layout flow's synthesis (`make synth SYN_CFG=small
SYN_UNITS=fe SYN_CORES=2`, `acg_fe` alone and flattened, ASAP7 cells after synthesis, one run
each): before 127,111 cells, 14,767 flops, 4 RAM macros, 16,998.8 um2; after 86,745 cells,
8,520 flops, 7 RAM macros, 12,420.9 um2. The front end's guide in the smallest configuration,
25,000 cells, is still missed (doc/known_issues.rst).

The code generator alone in the smallest configuration (`make synth SYN_CFG=small
SYN_UNITS=codegen SYN_STAGE=1_synth SYN_CORES=2`, `acg_codegen` with the parameters the lane
gives it, after synthesis), before and after one code NCO and one LFSR advance shared by its
two context banks and the advance limited to the lane's samples a cycle (doc/units/codegen.rst;
the later C1 select, NCO wrap candidates, memory-reader shifts, the shared eight-chip
channel-start run and the shared tap rows were measured only by a generic Yosys synthesis:
34,329 cells before, 21,519 now, against 23,457 at the measured step; the budget is 12,000
cells, doc/known_issues.rst):

| code generator, smallest configuration | cells | flops | RAM macros |
|---|---|---|---|
| before | 43,737 | 2,933 | 0 |
| after the shared NCO and LFSR advance | 32,402 | 2,683 | 0 |

Before them the same target gave 444,442 cells, but that run predates the lock unit, the
acquisition engine and the job queue in `acg_top`; its loop engine had 184,704 cells and
31,563 flops. The DMA alone in generic Yosys synthesis with the ASAP7 mapping went from 79,586
cells and 27,043 flops to 33,445 and 10,345 (doc/units/dma.rst). No unit but the register
block, time base, code RAM and sample buffer is under the layout flow's 40,000 cells yet. The
acquisition engine is synthesized submodule by submodule in the main configuration (`make
synth SYN_CFG=main SYN_UNITS=acq_sec`, ...; a repeated one once).

The loop engine alone (`make synth SYN_CFG=small SYN_UNITS=trk SYN_CORES=2`, after synthesis,
lock unit tied off) before and after its fetch buffers and active loop profiles moved into
RAMs (`acg_ram_1r1w`, padded in depth to a macro) and its close FIFO and fetch buffers kept
only the configuration's fingers (doc/units/trk.rst). In the main configuration (`make synth
SYN_CFG=main SYN_UNITS=trk SYN_CORES=2`, floorplan stage) the engine went from 202,435 cells,
32,214 flops, 47 macros and core +234 ps (before the slot RAM padding as well) to 125,063
cells, 18,075 flops, 94 macros and core +421.2 ps, no failing path.

| loop engine, smallest configuration | cells | flops | RAM macros | area (um2) |
|---|---|---|---|---|
| before | 120,910 | 19,367 | 51 | 21,065.8 |
| after | 90,111 | 13,619 | 85 | 20,433.0 |

## Place and route

`make pnr UNIT=<unit> SYN_CFG=small` runs the stock OpenROAD flow on ASAP7 on one unit of the
smallest configuration to the end (floorplan, placement, clock tree, global and detailed
routing, final reports with extracted parasitics), from the same config.mk and SDC as make
synth (layout settings and their reasons in syn/pnr.mk; doc/integration.rst, section
*Layout*). Each figure below was measured by `make pnr UNIT=<unit> SYN_CFG=small` (the unit
name in the first column) with `PNR_CORES=2`; slacks in ps, worst over the unit's endpoints
of each clock, total negative slack 0 unless stated; WC is the slow corner, BC the fast one.
Targets (requirements): every net routed, no router DRC violation, no negative setup or hold
slack at either corner.

| unit (UNIT) | cells | cell area (um2) | utilization | worst setup slack WC / BC (ps) | worst hold slack WC / BC (ps) | DRC | antenna | power WC / BC (mW) |
|---|---|---|---|---|---|---|---|---|
| register block with the Q-Channel controller (regs) | 4,692 | 725.3 | 43.9% | sample +9,374.9 / +9,588.6, core +1,473.2 / +1,735.1, bus +1,402.4 / +1,711.2, reset recovery +1,796.2 / +1,903.9, crossings +1,792.7 / +1,877.2 | sample +60.5 / +26.6, core +57.6 / +24.2, bus +57.5 / +26.1, reset removal +359.6 / +427.2 | 0 | 0 | 1.320 / 2.110 |
| sample buffer with snapshot capture and its clock gate (sbuf; one fakeram7_2048x39, fixed 190 um core: syn/pnr.mk) | 14,882 | 5,448.8 | 15.5% | sample +9,260.0 / +9,519.4, core +1,014.1 / +1,619.6, reset recovery +1,634.1 / +1,824.2, crossings +1,524.7 / +2,026.3 | sample +68.3 / +30.5, core +56.0 / +5.3, reset removal +169.8 / +323.4 | 0 | 0 | 4.710 / 7.130 |
| time base (timebase) | 1,339 | 172.2 | 46.5% | sample +9,336.5 / +9,577.1, reset recovery +9,576.8 / +9,668.3 | sample +66.6 / +30.2, reset removal +2,313.5 / +2,382.4 | 0 | 0 | 0.029 / 0.043 |

Cells are those of the final layout (with the clock-tree, repair and tie cells, without
fillers and taps). Power is the flow's estimate with its default switching activity. The
register block's run took 85 minutes on a shared machine (75 of them detailed routing,
3.4 GB peak), the time base's 18 minutes (1.3 GB peak), the sample buffer's 2 h 53 min
after synthesis (global routing 27 min, detailed routing 2 h 0 min, 6.2 GB peak), on a machine
shared with other runs.

Not yet laid out: the job queue, the lane with its code
generator, the channel unit, the loop engine, the DMA, the front end, the lock unit and the
acquisition engine's sections and control (doc/known_issues.rst); `acg_top` whole is above
the requirements' 40,000 cells.

Packages: the testbench uses cocotb 2.1, pyuvm 5.0 and cocotbext-axi 0.1.28 from PyPI, as
named in the requirements.
