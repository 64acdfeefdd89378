"""The two shipped configurations of acg_pkg (ACG_CFG_MAIN, ACG_CFG_SMALL), as the model and
the tests use them. Selected by the ACG_CFG environment variable ("main" or "small") that
the runner sets."""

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


def current():
    """(name, dict) of the configuration selected for this simulation."""
    name = os.environ.get("ACG_CFG", "main")
    return name, CONFIGS[name]
