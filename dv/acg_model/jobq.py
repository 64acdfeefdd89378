"""Reference model of the acquisition job queue (acg_jobq), written from the job queue chapter
(descriptor words, entries, host rules, selection, result, handover and record) and the formats
chapter (acquisition result record).

The model keeps the descriptor ring (16 words an entry, reserved bits stored as 0), the entry
states with PRIO and submission order, chooses the next job (highest PRIO, then oldest), decodes
a descriptor into the engine's job fields (acg_acq_job_t), builds the handover request
(acg_ho_req_t) of a confirmed result and the result record of 8 + ceil(S / 2) 128-bit beats
(S: the engine's sections; beats 8 and up hold the group bests).
"""

from dataclasses import dataclass, field

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1

DESC_BASE = 0x78000
DESC_STRIDE = 0x40
GLB_BASE = 0x7F000
GLB_INFO = 0x000
GLB_CTRL = 0x004
GLB_STATUS = 0x008
GLB_PENDING = 0x00C
GLB_CANCEL = 0x010
GLB_ABORT = 0x014
GLB_SUBMITTED = 0x020
GLB_STARTED = 0x024
GLB_FINISHED = 0x028
GLB_CANCELLED = 0x02C
GLB_REFUSED = 0x030
GLB_HO_OK = 0x034
GLB_HO_FAIL = 0x038

# Entry states (descriptor word 15 [1:0])
EMPTY, PENDING, RUNNING, DONE = 0, 1, 2, 3

# Result STATUS values (formats chapter)
ST_NONE, ST_DET, ST_CONF, ST_HO, ST_HO_FAIL, ST_ABORT, ST_OVERRUN, ST_DESC_ERR = range(8)
ENGINE_STATUSES = (ST_NONE, ST_DET, ST_CONF, ST_ABORT, ST_OVERRUN, ST_DESC_ERR)

# Stored bits of descriptor words 0 .. 14 (reserved bits stored as 0)
WORD_MASK = [
    0x00FF_FFFF,  # CTRL [23:0]
    0x003F_FFFF,  # CODE_CFG [21:0]
    0x3FFF_3FFF, 0x3FFF_3FFF, 0x3FFF_3FFF, 0x3FFF_3FFF,  # LFSR words
    MASK32, MASK32, MASK32, MASK32,  # PHASE, DOP_CENTRE, DOP_STEP, DWELL
    MASK32, 0x0000_FFFF,  # START [31:0], [47:32]
    MASK32, MASK32,  # THRESH, CODE_STEP
    0x0007_FFFF,  # ACQ_CFG [18:0]: RQ_SHIFT, SEC_EN, SEC_LEN, SEC_START
]


def jq_depth(num_chan):
    """JQ_DEPTH: 16 with at least 64 channels (main), 4 otherwise."""
    return 16 if num_chan >= 64 else 4


def desc_addr(entry, word=0):
    return DESC_BASE + DESC_STRIDE * entry + 4 * word


def bits(v, lo, width):
    return (v >> lo) & ((1 << width) - 1)


def ctrl_word(valid, prio, ho_en, map_dump, verify_en, band, log2_spc, group, tpl, job_id):
    return ((valid & 1) | (prio & 7) << 1 | (ho_en & 1) << 4 | (map_dump & 1) << 5
            | (verify_en & 1) << 6 | (band & 3) << 7 | (log2_spc & 3) << 9 | (group & 7) << 11
            | (tpl & 3) << 14 | (job_id & 0xFF) << 16)


def decode_job(words):
    """acg_acq_job_t fields of descriptor words 0 .. 14 (stored values)."""
    w = [words[i] & WORD_MASK[i] for i in range(15)]
    start = w[10] | w[11] << 32
    return dict(
        job_id=bits(w[0], 16, 8), band=bits(w[0], 7, 2), log2_spc=bits(w[0], 9, 2),
        group=bits(w[0], 11, 3), verify_en=bits(w[0], 6, 1), map_dump=bits(w[0], 5, 1),
        code_src=bits(w[1], 0, 1), boc_en=bits(w[1], 1, 1), mem_slot=bits(w[1], 2, 6),
        code_len=bits(w[1], 8, 14),
        l1_fb=bits(w[2], 0, 14), l1_out=bits(w[2], 16, 14),
        l1_init=bits(w[3], 0, 14), l1_short=bits(w[3], 16, 14),
        l2_fb=bits(w[4], 0, 14), l2_out=bits(w[4], 16, 14),
        l2_init=bits(w[5], 0, 14), l2_short=bits(w[5], 16, 14),
        phase_start=bits(w[6], 0, 16), phase_count=bits(w[6], 16, 16),
        dop_centre=w[7], dop_step=w[8],
        coh=bits(w[9], 0, 8), noncoh=bits(w[9], 8, 16), dop_passes=bits(w[9], 24, 8),
        start_now=int(start == MASK48), start_sidx=start,
        det_thr=bits(w[12], 0, 16), conf_thr=bits(w[12], 16, 16),
        code_step=w[13], rq_shift=bits(w[14], 0, 4), sec_en=bits(w[14], 4, 1),
        sec_len=bits(w[14], 5, 7), sec_start=bits(w[14], 12, 7),
    )


def desc_ho_en(words):
    return bits(words[0], 4, 1)


def desc_tpl(words):
    return bits(words[0], 14, 2)


def desc_prio(words):
    return bits(words[0], 1, 3)


def wants_handover(words, res):
    """A result with STATUS 2, HO_VALID 1 of a job with HO_EN asks for a handover."""
    return res["status"] == ST_CONF and res["ho_valid"] == 1 and desc_ho_en(words) == 1


def ho_request(words, res):
    """acg_ho_req_t fields of a confirmed result and its descriptor."""
    j = decode_job(words)
    return dict(
        job_id=j["job_id"], tpl=desc_tpl(words), band=j["band"], start=res["ho_sidx"],
        cp_frac=res["ho_cp_frac"], car_fw=res["ho_fw"], code_step=res["ho_step"],
        code_src=j["code_src"], boc_en=j["boc_en"], mem_slot=res["ho_mem_slot"],
        code_len=j["code_len"], l1_fb=j["l1_fb"], l1_out=j["l1_out"], l1_init=j["l1_init"],
        l1_short=j["l1_short"], l2_fb=j["l2_fb"], l2_out=res["ho_l2_out"],
        l2_init=res["ho_l2_init"], l2_short=j["l2_short"],
    )


def final_status(words, res, ho_rsp):
    """Record STATUS: the engine's, or 3 / 4 after a handover answer (ho_rsp: dict or None)."""
    if wants_handover(words, res):
        assert ho_rsp is not None
        return ST_HO if ho_rsp["ok"] else ST_HO_FAIL
    return res["status"]


def peak_bits(p):
    """One list or group-best entry, 64 bits: [15:0] PHASE, [23:16] BIN, [27:24] SECTION,
    [31:28] PASS (low 4 bits), [63:32] MAG."""
    return ((p["phase"] & 0xFFFF) | (p["bin"] & 0xFF) << 16 | (p["section"] & 0xF) << 24
            | (p["pass"] & 0xF) << 28 | (p["mag"] & MASK32) << 32)


SRCH_STALL_MAX = (1 << 15) - 1


def record(words, res, ho_rsp):
    """The 8 + ceil(S / 2) beats (128-bit integers) of the acquisition result record. res: the
    engine's result fields; "top" the eight list entries (entries at or above "peaks" as the
    engine gives them: 0), "bests" the S group-best entries, "srch_stall" the full count."""
    j = decode_job(words)
    st = final_status(words, res, ho_rsp)
    S = len(res["bests"])
    nb = 8 + (S + 1) // 2
    ho_chan = ho_rsp["chan"] if st == ST_HO else 0
    ho_gen = ho_rsp["gen"] if st == ST_HO else 0
    ho_vals = st in (ST_CONF, ST_HO, ST_HO_FAIL) and res["ho_valid"] == 1
    b0 = (0x02 | (nb - 1) << 8 | (res["peaks"] & 0xF) << 12 | j["job_id"] << 16 | st << 24
          | (res["sat"] & 1) << 28 | (res["nc_sat"] & 1) << 29 | (ho_chan & 0x7F) << 32
          | (ho_gen & 0xF) << 39 | (res["start_sidx"] & MASK48) << 48
          | (res["noise"] & MASK32) << 96)
    bp = res["best"]
    b1 = ((bp["phase"] & 0xFFFF) | (bp["bin"] & 0xFF) << 16 | (bp["pass"] & 0xFF) << 24
          | (res["best_fw"] & MASK32) << 32 | (bp["mag"] & MASK32) << 64
          | (res["best_ratio"] & MASK32) << 96)
    tops = []
    for b in range(4):
        tops.append(peak_bits(res["top"][2 * b]) | peak_bits(res["top"][2 * b + 1]) << 64)
    stall = min(res["srch_stall"], SRCH_STALL_MAX) << 113
    if ho_vals:
        b6 = ((res["ho_sidx"] & MASK48) | (res["ho_step"] & MASK32) << 48
              | (res["ho_fw"] & MASK32) << 80 | 1 << 112 | stall)
        cp = res["ho_cp_frac"] & MASK32
    else:
        b6 = stall
        cp = 0
    b7 = ((res["cyc_busy"] & MASK32) | (res["cyc_job"] & MASK32) << 32
          | (res["blocks"] & MASK32) << 64 | cp << 96)
    bests = []
    for b in range(nb - 8):
        v = peak_bits(res["bests"][2 * b])
        if 2 * b + 1 < S:
            v |= peak_bits(res["bests"][2 * b + 1]) << 64
        bests.append(v)
    return [b0, b1] + tops + [b6, b7] + bests


def record_peaks(beats):
    return bits(beats[0], 12, 4)


def record_srch_stall(beats):
    return bits(beats[6], 113, 15)


def record_status(beats):
    return bits(beats[0], 24, 4)


@dataclass
class Entry:
    state: int = EMPTY
    prio: int = 0
    seq: int = 0
    last: int = 0
    words: list = field(default_factory=lambda: [0] * 15)


class JobqModel:
    """Descriptor ring and entry table: host writes, submit, cancel, start, done."""

    def __init__(self, depth):
        self.depth = depth
        self.reset()

    def reset(self):
        self.ent = [Entry() for _ in range(self.depth)]
        self.seq = 0
        self.hold = 0
        self.cnt = dict(submitted=0, started=0, finished=0, cancelled=0, refused=0,
                        ho_ok=0, ho_fail=0)

    def locked(self, e):
        return self.ent[e].state in (PENDING, RUNNING)

    def full(self):
        return all(x.state in (PENDING, RUNNING) for x in self.ent)

    def pending(self):
        return [i for i, x in enumerate(self.ent) if x.state == PENDING]

    def pending_mask(self):
        return sum(1 << i for i in self.pending())

    def write(self, e, word, data, strb=0xF):
        """Host write of descriptor word; returns the expected err."""
        if self.locked(e):
            self.cnt["refused"] += 1
            return 1
        if word == 15:
            return 0
        bm = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        x = self.ent[e]
        x.words[word] = ((x.words[word] & ~bm) | (data & bm)) & WORD_MASK[word]
        if word == 0 and strb & 1 and data & 1:
            x.state = PENDING
            x.prio = desc_prio(x.words)
            x.seq = self.seq
            self.seq += 1
            self.cnt["submitted"] += 1
        return 0

    def read(self, e, word):
        x = self.ent[e]
        if word == 15:
            return x.state | x.last << 4
        v = x.words[word]
        if word == 0:
            v = (v & ~1) | int(x.state == PENDING)
        return v

    def cancel(self, e):
        if self.ent[e].state == PENDING:
            self.ent[e].state = EMPTY
            self.cnt["cancelled"] += 1

    def order(self, among=None):
        """Pending entries (or those of 'among') in start order: highest PRIO, then oldest."""
        p = self.pending() if among is None else list(among)
        return sorted(p, key=lambda i: (-self.ent[i].prio, self.ent[i].seq))

    def best(self, among=None):
        """The entry that starts next; None with none pending."""
        o = self.order(among)
        return o[0] if o else None

    def start(self, e):
        self.ent[e].state = RUNNING
        self.cnt["started"] += 1

    def done(self, e, status):
        self.ent[e].state = DONE
        self.ent[e].last = status
        self.cnt["finished"] += 1
        if status == ST_HO:
            self.cnt["ho_ok"] += 1
        if status == ST_HO_FAIL:
            self.cnt["ho_fail"] += 1


def self_check():
    """Checks of the model against hand-computed values of the specification tables."""
    w = [0] * 15
    w[0] = ctrl_word(1, 5, 1, 0, 1, 2, 1, 3, 2, 0xA5)
    assert w[0] == 0x00A5_9B5B, hex(w[0])
    w[10], w[11] = MASK32, 0xFFFF_FFFF
    j = decode_job(w)
    assert j["job_id"] == 0xA5 and j["band"] == 2 and j["log2_spc"] == 1 and j["group"] == 3
    assert j["verify_en"] == 1 and j["map_dump"] == 0 and j["start_now"] == 1
    assert desc_prio(w) == 5 and desc_tpl(w) == 2 and desc_ho_en(w) == 1
    m = JobqModel(4)
    for e, p in ((0, 1), (1, 3), (2, 3), (3, 0)):
        m.write(e, 0, ctrl_word(1, p, 0, 0, 0, 0, 0, 0, 0, e))
    assert m.best() == 1 and m.full()
    assert m.write(0, 3, 5) == 1
    m.start(1)
    assert m.best() == 2
