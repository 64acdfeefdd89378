"""The two shipped configurations of acg_pkg (ACG_CFG_MAIN, ACG_CFG_SMALL), as the model and
the tests use them, and the loop engine's test-only configurations. Selected by the ACG_CFG
environment variable ("main", "small", or a TEST_ONLY name) that the runner sets."""

import os

MAIN = dict(num_ports=4, smp_bits=4, num_chan=128, num_fingers=8, num_lanes=2, lane_smp=8,
            sbuf_words=8192, sbuf_banks=4, fe_taps_per_phase=16, fe_max_decim=32,
            fe_notches=2, fe_mon_points=256,
            code_slots=64, code_chips=4096, acq_sections=16, acq_taps=128, acq_bins=8,
            acq_mem_kib=256, dma_stage_beats=64, dp_iter=0)

SMALL = dict(num_ports=1, smp_bits=2, num_chan=8, num_fingers=4, num_lanes=1, lane_smp=4,
             sbuf_words=2048, sbuf_banks=1, fe_taps_per_phase=8, fe_max_decim=32,
             fe_notches=1, fe_mon_points=64,
             code_slots=4, code_chips=4096, acq_sections=2, acq_taps=64, acq_bins=4,
             acq_mem_kib=8, dma_stage_beats=16,
             dp_iter=1)  # bit DPI_TRK (0): the loop engine's iterative form

CONFIGS = {"main": MAIN, "small": SMALL}

# Bits of dp_iter (acg_pkg DPI_*): a set bit selects that unit's iterative datapath form.
DPI_TRK = 0
DPI_LOCK = 1
DPI_CHAN = 2
# Epoch close to NCO write-back bound of every datapath form (acg_pkg DP_ITER_BOUND).
DP_ITER_BOUND = 1500

# Test-only configurations of the loop engine's unit test (dv/tb/acg_tb_cfg_pkg.sv): a shipped
# configuration with the loop engine's datapath form changed (and the channel count, where the
# form's bound needs it). The model reads them as the shipped configuration of the same size
# (SHIPPED) with those fields: both forms give the same results.
# main_trkiter has 8 channels: the iterative form's elaboration check (loop-engine chapter,
# section Datapath forms: NCH x 96 + 155 <= DP_ITER_BOUND) refuses 16 or more.
TEST_ONLY = {
    "main_trkiter": ("main", 1, 8),
    "small_trkpipe": ("small", 0, None),
}
SHIPPED = {name: base for name, (base, _, _) in TEST_ONLY.items()}


def _with_trk_form(base, iterative, num_chan):
    c = dict(CONFIGS[base])
    c["dp_iter"] = (c["dp_iter"] & ~(1 << DPI_TRK)) | (iterative << DPI_TRK)
    if num_chan is not None:
        c["num_chan"] = num_chan
    return c


TEST_CONFIGS = {name: _with_trk_form(base, it, n) for name, (base, it, n) in TEST_ONLY.items()}


def trk_iterative(c):
    """Whether configuration dict c builds the loop engine's iterative datapath form."""
    return bool((c["dp_iter"] >> DPI_TRK) & 1)


def shipped(name):
    """The shipped configuration whose model a configuration name uses."""
    return SHIPPED.get(name, name)


def current():
    """(name, dict) of the configuration selected for this simulation; a test-only name gives
    its own dict (the shipped one with the loop engine's form changed)."""
    name = os.environ.get("ACG_CFG", "main")
    return name, CONFIGS[name] if name in CONFIGS else TEST_CONFIGS[name]
