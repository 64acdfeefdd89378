"""Stimulus builders of the top-level power-control tests: a satellite of a short memory code
(32 chips at 10.23 Mchip/s, the epoch one code period, so that EPOCH_CHIPS is a multiple of
CODE_LEN as the gap propagation requires) on RF port 0 decimated by 4 to 20.46 Msps, its
channel setup aligned on the satellite, and the model expectations of a run with idle gaps."""


from acg_env import top_trk_stim as stim
from acg_model import codegen as cg
from acg_model import codes
from acg_model import lane as lanem
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CODE_LEN = 32
CHIP = 10.23e6
DECIM = 4
T_EPOCH = CODE_LEN / CHIP
SLOT = 0


class ShortCodeRun:
    """One or more short-code satellites and their channels (one per satellite, channel
    numbers chans), RF stream of n_epochs epochs from band sample sidx; extra_sats are added
    to the stream with no channel (for acquisition jobs)."""

    def __init__(self, cfg_name, cfg, chans, n_epochs, seed, sidx=96, doppler=(1500.0,),
                 code_seeds=(101,), cn0=60.0, fw_err_hz=100.0, extra_band=0, extra_sats=()):
        self.cfg = cfg
        self.port = stim.make_port(cfg_name, cfg, 0, DECIM, seed=3)
        P = cfg["fe_taps_per_phase"]
        self.chips = {}
        self.sats = []
        self.setups = []
        for k, ch in enumerate(chans):
            slot = SLOT + k
            cseed = code_seeds[k % len(code_seeds)] + 17 * k
            chips = codes.memory_code(CODE_LEN, cseed)
            self.chips[slot] = chips
            comp = sg.Component(codes.chip_to_level(chips), 1.0, None, None, 1)
            dop = doppler[k % len(doppler)]
            sat = sg.Satellite(f"S{k}", [comp], chip_rate=CHIP, carrier_hz=sg.F_L1,
                               code_phase=CODE_LEN * 4 + 3.3 + 7.9 * k, doppler_hz=dop,
                               carrier_phase=0.3 + 0.2 * k, cn0_dbhz=cn0)
            self.sats.append(sat)
            code = cg.CodeCfg(code_len=CODE_LEN, epoch_chips=CODE_LEN, code_src=1,
                              mem_slot=slot, spacing=1, fingers=stim.fingers(cfg["num_fingers"]))
            eps = int(round(CODE_LEN * self.port.fs / CHIP))
            al = tm.aligned_start(sat, self.port, P, sidx, CODE_LEN, CODE_LEN)
            lane = lanem.LaneCfg(code=code, band=0, epoch_samples=eps)
            nom = int(round(CHIP / self.port.fs * 2 ** 32))
            trk = stim.loop_cfg(nom, int(round(2 ** 28 * CHIP / sg.F_L1)))
            self.setups.append(tm.ChanSetup(
                chan=ch, lane=lane, trk=trk, next_sidx=sidx, cp_frac=al["cp_frac"],
                cp_idx=al["cp_idx"], ep_chip=al["ep_chip"], car_phase=al["car_phase"],
                car_fw=(al["car_fw"] + int(round(fw_err_hz / self.port.fs * 2 ** 32)))
                & tm.MASK32, code_step=al["code_step"]))
        self.eps = self.setups[0].lane.epoch_samples
        self.n_band = sidx + (n_epochs + 1) * self.eps + 24 + extra_band
        self.sig, self.si, self.sq = stim.rf_stream(self.port, self.sats + list(extra_sats),
                                                    self.n_band, cfg, seed=seed)
        self.prof = stim.profile(self.port.fs, T_EPOCH, bn_pll=3000.0, bn_fll=800.0,
                                 bn_dll=200.0)
        self.plist = [self.prof] * trkm.nprof(cfg["num_chan"])

    def code_slots(self):
        return sorted(self.chips.items())

    def model(self, k, hw, **kw):
        """Epochs of channel setup k (ChannelModel.run keywords: gaps, updates, ...)."""
        m = tm.ChannelModel(self.setups[k], hw, self.plist, self.cfg["num_chan"],
                            mem=self.chips)
        return m.run(self.si, self.sq, **kw)

    def expected(self, hw, gaps=None, **kw):
        """{chan: [EpochResult]} with gaps[chan] = {epoch: G} (idle gaps of G reference
        epochs)."""
        return {s.chan: self.model(k, hw, gaps=(gaps or {}).get(s.chan), **kw)
                for k, s in enumerate(self.setups)}


def e_p_abs(eps):
    return [abs(trkm.sgn(trkm.unpack_record(e.beats)["e_p"], 16)) for e in eps]


def rec_fields(beats):
    return trkm.unpack_record(beats)


def resume_epochs(got):
    """{chan: [epoch_cnt of records with RESUME]} of ring-0 beat lists."""
    out = {}
    for b in got:
        f = trkm.unpack_record(b)
        out.setdefault(f["chan"], [])
        if f["resume"]:
            out[f["chan"]].append(f["epoch_cnt"])
    return out


def lock_held(eps, from_epoch, limit=4096):
    """The model's mean |E_P| over the epochs from from_epoch on, RESUME epochs left out (a
    partial epoch is short and noisy), stays below limit (a quarter turn is 16384): tracking
    continued across the gaps. Returns (ok, the |E_P| values)."""
    e = [abs(trkm.sgn(f["e_p"], 16)) for f in (trkm.unpack_record(x.beats)
                                                for x in eps[from_epoch:]) if not f["resume"]]
    return bool(e) and sum(e) / len(e) < limit, e


def model_band_hw(cfg):
    return dict(lane_smp=cfg["lane_smp"], num_fingers=cfg["num_fingers"],
                smp_bits=cfg["smp_bits"])
