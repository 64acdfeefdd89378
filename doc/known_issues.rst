Known issues
============

Each line is one open item: a feature not yet built, a missed target, a failing test or a
weakness found by review or by a test. Nothing here is claimed done anywhere else.

Features not yet built
----------------------

- Two-component channels (pilot and data component: second code, finger component select,
  four-quadrant PLL, combined FLL and DLL, data symbols, record TYPE 0x08, two-component
  handover): specified, not built in the RTL (sections *Two-component channels* of the code
  generator, lane, loop-engine, lock, register and job queue chapters); the reference model
  implements them; the software header and driver are not updated, no E5a-Q 100-chip
  secondary code is typed into the model (a memory code stands in) and SEC2_OFS = 0 is read
  from the interface specifications' alignment of the two secondary codes, not checked
  against a recorded signal.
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
- Power: lane idle gating has two gates per lane: the context clock (context registers of
  ``acg_lane_ctx`` and ``acg_lane_load``, stage 1, the code generator, the slot control;
  enable ``active_o or dp_en or grant_valid_i``, and open during reset and the cycle after
  it) and the datapath clock (stages 2 to 5). ``lane_idle_gate`` counts both gates' edges
  (both configurations); the other lane tests run with both gates and the assertions that no
  transfer reaches the lane while its context gate is closed. An idle stretch after a
  memory-code slot (the active bank's refill holding the gate open) is covered by those
  assertions in the memory-code lane tests, not by an edge count. Records presented to a gated DMA are lost uncounted.
- Power: the lane's context-gate enable (an OR of lane registers, the code generator's
  ``mem_req_o`` and the scheduler's grant register) is timed as the ICG cell's clock-gating
  check in ``make synth SYN_CFG=main SYN_UNITS=lane SYN_CORES=2`` (floorplan stage, read
  with ``report_checks -to`` on the ICG's ENA pin): +1,530.7 ps (worst through
  ``mem_req_o``, the memory reader's chip-count compare), the datapath gate's +2,285.7 ps;
  both within half a cycle as well (the behavioural gate samples at the falling edge). The
  lane's unit gate in ``acg_top`` (enable ``(CG_EN.LANE and lane_clk_en) or active_o or
  grant_valid``) is not timed: ``acg_top`` is not timed whole.
- Power: the release of the parked lane gating (lane clocked one cycle before the first grant
  after the park can be offered) is checked at the unit level (``pwr_seq``: ``lane_clk_en_o``
  rises with the fall of ``park_o``); at the top level it is covered only by the duty-cycle
  and quiesce tests passing with the gate in place, not measured there.
- Power: a lane gated by CG_EN is skipped by the scheduler; the two-lane case (the other lane
  serves every channel) is tested in the scheduler unit test (``sched_lane_en``, main) but
  not at the top level; ``top_pwr_lane_skip`` runs the smallest configuration only.
- Power: with the lane gating (both lane gates) and the scheduler's lane enables in place,
  the top-level tests were run in the smallest configuration only (top_trk_l1ca, top_load,
  top_load_init, top_pwr_duty, top_pwr_qch_track, top_pwr_cg, top_pwr_cg_test_mode,
  top_pwr_lane_skip, regs_cg); the main-configuration top-level cases have not been run with
  them.
- Clock gates: simulated with the behavioural ``acg_clock_gate`` (falling-edge enable flop
  and AND), never with the ASAP7 ICG cell's model. The ICG cell (ICGx1_ASAP7_75t_R with
  ``ACG_ASAP7``) is synthesized and timed in the sample-buffer and DMA harnesses of ``make
  synth`` (syn/rtl): its enable as a clock-gating setup check from a harness port with a 20%
  input delay (sample buffer +1,900.4 ps, DMA core side +1,900.4 ps, bus side +1,945.2 ps),
  and in the lane unit (its context and datapath gates, enables from lane registers: Power
  lines above); the gated clocks are ideal (one ICGx1 drives 6,437 clock pins in the sample
  buffer, 7,079 and 3,441 in the DMA, and most of the lane's flops behind its context gate:
  clock-tree synthesis must buffer behind them). The unit gates of the front ends, lanes,
  acquisition engine, job queue and loop engine in ``acg_top`` are not timed; the insertion
  delay and skew through any gate (clock-tree synthesis) and the enable path from the
  register block's CG_EN flops through the register demultiplexing are not measured.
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
- make formal: the DMA ring's ordering proofs are bounded (bmc depth 15 from reset, 10 with
  software WR_IDX writes), not unbounded (abc pdr does not close within the time limit), on
  a 4 KiB ring; it takes the
  W engine and the B path as a model; the DMA as a whole (four rings, staging, AW and W
  engines) is not in a proof. No proof covers liveness.
- Acquisition secondary code: one job searches one secondary phase per code group
  (SEC_START of the descriptor for group 0, of ACQ_SEC_CFG g for group g >= 1); the handover
  start values carry no secondary index (the channel starts with SEC_EN = 0 and
  synchronizes). The wipe-off is tested with a 150-chip memory code and a 13-chip secondary
  code in group 0 (acq_sec), not with E1-C or L5-Q signals over several 4 ms or 1 ms periods
  (too long a simulation). The per-group secondary codes (ACQ_SEC_CODE g, ACQ_SEC_CFG g) are
  built and tested with two code groups of different secondary codes (acq_sec_groups: 150-chip
  memory codes, 13- and 11-chip secondary codes); the code chain with them is not yet
  synthesized.
- Propagation across an idle gap uses the state's CAR_FW and CODE_STEP (the words of the
  epoch that closed at the park), not the loop engine's write-back for that epoch, which is
  applied only at the first load after the resume: the carrier phase after a gap of N
  samples is off by N times the last carrier correction, the code phase likewise (specified
  so in the power chapter; the PLL pulls the phase in again).
- A channel whose band writer stops in the middle of an epoch keeps the scheduler from
  parking: a duty-cycle park then waits, and a quiesce can only be denied on QCH_TMO.
- The quiesce gap is measured on the reference band of PWR_REF and PWR_REF_EPS, which must
  be programmed (with a running writer) even when the duty cycle is off.
- Power-control timing (``make synth SYN_CFG=main SYN_UNITS=<unit>``): the core-domain
  power controller (pwr_core, 3,270 cells, 364 flops) meets core +1,262.7 ps and the register
  block with the Q-Channel controller (regs) meets every clock (known-issues timing line);
  the channel unit with ``acg_chan_prop`` meets core +404.4 ps (its own line); the
  scheduler with its park terms meets core +524.1 ps (scheduler storage line below).

- Front-end interference, top-level C/N0 under a CW tone (top_intf_cn0, ``make test-long``,
  one run per configuration with ``ACG_SUITE=full``): the main configuration meets the target
  (README); the smallest configuration misses it (failing tests below). Each segment mean rests
  on one estimate (three 20-epoch estimator blocks of 33-chip epochs a segment, the first not
  whole and the next one left out), so a figure scatters by a few dB: the clean estimate was
  51.85 dB-Hz (main) and 51.00 dB-Hz (smallest) for a generated 55 dB-Hz (52.56 in an earlier
  smallest-configuration run of 140 epochs, whose other noise samples gave it), and the
  notched one 4.25 dB above the clean one in the main configuration. top_intf_dump (a spectrum
  record on ring 3, beat by beat against the model) passes in both configurations (smallest in
  ``make test``, main in ``make test-long``; one run each on this tree).
  The two-tone detection is measured in fe_mon_spectrum (main configuration, passes).
- Front-end interference, software header: sw/acg_regs.h has the front end's interference
  registers (0x054 .. 0x0B4, the notch registers at 0x180 + 0x10 j) with their range macros;
  regs_header visits them (detector entries 0 and 3, notches 0 and NN - 1), writes the RW ones
  within their ranges and checks that the notch offsets past NN answer SLVERR. Run on the
  smallest configuration only: the main case needs the main whole-block model, which was not
  built for this change.
- Front-end interference: the smallest configuration's 64-point monitor has bins 1.279 MHz
  apart, so two tones 1 MHz apart are one local maximum there (the two-tone target is met only
  with the main configuration's 256 points, 319.7 kHz bins).
- Front-end interference, notch coefficient precision (front-end chapter, section 16.4): CS
  places the zero up to 1.6 kHz from TH and ``|a|`` up to 1.24 * 2**-15 from 1, so a notch
  without TRACK on a tone at its FREQ removes it by about 30 dB only (K = 8), and no zero is
  deeper than about 40 dB at K = 8; with TRACK the zero, not TH, settles on the tone (the
  steady-state figures in the README). A more precise coefficient is not built.
- Front end with the interference units, timing (``make synth SYN_CFG=main SYN_UNITS=fe
  SYN_CORES=2``, floorplan stage, slow corner, one run on the tree with the registered
  core-side outputs and the monitor's width changes; 40 min 51 s on a loaded machine, 36 min
  of it synthesis): met, sample +7,584.1 ps (from the notch control's block position
  through the notch cascade and the mixer into the MIX register), core +1,723.2 ps (word_ready_i into the word output register), crossings
  +2,164.8 ps, total negative slack 0; 123,416 cells after synthesis, 127,734 after the
  floorplan stage, 8,021 flops, 18 RAM macros. The earlier run (127,381 cells after
  synthesis) did not finish its floorplan timing: its worst path was at the dump FIFO's read
  data, spec_o, which the SDC timed against the sample clock's output delay; spec_o and
  spec_valid_o now leave a core-domain register and are constrained on the core clock with
  spec_ready_i. The smallest configuration's front end, generic Yosys synthesis of acg_fe
  alone (RAMs as flops): 46,556 cells before the interference units, 108,982 with them, on
  the tree before the changes below.
- Front end, smallest configuration, size: after the interference units' storage and width
  changes (front-end chapter, section 17.8; generic Yosys synthesis with the ASAP7 RAM mapping,
  macros as black boxes, one run each) acg_fe has 80,680 cells (107,120 before on the same
  measure; interference units 36,469, before 63,142), still above the guide of 25,000 cells.
  The largest remaining parts are not in the interference units' storage: the notch
  (21,261 cells, unchanged here), the polyphase filter (15,952) and its coefficient RAM,
  3,072 bits kept in flops by the RAM wrapper (9,709). The monitor's three RAMs now take three
  fakeregfile_128x64 macros for 3,712 used bits (macro area for fewer cells). The layout
  flow's synthesis (``make synth SYN_CFG=small SYN_UNITS=fe SYN_CORES=2``, one run each): 86,745
  ASAP7 cells, 12,420.9 um2 after, 127,111 cells, 16,998.8 um2 before.

Failing tests
-------------

- test_fe, fe_mon_spectrum (smallest configuration; an expected failure): its two-tone case
  asks for two detections of tones 1 MHz apart, which the 1.279 MHz bins cannot give (above);
  the spectrum read through MON_BIN and the detector registers match the model.
- test_top_intf, top_intf_cn0, smallest configuration (``make test-long``; an expected
  failure in dv/tests/test_top_intf.py): a CW tone 30 dB above the in-band noise captures the
  port's 2-bit quantizer, which lies before the notch (in the RF chip), so what the notch
  removes leaves the signal already suppressed. One run (``ACG_SUITE=full``, 161 records, every
  one bit-exact against the model; TOP_INTF_CN0): clean 51.00 dB-Hz, tone with the notch
  42.64 dB-Hz (-8.36 dB, against the -3 dB the requirement allows), tone without the notch
  0.00 dB-Hz (the estimator's floor).
- test_top_pwr, state of the runs on the integrated design (CI pre-check on a clean clone,
  ``make test``, smallest configuration and the main-configuration idle quiesce and test-mode
  cases): every case passed but top_pwr_qch_deny, whose ring-full request now lands in the
  cycle after a slot of the channel opens and is denied (RING_FULL; passes in the smallest
  configuration). Its main-configuration cases now all run in ``make test-long``;
  each was run once on the main configuration with read-only design visibility, one or two at
  a time on a loaded machine, and each passed.
Missed targets and measured weaknesses
--------------------------------------

- make coverage fails. One run of ``make coverage COV_SUITE=ci JOBS=2`` (the cases of ``make
  test`` only; the ``full`` suite of the target's default has not been run) on a clean clone of
  this release's tree after the front end's timing and size changes, before the lane,
  channel, acquisition, notch and test-seed changes: every unit but ``top``
  at or above 90% line and branch (README table; lowest sched 93.6% line, 92.6% branch);
  ``top`` 55.6% line (5 of 9): its four unhit lines are the address decode's constant
  functions, now excluded in ``rtl/top/acg_top.sv`` with that reason and not re-measured.
  Cover points: 108 of the test plan's 152 hit, 5 missed, 39 not written (below). Missed in
  that suite: cp_ctx_switch_back_to_back, cp_close_credit_stall, cp_mem_rd_collision (lane
  and code generator, test plan), cp_axi_slverr and cp_axi_decerr (they need a response of each kind on
  every ring; test_dma and test_top_trk give them on some rings only). Toggle coverage is
  reported, not a target: channel unit 87.2%, job queue 88.4%, top 87.2%.
- Cover points not written as a cover property or covergroup (make coverage reports them as
  not written and fails), lane: cp_boundary_next_word_start, cp_slot_short,
  cp_two_lanes_same_band.
- Cover points not written, channel state: cp_commit_with_nco_wb, cp_override_on,
  cp_override_off, cp_stale_wb_dropped, cp_host_vs_ctx_collision (the last three counted only
  by test_chan's environment).
- Cover points not written, scheduler: cp_lag_at_wrap, cp_two_lanes_same_candidate,
  cp_boundary_in_buffer_grant, cp_estimate_low, cp_estimate_high, cp_equal_keys (counted only
  by test_sched's environment; the issue stage takes one decision a cycle, so
  cp_two_lanes_same_candidate may not be reachable in this design).
- Cover points not written, loop engine and lock: cp_all_channels_close_together,
  cp_bit_flip_pull_in, cp_tag_monotonic.
- Cover points not written, power and handover at the top level: cp_duty_idle_resume,
  cp_handover_latency.
- Cover points not written, acquisition (counted only by test_acq's environment and
  modules): cp_acq_group_1, cp_acq_group_16, cp_acq_group_mode_0 .. cp_acq_group_mode_4,
  cp_acq_map_dump, cp_acq_list_full, cp_acq_list_short, cp_acq_list_zone, cp_acq_list_tie,
  cp_acq_zone_section, cp_acq_zone_pass_edge, cp_acq_zone_cfg, cp_acq_floor,
  cp_acq_srch_stall, cp_acq_floor_empty, cp_acq_sec_groups, cp_acq_meas3.
- Cover points written but not yet counted by any run (dv/sva/acg_cov_*.sv), so possibly
  missed: cp_release_running is written as the channel chapter defines it (RELEASE in RUN
  with a slot open) while test_chan's environment counts a RELEASE during INIT;
  cp_axi_slverr and cp_axi_decerr need a response of each kind on every ring (test plan:
  test_dma, and test_top_trk for SLVERR); cp_handover_vs_release counts a RELEASE offered in
  the cycle of a handover request or one cycle before or after it.
- Cover properties inside generate loops (cp_epoch_rollover_pos, cp_spacing in acg_codegen,
  cp_close_fifo_full in acg_trk_in) are merged over their elements in the coverage data; the
  elements of the first two are counted by covergroup bins (dv/sva/acg_cov_codegen.sv), while
  cp_close_fifo_full counts any lane's FIFO.
- make coverage: no code is excluded yet (no verilator coverage_off region); default arms of
  full case statements and assertion helper logic are counted as line and branch points.

- make test-seeds passes on this release's last tree (``make test-seeds N=20 JOBS=5`` on a
  clean clone, 523 s: 20 seeds x 18 cases, no failing pair), with the same 20 seeds as the
  run below. Its set is narrow: the main configuration's unit cases and every top-level case
  but regs_rw are not in it, and the signal model's noise seeds stay fixed. Earlier full run: ``make
  test-seeds N=20 JOBS=2`` (under ``nice -n 5``, the shared machine at a load of 23 to 38;
  47 min 24 s, 445 s of it the model builds; 18 randomized cases of the smallest
  configuration, README) with the seeds 1056945671 99305598 2009586246 616473719 1830299792
  2125955817 786020535 263061180 2011984227 1190665377 1317586826 1530939412 89487084
  1881216173 37957971 1557138306 157705730 1036273319 1749429746 416687753: 39 failing
  (case, seed) pairs, the other 321 passed. Once outside the target, the 14
  main-configuration cases of the same unit modules (all but test_cc and regs_rw) with the
  first six seeds: 10 of the 84 pairs failed. Every failing pair of both runs has since been
  re-run alone after its fix (``ACG_SEED=<seed> nice -n 5 python3 -m pytest`` on its node id,
  one run each), with the case's fixed seed (``make test``'s) on both configurations, and
  passes. After all the fixes, eight of the 18 cases of the set (lane_rollover,
  fifo_async[4], dma_traffic, sbuf_cancel, sched_edf, trk_random, regs_rw and codegen_short,
  smallest configuration) were run with all 20 seeds, one seed at a time outside the
  target: all 160 pairs pass. The whole target and the other ten cases with the new seeds
  were not re-run. The lane and
  lock changes are in every acg_top model: regs_rw ran in the smallest configuration (fixed
  seed and the three seeds below); no main-configuration acg_top case was run with them (no
  such model was built). Causes and fixes:

  - lane_rollover (small 99305598 2009586246 263061180 1557138306, main 99305598
    2009586246) and regs_rw (small 1190665377 1749429746): a_dp_gate_mix / a_dp_gate_sum
    just after the reset release. The lane testbench's reset is low from the start without
    a falling edge (seen in a waveform of lane_rollover, seed 99305598; in acg_top a domain
    reset whose synchronizer output starts low would do the same, not traced), so a
    simulation applies the asynchronous reset only at a clock edge; the stage valids on the
    lane's gated datapath clock, whose gate was closed during reset, kept their initial
    values past the release. No flop was without reset and the check was
    right: the datapath gate now stays open during reset and in the cycle after it, as the
    power chapter asks of gates in reset and as the context gate already did (lane and
    power chapters). All 16 lane cases (test_lane.py, both configurations) pass.
  - regs_rw (small 1530939412): a_no_same_addr of the lock unit's u_avg_ram at 0.48 ns, the
    first edge of the core clock, with the core reset asserted: the same missing reset edge
    left the enables' flops (the C/N0 pipeline's valids and write enable) at their initial
    values at that edge, and the RAM's check, which has no reset to be disabled by, saw
    them (inferred from the failure time and the RTL; no waveform of acg_top was taken). The
    lock unit now holds the average RAM's read and write enables inactive while its reset
    is asserted; the 27 lock cases (test_lock.py, both configurations) pass. Other RAMs
    whose enables come from reset flops may have the same exposure at a first edge in
    reset; none of them failed in the runs above, they were not examined one by one, and
    they were not changed.
  - dma_traffic (small 1830299792, main 2125955817 1830299792): a_req_hold on the DMA's
    register port. The test environment cancelled its software consumer while one of its
    register accesses was waiting for ready, and the end-of-test reads then changed the
    request; the consumer now stops between accesses. The 14 DMA cases (test_dma.py, both
    configurations) pass.
  - test_cc fifo_async[4] (1056945671 99305598 1830299792 1530939412 37957971 157705730):
    the case checked reads while one side alone was in reset, which the common-cells
    chapter leaves open ("a reset of one side alone may lose or repeat words"); it now
    checks no read from the first reset until both sides are released, and still checks the
    words before it, the empty FIFO after it and the words that follow. With the old check
    seed 99305598 still failed ("read 4427, expected 4424").
  - codegen_short (small: the 17 seeds of the run; main 99305598 1056945671 616473719
    2009586246 1830299792): channel short0 advances 1/32 chip a sample, so the common word
    count covered 25 (small) or 40 (main) chips, below the floor of half the drawn code
    length; each channel with a reference code is now given the words for its whole code
    length. The 12 codegen cases (test_codegen.py, both configurations) pass.
  - trk_random (small 1530939412 1881216173 157705730 1036273319 416687753 1190665377
    1317586826): code_step_clamp, order2 or order3 not reached by random draws; a tenth of
    the drawn configurations now put CODE_STEP_NOM at 1 or 2^32 - 1, and profile 1 takes
    the filter order that profile 0 did not.
  - sbuf_cancel (small 1317586826): 2 cancels of an offer with no stream open against the
    floor of 3 (the others: 43 waiting, 44 delivering, 16 with two streams, 112 streams
    whole); such an offer is now cancelled with probability 0.2 a cycle instead of 0.05.
  - sched_edf (main 616473719): band 0's writer period is drawn from 24/34 of the decision
    window D upwards; a writer that steps more often than once a window leaves no decision
    of its band with an unchanged write index for the window, which phase 1's exact count
    requires. The drawn periods of this seed and the phase-1 decisions per band were not
    measured (the case reported 57 exact decisions in all, 0 in phase 1). Band 0's writer
    now steps at most once in two windows in phase 1 (its drawn rate in phase 2); the seed
    then passes the floor of 100 (1,185 exact decisions in all).
- make mutants, run whole on this release's last tree (``MUT_JOBS=3 make mutants`` on a clean
  clone, 559 s): 30 rows, 27 killed, 1 removed (m25), 2 waived (m02, m03), none surviving, no
  error, every unmutated case (25) passed; PASS. So 29 faults are applied (m25's line is no
  longer in the design) against the requirements' 30. The earlier state: Last full run (``MUT_JOBS=1 make
  mutants``, 1,265 s on the shared machine at a load of about 15, on an earlier tree): every
  unmutated case passed (25 distinct cases); 24 killed, 2 waived (m02, m03), 1 survived
  (m25), 3 errors: m05 and m06, whose drawn lines had moved and whose text is no longer
  unique in the file, and m29, whose new text named cp_idx_now, which the file no longer has.
  The table now gives m05's and m06's lines in the current tree and m29's new text with the
  current operand (the same fault); these three were then run alone (``MUT_IDS``) and are
  killed. m25 (quiesce seen during a park not recorded) is removed: with PWR_CTRL.G held for
  the period (power chapter, G of a period) its flop, q_seen_q, no longer changed the gap, so
  the flop was deleted with the drawn line; the invariant that made it dead is proved by
  SymbiYosys (dv/mutants/m25.sby, k-induction, a few seconds; reason in
  dv/mutants/mutants.tsv), not by eqy (an eqy set-up of the mutant against the tree with the
  G rule, abc pdr on one partition, was undecided after about 30 minutes and was stopped).
  Run on this tree: ``MUT_IDS=m12,m25 MUT_JOBS=1 make mutants`` (the rows of acg_pwr_core;
  m12's line moved from 211 to 212): m12 killed by pwr_seq (PWR_PROP_CNT read 1 for 5) in
  17 s, m25 removed with its proof passing in 2 s; 66 s, PASS. So every row has run: 27
  killed, 2 waived, 1 removed (29 faults applied), none surviving, but not in one run.
- make mutants places a moved line only by its unique text; a drawn line whose text occurs
  twice in the file after an edit (m05 and m06 after the scheduler and sample-buffer changes)
  needs its line updated in the table by hand.
- The power chapter says a change of R, G, PWR_REF or PWR_REF_EPS takes effect at the next
  run phase. G now does (acg_pwr_core holds the run phase's last G for the period; pwr_g,
  both configurations). R, PWR_REF and PWR_REF_EPS are still read as they are written: R and
  REF_CHAN in the run phase (a write during a run phase changes that run phase's close count
  or reference channel), REF_BAND and REF_EPS during the idle (a write during an idle changes
  the write index compared and the epoch thresholds of that idle). Read from the RTL; no test
  writes them during a period.
- make mutants, m06 (scheduler, closed-slot branch) survived sched_wrap, which checks the
  overrun branch beside the drawn line; the row names sched_edf, which kills it.
- make mutants, m09 (acquisition code feeder: a start is ignored unless the feeder is idle)
  survived codegen_mem, whose testbench does not contain the feeder (it is instantiated only
  in acg_acq_code); the row names acq_ca, which kills it.
- make mutants, m02 and m03 are waived as equivalent at the boundary of the unit that reads
  the mutated register (the reasons are in dv/mutants/mutants.tsv); neither equivalence is
  proved by eqy or mcy, and no eqy set-up exists in the repository.
- Test top_acq_multi, main configuration (``make test-long``): its first main run failed
  on the model's own list (PRN 12 listed twice: its Doppler sidelobe three bins from the peak
  lies outside the reset zone of +-1 bin, which the specification keeps as an entry of its
  own); the case now programs a zone of +-3 bins in the main configuration and passes (four
  satellites, each one entry, record bit-exact; one run).
- Distinct peak list, group bests, per-group secondary codes and the longer result record,
  runs on the merged tree: test_acq (24 modules), test_jobq, test_sw, test_cc and the
  smallest-configuration cases of test_top_acq and test_top_ho pass on both configurations
  where they have them (one run); of the main-configuration top-level cases top_acq_multi
  passes (after the zone change above) and top_acq_abort failed (it passes since the
  sample-buffer read port has a cancel, below); test_top_acq
  main (top_acq_peaks), top_acq_busy main (92.5% busy), top_acq_mapfull main, top_ho_l1ca
  main (191 cycles from the result to the first prompt accumulation) and top_load_close main
  passed, one run each (make test-long cases run by name), with an earlier form of the
  scheduler's RAM storage in the tree (its CHAN_PTR read did not answer in the smallest
  configuration). The
  list's cover points (cp_acq_list_*, cp_acq_zone_*, cp_acq_srch_stall, cp_acq_floor*,
  cp_acq_group_mode_*, cp_acq_sec_groups, cp_jobq_abort_in_queue, cp_jobq_abort_read_out,
  cp_jobq_stall_saturated) are counted by the test environments; the unit chapters do not list
  them.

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
  the buffer). The ring-full denial (top_pwr_qch_deny) is reached only with the
  record of a slot that opens just before the request (the park waits for the slot's end;
  the DMA's full_drop_o seen in Q_REQUEST, 212 core cycles after the slot opened, smallest
  configuration); a request that finds only the loop engine's record in flight, or a record
  in the DMA's core staging, is not tested. A request between slots (400 bus cycles after an
  EPOCH_CNT read) finds the scheduler parked-idle (no slot open, the channel's OPEN flag
  clear), the loop engine not busy and the DMA idle (read-only probes), so nothing can be
  dropped during it and it is accepted, as the power chapter specifies.

- Slots back to back at the top level: the architecture runs consecutive slots with no idle
  cycle; the lane adds none (test_lane) and a read port now delivers back-to-back streams
  with no gap (test_sbuf, SBUF B2B), but at the top level under the 64 + 64 channel load with
  32 us epochs 1 to 14 idle cycles (mean 4.2 and 4.0 on the two lanes, 424 and 426 slot pairs)
  separate back-to-back slots (test_top_load). Almost all of them wait for the next context
  load and the code generator's fast-forward (short slots of 32 us epochs leave less time than
  a load needs) or for the drain of the words prefetched past an epoch boundary; 14 cycles in
  all wait for sample-buffer data. Two attempts have been made (lane side, read port); the
  figure stays open with this best value.
- Test-suite time (aim: 10 minutes on 8 cores; CI within 60 minutes on two workers, the
  CI's limit being 120): the models are built once per testbench and configuration in a
  build-only pass and run one pytest case per cocotb module, longest first, with read-only
  visibility of design nets (not ``--public-flat-rw``); Verilator's runtime objects are
  compiled once per run and copied into the later builds. ``make test`` holds every unit
  test module on both configurations, every top-level case of the smallest configuration
  and top_trk_l5_e1 on the main configuration; the other main-configuration top-level
  cases run in ``make test-long`` and ``make test-full``. The CI command on a clean clone
  with two workers (``JOBS=2 bash .ci/run`` pinned to two cores, other test runs on the other
  six): 66.6 minutes (lint and elab about 4, build-only pass 27.4 of which the main
  whole-block model 17.7, the 289 cases 36.3; 125 CPU minutes), on a tree with an earlier form of
  the scheduler's RAM storage (its regs_header small case failed there): the 60-minute aim is
  missed by 6.6 minutes (one measured attempt: case split and shared runtime objects). The
  largest single item is the main whole-block model, built for top_trk_l5_e1 alone (the only
  top-level case that needs two ports and two lanes); the longest cases are the smallest
  configuration's whole-block cases of 1.5 to 3.3 minutes each (top_trk_shadow_same_cycle,
  top_ho_race, top_ho_multi, top_ho_realtime, top_ho_l1ca). C++ options measured once on a
  loaded machine (smallest whole-block model with top_trk_l1ca, build and run CPU seconds):
  ``-O1`` 342 and 153 (kept), ``-Os`` 593 and 174, ``-O2`` 698 and 145, ``-O0`` run over
  427. ``make perf-quick`` 17.8 minutes (model built). Before the split the CI command took
  37.3 minutes with 8 workers (190 CPU minutes). Since then the models' slow code
  (constructor, initial blocks, settle pass) is compiled unoptimized and top_trk_l1ca and
  top_trk_shadow_same_cycle run 12 and 18 epochs on the smallest configuration instead of
  18 and 30; the CI command on that tree is not yet measured: its one run (clean clone,
  ``env -i PATH="$PATH" HOME= JOBS=2 taskset -c 6,7 bash .ci/run`` under ``nice -n 5``) was
  stopped after 87 minutes in the build-only pass at a load average of 40 to 77 on the 8
  cores (lint and elab passed). Pieces, CPU seconds once each on that machine: smallest
  whole-block model's build with runtime objects 329 before, 211 after; main whole-block
  model's build 988 after (not measured before). The two shortened cases pass on the new
  epoch counts (one run each): 212,847 core cycles instead of 292,048 (top_trk_l1ca) and
  273,481 instead of 431,881 (top_trk_shadow_same_cycle). The CI command on the tree with
  the front-end interference, read-port cancel and mutant-killing cases (clean clone, JOBS=5
  pinned to five cores): 46 min 57 s, 128.5 CPU minutes; at that CPU time two cores cannot
  finish within 60 minutes, so the aim is missed after the second attempt (not measured on
  two cores; the largest items stay the main whole-block model for top_trk_l5_e1, 489 s of
  its run, and the smallest configuration's handover and tracking cases of 3 to 6 minutes
  each). On the tree of this release's last changes (clean clone, ``env -i PATH="$PATH"
  HOME= JOBS=7 bash .ci/run``, machine shared with a coverage run): 31 min 51 s, 119.3 CPU
  minutes user and 4.4 system, 338 passed and 1 expected failure; still about 124 CPU
  minutes, over what two workers can do in 60.
- ``make gl`` (gate-level simulation of the smallest configuration), one run of its tests
  (dv/gl/test_gl.py, Icarus Verilog 13, 6 min 53 s) on the netlist of ``make synth
  SYN_CFG=small SYN_UNITS=top`` of the earlier tree (649,451 cells, the size line below; the
  synthesis took about three hours on the loaded machine and its per-unit report failed,
  since fixed): gl_reset fails: AXI4 WLAST is X in all 200 bus cycles after reset (it came
  from the W queue's storage, which is not reset, while WVALID is 0); every other control
  output is known; gl_regs passes (register reset values in the three clock domains,
  SCRATCH written and read back, all OKAY). WLAST is now forced to 0 while WVALID is 0
  (acg_dma); no netlist with that change has been simulated, and no tracking or DMA record
  case has run at gate level.

- Lock unit storage: the formats chapter's per-channel fields need about 540 bits packed
  plainly; the unit keeps 512 RAM bits a channel by narrower widths that the value ranges
  allow (LI/LQ 39 bits, WB 36, MU_SUM 22), one shared counter for C_OPT/C_PESS and six lock
  flags in per-channel flops (896 flops main); the split state costs a ninth 64-bit macro
  tile in the main configuration. The fill count of the secondary search assumes SEC_LEN does
  not change during a search. In the smallest configuration the state RAMs are padded in
  depth to reach a RAM macro (main word 16 x 467 on eleven 32 x 46 macros, half of their
  words unused; C/N0 average word and the bit-synchronization history and energy on one
  128 x 64 macro each, 8 and 64 of 128 words used).
- Lock unit, smallest configuration, size (``make synth SYN_CFG=small SYN_UNITS=lock
  SYN_STAGE=1_synth``, the unit alone, after synthesis): 59,140 cells, 8,450 flops, 13 RAM
  macros after the storage and sharing changes (62,003 cells before the phase-lock
  multipliers were shared), against 121,706 cells, 19,139 flops and no macro before them; still above the 40,000 cells of a whole-design layout, so the unit goes
  through the unit-by-unit flow. What remains is pipeline and arithmetic (estimated from the
  RTL, not broken down by the flow, which flattens the unit): the request, state and merge
  registers held between stages (several hundred bits each), the response and C/N0 hop
  registers that carry fields over the fixed 96-cycle latency, the 128-bit secondary-code
  registers, and the multipliers of the phase-lock filters (six K1 products, three of them
  shared with the three K2 products), the false-lock detector and the dB scaling. Not done:
  the hop registers in a RAM.
- Lock unit, main configuration (``make synth SYN_CFG=main SYN_UNITS=lock SYN_CORES=2``,
  floorplan stage, slow corner): 76,009 cells, 10,391 flops, 11 macros, core worst setup slack
  +784.2 ps (minimum period 1,660 ps), against 98,710 cells, 12,904 flops, 13 macros and
  +707.8 ps before the changes (a run before the phase-lock multipliers were shared gave
  78,019 cells and +558.5 ps: the figure moves with synthesis). The worst path is the shared
  squarer: the C/N0 stage valid selects the operand into the 21 x 21 square of bit
  synchronization's SY. The same report lists a hold
  check of -2.0 ps at the C/N0 average RAM macro's data input (min path, ideal clocks, before
  placement and hold repair).
- The iterative divider ``acg_div_iter`` (the lock unit's two C/N0 dividers and the loop
  engine's DLL divider) is tested on its own by test_cc (``test_div``, II 8, the three
  parameter sets of its users: corners, saturation, zero divisor and 3,000 random operands at
  the highest start rate, bit-exact against an independent model, latency checked); in the lock
  unit a pipelined ``acg_div`` beside each divider still compares every result in simulation.
  The acquisition control's noise and ratio divider (one unit) is checked by test_acq only.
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
- Acquisition engine, last pass: the search after the last pass is not overlapped: at least
  2 N + S + 7 cycles (half a word a cycle), plus the cycles its candidates need (acquisition
  chapter, peak search). A job's first DL + 1 = 4 steps are filtered with FLOOR (0 by
  default), so a one-pass job searches its pass with every cell of those steps a candidate:
  test_acq acq_meas (main, one 64-block pass) measured CYC_JOB 8,946 for CYC_BUSY 8,192, busy
  91.6% (92.8% with the earlier search of a word a cycle); acq_meas3 (main, three Doppler
  passes of 1 ms coherent, four non-coherent, samples buffered) CYC_JOB 25,733 for CYC_BUSY
  24,576, busy 95.5%, SRCH_STALL 53 (96.0% before); smallest 92.6% and 94.0% (93.6% and 95.3%
  before); test_top_acq top_acq_busy (the same one-pass job through the job queue): see the
  acquisition search's line below. The worst case of a pass (every cell a candidate and
  inserted one by one) is about N S B + S + 9 = 16,409 cycles (main); it needs MAG values
  rising along the visiting order (test_acq acq_stall). Busy measured on prebuffered dwells
  only (the sample buffer holds 16 ms, so a 20 ms dwell runs only real-time bound, with
  waits).
- Acquisition map dump: a dump reads S (N / 4) (1 + B) = 4,608 cycles (main) at the ring-2
  record rate, one beat a cycle, so any ring-2 stall drops records. The dump is off the busy
  path, but it still costs a job time where it cannot overlap: passes shorter than a dump (36
  blocks of 128, main) make the next pass's search wait for it, a job accepted during the
  previous job's last dump waits before its second pass (main) or its first pass (smallest,
  shared banks), and in the smallest configuration the verification pass waits for the last
  dump (160 cycles). No interrupt marks a dump's completion (software polls
  ACQ_MAP_DONE or reads ring 2). Ring-2 staging full is tested at the unit with the DMA's acg_dma_stage in
  the bench, not at the top level.
- Acquisition engine: the per-job latch of ACQ_GRP_L2,
  ACQ_SEC_CODE and ACQ_CAR_AID is not tested with a write during a job. The handover trackers process 8
  samples a cycle, so the result can wait up to about 8,192 cycles (main) when the writer is
  far ahead at the verification start. The integrate-and-dump sums are exact for dumps of up
  to about 800,000 input samples. NC_SAT is modelled but not tested (it needs about 100,000
  coherent intervals); L5 and E1 handover start values are checked only as HO_VALID = 0 (no
  code-period start in their short test data); C/A covers the valid case.
- Acquisition engine, spec points read by the tests: the SAT flag counts clamps in every
  computed cell (also invalid cells and the verification pass); verification ties at ph = 0
  follow the candidate order; a list with fewer than eight valid cells is not specified and
  not tested; the peak group's code overrides are checked only for the job's own code source.
- Job queue: an abort before the engine has taken the job (start cycle, descriptor read-out,
  offer) ends it in the queue with a STATUS 5 record; an abort during the read-out is driven by
  test_jobq (jobq_cancel_abort) and at the top level (top_acq_abort, the read-out probed); an
  offer that waits several cycles for the engine (never at the top
  level, where the engine is idle whenever the queue offers) is withdrawn by the abort, which
  the engine's own handshake assertion would flag; busy_o timing, register access times,
  JQ_HO_LAT and a handover answer with a wrong JOB_ID are not tested; resets under traffic
  never fell with a handover outstanding.
- ``make test-long`` (test_top_ho's main cases), one run each on a shared machine with the
  model built (pytest wall time): top_ho_l1ca 14.3 minutes, top_ho_multi 8.9, top_ho_race
  5.7; all passed. perf_top_load (make perf): main 85 minutes (model 37 with two workers,
  simulation 47), smallest 48.
- Top-level acquisition tests: top_acq_peaks checks search jobs through the register window
  and ring 1 bit-exactly on both configurations with 0.25 ms dwells (one Doppler pass, no
  verification, no map dump); its busy fraction (27% main) is dominated by the fixed per-job
  overheads of a 2-block job. The target measurement is top_acq_busy (one 64-block job,
  samples buffered: main 2,048 partial correlations per busy cycle and 92.8% busy). Its
  partial correlations per busy cycle come from BLOCKS and CYC_BUSY of the record, not from a
  probe of the sections' active cycles; its signal is a C/A code at a test chip rate of
  10.225 Mcps (one band sample per decimated sample), not a GPS signal. top_acq_busy main
  took 45 minutes to build and about 8 minutes to run on a machine loaded about five times
  over. No top-level test uses MAP_DUMP.
- Acquisition engine, runs after the map dump moved off the busy path (acg_acq_dump, the
  pass-buffer alternation, the settings latch and the acg_acq_pseq split): test_acq's 18
  modules on both configurations, the model self-checks, test_top_acq (top_acq_peaks
  smallest, top_acq_busy both), make lint and make elab on both configurations pass; the
  test_acq main modules took 4 minutes with two workers; test_top_ho top_ho_l1ca passes on
  the smallest configuration. top_acq_busy main ran on a model built before two later edits
  that do not change the main configuration's logic (the dump-versus-compute assertion of
  acg_acq_post split into one per pass-buffer organization, the control's header comment).
  Not rerun: top_acq_peaks main and the main cases of test_top_ho (a main top-level rebuild
  takes about 45 minutes on the loaded machine); test_jobq's sources do not include the
  engine.
- Top-level handover (test_top_ho): top_ho_l1ca runs on both configurations (the job is one code
  group of 128 taps, 256-sample coherent intervals; on the main configuration the satellites'
  Doppler and the bin step are 2 kHz, since 8 bins of 8 kHz alias over its 128-sample blocks);
  top_ho_realtime runs in the smallest configuration only. Measured from the engine's result to
  the new channel's first prompt accumulation: 201 core cycles in the last main run (187 in an
  earlier one) and 183 (smallest) against one epoch (13,200 cycles) plus 200. The composite
  case top_ho_multi (three satellites, three queued jobs, three handed-over channels): passes
  on both configurations (channels 0, 2 and 3 by the lowest-free rule, 17, 20 and 18 records
  bit-exact; from each result to the first prompt accumulation 183 cycles smallest, 191, 201
  and 187 main; main run in make test-long). The race of a host RELEASE with
  the handover (top_ho_race) passes on both configurations; main (one run): 16 points, every
  offset -3 .. +3 in both scenarios with the same winners as below, 17 ring-1 records
  bit-exact, 1,992 cycles from submission to the handover request. Smallest: 26 points after a
  calibration run reached every arrival offset -3 .. +3 cycles of the release at the channel
  unit from the handover request in both scenarios, with one winner each time: releasing the
  lowest FREE channel, a release at -3 .. -1 is served first (no effect) and at 0 .. +3 the
  handover takes the channel first and the release then stops and frees it after INIT; with no
  FREE channel, a release at -3 .. -1 frees channel 2 for the handover and at 0 .. +3 the
  handover is refused (STATUS 4, NO_FREE_CHANNEL) before the release; a release reaching the
  arbiter in the cycle of the handover request is served first; 27 ring-1 records bit-exact,
  every channel's STATUS, FREE_MASK and the handover counters as the arbiter model after each
  point (smallest configuration). The race is swept against the cycle the release enters the
  channel unit's register port; a release of the channel in INIT reaches the arbiter only
  after INIT (17 cycles after the handover), so at the arbiter the offsets +2 .. +16 do not
  occur for that case.
- Tracking capacity with 1 ms epochs (perf_top_load, make perf): the smallest configuration's
  case passes (8 C/A channels at 4.092 Msps, 5.1 ms simulated, 41 records bit-exact, 5 or 6
  per channel; lane busy 2.07%, no overrun, no drop, close to write-back at most 159 cycles,
  ring-0 W utilization 100%; 48 minutes on a loaded machine with two model workers, 46 of them
  simulation). The main case (the capacity target itself: 64 L5 channels at 20.46 Msps and 64
  C/A channels at 4.092 Msps) passed in its one run (``PERF_WORKERS=2``): 644 records
  bit-exact, 5 or 6 per channel, over 5.37 ms simulated; lane busy 24.42% and 24.46% (target
  at most 50%) over a window of 1,343,731 core cycles; no overrun, no drop, no stall; close
  to write-back at most 169 cycles; ring-0 W utilization 100% (330 bursts); back-to-back slot
  idle cycles mean 0.09 and 0.22 (at most 1 and 4). 85 minutes on a loaded machine (model 37,
  simulation 47), so it stays in make perf. One seed, one run each. ``make perf-quick``
  (the same check on the smallest configuration with three epochs of stream per channel,
  part of ``make test-full``): passed in its one run, 33 records bit-exact, 4 or 5 per
  channel, over 4.1 ms simulated; lane busy 2.21%, no overrun, no drop, close to write-back
  at most 159 cycles, ring-0 W utilization 100%; 17.8 minutes on the loaded machine (model
  built).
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
  distance the port already keeps) is not built. Analysis for it (not specified, not run): a
  port that ages after 15 refusals while its next entry is within a margin of being
  overwritten follows a writer at 1/160 without overrun, but then both background ports
  read the write rate f each, so the single bank serves the writer and them 3f of its cycles
  and leaves the lane at most ``1 - 3f`` = 0.981 at f = 1/160: 0.001 above 0.98, less than
  the local excess of random writes (the rate test's 815-cycle lane stream held 9 words, one
  in 91, which would give about 0.967). With one background port following a writer the
  lane keeps ``1 - 2f`` = 0.9875. A bound that also counts each port's one grant in 256
  cycles outside the margin gives 0.973. So the lane's 0.98 with both background ports
  following writers at 1/160 is not reachable with one single-port bank, and the specification
  would have to state the lagging share with the lane's figure for one following port.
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
- Channel unit: the 26-cycle load bound holds for loads with a commit against the other
  lane's load with a commit, host reads and engine configuration reads (test_chan,
  chan_load_commit: worst 25 cycles main, 18 smallest); the engine reads now wait behind the
  loads. The sweep covers the other lane's load at offsets -20 .. +20 cycles and host read
  streams at four start phases (eight in the smallest), not every host access mix (shadow
  writes, state writes and commands are left out: they take no read port from a load), and
  no propagate requests (below the loads on every port). The main case takes about 110 s
  (492 rounds, about 95,000 cycles through the Python cycle loop of the environment).
- Channel unit: an INIT's length depends on the loads that meet it (24 cycles plus at most
  21 per load plus 2, asserted in ``acg_chan``); no closed-form worst case over every load
  pattern is derived (with loads back to back on both lanes, each with a commit, the count of
  meeting loads is bounded only through the INIT's own length). Measured worst INIT:
  ``chan_load_commit`` (INIT case) main 28 cycles with 2 loads met, smallest 21 with 1;
  ``top_load_init`` (smallest) 13 cycles. The host waits during an INIT, so its 8-cycle
  bound grows by the same cycles. At the top level (``top_load_init``) the three handovers'
  INITs met no context load (the engine decides when they land and the smallest
  configuration's lane is about 2% busy), so a handover INIT against a load is measured only
  in the unit test's INIT case; the host's STARTs and copies met loads there (3 and 10).
  The INIT case sweeps even offsets only and one INIT per round; two INITs back to back
  against loads are met only in ``top_load_init``.
- Channel unit: an engine configuration read waits behind the loads, so the loop-engine
  chapter's "answered within 12 cycles" holds only without load traffic: measured worst 20
  cycles (main, chan_load_commit); with loads back to back on every lane (a unit-test pattern)
  it has no bound of its own.
- Channel unit: the state and configuration arrays stay two RAMs (64 x 128 and 128 x 128)
  in the smallest configuration; the channel chapter (Storage) gives the reason (a shared
  192 x 128 RAM takes the same 4 macros with more area and the same bits, and halves the
  ports). The integration chapter's table of the smallest configuration's RAM instances still
  lists the shared RAM and counts it among its eight wrapper instances; that chapter has not
  been brought in line.
- Results DMA, smallest configuration: the beat stores are RAM macros now (generic Yosys
  synthesis of the DMA alone with the ASAP7 mapping: 33,445 cells, 10,345 flops, 14 macros,
  against 79,586 cells and 27,043 flops before). The core staging stays one RAM per ring,
  padded from 16 to 32 words to reach a macro (three 32 x 46 macros a ring, half unused): the
  four record ports are never back-pressured and can present four beats in one cycle, which
  one shared RAM write port cannot take. The read queues and crossings (common FIFOs, 6,192
  flops) stay in flops.
- Code generator, smallest configuration: reduced, still over the 12,000-cell budget. The
  two context banks hold registers (configuration, code NCO, LFSR, window, LFSR prepared
  terms) and their memory readers; one code NCO (C0), one LFSR advance (C1, at most
  ``CFG.lane_smp`` chips a cycle) and one channel-start run (8 chips a cycle) serve both
  banks, and the tap rows of a taken context are computed once (doc/units/codegen.rst). A
  generic Yosys synthesis of ``acg_codegen`` (``read_slang``, ``synth``, no technology
  mapping; command in the chapter's Area section): smallest configuration 34,329 cells and
  2,932 flops with two complete banks, 21,519 and 2,624 now; with the hierarchy kept 37,356
  -> 22,865 (smallest) and 55,312 -> 40,409 (main). What remains (smallest, hierarchy kept):
  two memory readers 2 x 2,375 cells (their 128-chip FIFOs with the word-insertion shifter),
  two banks' registers and preparation 2 x 2,605, the shared NCO 2,806, the delay-line
  positions with the bank selects and pipeline 3,712, the combiner 2,416, the LFSR advance
  2,217, the channel-start run 1,754. ``make synth SYN_CFG=small SYN_UNITS=codegen
  SYN_STAGE=1_synth SYN_CORES=2`` gave 43,737 cells before the sharing and was not re-run
  (the machine's load left no time). Not done: a memory reader built of three 64-chip word
  registers and a read position instead of the shifting FIFO, one set of registers for the
  active context with a register-only next bank (no bank selects ahead of the shared
  logic), and widths narrowed to configuration maxima (the configuration has no bound on
  CODE_LEN, SEC_LEN or the memory-code length below the formats' widths).
- Code generator timing, main configuration: fails by 1.8 ps with the lane's context clock
  gate in place (``make synth SYN_CFG=main SYN_UNITS=lane SYN_CORES=2``, floorplan stage:
  worst -1.8 ps, total -4.0 ps, 52,944 cells, 3,535 flops; the lane's own logic +571.5 ps,
  69,787 cells, 6,146 flops). The worst path runs from the lane's ``sb_data_valid_i`` (input
  port, 20% delay) through the slot swap (``swap_i``) into a bank's CP_FRAC register; the
  gate is not on it (ideal clocks). A run of the same change without the reset-hold register
  (one flop fewer) ended at -59.6 ps (total -4,308.3 ps) with the same generator cell count:
  the repair's result on this path moves by tens of picoseconds between runs. Not fixed: the
  path's end is in ``rtl/codegen``. Earlier run, without the context gate: met with little
  margin after the shared logic. ``make synth SYN_CFG=main SYN_UNITS=lane SYN_CORES=2`` (floorplan stage, slow
  corner): worst setup slack +5.7 ps at the end of the repair (before the sharing the
  generator had +554.7 ps; 52,881 cells and 3,535 flops, before 65,673 and 3,591; the lane's
  own logic +729.1 ps, 69,752 cells, 6,145 flops), no negative slack. Before the repair the
  worst endpoints were the generator's C0 results (secondary chip, EP_CHIP, CODE_LEN - CP_IDX of
  a bank): the bank select ahead of the code NCO (``swap_i`` chooses the ready bank) is on
  those paths.
- Code generator channel start, main configuration at the top level: test_top_load's main
  case (``make test-long``), which failed with the one-chip start fast-forward (both lanes
  100% busy), passes with the eight-chip start run and the scheduler's RAM storage on the
  merged tree (one run, ``ACG_SUITE=full``, the case by name): lane busy 27.19% and 27.11%,
  1,513 records, no overrun, no dropped record, epoch close to write-back at most 189
  cycles, back-to-back slot idle cycles 1 / 2.56 / 9 and 1 / 2.59 / 9; top_load_close main
  passes in the same run (worst close to write-back 254 cycles). The start latency is
  measured at the unit level (test_codegen, codegen_start: 1,286 cycles from the take for
  10,230-chip L5 and E5a codes, within the chapter's bound). With the start run, test_codegen
  (both configurations, 12 cases) and test_lane (both, 16 cases) pass; of the smallest
  configuration's top-level cases (test_top_trk, test_top_ho, test_top_pwr, test_top_load,
  ``-k small``, two workers) the 14 that ran to their end passed: the five of top_trk,
  top_ho_l1ca, top_ho_multi, top_ho_race, top_load_close, top_pwr_cg, top_pwr_cg_test_mode,
  top_pwr_duty, top_pwr_lane_skip and top_pwr_qch_deny; top_ho_realtime, top_load and the
  other eleven top_pwr cases were not run to their end on the loaded machine.
- Common FIFO: the RAM storage of ``acg_fifo_sync`` (parameter ``RAM``) is exercised only
  through the DMA staging (test_dma, both configurations; test_sbuf, whose bench holds an
  ``acg_dma_stage``; the top-level tests); test_cc checks the flop storage only.
- Results DMA: after the staging store and the bus-side buffer's last flags moved onto
  ``acg_fifo_sync``, the bus-side buffer's head position is the reservation pointer minus the
  buffer count (a 5-bit subtraction in front of the shared RAM's read-address multiplexer);
  synthesis timing of the DMA has not been re-run since.
- Results DMA, smallest configuration: ring 0 alone with 16-beat bursts reaches 84.3%
  write-data utilization (test_dma), close to the 80% target, because a 16-beat staging
  accepts a record only when empty.
- Front end: pulse blanking decides on a window of the current and preceding samples, so up
  to W-1 leading samples of a pulse can pass unblanked (stated in the front-end chapter).
- Register bridge: answers err for a short time (ALIVE_CYCLES destination cycles) after a
  common reset release, until the destination domain is seen alive.
- ``acg_ram_1r1w``'s same-address assertion is not disabled by reset (the wrapper has no
  reset input), so a testbench must hold the clock or the enables quiet until reset acts.
- Timing (``make synth SYN_CFG=main SYN_UNITS=<unit>``, each unit synthesized alone with
  20% port delays, floorplan stage before placement, slow corner, data endpoints): every unit
  that was run meets setup at the stated clocks (the channel unit after the changes of its
  own line below) except the lane's code generator (-1.8 ps, its line above). Worst setup
  slack per clock: fe sample +8,641.8 ps, core +1,625.8 ps, crossings
  +1,747.6 ps; timebase sample +9,387.1 ps; sbuf (harness with snapshot capture and the
  clock gate) sample +9,464.1 ps, core +608.4 ps, crossings +1,361.7 ps, gate enable
  +1,900.4 ps; lane core +571.5 ps, its code generator -1.8 ps, context and datapath gate
  enables +1,530.7 and +2,285.7 ps (with the lane's context gate; before it +729.1 and +5.7
  ps, after the shared NCO, LFSR advance and start run; before the sharing +589.6 and +554.7
  ps); code_ram core +1,322.9 ps;
  chan see below; sched core +372.7 ps (before the park terms); trk core +421.2 ps (after its RAM changes, below); lock core +784.2 ps (after its storage and sharing changes); jobq
  core +1,139.5 ps; dma (harness with its two clock gates, after the shared bus-side buffer
  RAM and the W queue) core +1,492.9 ps, bus +1,251.4 ps, crossings +2,020.2 ps, gate
  enables +1,900.4 ps and +1,945.2 ps; regs
  (with the Q-Channel controller) sample +9,544.1 ps, core +1,696.9 ps, bus +1,525.1 ps,
  crossings +1,854.9 ps; pwr_core core +1,262.7 ps.
- Channel unit timing at 409.2 MHz, now met
  (``make synth SYN_CFG=main SYN_UNITS=chan SYN_CORES=2``, with the propagation datapath ``acg_chan_prop``, netlist ``u_prop``). Before the changes
  below: 130,451 cells, 11,890 flops, 50 macros; core worst -547.1 ps, total -30,961.5 ps
  over 80 endpoints, all read-address pins of the state RAM (``u_state_ram``, 16
  fakeregfile_128x64 tiles), worst from ``wb_valid_i[0]`` (input port, 20% delay) through the
  write-port multiplexer, the host read's collision compare and the read-address selection,
  -147.5 ps from ``u_prop.c_chan_q[1]`` through the propagation write's run and generation
  check into the same compare. Changes: write-back beats are held in a write register
  (``acg_chan_wb``) before they request the state write port; the host state read's collision
  check compares each write source (all registers) instead of the write-port multiplexer's
  output, and takes the propagation write before its channel check. After them (one run):
  131,472 cells, 12,033 flops, 50 macros; the state RAM's read address meets with +1,131.3 ps
  (an OpenROAD query of that run's floorplan database with the flow's SDC: worst
  ``u_prop.c_chan_q[0]`` to ``raddr_in[3]``; the last gate still drives 16 tile pins, 522 ps),
  but core worst -73.3 ps, total -176.0 ps over 4 endpoints: the handover
  response's generation ``ho_rsp_o[11:8]`` (output port, 20% delay) from the channel states
  ``u_own.st_o`` through the 128-channel lowest-free encoder and the generation multiplexer
  on its encoded index (this path met before; it is not on the state RAM). With the handover
  generation then selected by the encoder's one-hot grant (``acg_chan_own``), a second run:
  133,060 cells, 12,033 flops, 50 macros, core worst +404.4 ps (``sched_idle_i[0]`` to
  ``u_own.owner_o``), no failing path. The context load figures are unchanged (test_chan
  chan_load_commit: worst 25 cycles main, 18 smallest, bound 26). The state RAM read address is not registered (no replicated address registers): with the
  write-back input registered it meets by more than a nanosecond at the floorplan stage. A
  held write-back beat whose channel's generation changes before its write (START or
  handover in that cycle or while INIT holds the write port) is dropped, asserted
  (``a_no_stale_wb_write``); no directed test makes that case.
- Scheduler storage (doc/units/sched.rst, Per-channel storage): in the main configuration
  START, the epoch start and EPS are in RAM banks read by the refresh sweep (four channels a
  cycle, a 32-cycle round), START, BEST and the slot limit of the last clean refresh in a
  grant store read by the issue stage and CHAN_PTR; in the smallest configuration one copy of
  each in flops (``acg_sched_store_ff``). Only the state, flags and the comparator tree's
  16-bit keys are flops in the main configuration. A CHAN_PTR read answers two or three
  cycles after valid in both configurations (asserted). Run on this tree (one run each, on a
  machine loaded far beyond its cores): test_sched, every module on both configurations,
  passed (sched_load main 24.9% and 26.1% lane busy, no overrun, issue stage at most 14
  cycles empty against the budget of 43; sched_edf after its writer periods were scaled to
  the longer decision window: with the old periods its main case found no settled window in
  phase 1 and failed its count of exact decisions); test_pwr passed on both configurations;
  test_regs smallest configuration: 8 of 9 cases passed, regs_header failed on the register
  header's SCHED_INFO reset value, which now carries the refresh width of each
  configuration (header corrected), and passed when run again (its CHAN_PTR reads answer).
  Top level, smallest configuration: test_top_load 2 of 2 passed (3.26% lane busy, epoch
  close to write-back 159 cycles), test_top_trk 5 of 5 passed, test_top_ho 4 of 4 passed.
  top_load main and top_load_close main pass on the merged tree with the code generator's
  start run (the code-generator line below); the main-configuration handover figure of
  README (top_ho_l1ca main) is that of the earlier scheduler (not run on this tree).
- Scheduler size and timing, main configuration (``make synth SYN_CFG=main SYN_UNITS=sched
  SYN_CORES=2``, floorplan stage, with the park terms): 81,092 cells (75,101 after
  synthesis), 10,936 flops, 24 RAM macros (16 fakeregfile_128x64 for the START, epoch start
  and EPS banks, 8 fakeregfile_64x64 for the grant store), core worst setup slack +524.1 ps
  (``lane_word_i`` to the lane word counter, an input with 20% delay), no failing setup path;
  Yosys took 19 min 48 s on a shared machine; within the target of at most 100,000 cells at
  409.2 MHz. Before the RAM storage: 298,091 cells, 36,255 flops, core +372.7 ps (without the
  park terms). The price of the four-channel sweep is the worst grant latency from an
  eligibility change, 46 cycles (chapter, Eligibility), hidden behind any active slot longer
  than 43 cycles. The floorplan report's hold check at the fast corner before clock-tree
  synthesis shows -2.0 ps on a grant-store macro's write data (ideal clocks; not a setup
  path).
- Scheduler size, smallest configuration (``make synth SYN_CFG=small SYN_UNITS=sched
  SYN_STAGE=1_synth SYN_CORES=2``, the scheduler alone after synthesis): 17,618 cells, 2,539
  flops, no macro, above the guide budget of 10,000 cells (33,797 cells and 4,598 flops
  measured inside ``acg_top`` with eight channels refreshed a cycle). Still in flops: START
  and the epoch start (48 bits each), EPS and the slot limit of each of the 8 channels, the
  48-bit cycle, busy and word counters with their read copies, the per-channel state. Not
  done: narrower sample indices in the store and the sweep (they are the sample buffer's
  48-bit indices) and narrower counters.
- Timing not measured as a whole: no run times ``acg_top`` whole, so paths that cross unit
  boundaries inside ``acg_top`` are timed only in pieces, each side against a 20% port
  delay. Floorplan-stage timing has no wire parasitics and no buffering of high-fanout nets
  (a 32-tile macro address net is driven by one gate), so placement will change the figures.
- Size (``make synth SYN_CFG=small``, ``acg_top`` whole after synthesis, before the lock
  unit, the acquisition engine and the job queue joined ``acg_top`` and before the storage
  changes below): 444,442 cells for the smallest configuration, far above the 40,000-cell
  limit of a whole-design layout; the loop engine alone had 184,704 cells (31,563 flops: its
  state arrays were at most 4,096 bits each and stayed in flops).
- Size, smallest configuration, ``make synth SYN_CFG=small`` (``acg_top`` whole after
  synthesis, one run, started for make gl) on the tree before the scheduler storage, the
  code generator's shared logic, the split search and the front-end interference units:
  649,451 cells; acquisition 167,719, loop engine 85,159, channel unit 66,900, DMA 56,641,
  lock unit 58,568, front end 47,469, code generator 43,220, scheduler 35,969, lane 33,051,
  sample buffer with snapshot capture 25,862, job queue 19,157, registers 5,358, power
  controller 2,233 (against at most 250,000). The per-unit report failed on
  that run (the clock gates, snapshot capture and power controller of acg_top were not in its
  unit list; fixed, and the report above is from the same netlist read again).
- Size, smallest configuration, missed after two rounds of reductions (target: at most
  250,000 cells for ``acg_top`` whole): ``make synth SYN_CFG=small SYN_CORES=2`` on the tree
  with the scheduler storage, the code generator's shared logic, the split search, the
  interference units and the front end's monitor reductions: 667,565 cells (707,838 one step
  earlier, before the front end's reductions; README table, per unit against the guide
  budgets). Over the guide by the most: acquisition engine 168,431 (guide 90,000), front end
  85,982 (25,000; the notch cascade, the polyphase filter and its coefficient RAM in flops),
  loop engine 85,412 (30,000), channel unit 66,046 (20,000), lock unit 58,949 (20,000), DMA
  56,884 (25,000), code generator 30,930 (12,000), job queue 19,231 (8,000). Not built: the iterative
  loop-engine and acquisition-control arithmetic for the smallest configuration's
  51,000-cycle channel epochs, and RAM macros for the front end's filter coefficients.
- Size after the storage changes (``make synth SYN_CFG=small``, ``acg_top`` whole after
  synthesis, with the lock unit, acquisition engine and job queue): 741,449 cells; per unit
  acquisition engine 207,666, lock unit 122,733, loop engine 120,329 (19,320 flops, 51
  macros), DMA 56,400 (10,287 flops, 14 macros), front end 47,395, code generator 43,160,
  channel unit 41,997, scheduler 33,797, lane 33,406, job queue 17,780. Only the register
  block, time base, code RAM and sample buffer are under the layout flow's 40,000 cells;
  the lock unit (19,060 flops) and the acquisition engine (23,466 flops) were not part of
  this storage work.
- Loop engine, smallest configuration: the six slot RAMs and the loop-state RAM are padded in
  depth to a RAM macro (32 words, 8 used). The fetch buffers (message, loop state word,
  configuration beats 9, 13 and 14) are now five RAMs read at the head buffer with beat
  forwarding, the active loop profiles a RAM read one cycle before the issue with COMMIT
  forwarding, and the close FIFO and fetch buffers keep only the configuration's fingers. Measured
  by ``make synth SYN_CFG=small SYN_UNITS=trk SYN_CORES=2`` (the engine alone,
  ``LOCK_PRESENT = 0``, after synthesis): before 120,910 cells, 19,367 flops, 51 macros (21,065.8
  um2); after 90,111 cells, 13,619 flops, 85 macros (20,433.0 um2). A generic Yosys synthesis of
  the engine with its submodules kept (ASAP7 RAM mapping, macros as black boxes) went from 80,216
  to 67,714 cells and from 19,483 to 14,196 flops; the fetch side (``acg_trk_in``) from 14,677 to
  897 cells. The price is macro tiles whose words are never addressed: 34 more tiles (the five
  fetch buffer RAMs and the active profile RAM use 4 of their 8 to 64 words), each RAM also keeps
  its read word in the wrapper's hold register. Still in flops: the profile staging registers
  (NPROF x 449 bits), the close FIFO (2 x 538 bits), the CORDIC, divider and filter pipelines. Not
  done: an iterative divider (three units of one quotient bit a cycle would cover the 19-cycle
  latency at the 8-cycle interval, about 900 fewer flops), and a denser slot layout (one shared
  slot RAM needs a different issue schedule: the slot words are written and read at cycles that
  differ by amounts other than multiples of the initiation interval, and the acceptance-to-issue
  bound of 13 cycles leaves no room for aligning issues).
- Loop engine, 4-state simulation: the active-profile RAM is read every cycle at the head
  buffer's PROFILE field, a datapath register without reset, so in a simulator with unknown
  values (Icarus gate-level) the profile read and its committed flag are unknown until the
  first loop beat arrives; the issue never uses such a read (it waits for the fetch), but no
  gate-level run has checked it.
- The loop engine was re-timed after its slot, fetch-buffer and profile RAMs (``make synth
  SYN_CFG=main SYN_UNITS=trk SYN_CORES=2``, floorplan stage, slow corner, data endpoints):
  125,063 cells, 18,075 flops, 94 macros, core +421.2 ps, no failing path (before: 202,435
  cells, 32,214 flops, 47 macros, core +234 ps). Its 94 macro tiles include words never
  addressed (padded arrays).
- A path across a unit boundary is timed in two pieces, each against a 20% port delay: the
  sample buffer's worst core path (+608.4 ps) runs from lane 0's reader state
  (``g_rd[0].u_reader.left_q``) through the read-port arbitration to ``cmd_ready_o[2]``, the
  acquisition reader's command ready, which arrives 1,346.8 ps into the cycle; its other
  half, in ``acg_acq_rd`` from ``sb_cmd_ready_i``, is timed from 488.8 ps only. The sum of
  the two pieces is not measured.
- Layout of the job queue (``make pnr UNIT=jobq SYN_CFG=small PNR_CORES=2``, one run on a
  copy of the tree before this release's changes, on the loaded machine): 18,836 cells after
  synthesis; through placement, clock tree and global routing (after global routing, WC
  corner: core worst setup slack +804.5 ps, no hold violation, core minimum period 1,639.5
  ps); detailed routing was in its fourth optimization pass, its violation count falling
  (664 at the last progress line), after about 3 h 55 min when the run was left;
  no final report, so no DRC, antenna, BC-corner or power figure. Not counted as laid out.
- Layout (``make pnr UNIT=<unit> SYN_CFG=small``, stock OpenROAD flow on ASAP7, one unit at a
  time with ``PNR_CORES=2``): run to the end on the register block with the Q-Channel
  controller (regs), on the time base (timebase) and on the sample buffer with snapshot
  capture in its harness (sbuf, one RAM macro, a fixed 190 um core because the macro is taller
  than the core sized by utilization) only: every net routed, 0 router DRC and 0 antenna
  violations, no negative setup or hold slack at either corner (README, section *Place and
  route*). Not run: the job queue (jobq, 17,780; its one run above did not finish), the lane with its code generator (76,566, above the 40,000 cells of a
  whole layout), the channel unit, the loop engine, the DMA, the front end, the lock unit,
  the acquisition engine's sections and control, and ``acg_top`` whole. The register block's
  detailed routing alone took 75 minutes on the shared machine.
- Layout: the flow lists every RAM macro shape the ASAP7 wrappers may select
  (ADDITIONAL_LEFS, ADDITIONAL_LIBS in syn/config.mk) for every unit, not only the shapes
  the unit instantiates; the shape is chosen at elaboration from the wrapper parameters.
  The macro placement settings (halo, placer) are exercised on one macro only (the sample
  buffer's fakeram7_2048x39).
- Layout: the smallest configuration's synthesized netlist has not been run through a
  top-level test in Icarus, nor started from X to check that every control output is known
  after reset.

- Acquisition engine timing (``make synth SYN_CFG=main SYN_UNITS=<unit> SYN_CORES=2``, one
  submodule at a time, floorplan stage, slow corner): the input reader (acq_rd) 33,815 cells,
  2,689 flops, core +592.6 ps; one section (acq_sec) 9,103 cells, 247
  flops, core +1,178.4 ps; one section's bin rotations (acq_rot) 22,816 cells, 800 flops,
  core +932.2 ps; the code chain (acq_code: 16 feeders, holding registers, secondary
  wipe-off) 168,747 cells, 14,120 flops, core +812.9 ps; the control (acq_ctl, with the
  pass-command builder and the secondary-index additions) 48,480 cells, 5,816 flops, core
  +805.6 ps; the data block (acq_blk) 10,783 cells, 2,293 flops, core +1,161.6 ps; the
  handover trackers (acq_ho) 13,379 cells, 730 flops, core +831.9 ps; no failing path in
  those runs (the search, acq_peak, below). The earlier search's sorted list (acq_top8) is
  gone with that search.
  The map dump (acq_dump, with acg_acq_map) 18,505 cells, 2,336 flops, core +1,257.1 ps;
  the engine registers (acq_regs) 21,120 cells, 2,965 flops, core +1,222.5 ps. The README's
  sum of the engine's unit runs (1,396,093 cells) leaves out the bin phases of
  ``acg_acq_bin``, the stream control of ``acg_acq_dp``, the read-port multiplexer of
  ``acg_acq_post`` and the wiring of ``acg_acq``.
  The whole engine was not run (about 16 x 32,000 cells for the sections and rotations
  alone; the bin mixer as one unit spent over an hour in technology mapping on the shared
  machine and was stopped, hence acq_rot).
- Acquisition search (acq_peak, ``make synth SYN_CFG=main SYN_UNITS=acq_peak SYN_CORES=2``,
  floorplan stage, slow corner), with the registered read request (read one word ahead,
  doc/units/acq.rst, section Peak search): 77,923 cells (77,587 after Yosys), 7,092 flops,
  core +411.8 ps on 9,003 endpoints, no failing endpoint; the worst path is now from the read
  data ``rd_word_i`` (port, 488.8 ps input delay) through the half multiplexer into the sums'
  pair stage (``u_sum.psum_q``, 2,012.8 ps). ``rd_o`` leaves acq_peak at 89.1 ps (a register
  and an inverter; OpenROAD ``report_checks`` on the floorplan database), ``rd_j_o`` at
  103.6 ps and the bank select ``rd_sel_o`` at 155.8 ps. The target of at most 60,000 cells
  is still missed (by 17,923 cells). The run before the registered request: 79,082 cells
  (78,763 after Yosys), 7,082 flops, core +172.8 ps, worst at the port ``rd_o``; the
  distinct peak list with the entry type, key compare and result form in ``acg_acq_pkg``
  (one copy for the inserter and the bests). The same unit on an earlier tree, before
  the entry functions moved, measured 78,952 cells and +202.5 ps; that tree was not rerun. The
  move itself changes no logic: ``acg_acq_peak`` (main) before and after it gives the same
  generic Yosys cell statistics (``synth -run begin:fine``, 4,197 cells of each type alike) and
  a Yosys equivalence check (``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct``) proves
  all 35,418 matched points equal; test_acq passes on both configurations. Before the split:
  113,709 cells, 11,958 flops, core -14.1 ps at the read request ``rd_o`` (from ``rd_word_i`` through the step-threshold compare and the choice of the
  section to queue). Built: the search split into ``acg_acq_peak`` (sequencing) and
  ``acg_acq_peak_scan``, ``_ins``, ``_sum``, ``_best``, ``_vfy`` (each below 400 lines); a scan
  of half a word a cycle (S x B / 2 = 64 step-threshold comparators, sums and best trees, two
  cycles a step: the last pass's search grows from N + S + 9 to 2 N + S + 7 cycles, busy
  figures in the line on the last pass above); sums and bests from the read port through one
  pair stage, without the used-word register (4,096 flops); the key compare as one compare of
  the MAG with a tie bit (no separate equality); the bin-zone test on log2 B bits per lane;
  the "last section of the half" test as a tree beside the priority choice (the former
  failing path). A generic
  Yosys statistic of the split search (``synth -run begin:fine``) shows 146 comparisons or
  sums of 32 bits (64 step-threshold compares, 64 in the best trees, the fold's and the
  verification's), 97 of 33 bits (64 key compares in the inserter's candidate lanes, 32 pair
  sums); of the 7,082 flops, by the RTL's widths (not measured per module): the pair stage
  behind the read port about 2,100, the group bests 1,136, the section bests 816, the
  candidate queue and the inserter's entry 855, the list 568. Written and not kept (its tests
  could not be run in time): list positions fed only from the entries that can move there (a
  kept entry moves at most one position down, about a third of the insertion network). Not
  built, and what the remaining gap would need: candidate lanes of B / 2 in the
  inserter (half its key and zone logic; an entry with candidates in both halves takes two
  cycles, about 64 more cycles in the job's first DL + 1 steps, so a one-pass job's busy
  fraction would drop to about 91%), or a slower scan (a quarter word a cycle brings the last
  pass's search to about 4 N cycles and the one-pass busy below 90%). The list and the group
  bests do not depend on the scan rate (the list is defined through DL); SRCH_STALL counts
  only waits for the step threshold or for queue room, so the formats chapter and the model
  are unchanged; its measured counts are the split search's. Top level with the split search:
  test_top_acq top_acq_busy smallest CYC_JOB 4,468 for CYC_BUSY 4,096, busy 91.7%, SRCH_STALL
  28 (92.6% and 31 before); every smallest case of test_top_acq (5) and test_top_ho (4)
  passes. Not run:
  top_acq_busy main (its acg_top model build was stopped after an hour at 16 of its 100
  objects, the shared machine's load near 76); its 92.5% is the search of a word a cycle, and
  the same job's unit figure (acq_meas) lost 114 cycles, so about 91% is expected, not
  measured.
- Acquisition post-integrator (acq_pi), timed whole (``make synth SYN_CFG=main SYN_UNITS=acq_pi
  SYN_CORES=2``, one run, floorplan stage, slow corner): 491,478 cells (489,131 after Yosys),
  78,477 flops, 1,216 RAM macro tiles, core +366.2 ps on 129,170 endpoints, no failing
  endpoint; Yosys 34 min 33 s and the floorplan stage 24 min 24 s (2.8 GB) on the shared
  machine at a load of about 30 on 8 cores. The earlier whole run began its floorplan timing
  repair at -172.1 ns on 9,732 RAM macro pins: one set of stage registers and one bank
  request and address decode in ``acg_acq_pi`` drove the 16 sections' 1,216 macro tiles.
  Fixed in the RTL: each section (``acg_acq_pi_sec``) registers the beat control itself and
  drives its own bank requests, addresses and enables (19 tiles a bank), and the module is
  kept as its own hierarchy so that synthesis does not merge the 16 identical copies (a
  generic Yosys run of ``acg_acq_pi`` without that: one request and address net a bank for
  all sections, 304 macro pins; with it 19). The copy replaces the shared input register, so
  the read-modify-write pipeline keeps its latency and parity rule (doc/units/acq.rst,
  section Post-integrator); test_acq (24 modules) on both configurations and the smallest
  configuration's test_top_acq and test_top_ho pass with the same busy figures. The worst
  path left is a section's write stage (``c5_q``) through the bank's write select (an x1
  inverter on 26 loads) and the address multiplexer (an x1 gate on 19 macro address pins)
  into a macro, 2,028 ps of 2,444: no buffering before placement, which the placement-stage
  repair would add. Not timed in the unit runs, where they are ports with 20% input delay:
  the search read request into the 16 sections' bank requests, the bank select of the read
  data, and the datapath's beat valid, which enables the 16 sections' rotated-value input
  registers (3,072 flops). The search read request was estimated from the two unit runs
  (OpenROAD ``report_checks`` on the acq_pi floorplan database, not one timed path): from its
  port it takes 881 ps to its worst endpoint (a bank's read-data register of the RAM wrapper,
  +1,041.6 ps against the 488.8 ps port delay); with ``rd_o`` leaving acq_peak at 1,782 ps
  (logic after its registers) it would have arrived at about 2,663 ps against 2,409 ps
  required, about 250 ps short. Fixed in the RTL: ``rd_o`` and ``rd_j_o`` are registers (the
  search reads word j + 1 into the other parity's bank while it scans word j, and the sections
  show the bank that the caller selects), with no cycle added to the search (test_acq: the
  same busy figures and SRCH_STALL counts as before, acquisition README rows). ``rd_o`` now
  leaves acq_peak at 89.1 ps, so by the same estimate it arrives at about 970 ps plus the
  read-port multiplexer of ``acg_acq_post`` (a select on the search's state) and the wires,
  against 2,409 ps; estimated, not timed. The new path of this change is the bank select: a
  register in the search (``rd_sel_o``, 155.8 ps out of acq_peak), the multiplexer of
  ``acg_acq_post`` with the dump's registered select, and the 16 sections' output
  multiplexers (4,096 select loads), whose read data then goes through the search's half
  multiplexer and compares, where acq_peak's own worst path has +411.8 ps against the same
  488.8 ps port delay; before, that select was a register in each section. In one section
  (acq_pi_sec, ``make synth SYN_CFG=main SYN_UNITS=acq_pi_sec SYN_CORES=2``, after the
  change: 31,293 cells, 4,901 flops, 76 macro tiles, core +366.2 ps at the same write-address
  path; before: 31,524 cells, 4,903 flops) the select takes 283.9 ps from its port to the
  read data port (four buffers and the multiplexer; OpenROAD ``report_checks``), and the read
  request 837.6 ps from its port to a bank's read-data register. Neither that path nor the
  request is timed until the engine (or ``acg_acq_post``) runs whole; acq_pi was not rerun
  after the change.
  The section unit alone (acq_pi_sec) after the change: 31,524 cells, 4,903 flops, 76 macro
  tiles, core +366.2 ps, the same write-address path (before: 30,919 cells, 4,838 flops,
  +992.5 ps, when its stage control and bank requests were ports with an ideal driver).

Software header against the RTL
-------------------------------

- Unspecified: in the smallest configuration the channel bit-mask words above the channel
  count (FREE_MASK1..3, RUN_MASK1..3; likewise OVR_MASK and CHG_MASK) answer SLVERR; the
  chapters list four words in every configuration. regs_header visits only the words that
  hold existing channels.
- regs_header visits the first and last instance of repeated blocks and indexed registers
  (ports, rings, bands, channels 0, 1 and the last, profiles, descriptors, code-RAM words),
  not every instance.

