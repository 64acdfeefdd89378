"""Self-checks of the reference model's two-component channels (pilot and data component on
one carrier and code clock; sections "Two-component channels" of the code generator, lane,
loop-engine, lock and register chapters). The feature is specified and not built in the RTL,
so these checks run the model alone, against independent references:

- the secondary codes against their defining properties (codes.sec_self_check);
- the four-quadrant PLL discriminator against numpy's arctan2 over random prompt sums;
- the non-coherent FLL and DLL combinations against the one-component discriminators and
  the phase change they measure, and the engine model with the default selects against the
  one-component engine model;
- the pilot's secondary synchronization giving the data component its code phase, and the
  data symbols after it, on epoch sums of GPS L5, Galileo E5a and Galileo E1;
- a two-component correlation of a synthetic Galileo E1 B/C signal (signal generator, lane
  model bit for bit, both configurations' lane shapes): after one four-quadrant correction
  the data prompt gives the transmitted symbols with their sign; the Costas correction of
  the same start leaves them inverted;
- the word layouts against the register chapter's bit positions and reset values.
"""

import math
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_model import cfg as mcfg  # noqa: E402
from acg_model import codegen as cg  # noqa: E402
from acg_model import codes  # noqa: E402
from acg_model import lane as ln  # noqa: E402
from acg_model import lock as lm  # noqa: E402
from acg_model import signal as sg  # noqa: E402
from acg_model import trk  # noqa: E402

MASK32 = (1 << 32) - 1


def _lv(chips):
    return 1 - 2 * np.asarray(chips, dtype=np.int64)


def test_dual_sec_codes():
    """NH10, NH20, CS20, CS25: lengths, ICD notation, aperiodic sidelobes, shift distances
    (SC_ERR bounds of the specification), tiered periods."""
    codes.self_check()
    codes.sec_self_check()


def test_dual_disc_4q():
    """Four-quadrant discriminator against numpy.arctan2 over 20,000 random 32-bit prompt
    sums: within 4 x 2^-16 turn for sums of at least 2^12; Costas is the same angle folded
    into the right half-plane; the pull-in range doubles (an error of 0.4 turn is measured
    as such, Costas sees it as -0.1 turn)."""
    err_big, err_all = trk.disc_4q_self_check()
    print(f"DUAL_DISC_4Q max error {err_big:.2f} (sums >= 2^12), {err_all:.0f} (all), "
          "2^-16 turn")
    assert err_big <= trk.DISC_4Q_ERR_MAX
    a = 1 << 28
    i, q = int(a * math.cos(2 * math.pi * 0.4)), int(a * math.sin(2 * math.pi * 0.4))
    assert abs(trk.pll_4q(i, q) - round(0.4 * 65536)) <= 4
    assert abs(trk.costas(i, q) - round(-0.1 * 65536)) <= 4
    c2 = trk.Trk2Cfg(pll_disc=trk.PLL_AUTO, sec_en=0)
    assert trk.costas_or_4q(i, q, c2) == trk.costas(i, q)
    c2.sec_en = 1
    assert trk.costas_or_4q(i, q, c2) == trk.pll_4q(i, q)
    c2.pll_disc = 3  # reserved: acts as Costas
    assert trk.costas_or_4q(i, q, c2) == trk.costas(i, q)


def _iq(amp, turns):
    return [int(round(amp * math.cos(2 * math.pi * turns))),
            int(round(amp * math.sin(2 * math.pi * turns)))]


# norm_11 floors each sum to 11 bits: a vector of magnitude 724 or more moves by up to one
# LSB in each component, about 0.0014 rad, and a cross-dot pair has two vectors: about 0.0028
# rad = 29 x 2^-16 turn, plus the CORDIC's error of at most 4 and a margin. (The
# one-component cross_dot measures at most 29 over 5,000 such pairs, the combination 32.)
FLL_TOL = 40


def test_dual_fll_dll_combined():
    """Combined FLL: the phase change over an epoch, unaffected by a data-symbol change;
    combined DLL: equal to the one-component DLL when both components have the same
    envelopes, zero for a centred correlation, positive with the early envelope larger."""
    rng = np.random.default_rng(3)
    for _ in range(200):
        amp = float(2.0 ** rng.uniform(12, 30))
        ph0 = float(rng.uniform(0, 1))
        dph = float(rng.uniform(-0.2, 0.2))
        drot = int(rng.integers(0, 4))
        p_prev, p_cur = _iq(amp, ph0), _iq(amp, ph0 + dph)
        # data prompt: a quarter turn multiple off the pilot, the symbol changes sign
        d_prev = _iq(amp, ph0 + drot / 4)
        d_cur = _iq(-amp, ph0 + dph + drot / 4)
        e_f, det = trk.cross_dot2(p_prev, p_cur, d_prev, d_cur, fold=0)
        e_ref = dph * 65536
        assert abs(e_f - e_ref) <= FLL_TOL, (e_f, e_ref)
        # the other data symbol: the same phase change (the arithmetic shifts of norm_11 round
        # a negated value differently, so the two agree within the error, not bit for bit)
        e_f2, _ = trk.cross_dot2(p_prev, p_cur, d_prev, [-v for v in d_cur], fold=0)
        assert abs(e_f2 - e_ref) <= FLL_TOL, (e_f2, e_ref)
        e_p1, _ = trk.cross_dot(*p_prev, *p_cur, fold=0)
        assert abs(e_p1 - e_ref) <= FLL_TOL
    for _ in range(200):
        amp = float(2.0 ** rng.uniform(12, 30))
        ph = float(rng.uniform(0, 1))
        e, l_ = _iq(amp, ph), _iq(amp * float(rng.uniform(0.3, 1.0)), ph + 0.1)
        d1, _, _ = trk.dll(*e, *l_)
        d2, _, _ = trk.dll2(e, l_, e, l_)
        assert d1 == d2, (d1, d2)
        assert d2 >= 0
        d0, _, _ = trk.dll2(e, e, l_, l_)
        assert d0 == 0


def test_dual_engine_defaults():
    """pre_lock2 and post_lock2 with the default selects (Costas, pilot FLL and DLL) give the
    one-component engine model's discriminators, filters, write-back and record beats 1 .. 7
    exactly; the selects route the combined values; the record is TYPE 0x08 of 9 beats."""
    rng = np.random.default_rng(9)
    prof = trk.Profile()
    prof.bank = [trk.design_bank(15.0, 5.0, 1.0, 1e-3, 20.46e6, True)] * 2
    c = trk.TrkCfg(fsel_p=0, fsel_e=1, fsel_l=2, fll_fold=0, sc_en=1, sym_en=1)
    st = trk.LoopState(a=0, v=123 << 32, ci=0, prev_i=40000, prev_q=-3000, prev_valid=1,
                       prev_di=-2000, prev_dq=38000)
    for k in range(50):
        acc = [[int(v) for v in rng.integers(-(1 << 20), 1 << 20, size=2)] for _ in range(8)]
        msg = dict(acc=acc, sat=0, tag_sidx=1000 + k, tag_cp_frac=5, tag_cp_idx=0,
                   tag_sec_idx=3, tag_car_phase=77, car_fw=1234, code_step=0x8000_0000,
                   epoch_cnt=k, chan=2, gen=1, band=1, first=0, resume=0, overrun=0,
                   cfg_err=0, tag_sec2_idx=k % 10, tag_sec2_valid=1)
        rsp = trk.quiet_rsp()
        p1 = trk.pre_lock(msg, c, st, prof, 0, 8)
        c2 = trk.Trk2Cfg(drot=k % 4)
        p2 = trk.pre_lock2(msg, c, c2, st, prof, 0, 8, sec2_en=1)
        for name in ("e_p", "e_f", "d", "fw_loop", "code_corr", "a_new", "v_mid", "ci_new"):
            assert getattr(p1, name) == getattr(p2, name), name
        r1 = trk.post_lock(p1, rsp, 8)
        r2 = trk.post_lock2(p2, rsp, c2, 8)
        assert r1.wb == r2.wb and r1.beats[1:] == r2.beats[1:8]
        assert r1.beats[0] >> 12 == r2.beats[0] >> 12
        assert len(r2.beats) == trk.REC_BEATS2 and r2.beats[0] & 0xFFF == 0x808
        rec = trk.unpack_record2(r2.beats)
        assert (rec["dp_i"], rec["dp_q"]) == trk.rotate_data(*acc[5], k % 4)
        assert rec["tag_sec2_idx"] == k % 10 and rec["pll_4q"] == 0
        assert r2.state.prev_di == acc[5][0] and r2.state.prev_dq == acc[5][1]
        assert p2.lock_req["i_d"] == rec["dp_i"] & MASK32 and p2.lock_req["comp2"] == 1
        # combined selects
        c3 = trk.Trk2Cfg(pll_disc=trk.PLL_4Q, fll_src=1, dll_src=1)
        p3 = trk.pre_lock2(msg, c, c3, st, prof, 0, 8)
        assert p3.e_p == trk.pll_4q(*acc[0])
        assert p3.e_f == trk.cross_dot2((st.prev_i, st.prev_q), acc[0],
                                        (st.prev_di, st.prev_dq), acc[5], 0)[0]
        assert p3.d == trk.dll2(acc[1], acc[2], acc[6], acc[7])[0]
        # the transaction-level engine model keeps the data prompt in its loop state
        tm = trk.TrkModel(8, 8)
        tm.state[2] = st.copy()
        r4 = tm.post2(tm.pre2(msg, c, c2, 0, prof=prof, sec2_en=1), rsp, c2)
        assert r4.beats == r2.beats and tm.state[2] == r2.state
        st = r2.state


def _epoch_signal(signal):
    """Settings, pilot and data secondary codes, epochs a symbol and data symbol levels of a
    two-component signal at epoch level."""
    s = cg.dual_settings(signal)
    sec_p = codes.sec_code(s["sec_p"])
    sec_d = None if s["sec_d"] is None else codes.sec_code(s["sec_d"])
    sym_len = 1 if sec_d is None else sec_d.size
    data = _lv(codes.memory_code(16, 77))
    return s, sec_p, sec_d, sym_len, data


@pytest.mark.parametrize("signal", ["L5", "E5A", "E1"])
def test_dual_sec_sync_data_symbols(signal):
    """Epoch level: the pilot's secondary synchronization (lock model, SC_EN on the pilot's
    prompt) finds the pilot's code phase and polarity; its write-back sets SEC2_IDX =
    SEC2_OFS = 0, which is the data code's phase (the data index of the next epoch); with
    the data secondary code then wiped off and the half turn applied, the data symbols
    (L5 I5 100 sps over NH10, E5a-I 50 sps over CS20, E1-B 250 sps) come out with their
    transmitted sign, the first partial symbol dropped."""
    for trial, (k0, pol) in enumerate(((7, 0.0), (13, 0.5), (31, 0.5), (2, 0.0))):
        rng = np.random.default_rng(100 + trial)
        s, sec_p, sec_d, sym_len, data = _epoch_signal(signal)
        lp = sec_p.size
        ld = 1 if sec_d is None else sec_d.size
        m = lm.LockModel(8)
        prof = trk.Profile().lock_fields()
        amp, sigma = 1.0e5, 1.0e4
        theta = pol + 0.01  # carrier error of the pilot, turns
        sec2_idx, sec2_valid = 5, 0  # an unaligned counter before the synchronization
        synced_at = None
        got, want = [], []
        n_ep = 3 * lp + 6 * sym_len + 5
        for k in range(n_ep):
            t = k0 + k  # transmitted epoch index (secondary codes start together at t = 0)
            sp = int(_lv(sec_p)[t % lp])
            sd = 1 if sec_d is None else int(_lv(sec_d)[t % ld])
            sym = int(data[(t // sym_len) % data.size])
            rot = np.exp(2j * np.pi * theta)
            pil = amp * rot * sp + sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            wipe = int(_lv(sec_d)[sec2_idx]) if (sec_d is not None and sec2_valid) else 1
            dat = amp * rot * (1j ** s["drot"]) * sym * sd * wipe
            dat += sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            i_d, _ = trk.rotate_data(int(dat.real), int(dat.imag), s["drot"])
            nxt2 = sec2_idx + 1 if sec2_idx + 1 < (ld if sec_d is not None else 32) else 0
            req = lm.make_req(0, int(pil.real), int(pil.imag), prof, first=int(k == 0),
                              sc_en=1, sym_en=1, sec_len=lp & 0x7F,
                              sec_code=codes.sec_code_word(sec_p), comp2=1, i_d=i_d,
                              sec2_en=int(sec_d is not None), sec2_valid=sec2_valid,
                              tag_sec2_idx=nxt2, tag_cp0=1)
            r = m.request(req)
            if r["sym_valid"]:
                got.append(r["sym_bit"])
                want.append(int(sym < 0))
                assert (t + 1) % sym_len == 0, "a symbol ended inside a data period"
            sec2_idx = nxt2
            if r["sec_new"]:
                assert synced_at is None
                synced_at = k
                # the write-back: SEC_IDX = 0, SEC2_IDX = SEC2_OFS, half turn for polarity -
                assert (t + 1) % lp == 0, (signal, k0, t, "pilot phase")
                assert r["sec_neg"] == int(pol == 0.5)
                sec2_idx, sec2_valid = 0, 1  # SEC2_OFS = 0
                assert (t + 1) % ld == sec2_idx, "data code phase from the pilot's sync"
                if r["sec_neg"]:
                    theta -= 0.5
        assert synced_at is not None and synced_at < 3 * lp, (signal, synced_at)
        assert len(got) >= 4, (signal, len(got))
        assert got == want, (signal, k0, pol, got, want)


def _hw(cfg_name):
    c = mcfg.CONFIGS[cfg_name]
    return dict(lane_smp=c["lane_smp"], num_fingers=c["num_fingers"], smp_bits=c["smp_bits"])


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_dual_correlation_e1(cfg):
    """A synthetic Galileo E1 B/C signal (signal generator: E1-B data at 250 sps, E1-C pilot
    with CS25, BOC(1,1), 250 Hz Doppler, carrier 0.12 turn, 48 dB-Hz, quantized to the
    configuration's sample width) correlated by the lane model as a two-component channel
    (memory codes, pilot secondary wiped off and data index aligned, as after the pilot's
    synchronization; reset finger assignment) over 4 ms epochs. One four-quadrant correction
    of the first epoch's pilot phase makes the pilot prompt positive; the data prompt in
    the pilot's frame (DROT = 2) then gives the transmitted symbols with their sign, through
    the lock model's data-symbol path (first symbol dropped). The Costas correction of the
    same first epoch leaves the carrier half a turn off and the symbols inverted."""
    hw = _hw(cfg)
    fs = 4.092e6
    seed = 5
    spe = 16368  # samples a 4 ms epoch
    n_ep = 6
    sat = sg.galileo_e1(seed, data_symbols=8, code_phase=0.0, doppler_hz=250.0,
                        carrier_phase=2 * math.pi * 0.12, cn0_dbhz=48.0)
    sig = sg.composite([sat], spe * (n_ep + 1), bits=hw["smp_bits"], fs=fs, seed=17)
    words = [list(zip(sig.i_code[8 * w:8 * w + 8], sig.q_code[8 * w:8 * w + 8]))
             for w in range(len(sig.i_code) // 8)]
    bits = codes.memory_code(8, seed + 2)  # E1-B symbols of the generator (1 means -1)
    code_b = codes.memory_code(codes.E1_LEN, seed)  # E1-B, data
    code_c = codes.memory_code(codes.E1_LEN, seed + 1)  # E1-C, pilot
    s = cg.dual_settings("E1")
    fingers, fcomp, fsel = cg.dual_fingers(hw["num_fingers"], d=1)
    ccfg = cg.CodeCfg(code_len=4092, epoch_chips=4092, sec_len=25, sec_en=1,
                      sec_code=codes.sec_code_word(codes.sec_code(s["sec_p"])),
                      boc_en=s["boc"], spacing=2, code_src=1, mem_slot=1, fingers=fingers)
    c2 = cg.Code2Cfg(code2_src=1, mem_slot2=0, boc2_en=s["boc"], sec2_en=0, drot=s["drot"],
                     fcomp=fcomp)
    lcfg = ln.LaneCfg(code=ccfg, band=0, epoch_samples=spe)
    step = int(round(sat.code_rate() / fs * 2 ** 32))
    fw = trk.fw_of_hz(250.0, fs)

    def run(st, st2, e):
        res, wb2 = ln.run_slot2(st, st2, lcfg, c2, code_c, code_b,
                                words[spe // 8 * e:spe // 8 * (e + 1) + 1], spe * e, 0, hw)
        assert res.closed and res.next_sidx == spe * (e + 1)
        assert res.close_msg["tag_cp_idx"] == 0 and res.close_msg["tag_sec_idx"] == (e + 1) % 25
        return res, wb2

    st = ln.LaneState(code=cg.CodeState(code_step=step), car_phase=0, car_fw=fw & MASK32,
                      init_pending=0, first=1)
    st2 = cg.Code2State(sec2_idx=0, sec2_valid=1)
    res0, wb20 = run(st, st2, 0)
    acc0 = res0.close_msg["acc"]
    e4q = trk.pll_4q(*acc0[fsel["p"]])
    ecs = trk.costas(*acc0[fsel["p"]])
    # the pilot enters E1 OS with a minus sign: its prompt sits at 0.12 + 0.5 turn
    assert abs(((e4q - round(-0.38 * 65536) + 32768) % 65536) - 32768) < 1500, e4q
    assert abs(ecs - round(0.12 * 65536)) < 1500, ecs

    def corrected(e_p):
        w = res0.wb.copy()
        w.car_phase = (w.car_phase + (e_p << 16)) & MASK32
        return w

    m = lm.LockModel(8)
    prof = trk.Profile().lock_fields()
    m.ch[0].sec_sync = 1  # as after the pilot's secondary synchronization (checked above)
    st, st2 = corrected(e4q), wb20
    got, want = [], []
    for e in range(1, n_ep):
        res, st2 = run(st, st2, e)
        acc = res.close_msg["acc"]
        i_p, q_p = acc[fsel["p"]]
        assert i_p > 0 and abs(trk.pll_4q(i_p, q_p)) < 1500, (cfg, e, i_p, q_p)
        dp_i, dp_q = trk.rotate_data(*acc[fsel["d"]], c2.drot)
        assert abs(dp_q) < abs(dp_i) / 3, (cfg, e, dp_i, dp_q)
        assert int(dp_i < 0) == int(bits[e % 8]), (cfg, e, dp_i)
        msg = res.close_msg
        r = m.request(lm.make_req(0, i_p, q_p, prof, sym_en=1, comp2=1, i_d=dp_i,
                                  sec2_en=0, sec2_valid=msg["tag_sec2_valid"],
                                  tag_sec2_idx=msg["tag_sec2_idx"],
                                  tag_cp0=int(msg["tag_cp_idx"] == 0)))
        if r["sym_valid"]:
            got.append(r["sym_bit"])
            want.append(int(bits[e % 8]))
        st = res.wb
    assert len(got) == n_ep - 2 and got == want, (cfg, got, want)
    # the Costas correction of the same epoch: half a turn off, symbols inverted
    res, _ = run(corrected(ecs), wb20, 1)
    acc = res.close_msg["acc"]
    assert acc[fsel["p"]][0] < 0
    dp_i, _ = trk.rotate_data(*acc[fsel["d"]], c2.drot)
    assert int(dp_i < 0) != int(bits[1])
    print(f"DUAL_E1 {cfg}: {len(got)} symbols, all with their transmitted sign")


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_dual_layouts(cfg):
    """Word layouts and reset values of the register chapter: the D fields in lane beat 0
    [127:77] and FCOMP in beat 4 [103:96] of acg_lane_cfg_t, acg_comp2_cfg_t and
    acg_lane_state2_t (round trip), COMP_CFG and DATA_FSEL reset values."""
    nf = mcfg.CONFIGS[cfg]["num_fingers"]
    fingers, fcomp, fsel = cg.dual_fingers(nf)
    c2 = cg.Code2Cfg(fcomp=fcomp, comp_mode=0)
    assert ln.comp_cfg_word(c2) == {"main": 0x7000_0000, "small": 0x0400_0000}[cfg]
    assert ln.data_fsel_word(fsel) == {"main": 0x1F5, "small": 0x003}[cfg]
    base = ln.pack_cfg(ln.LaneCfg(code=cg.CodeCfg(fingers=fingers)))
    c2 = cg.Code2Cfg(comp_mode=2, drot=3, sec2_code=0xDEADBEEF, sec2_len=10, sec2_ofs=7,
                     sec2_en=1, boc2_en=1, code2_src=1, fcomp=fcomp)
    v = ln.pack_cfg_dual(ln.LaneCfg(code=cg.CodeCfg(fingers=fingers)), c2)
    d = v ^ base
    assert (d >> 77) & MASK32 == 0xDEADBEEF
    assert (d >> 109) & 31 == 10 and (d >> 114) & 31 == 7
    assert (d >> 119) & 7 == 7 and (d >> 122) & 3 == 2 and (d >> 124) & 3 == 3
    assert (d >> 126) & 3 == 0 and (d >> 608) & 0xFF == fcomp and d >> 616 == 0
    assert d & ((1 << 77) - 1) == 0 and (d >> 128) & ((1 << 480) - 1) == 0
    w = ln.pack_comp2_cfg(cg.Code2Cfg(l1b_fb=0x3FFF, l2b_short=0x2AAA, mem_slot2=63), fsel)
    assert w & 0x3FFF == 0x3FFF and (w >> 98) & 0x3FFF == 0x2AAA
    assert (w >> 112) & 63 == 63 and (w >> 118) & 7 == fsel["d"] and w >> 127 == 0
    st2 = cg.Code2State(sec2_idx=19, sec2_valid=1, chip_win2=0x89ABCDEF, lfsr1b=0x1234,
                        lfsr2b=0x3FFF, lfsr1b_cnt=8189, lfsr2b_cnt=1)
    p = ln.pack_state2(st2)
    assert p < 1 << 94 and (p >> 88) & 31 == 19 and (p >> 93) & 1 == 1
    assert ln.unpack_state2(p) == st2


def _l5_regs(xb_init):
    """(CodeCfg LFSR fields) of a GPS L5 code: XA short-cycled at 8190, XB from xb_init."""
    return dict(fb1=cg.stage_mask(codes.L5_XA_TAPS), out1=cg.stage_mask([13]),
                init1=cg.state_field([1] * 13), short1=codes.L5_XA_SHORT,
                fb2=cg.stage_mask(codes.L5_XB_TAPS), out2=cg.stage_mask([13]),
                init2=cg.state_field(xb_init), short2=0)


def _code2_lfsr(r):
    return dict(code2_src=0, l1b_fb=r["fb1"], l1b_out=r["out1"], l1b_init=r["init1"],
                l1b_short=r["short1"], l2b_fb=r["fb2"], l2b_out=r["out2"],
                l2b_init=r["init2"], l2b_short=r["short2"])


def test_dual_second_code():
    """The data component's LFSR pair programmed from the interface specifications'
    registers gives the same primary code as the independent generator of acg_model.codes
    (GPS L5 I5 from XA and XB, Galileo E5a-I from its two 14-stage registers); the second
    memory slot reads its own slot; the D window of code2_context is the D code."""
    xb_i = codes.random_state(13, 41)
    cfg = cg.CodeCfg(code_len=10230, epoch_chips=10230)
    c2 = cg.Code2Cfg(**_code2_lfsr(_l5_regs(xb_i)))
    p2 = cg.primary_code2(cfg, c2)
    assert np.array_equal(p2, codes.gps_l5_primary(xb_i))
    r2 = codes.random_state(14, 42)
    taps1 = codes._octal_taps(codes.E5A_R1_OCTAL, 14)
    taps2 = codes._octal_taps(codes.E5A_R2_OCTAL, 14)
    c2e = cg.Code2Cfg(code2_src=0, l1b_fb=cg.stage_mask(taps1), l1b_out=cg.stage_mask([14]),
                      l1b_init=cg.state_field([1] * 14), l2b_fb=cg.stage_mask(taps2),
                      l2b_out=cg.stage_mask([14]), l2b_init=cg.state_field(r2))
    assert np.array_equal(cg.primary_code2(cfg, c2e), codes.galileo_e5a_primary(r2))
    mem = {0: codes.memory_code(4096, 1), 3: codes.memory_code(4096, 2)}
    cfg_m = cg.CodeCfg(code_len=4092, epoch_chips=4092, code_src=1, mem_slot=0)
    c2m = cg.Code2Cfg(code2_src=1, mem_slot2=3)
    assert np.array_equal(cg.primary_code2(cfg_m, c2m, mem), mem[3][:4092])
    ctx = cg.code2_context(cfg, c2, 10225, p2)
    assert all(((ctx["chip_win2"] >> j) & 1) == p2[(10225 - 8 + j) % 10230] for j in range(32))


def test_dual_correlation_l5_main():
    """A synthetic GPS L5 signal (signal generator: I5 data at 100 sps over NH10, Q5 pilot
    over NH20, in quadrature, 300 Hz Doppler, 52 dB-Hz, 4-bit, 20.46 Msps) correlated by the
    lane model as a two-component channel of the main configuration (two LFSR pairs, both
    secondary codes wiped off from index 8 on, DROT = 3) over four 1 ms epochs across a
    symbol boundary and an NH10 sign change. After one four-quadrant correction the pilot
    prompt is positive and the data prompt in the pilot's frame has the transmitted symbol's
    sign in every epoch (NH10 removed: no sign change at its chips)."""
    hw = _hw("main")
    fs = 20.46e6
    spe = 20460
    e0 = 8  # first epoch: NH10 and NH20 index 8, symbol 0; epoch 10 starts symbol 1
    n_ep = 4
    xb_i, xb_q = codes.random_state(13, 51), codes.random_state(13, 52)
    sat = sg.gps_l5(xb_i, xb_q, data_symbols=8, data_seed=7, code_phase=10230.0 * e0,
                    doppler_hz=300.0, carrier_phase=2 * math.pi * 0.3, cn0_dbhz=52.0)
    sig = sg.composite([sat], spe * n_ep + 64, bits=4, fs=fs, seed=23)
    bits = codes.memory_code(8, 7)  # symbols of the generator (1 means -1)
    code_q = codes.gps_l5_primary(xb_q)
    code_i = codes.gps_l5_primary(xb_i)
    s = cg.dual_settings("L5")
    fingers, fcomp, fsel = cg.dual_fingers(hw["num_fingers"], d=1)
    rq = _l5_regs(xb_q)
    ccfg = cg.CodeCfg(code_len=10230, epoch_chips=10230, sec_len=20, sec_en=1,
                      sec_code=codes.sec_code_word(codes.sec_code("NH20")), spacing=1,
                      code_src=0, l1_fb=rq["fb1"], l1_out=rq["out1"], l1_init=rq["init1"],
                      l1_short=rq["short1"], l2_fb=rq["fb2"], l2_out=rq["out2"],
                      l2_init=rq["init2"], l2_short=rq["short2"], fingers=fingers)
    assert np.array_equal(cg.primary_code(ccfg), code_q)
    c2 = cg.Code2Cfg(sec2_en=1, sec2_len=10, drot=s["drot"], fcomp=fcomp,
                     sec2_code=codes.sec_code_word(codes.sec_code("NH10")),
                     **_code2_lfsr(_l5_regs(xb_i)))
    lcfg = ln.LaneCfg(code=ccfg, band=1, epoch_samples=spe)
    step = int(round(sat.code_rate() / fs * 2 ** 32))
    st = ln.LaneState(code=cg.CodeState(code_step=step, sec_idx=e0), car_phase=0,
                      car_fw=trk.fw_of_hz(300.0, fs) & MASK32, init_pending=0, first=1)
    st2 = cg.Code2State(sec2_idx=e0, sec2_valid=1)
    signs = []
    for e in range(n_ep):
        start = st.next_sidx
        words = [list(zip(sig.i_code[start + 8 * w:start + 8 * w + 8],
                          sig.q_code[start + 8 * w:start + 8 * w + 8]))
                 for w in range((spe + 15) // 8)]
        res, st2 = ln.run_slot2(st, st2, lcfg, c2, code_q, code_i, words, start, 0, hw)
        assert res.closed and res.close_msg["tag_sec2_idx"] == (e0 + e + 1) % 10
        acc = res.close_msg["acc"]
        st = res.wb
        st.next_sidx = res.next_sidx
        if e == 0:
            e4q = trk.pll_4q(*acc[fsel["p"]])
            st.car_phase = (st.car_phase + (e4q << 16)) & MASK32
            continue
        i_p, q_p = acc[fsel["p"]]
        assert i_p > 0 and abs(trk.pll_4q(i_p, q_p)) < 1500, (e, i_p, q_p)
        dp_i, dp_q = trk.rotate_data(*acc[fsel["d"]], c2.drot)
        assert abs(dp_q) < abs(dp_i) / 3, (e, dp_i, dp_q)
        sym = int(bits[((e0 + e) // 10) % 8])
        signs.append((int(dp_i < 0), sym))
    assert all(a == b for a, b in signs), signs
    assert len({b for _, b in signs}) == 2, "the epochs span two different symbols"
    print(f"DUAL_L5 main: {len(signs)} epochs, data prompt sign = transmitted symbol")


def _wrap(x):
    return (x + 0.5) % 1.0 - 0.5


@pytest.mark.parametrize("phase0", [0.3, 0.4, -0.35])
def test_dual_pll_pullin(phase0):
    """Closed carrier loop of the engine model on a dataless pilot (ChannelSim, GPS L5 rates,
    45 dB-Hz, second-order PLL of 15 Hz, FLL off), started more than a quarter turn off:
    with the four-quadrant discriminator (PLL_DISC = 1) the loop turns to the true phase;
    with Costas (PLL_DISC = 0) it locks half a turn away, the ambiguity that the pilot's
    four-quadrant tracking removes."""
    fs, t_ep = 20.46e6, 1e-3
    ends = {}
    for mode in (trk.PLL_4Q, trk.PLL_COSTAS):
        prof = trk.Profile()
        prof.bank = [trk.design_bank(15.0, 0.0, 1.0, t_ep, fs, 0)] * 2
        prof.order3 = 0
        c = trk.TrkCfg(fsel_p=0, fsel_e=1, fsel_l=2, fll_en=0, bank_mode=2,
                       code_step_nom=0x8000_0000, car_aid=2334221)
        c2 = trk.Trk2Cfg(pll_disc=mode, comp2=0, fsel_d=0)
        sig = trk.SimSignal(fs=fs, f_carrier=sg.F_L5, chip_rate=10.23e6, epoch_chips=10230,
                            phase0=phase0, cn0_dbhz=45.0)
        sim = trk.ChannelSim(sig, chan=1, gen=1, car_fw=0, code_step=0x8000_0000,
                             rng=np.random.default_rng(61), num_fingers=8)
        tm = trk.TrkModel(8, 8)
        tm.prof[0] = prof
        for _ in range(300):
            msg = sim.next_close()
            res = tm.post2(tm.pre2(msg, c, c2, 0), trk.quiet_rsp(), c2)
            sim.apply_wb(res.wb, c)
        errs = [h["phase_err"] for h in sim.hist[-50:]]
        # circular mean of the last 50 epochs' phase errors, and their spread around it
        end = float(np.angle(np.mean(np.exp(2j * np.pi * np.array(errs)))) / (2 * np.pi))
        ends[mode] = end
        assert max(abs(_wrap(e - end)) for e in errs) < 0.05, (mode, errs[-5:])
    print(f"DUAL_PLL_PULLIN start {phase0:+.2f} turn: four-quadrant ends at "
          f"{ends[trk.PLL_4Q]:+.3f}, Costas at {ends[trk.PLL_COSTAS]:+.3f} turn")
    assert abs(ends[trk.PLL_4Q]) < 0.03
    assert abs(_wrap(ends[trk.PLL_COSTAS] - 0.5)) < 0.03
