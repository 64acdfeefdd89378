"""Stimulus builders of the top-level tracking tests: front-end port settings, satellites with
short-epoch data bits, channel setups (GPS L1 C/A, Galileo E1-C with its secondary code, GPS
L5) aligned on the satellite, loop profiles from loop bandwidths, and the RF stream with its
expected band samples."""

import numpy as np

import acg_seed
from acg_env.fe_env import default_static, shift_for
from acg_model import codegen as cg
from acg_model import codes
from acg_model import fe as fem
from acg_model import lane as lanem
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm


def make_port(cfg_name, cfg, port, decim, seed=1):
    st = default_static(cfg_name, decim, seed=seed, mix_en=False, fmt2=(cfg["smp_bits"] == 2))
    gain, shift = shift_for(cfg_name, st, 2.0)
    return tm.PortSetup(port, st, fem.FeDynamic(nco_freq=0, gain=gain, shift=shift))


def fingers(num_fingers, e_pos=7, l_pos=9):
    """Finger 0 prompt, 1 early, 2 late, then simple, bipolar, asymmetrical strobes and a wide
    early/late pair (correlator thesis, Table 9 strobes)."""
    f = [cg.strobe_taps("prompt"), [cg.tap(e_pos, 1)], [cg.tap(l_pos, 1)],
         cg.strobe_taps("simple"), cg.strobe_taps("bipolar"), cg.strobe_taps("asym"),
         [cg.tap(4, 1)], [cg.tap(12, -2)]]
    return f[:num_fingers]


def profile(fs, t_epoch, bn_pll=400.0, bn_fll=100.0, bn_dll=20.0):
    p = trkm.Profile()
    p.bank[0] = trkm.design_bank(bn_pll, bn_fll, bn_dll, t_epoch, fs, 1)
    p.bank[1] = trkm.design_bank(bn_pll / 2, bn_fll / 2, bn_dll / 2, t_epoch, fs, 1)
    p.order3 = 1
    return p


def with_bits(sat, bit_chips, n_bits, seed):
    rng = np.random.default_rng(acg_seed.seed(seed))
    bits = np.where(rng.integers(0, 2, size=n_bits) == 1, -1.0, 1.0)
    bits[0] = 1.0
    return tm.ChunkBitSatellite(sat, bit_chips, bits)


def loop_cfg(code_step_nom, car_aid, **kw):
    c = trkm.TrkCfg(fsel_p=0, fsel_e=1, fsel_l=2, code_step_nom=code_step_nom & tm.MASK32,
                    car_aid=car_aid, fll_fold=1, pll_en=1, fll_en=1, dll_en=1)
    for k, v in kw.items():
        setattr(c, k, v)
    return c


def l1ca_channel(chan, band, port, cfg, sat, prn, sidx, epoch_chips=33, fw_err_hz=150.0,
                 tau_err=0.1):
    """GPS L1 C/A channel (dual LFSR G1/G2 of the PRN), epochs of epoch_chips chips."""
    P = cfg["fe_taps_per_phase"]
    code = cg.CodeCfg(code_len=codes.CA_LEN, epoch_chips=epoch_chips,
                      l1_fb=cg.stage_mask(codes.G1_TAPS), l1_out=cg.stage_mask([10]),
                      l1_init=0x3FF, l2_fb=cg.stage_mask(codes.G2_TAPS),
                      l2_out=cg.stage_mask(codes.CA_G2_TAPS[prn]), l2_init=0x3FF, spacing=1,
                      fingers=fingers(cfg["num_fingers"]))
    eps = int(round(epoch_chips * port.fs / sg.CHIP_L1))
    al = tm.aligned_start(sat, port, P, sidx, epoch_chips, codes.CA_LEN)
    lane = lanem.LaneCfg(code=code, band=band, epoch_samples=eps)
    nom = int(round(sg.CHIP_L1 / port.fs * 2 ** 32))
    trk = loop_cfg(nom, 174309)
    cp = (al["cp_frac"] + int(tau_err * 2 ** 32)) & tm.MASK32
    return tm.ChanSetup(chan=chan, lane=lane, trk=trk, next_sidx=sidx, cp_frac=cp,
                        cp_idx=al["cp_idx"], ep_chip=al["ep_chip"], car_phase=al["car_phase"],
                        car_fw=(al["car_fw"] + int(round(fw_err_hz / port.fs * 2 ** 32)))
                        & tm.MASK32, code_step=al["code_step"])


def rf_stream(port, sats, n_band, cfg, seed, extra=0):
    """RF codes for n_band band samples (plus the filter's length) and the band samples the
    buffer holds."""
    P = cfg["fe_taps_per_phase"]
    n = (n_band + 8) * port.static.decim + P * port.static.decim + extra
    sig = sg.composite(sats, n, bits=cfg["smp_bits"], seed=seed)
    si, sq, _ = tm.band_samples(port, sig.i_code, sig.q_code, P, cfg["smp_bits"])
    return sig, si, sq


def e1c_channel(chan, band, port, cfg, sat, sidx, slot, epoch_chips=44, fw_err_hz=100.0):
    """Galileo E1-C pilot: memory code in slot 'slot', BOC(1,1), CS25 secondary code with
    SEC_EN (the replica carries the pilot's secondary chip), epochs of epoch_chips chips.
    The pilot component has weight -1/sqrt(2), so the prompt sits near a half turn."""
    P = cfg["fe_taps_per_phase"]
    sec = codes.bits_from_hex(*codes.E1C_SEC_HEX)
    sec_code = 0
    for k, b in enumerate(sec):
        sec_code |= int(b) << k
    code = cg.CodeCfg(code_len=codes.E1_LEN, epoch_chips=epoch_chips, code_src=1,
                      mem_slot=slot, boc_en=1, sec_en=1, sec_len=len(sec), sec_code=sec_code,
                      spacing=2, fingers=fingers(cfg["num_fingers"], 6, 10))
    eps = int(round(epoch_chips * port.fs / sg.CHIP_L1))
    al = tm.aligned_start(sat, port, P, sidx, epoch_chips, codes.E1_LEN, sec_len=len(sec))
    lane = lanem.LaneCfg(code=code, band=band, epoch_samples=eps)
    nom = int(round(sg.CHIP_L1 / port.fs * 2 ** 32))
    trk = loop_cfg(nom, 174309, fll_fold=1)
    return tm.ChanSetup(chan=chan, lane=lane, trk=trk, next_sidx=sidx, cp_frac=al["cp_frac"],
                        cp_idx=al["cp_idx"], sec_idx=al["sec_idx"], ep_chip=al["ep_chip"],
                        car_phase=(al["car_phase"] + (1 << 31)) & tm.MASK32,
                        car_fw=(al["car_fw"] + int(round(fw_err_hz / port.fs * 2 ** 32)))
                        & tm.MASK32, code_step=al["code_step"])


def l5_channel(chan, band, port, cfg, sat, xb_init, sidx, epoch_chips=110, fw_err_hz=100.0):
    """GPS L5 I5 (dual LFSR: XA short-cycled at 8190, XB from its initial state), epochs of
    epoch_chips chips (10230 is a multiple)."""
    P = cfg["fe_taps_per_phase"]
    code = cg.CodeCfg(code_len=codes.L5_LEN, epoch_chips=epoch_chips,
                      l1_fb=cg.stage_mask(codes.L5_XA_TAPS), l1_out=cg.stage_mask([13]),
                      l1_init=0x1FFF, l1_short=codes.L5_XA_SHORT,
                      l2_fb=cg.stage_mask(codes.L5_XB_TAPS), l2_out=cg.stage_mask([13]),
                      l2_init=cg.state_field(xb_init), spacing=1,
                      fingers=fingers(cfg["num_fingers"]))
    eps = int(round(epoch_chips * port.fs / sg.CHIP_L5))
    al = tm.aligned_start(sat, port, P, sidx, epoch_chips, codes.L5_LEN)
    lane = lanem.LaneCfg(code=code, band=band, epoch_samples=eps)
    nom = int(round(sg.CHIP_L5 / port.fs * 2 ** 32)) & tm.MASK32
    trk = loop_cfg(nom, 2334221)
    return tm.ChanSetup(chan=chan, lane=lane, trk=trk, next_sidx=sidx, cp_frac=al["cp_frac"],
                        cp_idx=al["cp_idx"], ep_chip=al["ep_chip"], car_phase=al["car_phase"],
                        car_fw=(al["car_fw"] + int(round(fw_err_hz / port.fs * 2 ** 32)))
                        & tm.MASK32, code_step=al["code_step"])


def min_records(exp, lag=3):
    """Records each channel must have in ring 0 at the end: its model epochs minus the few
    whose boundary words arrive at the very end of the stream."""
    return {c: max(1, len(v) - lag) for c, v in exp.items()}
