"""Software side: the register header and driver (sw/) compile as strict C99, and the driver's
ring index handling and record parsing agree with the reference model.

test_sw_compile: gcc -std=c99 -Wall -Wextra -Werror -pedantic on every sw/*.c (a missing
compiler fails the test). test_sw_records: a host-side check program (dv/tests/sw) runs the
driver over a register stub and ring memory images written here from records the model
formats (epoch records: acg_model.trk.record_beats; acquisition result records:
acg_model.jobq.record; correlation-map dumps: acg_model.acq map_records) and snapshot records
encoded here from the formats chapter (the model has no snapshot producer), in several
phases with the producer running ahead of the consumer and records wrapping at the ring's
end; every field the driver reads must equal the model's, in order, and the read index it
writes back must be the end of the last record. The index arithmetic (add, used, free) is
compared with the ring rules of the results DMA chapter (section 6) on random indices.
test_sw_driver: the driver, built as a shared library, runs against acg_top through AXI4-Lite
(dv/tests/sw/sw_drv.py, on the build of the top-level register tests).
"""

import shutil
import subprocess
from pathlib import Path

import numpy as np
import pytest

from acg_model import jobq, trk
from acg_runner import run_tb
from acg_model.acq import AcqModel, PassOut
from acg_model.cfg import MAIN

ROOT = Path(__file__).resolve().parents[2]
CFLAGS = ["-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-O1"]
SEED = 901
SIZE_LOG2 = 12
RING_BASE = 0x12_3456_7000

# Epoch record flag bits, from bit 112 of beat 3 (formats chapter, Epoch record)
FLAGS = ["overrun", "first", "fll_valid", "opt_lock", "pess_lock", "false_lock", "bit_sync",
         "sec_sync", "cn0_valid", "sym_valid", "sym_bit", "bank", "ovr", "sat", "sec_neg",
         "cfg_err"]


def gcc():
    cc = shutil.which("gcc")
    if cc is None:
        pytest.fail("gcc not found: the software checks cannot run")
    return cc


def build_dir():
    d = ROOT / "build" / "sw"
    d.mkdir(parents=True, exist_ok=True)
    return d


def sx(v, w):
    v &= (1 << w) - 1
    return v - (1 << w) if v >> (w - 1) else v


def beats_bytes(beats):
    return b"".join(int(b).to_bytes(16, "little") for b in beats)


# ----------------------------------------------------------------------------------- records
def epoch_record(rng):
    """A record dict with every field random within its width, formatted by the model."""
    r = lambda w: int(rng.integers(0, 1 << w))  # noqa: E731
    rec = dict(chan=r(7), gen=r(4), band=r(2), epoch_cnt=r(32), tag_sidx=r(48),
               tag_cp_idx=r(14), tag_cp_frac=r(32), tag_sec_idx=r(7), bit_pos=r(5),
               sym_soft=r(16), tag_car_phase=r(32), car_fw=r(32), code_step=r(32),
               car_fw_next=r(32), code_step_next=r(32), e_p=r(16), e_f=r(16), d_dll=r(17),
               resume=r(1), code_corr=r(32), car_loop=r(32), cn0=r(16))
    for f in FLAGS:
        rec[f] = r(1)
    rec["acc"] = [[sx(r(32), 32), sx(r(32), 32)] for _ in range(trk.MAX_FINGERS)]
    beats = trk.record_beats(rec)
    flags = sum(rec[f] << i for i, f in enumerate(FLAGS))
    line = (f"rec epoch gen={rec['gen']} chan={rec['chan']} band={rec['band']} "
            f"epoch_cnt={rec['epoch_cnt']} tag_sidx={rec['tag_sidx']} "
            f"tag_cp_idx={rec['tag_cp_idx']} tag_cp_frac={rec['tag_cp_frac']} "
            f"tag_sec_idx={rec['tag_sec_idx']} bit_pos={rec['bit_pos']} "
            f"sym_soft={sx(rec['sym_soft'], 16)} tag_car_phase={rec['tag_car_phase']} "
            f"car_fw={rec['car_fw']} code_step={rec['code_step']} "
            f"car_fw_next={rec['car_fw_next']} code_step_next={rec['code_step_next']} "
            f"e_p={sx(rec['e_p'], 16)} e_f={sx(rec['e_f'], 16)} d_dll={sx(rec['d_dll'], 17)} "
            f"resume={rec['resume']} code_corr={sx(rec['code_corr'], 32)} "
            f"car_loop={sx(rec['car_loop'], 32)} cn0={rec['cn0']} flags={flags} "
            f"first={rec['first']} sat={rec['sat']} cfg_err={rec['cfg_err']}")
    line += "".join(f" acc{f}={i},{q}" for f, (i, q) in enumerate(rec["acc"]))
    return beats, line


def acq_record(rng, sections):
    """A job queue result record (model acg_model.jobq.record) of a random result for an engine
    of 'sections' sections (8 + ceil(S / 2) beats); every handover case (none, handed over, no
    free channel) occurs, PEAKS 0 .. 8 with the entries above it 0, SRCH_STALL beyond the
    record field's range."""
    r = lambda w: int(rng.integers(0, 1 << w))  # noqa: E731
    job_id = r(8)
    ho_en = r(1)
    words = [0] * 15
    words[0] = jobq.ctrl_word(1, r(3), ho_en, 0, 1, 0, 1, 0, 0, job_id)
    status = int(rng.choice([0, 1, 2, 5, 6, 7]))
    peak = lambda: dict(phase=r(16), bin=sx(r(8), 8), section=r(4), pass_=r(8),  # noqa: E731
                        mag=r(32))
    zero = dict(phase=0, bin=0, section=0, pass_=0, mag=0)
    best = peak()
    peaks = int(rng.integers(0, 9))
    top = [peak() if q < peaks else dict(zero) for q in range(8)]
    bests = [peak() for _ in range(sections)]
    res = dict(status=status, sat=r(1), nc_sat=r(1), start_sidx=r(48), noise=r(32),
               best=dict(phase=best["phase"], bin=best["bin"], pass_=best["pass_"],
                         mag=best["mag"]),
               best_fw=r(32), best_ratio=r(32), peaks=peaks,
               top=[dict(p) for p in top], bests=[dict(p) for p in bests],
               srch_stall=int(rng.choice([0, r(8), r(15), r(32)])),
               ho_valid=r(1) if status == 2 else 0, ho_sidx=r(48), ho_step=r(32), ho_fw=r(32),
               ho_cp_frac=r(32), cyc_busy=r(32), cyc_job=r(32), blocks=r(32))
    # the model's record builder names the pass field "pass"
    res["best"]["pass"] = res["best"].pop("pass_")
    for p in res["top"] + res["bests"]:
        p["pass"] = p.pop("pass_")
    ho_rsp = None
    if jobq.wants_handover(words, res):
        ho_rsp = dict(ok=r(1), chan=r(7), gen=r(4), job_id=job_id)
    beats = jobq.record(words, res, ho_rsp)
    st = jobq.final_status(words, res, ho_rsp)
    ho = st in (2, 3, 4) and res["ho_valid"] == 1
    ho_chan = ho_rsp["chan"] if st == 3 else 0
    ho_gen = ho_rsp["gen"] if st == 3 else 0
    b = res["best"]
    line = (f"rec acq job_id={job_id} status={st} sat={res['sat']} nc_sat={res['nc_sat']} "
            f"ho_chan={ho_chan} ho_gen={ho_gen} start_sidx={res['start_sidx']} "
            f"noise={res['noise']} best={b['phase']},{b['bin']},0,{b['pass']},{b['mag']} "
            f"car_fw={res['best_fw']} ratio={res['best_ratio']} peaks={peaks}")
    for q, p in enumerate(res["top"]):
        line += f" top{q}={p['phase']},{p['bin']},{p['section']},{p['pass'] & 0xF},{p['mag']}"
    line += (f" ho_sidx={res['ho_sidx'] if ho else 0} ho_step={res['ho_step'] if ho else 0} "
             f"ho_fw={res['ho_fw'] if ho else 0} ho_valid={1 if ho else 0} "
             f"srch_stall={min(res['srch_stall'], 0x7FFF)} "
             f"cyc_busy={res['cyc_busy']} cyc_job={res['cyc_job']} blocks={res['blocks']} "
             f"ho_cp_frac={res['ho_cp_frac'] if ho else 0} groups={sections}")
    for g, p in enumerate(res["bests"]):
        line += f" bg{g}={p['phase']},{p['bin']},{p['section']},{p['pass'] & 0xF},{p['mag']}"
    return beats, line


def snap_records(rng):
    """One snapshot capture (header, data records, end record) encoded here from the formats
    chapter, section Snapshot records (the reference model has no snapshot producer)."""
    r = lambda w: int(rng.integers(0, 1 << w))  # noqa: E731
    sid, mode, band, tv = r(8), r(2), r(2), r(1)
    blocks, start, decim = r(24), r(48), r(16)
    ttag, trig = r(32) | r(32) << 32, r(32) | r(32) << 32
    hdr = [0x04 | 1 << 8 | mode << 12 | band << 14 | sid << 16 | tv << 24 | blocks << 32
           | start << 64 | decim << 112, ttag | trig << 64]
    out = [(hdr, f"rec snap_hdr snap_id={sid} mode={mode} band={band} ttag_valid={tv} "
                 f"blocks={blocks} start_sidx={start} decim={decim} ttag={ttag} "
                 f"trig_time={trig}")]
    nrec = int(rng.integers(1, 4))
    for seq in range(nrec):
        n = 15 if seq < nrec - 1 else int(rng.integers(1, 16))
        codes = rng.integers(0, 16, size=(16 * n, 2))
        first = (start + 240 * seq) & ((1 << 48) - 1)
        beats = [0x05 | n << 8 | sid << 16 | seq << 32 | first << 64]
        for p in range(n):
            v = 0
            for j in range(16):
                i_c, q_c = codes[16 * p + j]
                v |= (int(i_c) << 4 | int(q_c)) << (8 * j)
            beats.append(v)
        iq = ",".join(f"{int(a)}:{int(b)}" for a, b in codes)
        out.append((beats, f"rec snap_data snap_id={sid} seq={seq} first_sidx={first} "
                           f"beats={n} iq={iq}"))
    end, samples, drops = r(2) % 3, r(32), r(32)
    out.append(([0x06 | end << 12 | sid << 16 | samples << 32 | drops << 64 | nrec << 96],
                f"rec snap_end snap_id={sid} end={end} samples={samples} drops={drops} "
                f"records={nrec}"))
    return out


class _Job:
    def __init__(self, job_id):
        self.job_id = job_id


def map_records(rng, model):
    """The map-dump records of one pass of random MAG values (model map_records)."""
    S, N, B = model.S, model.N, model.B
    mag = rng.integers(0, 1 << 32, size=(S, N, B), dtype=np.int64)
    ph0 = int(rng.integers(0, 1 << 16))
    ph = np.array([[ph0 + s * N + j for j in range(N)] for s in range(S)], dtype=np.int64)
    po = PassOut(p=int(rng.integers(0, 256)), fw=0, window=0, group=0, verify=False, mag=mag,
                 ph=ph, grp=np.zeros(S, dtype=np.int64), sat=0, nc_sat=0)
    job = _Job(int(rng.integers(0, 256)))
    out = []
    for beats in model.map_records(job, po):
        b0 = beats[0]
        s, j0 = (b0 >> 32) & 0xF, (b0 >> 40) & 0xFF
        mags = ",".join(str(int(mag[s][j0 + q][b])) for q in range(4) for b in range(B))
        line = (f"rec map job_id={job.job_id} pass={po.p} section={s} j0={j0} "
                f"phase={int(ph[s][j0]) & 0xFFFF} bins={B} mag={mags}")
        out.append((beats, line))
    return out


# ------------------------------------------------------------------------------------- tests
def test_sw_compile():
    cc = gcc()
    out = build_dir()
    for src in sorted((ROOT / "sw").glob("*.c")):
        r = subprocess.run([cc] + CFLAGS + ["-I", str(ROOT / "sw"), "-c", str(src), "-o",
                                            str(out / (src.stem + ".o"))],
                           capture_output=True, text=True)
        assert r.returncode == 0, f"{src.name} does not compile:\n{r.stderr}"
    # the header alone, as a translation unit of its own
    hdr = out / "acg_regs_only.c"
    hdr.write_text('#include "acg_regs.h"\nint acg_regs_only(void);\n'
                   "int acg_regs_only(void) { return (int)ACG_GLB_ID; }\n")
    r = subprocess.run([cc] + CFLAGS + ["-I", str(ROOT / "sw"), "-c", str(hdr), "-o",
                                        str(out / "acg_regs_only.o")],
                       capture_output=True, text=True)
    assert r.returncode == 0, f"acg_regs.h does not compile alone:\n{r.stderr}"


def test_sw_records():
    cc = gcc()
    out = build_dir()
    exe = out / "acg_sw_check"
    r = subprocess.run([cc] + CFLAGS + ["-I", str(ROOT / "sw"),
                                        str(ROOT / "dv" / "tests" / "sw" / "acg_sw_check.c"),
                                        str(ROOT / "sw" / "acg_drv.c"), "-o", str(exe)],
                       capture_output=True, text=True)
    assert r.returncode == 0, f"check program does not build:\n{r.stderr}"

    rng = np.random.default_rng(SEED)
    size = 1 << SIZE_LOG2
    model = AcqModel(MAIN)
    stream = []
    while len(stream) < 110:
        k = int(rng.integers(0, 4))
        if k == 0:
            stream.append(epoch_record(rng))
        elif k == 1:
            stream.append(acq_record(rng, int(rng.choice([16, 2]))))
        elif k == 2:
            stream += snap_records(rng)
        else:
            recs = map_records(rng, model)
            pick = rng.choice(len(recs), size=3, replace=False)
            stream += [recs[int(i)] for i in pick]

    # Producer: records go into the ring image at the write index; a phase ends when the
    # next record would leave fewer than one beat free before the consumer's read index
    # (results DMA, sections 6 and 7: one beat always stays unwritten).
    mem = bytearray(rng.integers(0, 256, size=size, dtype=np.uint8).tobytes())
    # irq_clear: the defined IRQ_STATUS bits of the register chapter (0xFFFF_01F1, with the
    # front-end interference bits 28 .. 31)
    expected = ["init rc=0 chans=128 fingers=8 ports=4 lanes=2 sections=16 bins=8 "
                f"irq_enable=0 irq_clear={0xFFFF_01F1}",
                f"setup rc=0 base_lo={RING_BASE & 0xFFFF_F000} base_hi={RING_BASE >> 32} "
                f"size={SIZE_LOG2} wr_idx=0 rd_idx=0 burst={(64 << 16) | 16} irq_count=4 "
                f"irq_tmo=1000 ctrl=1"]
    cmds = [f"ring {SIZE_LOG2} {RING_BASE:x}"]
    wr_idx = rd_idx = 0
    phase = 0
    i = 0
    wraps = 0
    while i < len(stream):
        budget = int(rng.integers(size // 4, size - 16))
        used = 0
        lines = []
        while i < len(stream):
            data = beats_bytes(stream[i][0])
            if used + len(data) > budget or used + len(data) > size - 16:
                break
            for k, byte in enumerate(data):
                mem[(wr_idx + k) % size] = byte
            if wr_idx + len(data) > size:
                wraps += 1
            wr_idx = (wr_idx + len(data)) % size
            used += len(data)
            lines.append(stream[i][1])
            i += 1
        img = out / f"ring_phase{phase}.bin"
        img.write_bytes(bytes(mem))
        cmds.append(f"phase {img} {wr_idx}")
        expected += [f"avail {(wr_idx - rd_idx) % size}"] + lines
        expected.append(f"release rd_idx={wr_idx} mem_ok=1")
        rd_idx = wr_idx
        phase += 1
    assert wraps >= 2, "the record stream must wrap at the ring's end"

    for _ in range(200):
        a = int(rng.integers(0, size // 16)) * 16
        b = int(rng.integers(0, size // 16)) * 16
        n = int(rng.integers(0, 2 * size // 16)) * 16
        cmds += [f"add {a} {n}", f"used {a} {b}", f"free {a} {b}"]
        expected += [f"add {(a + n) % size}", f"used {(a - b) % size}",
                     f"free {size - 16 - (a - b) % size}"]
    (out / "sw_check.cmd").write_text("\n".join(cmds) + "\n")

    r = subprocess.run([str(exe), str(out / "sw_check.cmd")], capture_output=True, text=True,
                       timeout=60)
    got = r.stdout.splitlines()
    assert r.returncode == 0, f"check program failed ({r.returncode}):\n{r.stderr}\n" + \
        "\n".join(got[-5:])
    bad = [(n, e, g) for n, (e, g) in enumerate(zip(expected, got)) if e != g]
    assert not bad and len(got) == len(expected), (
        f"{len(bad)} of {len(expected)} lines differ (got {len(got)} lines); first: "
        + (f"line {bad[0][0]}\n  model:  {bad[0][1]}\n  driver: {bad[0][2]}" if bad else ""))
    print(f"SW_RECORDS: {len(stream)} records in {phase} phases, {wraps} wrapped at the ring's "
          f"end, 600 index checks")


# Sources of the top-level register tests (dv/tests/test_regs.py), so that the build is shared
TOP_SRCS = ["rtl/top/acg_top.f", "dv/sva/acg_axil_chk.sv", "dv/sva/acg_axi_wr_chk.sv",
            "dv/sva/acg_rf_chk.sv", "dv/sva/acg_qch_chk.sv", "dv/tb/acg_tb_top.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
def test_sw_driver(cfg):
    cc = gcc()
    lib = build_dir() / f"libacg_drv_{cfg}.so"
    r = subprocess.run([cc] + CFLAGS + ["-shared", "-fPIC", "-I", str(ROOT / "sw"),
                                        str(ROOT / "sw" / "acg_drv.c"), "-o", str(lib)],
                       capture_output=True, text=True)
    assert r.returncode == 0, f"driver library does not build:\n{r.stderr}"
    run_tb("sw.sw_drv", "acg_tb_top", TOP_SRCS, "sw.sw_drv", cfg=cfg, seed=401,
           extra_env={"ACG_DRV_LIB": str(lib)})
