"""Stimulus of the top-level full-load tracking test: the tracking-capacity channel mix with
short epochs.

Main configuration: RF port 0 decimated by 4 (band 0, 20.46 Msps) carries GPS L5 satellites,
RF port 1 decimated by 20 (band 1, 4.092 Msps) carries GPS L1 C/A satellites; half of the
channels track on each band. Smallest configuration: one port decimated by 20, L1 C/A only.
Each band carries SATS_PER_BAND satellites with code phases spread over the epoch, so that
the channels' epoch deadlines are spread; channel k of a band tracks satellite k mod
SATS_PER_BAND with its own start sample and its own carrier and code errors, so that no two
channels are the same. Epochs are short by default: 330 L5 chips (660 samples) and 33 C/A
chips (132 samples), both 32.3 us; build() takes other epoch lengths (1 ms: 10230 and 1023
chips), one start sample for every channel of a band (aligned: all boundaries of a band in
the same cycle) and a single C/A band carrying every channel.
"""

from dataclasses import dataclass

import numpy as np

import acg_seed
from acg_env import top_trk_stim as stim
from acg_model import signal as sg
from acg_model import top as tm

SATS_PER_BAND = 8
L5_EPOCH_CHIPS = 330
CA_EPOCH_CHIPS = 33
# C/A PRNs of band 1 (one satellite each).
CA_PRNS = [3, 7, 11, 14, 18, 22, 25, 30]
# Code phase within the epoch of every satellite of an aligned run (fraction of an epoch).
ALIGNED_FRAC = 0.37


@dataclass
class Band:
    port: tm.PortSetup
    sats: list
    chans: list  # ChanSetup
    kind: str  # "l5" or "l1ca"
    sig: object = None
    si: object = None
    sq: object = None

    @property
    def eps(self):
        return self.chans[0].lane.epoch_samples if self.chans else 0


def _l5_sats(rng, n, epoch_chips=L5_EPOCH_CHIPS, same_phase=False):
    sats = []
    for k in range(n):
        xb_i = [int(x) for x in rng.integers(0, 2, size=13)]
        xb_q = [int(x) for x in rng.integers(0, 2, size=13)]
        xb_i[0] = 1  # never the all-zero state
        xb_q[0] = 1
        if same_phase:
            cp = (ALIGNED_FRAC * epoch_chips + epoch_chips * int(rng.integers(0, 30))) % 10230
        else:
            cp = ((k + rng.random()) * epoch_chips / n
                  + epoch_chips * int(rng.integers(0, 30))) % 10230
        sats.append((sg.gps_l5(xb_i, xb_q, code_phase=cp,
                               doppler_hz=float(rng.uniform(-3000.0, 3000.0)),
                               cn0_dbhz=float(rng.uniform(50.0, 56.0))), xb_i))
    return sats


def _ca_sats(rng, n, epoch_chips=CA_EPOCH_CHIPS, same_phase=False):
    sats = []
    for k in range(n):
        prn = CA_PRNS[k % len(CA_PRNS)]
        if same_phase:
            cp = (ALIGNED_FRAC * epoch_chips + epoch_chips * int(rng.integers(0, 30))) % 1023
        else:
            cp = ((k + rng.random()) * epoch_chips / n
                  + epoch_chips * int(rng.integers(0, 30))) % 1023
        s = sg.gps_l1ca(prn, code_phase=cp, doppler_hz=float(rng.uniform(-3000.0, 3000.0)),
                        cn0_dbhz=float(rng.uniform(50.0, 56.0)))
        # data bits every four epochs, on epoch edges
        sats.append((stim.with_bits(s, 4 * epoch_chips, 64, seed=100 + k), prn))
    return sats


def build(cfg_name, cfg, n_chan_band, n_epochs, seed, l5_chips=L5_EPOCH_CHIPS,
          ca_chips=CA_EPOCH_CHIPS, aligned_sidx=None, single_band=False):
    """Bands of the run with n_chan_band channels each and RF streams long enough for
    n_epochs epochs of every channel (plus the start offsets). Channel numbers: band b uses
    b * n_chan_band .. (b + 1) * n_chan_band - 1. Epochs of l5_chips / ca_chips chips;
    aligned_sidx: the start sample of every channel (else one of its own), and every
    satellite of a band at the same code phase within the epoch, so that the epoch boundaries
    (aligned to the code epochs) of all channels of a band fall on the same sample (within the
    channels' code-phase errors); single_band: one C/A band (port 0, decimation 20) on every
    configuration."""
    rng = np.random.default_rng(acg_seed.seed(seed))
    nsat = min(SATS_PER_BAND, n_chan_band)
    same = aligned_sidx is not None
    bands = []
    if cfg["num_ports"] >= 2 and not single_band:
        p0 = stim.make_port(cfg_name, cfg, 0, 4, seed=3)
        p1 = stim.make_port(cfg_name, cfg, 1, 20, seed=4)
        bands.append(Band(p0, _l5_sats(rng, nsat, l5_chips, same), [], "l5"))
        bands.append(Band(p1, _ca_sats(rng, nsat, ca_chips, same), [], "l1ca"))
    else:
        p0 = stim.make_port(cfg_name, cfg, 0, 20, seed=3)
        bands.append(Band(p0, _ca_sats(rng, nsat, ca_chips, same), [], "l1ca"))
    c = 0
    for b, bd in enumerate(bands):
        for k in range(n_chan_band):
            sat, ident = bd.sats[k % nsat]
            fw_err = float(rng.uniform(-150.0, 150.0))
            if bd.kind == "l5":
                sidx = 64 + 8 * int(rng.integers(0, 80))
                if aligned_sidx is not None:
                    sidx = aligned_sidx
                ch = stim.l5_channel(c, b, bd.port, cfg, sat, ident, sidx,
                                     epoch_chips=l5_chips, fw_err_hz=fw_err)
            else:
                sidx = 64 + 8 * int(rng.integers(0, 16))
                if aligned_sidx is not None:
                    sidx = aligned_sidx
                ch = stim.l1ca_channel(c, b, bd.port, cfg, sat, ident, sidx,
                                       epoch_chips=ca_chips, fw_err_hz=fw_err,
                                       tau_err=float(rng.uniform(-0.2, 0.2)))
            ch.trk.profile = b
            bd.chans.append(ch)
            c += 1
    # One RF duration for every port: the slowest band's need, in port samples.
    need = 0
    for bd in bands:
        smax = max(ch.next_sidx for ch in bd.chans)
        n_band = smax + (n_epochs + 1) * bd.eps + 24
        need = max(need, n_band * bd.port.static.decim)
    for b, bd in enumerate(bands):
        n_band = need // bd.port.static.decim
        bd.sig, bd.si, bd.sq = stim.rf_stream(bd.port, [s for s, _ in bd.sats], n_band, cfg,
                                              seed=seed + 11 + b)
    return bands


def profiles(bands):
    """Loop profile b for band b, designed for the band's epoch length."""
    out = {}
    for b, bd in enumerate(bands):
        chips = bd.chans[0].lane.code.epoch_chips
        if bd.kind == "l5":
            out[b] = stim.profile(bd.port.fs, chips / sg.CHIP_L5)
        else:
            out[b] = stim.profile(bd.port.fs, chips / sg.CHIP_L1)
    return out


# ---- model precomputation in worker processes (the 1 ms-epoch capacity run) -------------------
# One ChannelModel run of a 1 ms-epoch L5 channel takes tens of seconds of Python; the perf
# test's pytest process computes every channel's epochs in a few worker processes before the
# simulation starts and hands them to the cocotb test in a pickle file (the same build() call
# with the same arguments gives the same bands in the workers and in the test).
_WORKER = {}
# The 1 ms-epoch capacity run (top_load_perf.py, perf_top_load.py).
PERF_SEED = 7106
PERF_CHAN_PER_BAND = {"main": 64, "small": 8}
PERF_N_EPOCHS = {"main": 4, "small": 4}
# The shortened run of make perf-quick (smallest configuration, its 8 channels at 1 ms epochs):
# three epochs of stream per channel instead of four (the channels' start offsets add one
# or two records: 4 or 5 per channel), the same checks.
PERF_QUICK_N_EPOCHS = 3
PERF_L5_CHIPS = 10230
PERF_CA_CHIPS = 1023


def _model_init(cfg_name, cfg, n_chan_band, n_epochs, seed, kw):
    bands = build(cfg_name, cfg, n_chan_band, n_epochs, seed, **kw)
    _WORKER.update(cfg=cfg, bands=bands)


def _model_chan(c):
    from acg_model import trk as trkm
    cfg = _WORKER["cfg"]
    bands = _WORKER["bands"]
    profs = profiles(bands)
    plist = [profs.get(k, trkm.Profile()) for k in range(trkm.nprof(cfg["num_chan"]))]
    hw = dict(lane_smp=cfg["lane_smp"], num_fingers=cfg["num_fingers"],
              smp_bits=cfg["smp_bits"])
    for bd in bands:
        for ch in bd.chans:
            if ch.chan == c:
                return c, tm.ChannelModel(ch, hw, plist, cfg["num_chan"]).run(bd.si, bd.sq)
    raise KeyError(c)


def precompute_models(path, cfg_name, cfg, n_chan_band, n_epochs, seed, workers=3, **kw):
    """Every channel's model epochs of build(...) into the pickle file 'path'."""
    import pickle
    from concurrent.futures import ProcessPoolExecutor
    bands = build(cfg_name, cfg, n_chan_band, n_epochs, seed, **kw)
    chans = [ch.chan for bd in bands for ch in bd.chans]
    with ProcessPoolExecutor(workers, initializer=_model_init,
                             initargs=(cfg_name, cfg, n_chan_band, n_epochs, seed, kw)) as ex:
        exp = dict(ex.map(_model_chan, chans))
    with open(path, "wb") as fh:
        pickle.dump(dict(args=(cfg_name, n_chan_band, n_epochs, seed, sorted(kw.items())),
                         exp=exp), fh)
    return exp
