`verilator_config
// VPI visibility of the top-level testbench (acg_tb_top, dv/tests/acg_runner.py), in place of
// acg_tb_public.vlt's read access to every design variable: the top-level environments and
// tests read nets of the modules below only (hierarchy probes: acg_top's own nets, the lanes,
// the loop engine, the channel unit with its ownership arbiter and initialization sequencer,
// the job queue and its runner, the scheduler, the register block's Q-Channel device, the
// acquisition engine), so the other modules' variables need no VPI entry and Verilator may
// optimize them as internal. A probe of a module not listed here finds no net and fails the
// test that uses it (the environments raise on a missing net): add the module here.
public_flat_rd -module "acg_top" -var "*"
public_flat_rd -module "acg_lane" -var "*"
public_flat_rd -module "acg_trk" -var "*"
public_flat_rd -module "acg_chan" -var "*"
public_flat_rd -module "acg_chan_own" -var "*"
public_flat_rd -module "acg_chan_init" -var "*"
public_flat_rd -module "acg_jobq" -var "*"
public_flat_rd -module "acg_jobq_run" -var "*"
public_flat_rd -module "acg_sched" -var "*"
public_flat_rd -module "acg_regs" -var "*"
public_flat_rd -module "acg_qch_ctrl" -var "*"
public_flat_rd -module "acg_acq" -var "*"
public_flat_rd -module "acg_tb_*" -var "*"
// cocotb drives the testbench module's own signals (clocks, resets, ports).
public_flat_rw -module "acg_tb_top" -var "*"
