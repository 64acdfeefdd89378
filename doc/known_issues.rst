Known issues
============

Each line is one open item, with its best figure and the make target that measured it. Nothing
here is claimed done anywhere else. "Earlier tree" marks a figure measured before later RTL
changes of that part; the README's *Measured results* table gives the figures that meet.

Features not yet built
----------------------

- Two-component channels (pilot and data: second code, component select, four-quadrant PLL,
  record TYPE 0x08, two-component handover): specified in the unit chapters and in the
  reference model, not in the RTL, the software header or the driver.
- The E5a-Q 100-chip secondary code is not typed into the model (a memory code stands in);
  SEC2_OFS = 0 is read from the interface specifications, not checked on a recorded signal.
- Iterative datapath forms: built for the loop engine only (``dp_iter`` bit DPI_TRK, set in the
  smallest configuration); the lock unit's and the channel propagation's are not built.
- The iterative loop engine refuses 16 channels or more at elaboration (96 cycles an update
  against the 1,500-cycle bound), so its main-sized test (main_trkiter) runs 8 channels.
- Snapshot capture has no error interrupt bit of its own (it shares SBUF_OVERRUN with every
  read port); a dropped snapshot record raises only the DMA's REC_DROP.
- Sample buffer: no background share that grows when an acquisition or snapshot port lags its
  writer (see the smallest configuration's share under Missed targets).
- Notch coefficients: no more precise coefficient; without TRACK a notch removes a tone at
  its FREQ by about 30 dB, and no zero is deeper than about 40 dB at K = 8.

Failing tests
-------------

- test_top_intf top_intf_cn0, smallest configuration (``make test-long``, expected failure in
  dv/tests/test_top_intf.py): a CW tone 30 dB over the noise captures the port's 2-bit quantizer
  before the notch; with the notch 42.64 dB-Hz against 51.00 clean (-8.36 dB, at most -3 dB).
- ``make gl`` gl_reset (earlier tree's netlist): AXI4 WLAST unknown in all 200 bus cycles after
  reset; WLAST is now forced to 0 while WVALID is 0, not yet re-simulated at gate level.

Missed targets
--------------

- ``make coverage`` fails (``COV_SUITE=ci``, earlier tree; the full suite has never completed):
  ``top`` 55.6% line (its constant functions since excluded, not re-measured), every other
  unit at or above 90%; 108 of 152 cover points hit, 5 missed, 39 not written.
- Cover points missed in that run: cp_ctx_switch_back_to_back, cp_close_credit_stall,
  cp_mem_rd_collision, cp_axi_slverr and cp_axi_decerr (they need each response on every ring).
- Cover points not written (lane, channel, scheduler): cp_boundary_next_word_start,
  cp_slot_short, cp_two_lanes_same_band; cp_commit_with_nco_wb, cp_override_on,
  cp_override_off, cp_stale_wb_dropped, cp_host_vs_ctx_collision; cp_lag_at_wrap,
  cp_two_lanes_same_candidate (possibly unreachable: one issue decision a cycle),
  cp_boundary_in_buffer_grant, cp_estimate_low, cp_estimate_high, cp_equal_keys.
- Cover points not written (loop engine, lock, power, handover): cp_all_channels_close_together,
  cp_bit_flip_pull_in, cp_tag_monotonic, cp_duty_idle_resume, cp_handover_latency.
- Cover points not written (acquisition; counted only by test_acq's environment):
  cp_acq_group_1, cp_acq_group_16, cp_acq_group_mode_0 .. 4, cp_acq_map_dump,
  cp_acq_list_full, cp_acq_list_short, cp_acq_list_zone, cp_acq_list_tie,
  cp_acq_zone_section, cp_acq_zone_pass_edge, cp_acq_zone_cfg, cp_acq_floor,
  cp_acq_srch_stall, cp_acq_floor_empty, cp_acq_sec_groups, cp_acq_meas3.
- CI time: the requirements' 10-minute aim is missed; on two cores 56 min 41 s, 91.1 CPU minutes
  (``JOBS=2 taskset -c 0,1 bash .ci/run``) on an earlier tree; the present tree's run took
  127.5 CPU minutes (19 min 10 s on eight cores; not measured on two).
- Smallest configuration, interference monitor: two tones 1 MHz apart (1.5 and 2.5 MHz) fall in
  the 64-point monitor's adjacent 1.279 MHz bins 1 and 2 and are reported as one detection,
  against two (``make test``, test_fe fe_mon_spectrum); of two adjacent bins at most one is a
  local maximum (front-end chapter, section 17.4).
- Smallest configuration size: 667,565 cells against 250,000 (``make synth SYN_CFG=small``,
  earlier tree).
- Over their guide budgets in that run: acquisition 168,431 (90,000), front end 85,982
  (25,000), loop engine 85,412 (30,000), channel unit 66,046 (20,000), lock 58,949 (20,000).
- Also over: DMA 56,884 (25,000), lane 33,329 (20,000), code generator 30,930 (12,000), job
  queue 19,231 (8,000), scheduler 17,677 (10,000).
- Front end, smallest: notch cascade, polyphase filter and its 3,072-bit coefficient RAM kept
  in flops are the largest parts (86,745 cells, ``make synth SYN_CFG=small SYN_UNITS=fe``).
- Lock unit, smallest: pipeline hop registers, 128-bit secondary-code registers and the
  phase-lock multipliers remain (59,140 cells, ``make synth SYN_CFG=small SYN_UNITS=lock``).
- Code generator, smallest: two memory readers with shifting 128-chip FIFOs, two banks'
  registers and the shared NCO remain (30,930 cells in the whole run above).
- Loop engine, smallest, iterative form: 51,017 cells against 30,000 (85,540 pipelined;
  ``make synth SYN_CFG=small SYN_UNITS=trk SYN_STAGE=1_synth``); the register block with the
  loop profiles (about 17,400) and the close FIFOs and fetch (about 10,500) are shared with main.
- Smallest configuration RAMs: 33 RAMs on 106 macros (``python3 syn/acg_ram_tiles.py --cfg
  small``), not the requirements' eight small RAMs; the smallest whole not synthesized since.
- Scheduler, smallest: 48-bit sample indices and counters in flops (17,618 cells,
  ``make synth SYN_CFG=small SYN_UNITS=sched SYN_STAGE=1_synth``).
- Acquisition search (acq_peak): 77,923 cells against at most 60,000, core +411.8 ps
  (``make synth SYN_CFG=main SYN_UNITS=acq_peak``); not built: candidate lanes of B / 2.
- Code generator timing, main: -1.8 ps (total -4.0 ps) from the lane's sb_data_valid_i through
  the slot swap into CP_FRAC (``make synth SYN_CFG=main SYN_UNITS=lane``, earlier tree).
- Layout incomplete (``make pnr UNIT=<unit> SYN_CFG=small``): only regs, timebase, sbuf and jobq
  run to the end.
- Not laid out: lane with its code generator, channel unit, loop engine, lock unit, DMA, front
  end, acquisition sections and control.
- Back-to-back slots at the top level: 1 / 2.56 / 9 idle cycles (min / mean / max, lane 0)
  under the 64 + 64 load against none (``make test-long`` top_load main, earlier tree).
- Sample buffer, smallest (one single-port bank): acquisition and snapshot share about one
  access in 257 cycles, below a band's write rate of up to 1 word in 160 (test_sbuf,
  ``make test``); a capture following such a writer can overrun.
- Channel unit: an engine configuration read waits behind context loads, so "answered within
  12 cycles" holds only without loads: worst 20 cycles (``make test`` chan_load_commit main).
- Power: a change of R, PWR_REF or PWR_REF_EPS takes effect as written, not at the next run
  phase as the power chapter states (read from the RTL; no test writes them during a period).
- Mutants: m25's line was dead and deleted (its invariant proved by SymbiYosys, dv/mutants/m25.sby,
  not by eqy or mcy); m31, the draw's first spare datapath line, stands for it (``make mutants``
  on this tree: 28 killed, 2 waived, PASS).

Weaknesses
----------

- Not run on the current RTL: ``make test-long``, ``make test-full``, ``make perf``, ``make
  coverage``; ``make test`` runs only top_trk_l5_e1 on the main whole-block model.
- The CG_EN lane skip runs at the top level on the smallest configuration only
  (top_pwr_lane_skip); the two-lane case only in test_sched sched_lane_en.
- Clock gates are simulated with the behavioural ``acg_clock_gate``, never the ASAP7 ICG
  model; the unit gates in ``acg_top`` and their CG_EN enable paths are not timed.
- Gated clocks are ideal in ``make synth`` (one ICGx1 drives 6,437 clock pins in the sample
  buffer); delay and skew through a gate are not reported; only the sbuf layout built a tree.
- ``acg_top`` and the acquisition engine are not timed whole; boundary paths are timed in
  pieces against 20% port delays (sbuf to acq_rd: +608.4 ps and from 488.8 ps, sum unknown).
- Floorplan-stage timing has no parasitics and no high-fanout buffering; lock and scheduler
  show -2.0 ps hold at a RAM macro's data input before clock-tree synthesis (``make synth``).
- Acquisition engine whole, main (``make synth SYN_CFG=main SYN_UNITS=acq``): the first run with
  the post-integrator on 128 macros was still in technology mapping after 2 h (895,313 generic
  gates), so the search read request into the 16 sections, the bank select (4,096 loads) and
  the beat valid into 3,072 registers still have no measured slack; the README keeps the sum of
  unit runs. One section alone: 31,005 cells, 8 macros, core +1,114.0 ps (acq_pi_sec).
- Layout of the units whose RAM macros changed with the fewest-macros tiling (loop engine, lock,
  front end, memory-code RAM, post-integrator) not re-checked against syn/pnr.mk's core sizes.
- DMA, smallest: ring 0 alone with 16-beat bursts reaches 84.3% write-data utilization (99.2%
  with 8-beat bursts; ``make test`` dma_util), since a 16-beat staging takes a record only empty.
- DMA synthesis timing not re-run since the bus-side buffer's head position became a
  subtraction in front of the shared RAM's read-address multiplexer, nor since the DMA gate's
  core-side enable gained the OR of the producers' record valid bits (power chapter, DMA gate).
- Loop engine: the active-profile RAM reads unknown values until the first loop beat in a
  4-state simulator; no gate-level run has checked that the issue never uses them.
- Lane: an idle stretch after a memory-code slot is covered by assertions, not by an edge count;
  the release of the parked lane gate is checked at unit level only (pwr_seq).
- Lane: a 16-word slot can still cost one cycle with the channel unit's first beat two cycles
  after the request (measured only outside the committed tests).
- Duty-cycled idle: the scheduler model lacks the boundary park and CHEV_PROP; sched_park tracks
  epoch state itself and CHEV_PROP is not exercised in test_sched.
- Propagation across an idle gap uses the closed epoch's CAR_FW and CODE_STEP, so the phase
  is off by N samples times the last correction (as the power chapter specifies).
- A channel whose band writer stops in mid-epoch keeps the scheduler from parking: a quiesce is
  then denied only on QCH_TMO.
- The quiesce gap uses PWR_REF and PWR_REF_EPS, which must be programmed with a running writer
  even when the duty cycle is off.
- Power tests: the gap G is checked against a window of a few epochs; the snapshot start tag
  uses the design's SEG_TIME; top_snap_drop compares no end-record fields (it was dropped).
- Power tests not written: a snapshot start index more than a buffer behind the writer; a
  ring-full quiesce denial with only the loop engine's record or one in the DMA's core staging.
- Snapshot: an ABORT cannot withdraw a read command already offered; the capture ends once its
  samples are read (at most two 30-word streams).
- Sample buffer: only the background ports' worst-case bound (0.051 main, 0.0034 smallest) is
  checked, not their measured 0.83 to 1.0 words a cycle (main, ``make test`` test_sbuf).
- Sample buffer: the background order alternates every cycle, so a lane requesting every other
  cycle leaves its free cycles to one background port; not tested.
- Channel unit: the 26-cycle load bound sweep leaves out shadow writes, state writes, commands
  and propagate requests (worst 25 cycles main, ``make test`` chan_load_commit).
- Channel unit: no closed-form worst INIT length over all load patterns (measured 28 cycles
  with 2 loads, main); a handover INIT against a load is measured only in the unit test.
- Channel unit: a held write-back beat whose channel's generation changes before its write is
  dropped (asserted, a_no_stale_wb_write); no directed test makes that case.
- Channel unit: doc/integration.rst still lists a shared state and configuration RAM for the
  smallest configuration; the unit keeps two RAMs (channel chapter, Storage).
- Scheduler: the four-channel refresh sweep gives a worst grant latency of 46 cycles after an
  eligibility change, hidden only behind slots longer than 43 cycles.
- Lock unit: the secondary search's fill count assumes SEC_LEN does not change during a search.
- Lock unit, top level: top_trk_lock runs a 32-chip code at 66 dB-Hz, not 1 ms C/A at 45 and
  35 dB-Hz (0.6 to 0.7 dB to spare in its 2 dB C/N0 check); secondary-code sync unit-tested only.
- Lock unit: the top-level model has one lock model per channel, so search-context sharing is
  not modelled there; the formats chapter does not yet state the points the lock chapter decides.
- The acquisition control's noise and ratio divider is checked by test_acq only (``acg_div_iter``
  itself by test_cc).
- Acquisition: the last pass's search is not overlapped (at least 2 N + S + 7 cycles); one-pass
  busy 91.6% main (``make test`` acq_meas); a 20 ms dwell's busy is not measured.
- Acquisition: the worst-case pass (every cell a candidate, rising MAG) takes about 16,409 cycles
  (main, ``make test`` acq_stall).
- Acquisition map dump: 4,608 cycles at one beat a cycle (main); a ring-2 stall drops records;
  no interrupt marks its end; ring-2 staging full is tested at unit level only.
- Acquisition: one secondary phase per code group per job; handover start values carry no
  secondary index; wipe-off tested with 150-chip memory codes, not E1-C or L5-Q signals.
- Acquisition: the per-job latch of ACQ_GRP_L2, ACQ_SEC_CODE and ACQ_CAR_AID is not tested with
  a write during a job; NC_SAT is not tested; L5 and E1 handover values only as HO_VALID = 0.
- Acquisition: handover trackers take 8 samples a cycle, so a result can wait about 8,192
  cycles (main); integrate-and-dump sums are exact up to about 800,000 input samples.
- Acquisition: a peak list with fewer than eight valid cells is not specified or tested; the
  list's cp_acq_* and the job queue's cp_jobq_* cover points are not in the unit chapters.
- Acquisition points the tests read: SAT counts clamps in every computed cell, verification ties
  at ph = 0 follow the candidate order, code overrides checked for the job's own code only.
- Top-level acquisition: partial correlations per busy cycle come from the record's BLOCKS and
  CYC_BUSY, not a probe; the signal uses a test chip rate; no top-level test uses MAP_DUMP.
- Job queue: an abort withdraws an offer that waits for the engine (never at the top level),
  which the engine's handshake assertion would flag.
- Job queue: busy_o timing, register access times, JQ_HO_LAT and a handover answer with a wrong
  JOB_ID are not tested; no reset under traffic fell with a handover outstanding.
- Handover: top_ho_realtime runs on the smallest configuration only; in the release race the
  arbiter offsets +2 .. +16 do not occur for a channel in INIT.
- top_load_close runs 33-chip (32.3 us) epochs, not 1 ms.
- Front-end C/N0 under a tone rests on one estimate a segment and scatters by a few dB (main:
  56.10 dB-Hz with the notch against 51.85 clean, ``make test-long`` top_intf_cn0).
- Front-end interference registers in sw/acg_regs.h: regs_header run on the smallest
  configuration only for them.
- Front end: pulse blanking can pass up to W - 1 leading samples of a pulse.
- Register bridge: answers err for ALIVE_CYCLES destination cycles after a common reset release.
- Register bridge proof (``make formal`` reg_bridge): proved with at most two destination clock
  edges between two source edges, which covers both of the block's bridges (bus 400 MHz into
  core 409.2 MHz and into sample 81.84 MHz); a faster destination clock is not proved.
- Sample buffer and scheduler: a segment start at or before a channel's START sample, or in an
  idle gap that propagation skips (up to and including the propagated START), is not seen by
  that channel (scheduler chapter, Continuation); only a segment inside its read ends it.
- Sample buffer: an overrun word among the words a lane drains after an epoch boundary would,
  by reasoning from the read port's rules, be counted in RD_OVR_COUNT and SBUF_OVERRUN although
  the lane discards it (its next slot then reports the discontinuity again); no test checks it.
- Job queue: pending_o is checked against the model within two cycles of a submit, cancel or
  start (``make test`` jobq cases), not cycle-exactly.
- ``acg_ram_1r1w``'s same-address assertion has no reset, so a testbench must hold the enables
  quiet until reset acts; RAMs fed from reset flops were not examined one by one for this.
- Common FIFO: test_cc simulates only the flop storage of ``acg_fifo_sync``; the RAM storage
  runs through the DMA staging.
- ``make gl``: no tracking or DMA record case has run at gate level.
- Software driver: acg_ring_error, acg_ring_restart, acg_chan_start, acg_chan_stop and
  acg_job_abort are compiled, not run against the RTL; record functions run on model records.
- Software header: in the smallest configuration the channel mask words above the channel count
  answer SLVERR while the chapters list four words; regs_header visits first and last instances.
- ``make formal``: the DMA ring ordering proofs are bounded (bmc depth 15 and 10) on a 4 KiB
  ring; the DMA as a whole is not proved; no proof covers liveness.
- ``make mutants``: m02 and m03 are waived as equivalent without an eqy or mcy proof; a drawn
  line whose text occurs twice after an edit needs its line updated in the table by hand.
- ``make test-seeds``: the set leaves out the main-configuration unit cases and every top-level
  case but regs_rw; the signal model's noise seeds stay fixed.
- ``make coverage``: cover properties inside generate loops are merged over their elements
  (cp_close_fifo_full counts any lane's FIFO); default arms of full case statements count.
- cp_release_running is written as the channel chapter defines it (RELEASE in RUN with a slot
  open), while test_chan's environment counts a RELEASE during INIT.
- Layout: every RAM macro shape is listed for every unit; the macro placement settings are
  exercised on one macro only (sbuf's fakeram7_2048x39).
