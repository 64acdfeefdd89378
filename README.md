# Acadia-GNSS

A multi-constellation, dual-band GNSS receiver baseband IP block in SystemVerilog for mobile
application processors. It takes complex 2- or 4-bit samples from up to four RF front-end ports
(GPS L1 C/A and Galileo E1 OS BOC(1,1) on one band, GPS L5 and Galileo E5a on the other),
conditions and buffers them, tracks up to 128 channels of eight correlator fingers on
time-multiplexed correlator lanes with hardware loops and lock, C/N0 and bit-sync detection,
searches with a 2,048-tap group-correlator acquisition engine whose confirmed peaks are handed
over to a free channel in hardware, and writes epoch records, acquisition results, correlation
maps and snapshots to memory through an AXI4 DMA. Software configures it through AXI4-Lite.

**Release state: release 1.0 is not declared.** `make coverage` fails, the smallest
configuration is 667,565 cells against 250,000 (earlier tree), four units have been laid out,
the acquisition engine and `acg_top` are not timed whole, the gate-level reset check has not
passed on a current netlist and two-component channels are not built. Every open item:
doc/known_issues.rst.

## Block diagram

```
            sample clock                 core clock                              bus clock
 RF port 0..3 --> [fe] conditioner --async FIFO--> [sbuf] band buffers --+--> [lane] x2 --> [trk] --> [lock]
                  unpack, blank, notch, IF mix,    banked SRAM, readers  |      ^    ^        |           |
                  polyphase decimate,                                    |  [codegen] [chan]  |   record staging
                  requantize, AGC, time tag                              |      ^    ^ ^      v           |
                  [timebase] time capture                                |    [sched] EDF     +--async FIFO--> [dma] --> AXI4
                                                                         +--> [acq] group correlator --> [jobq] handover
 AXI4-Lite --> [regs] decode --register bridges--> sample and core registers     [irq] [qch] --> irq[3:0], Q-Channel
```

## Features

Built, in `acg_top`, and tested against the reference model (unit and top-level tests):

- front end per port: unpacking, pulse blanking, IF mixer, polyphase decimating filter,
  requantization, AGC histograms, time tags; sample time base with time capture;
- interference mitigation per port (a next-release item, built early): adaptive notch cascade,
  spectrum monitor and detector, jamming indicator, spectrum dump on ring 3 (in the smallest
  configuration the C/N0 under a tone misses its target, and two tones 1 MHz apart give one
  detection, not two: known issues);
- sample buffer: banked circular band buffers, one read port per lane, acquisition and
  snapshot readers, exact overrun check; snapshot capture on host, time or strobe trigger;
- code generator: code NCO, programmable dual-LFSR Gold codes, memory codes, BOC(1,1),
  secondary codes, 16-position delay line, finger combiner with weights 0, +-1, +-2;
- correlator lanes, channel state with shadow updates at the epoch boundary, ownership and
  free pool, earliest-deadline scheduler with overrun detection;
- tracking loops: Costas PLL with atan2 (CORDIC), cross-dot FLL, normalized early-minus-late
  DLL, second- and third-order FLL-assisted filters, Doppler aiding and override; a pipelined
  datapath (main) or an iterative one on shared units (smallest), chosen by the configuration;
- lock unit: optimistic and pessimistic phase lock, C/N0 from narrowband and wideband powers,
  false-frequency lock, energy-search bit synchronization, secondary-code sync, symbols;
- acquisition: group-correlator sections (16 x 128 taps in main) grouped by code, Doppler bin
  mixer bank, coherent and non-coherent post-integrator, distinct top-eight peak list,
  verification, map dump; job queue with priorities and hardware handover through the channel
  ownership arbiter;
- results DMA: four rings, burst packing, interrupt coalescing, per-ring error stop;
- registers with shadow banks, interrupts, Q-Channel quiesce, unit and lane clock gates,
  duty-cycled tracking idle with NCO phase propagation across the gap;
- software: register header `sw/acg_regs.h` and a small C driver (`sw/acg_drv.c`).

Not built: two-component (pilot and data) channels, specified in doc/ and modelled; the
next release's scintillation, LEO Doppler-rate, matched-filter and vector-tracking modes.

## Configurations

| parameter | main (handset dual-band) | smallest (wearable L1) |
|---|---|---|
| RF ports, sample bits | 4, 4-bit | 1, 2-bit |
| band buffer | 8,192 words of 8 samples, 4 banks | 2,048 words, 1 bank |
| channels x fingers | 128 x 8 | 8 x 4 |
| lanes x samples a cycle | 2 x 8 | 1 x 4 |
| acquisition sections x taps, Doppler bins | 16 x 128, 8 | 2 x 64, 4 |
| integration memory | 256 KiB | 8 KiB |
| loop-engine datapath (`dp_iter`) | pipelined | iterative |
| RAM macros (`python3 syn/acg_ram_tiles.py --cfg <cfg>`) | 399 | 106 (33 RAMs) |

Both are in `rtl/common/acg_pkg.sv` (`ACG_CFG_MAIN`, `ACG_CFG_SMALL`); `acg_top` takes one
configuration struct `CFG`, chosen at build time with `-DACG_CFG=acg_pkg::ACG_CFG_SMALL`.
Clocks on ASAP7: sample 81.84 MHz, core 409.2 MHz, bus 400 MHz.

## Build and test

Tools: Verilator 5.052, slang 11, Verible, Yosys 0.69 with read_slang, SymbiYosys 0.68
(boolector, abc), Icarus Verilog 13, the OpenROAD flow scripts (`FLOW_HOME`, platform asap7),
Python 3.11 with cocotb 2.1.0, pyuvm 5.0.0, cocotbext-axi 0.1.28, NumPy, pytest and
pytest-xdist 3.9.0.
Packages: the testbench uses cocotb, pyuvm and cocotbext-axi as named in the requirements;
each is served, none is replaced. CI runs `bash .ci/run` on a clean clone: it installs the
Python packages and runs `make -j 5 lint elab test` (lint and elab beside the test builds).

| make target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang (warnings as errors) on both configurations, waivers with reasons in lint/; Verible's format check on every SystemVerilog file |
| `elab` | Yosys reads the whole design per configuration; fails on a latch, combinational loop, undriven or multiply driven net |
| `test` | CI suite (`ACG_SUITE=ci`): every unit case on both configurations, every top-level case of the smallest configuration and top_trk_l5_e1 on the main one; fixed seeds, random initial state, assertions on; a build-only pass first; `JOBS` workers; prints `N passed, N failed` |
| `test-long` | the cases `make test` leaves out (`_LONG_CASES` in dv/tests/conftest.py): the other main-configuration top-level cases, top_intf_cn0 and top_load_init of the smallest |
| `test-full` | every case of `test` and `test-long` in one run, then `perf-quick` |
| `test-seeds N=20` | the 18 randomized cases of the smallest configuration (`_SEED_CASES`) with N seeds drawn from a fixed base; any failing (case, seed) fails it |
| `perf` | dv/tests/perf_top_load.py: 1 ms-epoch tracking capacity at the top level (main: 64 channels at 20.46 Msps and 64 at 4.092 Msps; smallest: 8), records bit-exact, no overrun, lane busy at most 50% |
| `perf-quick` | the same check on the smallest configuration, three epochs a channel |
| `coverage` | the cases of `test-full` (`COV_SUITE=full`; `ci` or `long` for a part) on coverage models; per-unit line, branch and toggle coverage and the test plan's cover points; fails under 90% line or branch or on a cover point missed or not written |
| `formal` | the SymbiYosys proofs of dv/formal, one line each; anything but PASS fails |
| `mutants` | the 30 one-line faults of dv/mutants/mutants.tsv, each on a copy against its test in the smallest configuration that has the line; fails on a survivor, an error or more than two waivers |
| `gl` | `make synth SYN_CFG=small SYN_UNITS=top`, then dv/gl/test_gl.py in Icarus: from X every control output known after reset, register accesses in the three clock domains |
| `synth` | OpenROAD flow on ASAP7 from syn/config.mk and syn/acg_top.sdc: `SYN_CFG=main` each unit alone (a repeated one once) to floorplan-stage timing at the slow corner; `SYN_CFG=small` `acg_top` whole through synthesis, cells per unit |
| `pnr UNIT=<unit> SYN_CFG=small` | the stock flow on one unit of the smallest configuration to the final reports at both corners; fails on a negative slack, a DRC or antenna violation or a missing report |

## Measured results

Targets are the requirements' (at the main configuration) unless marked. Each figure names
the make target that measured it, one run each. "Current" marks a run on this tree (the final
`bash .ci/run` on a clean clone, or a run of the named case on the merged tree or on the
branch whose change it measures, before the merge; make formal ran before the last merges,
which change none of the proved cells); "(earlier tree)" a run before later RTL changes of
that part.

| figure | target | main | smallest | make target |
|---|---|---|---|---|
| tracking capacity, 1 ms epochs: lane busy, overruns, records bit-exact | at most 50%, none, all | 24.42% and 24.46%, 0, 644 of 644 (earlier tree, 85 min) | 8 channels: 2.07%, 0, 41 of 41 (earlier tree, 48 min) | `make perf` |
| the same load (smallest: 8 channels) with 32 us epochs: lane busy, overruns | at most 50%, none | 27.19% and 27.11%, 0 (earlier tree) | 3.26%, 0 (current) | `make test-long` / `make test` (top_load) |
| acquisition, one-pass 64-block job: partial correlations per busy cycle, engine busy | 2,048, at least 90% | 2,048, 91.6% (current) | 128, 92.6% (current) | `make test` (test_acq acq_meas) |
| the same job at the top level through the job queue | 2,048, at least 90% | 2,048, 91.4% (current) | 128, 91.7% (current) | `make test-long` / `make test` (top_acq_busy) |
| post-integrator RAM macros | at most 256 (review target) | 128 (8 a section, fakeram7_64x256) | 4 | `python3 syn/acg_ram_tiles.py`, `make synth SYN_UNITS=acq_pi_sec` |
| epoch close to NCO write-back, all channels closing at once | at most 1,500 cycles | 1,186, pipelined (current) | 876, iterative form (current) | `make test` (test_trk trk_burst) |
| the same at the top level, all channels closing together / under load | at most 1,500 cycles | 254 (current) / 189 (earlier tree) | 623 / 283 (current) | `make test-long` / `make test` (top_load_close, top_load) |
| handover, peak confirmation to first prompt accumulation (epoch 13,200 cycles) | one epoch + 200 cycles | 213 (tree before the last merges) | 183 (current) | `make test-long` / `make test` (top_ho_l1ca) |
| epoch-record DMA write-data utilization, coalesced, ring 0 | at least 80% | 100.0% (current) | 84.3% with 16-beat bursts, 99.2% with 8 (current) | `make test` (test_dma dma_util) |
| setup slack at 81.84 / 409.2 / 400 MHz, slow corner, floorplan stage, per unit | none negative | every unit run (on several trees) meets but the lane's code generator, -1.8 ps (total -4.0 ps; earlier tree); acq_pi_sec +1,114.0 ps (current), trk +302.7 ps (before the loop-state readback fix); the acquisition engine and `acg_top` not timed whole | - | `make synth SYN_CFG=main SYN_UNITS=<unit>` |
| cells, `acg_top` whole | at most 250,000 (smallest) | not synthesized whole | 667,565 (earlier tree); loop engine alone 51,017 with the iterative form (guide 30,000; before the loop-state readback fix) | `make synth SYN_CFG=small` (SYN_UNITS=trk) |
| layout, register block: cells, utilization, worst setup / hold slack, DRC, run time | all nets routed, 0 DRC, no negative slack at WC and BC | - | 4,920 cells, 44.1%; setup +1,341.4 ps (crossings; bus +1,344.5) WC / hold +15.2 ps (core) BC; 0 DRC, 0 antenna; 73 min (55 detailed routing) with `PNR_CORES=2`, 2.3 GB (current) | `make pnr UNIT=regs` |
| layout, time base | as above | - | 1,339 cells, 46.5%; sample +9,336.5 ps WC / hold +30.2 ps BC; 0 DRC, 0 antenna; 18 min, 1.3 GB (earlier tree) | `make pnr UNIT=timebase` |
| layout, sample buffer with snapshot capture (one fakeram7_2048x39) | as above | - | 14,596 cells, 15.3% of a fixed 190 um core; core +980.5 ps WC / hold +5.9 ps BC; 0 DRC, 0 antenna; 2 h 28 min (global routing 14 min, detailed 1 h 31 min) with `PNR_CORES=3`, 6.4 GB (current) | `make pnr UNIT=sbuf` |
| layout, job queue | as above | - | 19,427 cells, 42.9%; core +766.2 ps WC / hold +37.9 ps BC; 0 DRC, 0 antenna; 5.77 / 9.17 mW (the flow's default activity); 2 h 48 min with `PNR_CORES=3` (global routing 22 min, detailed 1 h 51 min), 7.3 GB (current) | `make pnr UNIT=jobq` |
| layout, the other units | as above | - | lane, channel unit, loop engine, lock unit, DMA, front end and acquisition engine not run | `make pnr UNIT=<unit>` |
| coverage, merged over both configurations | 90% line and branch per unit, every cover point | fails: every unit at or above 90% but `top` 55.6% line (its unhit lines since excluded, not re-measured); next lowest sched 93.6% / 92.6%; 108 of 152 cover points hit, 5 missed, 39 not written (`COV_SUITE=ci`, earlier tree) | (merged) | `make coverage` |
| mutants | 30 faults, no survivor, at most 2 waived | 31 rows: 28 killed, 1 removed (m25, dead line deleted; m31 stands for it), 2 waived, 0 survived: PASS, 1,121 s with `MUT_JOBS=2` on a machine shared with two layouts (current) | (smallest) | `make mutants` |
| formal proofs | every proof passes | 13 of 13 (11 unbounded, DMA ring ordering bmc depth 15 and 10; the register bridge with at most two destination clock edges between two source edges, which covers bus into core), 563 s (current) | - | `make formal` |
| randomized cases with 20 new seeds | every (case, seed) passes | - | 360 of 360 pairs, 523 s with `JOBS=5` (earlier tree) | `make test-seeds N=20` |
| gate-level netlist from X: control outputs known after reset, register access | pass | - | gl_reset failed (AXI4 WLAST unknown; now forced to 0, not re-simulated), gl_regs passed (earlier tree's netlist) | `make gl` |
| CI command time | 10 minutes (requirements' aim); 60 on two cores (this repository's aim), 120 the CI's limit | 19 min 10 s with `JOBS=8` on 8 cores, 124.0 + 3.5 CPU minutes, 406 passed, 0 failed (current; two cores not measured on this tree); 56 min 41 s with `JOBS=2` on two cores, 91.1 CPU minutes, 338 passed (earlier tree) | (both in one run) | `bash .ci/run` |

## Place and route

`make pnr UNIT=<unit> SYN_CFG=small` lays out one unit of the smallest configuration with the
stock flow from the same syn/config.mk and SDC as `make synth`; the settings, with their
reasons, are in syn/pnr.mk: core utilization 40% (square core, 2 um margin; the sample buffer,
whose RAM macro is taller than that core, a fixed 190 um core), placement density 0.55, RAM
macros placed by the flow's macro placer with a 2 um halo, routing on the platform's default
layers M2 to M7 with clocks from M4 (the flow's own ASAP7 design, gcd, overrides none of the
layer or pin-access settings either), setup and hold at both corners (WC slow, BC fast), the
clocks at their stated periods and 20% port delays. `PNR_CORES` (default 4) sets the threads
of each OpenROAD step; the register block and the time base ran with `PNR_CORES=2`, the sample
buffer and the job queue with 3 (register block, sample buffer and job queue side by side), each
on a machine shared with other builds (load 6 to 16 on 8 cores for the three).

## Documentation

- doc/index.rst: the specification in reStructuredText: architecture, record and word formats,
  register map, integration (clocks, resets, crossings, RAM macros, synthesis, layout), test
  plan (cases, cover points, formal proofs, mutants) and one chapter per unit in doc/units/.
- doc/known_issues.rst: every open item (features not built, failing tests, missed targets,
  weaknesses) with its best figure.
- Repository: rtl/ (a folder per unit with its `.f` list, rtl/common, rtl/top), dv/ (reference
  model `acg_model`, agents, environments, checkers, tests, formal, mutants), syn/ (SDC, flow
  settings, report scripts, synthesis harnesses), lint/, sw/.
