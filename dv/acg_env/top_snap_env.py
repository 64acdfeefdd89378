"""Top-level snapshot-capture environment (dv/tb/acg_tb_top.sv, protocol checkers on): the
top-level tracking environment (clocks, resets, RF and AXI4-Lite agents, AXI4 memory) plus
ring 3 (RING_SNAP) setup and read-out, the band's TMAP and segment registers, the snapshot
registers (0x21000), the time-capture strobe with the time base's CAP window, and the
comparison of ring-3 records, sample by sample, against dv/acg_model/snap.py on the band
samples of the front-end model of the RF codes sent."""

from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from acg_env import top_trk_stim as stim
from acg_env.env_base import PERIOD_SAMPLE_PS
from acg_env.smp_env import TOP_RESET_SYNC_EDGES
from acg_env.top_acq_env import ring_writes
from acg_env.top_trk_env import DMA_BASE, R_DROP, R_WR_IDX, TopTrkTestBase
from acg_model import fe as fem
from acg_model import sbuf as sbm
from acg_model import signal as sg
from acg_model import snap as snm
from acg_model import top as tm

RING3 = DMA_BASE + 0x100 + 0x40 * 3
TB_BASE = 0x18000
SNAP_RING = tm.RingSetup(base=0x1_8000_0000, size_log2=16, burst_len=16, burst_tmo=0,
                         irq_count=1, irq_tmo=0)


def band_reg(band, off):
    return tm.SBUF_BASE + sbm.BAND + sbm.BAND_STRIDE * band + off


class TopSnapTestBase(TopTrkTestBase):
    """Top level with snapshot capture: port 0 streaming, ring 3, captures."""

    WATCHDOG_CYCLES = 300000
    DECIM = 4
    GDELAY = 31

    # ---- set-up ----------------------------------------------------------------------------
    def make_stream(self, n_band, seed, sats=None):
        """Port 0 settings and a multi-satellite stream of n_band band samples: (port, sig,
        band i codes, band q codes)."""
        cfg = self.cfg
        port = stim.make_port(self.cfg_name, cfg, 0, self.DECIM, seed=3)
        sats = sats or [sg.gps_l1ca(3, code_phase=100.5, doppler_hz=1200.0, cn0_dbhz=50.0),
                        sg.gps_l1ca(9, code_phase=700.2, doppler_hz=-800.0, cn0_dbhz=48.0)]
        sig, si, sq = stim.rf_stream(port, sats, n_band, cfg, seed=seed)
        return port, sig, si, sq

    async def start_ring3(self, ring=SNAP_RING):
        self.ring3 = ring
        await self.wr_list(ring_writes(ring, RING3))

    async def start_port(self, port):
        """Program port 0 and the band's TMAP (DECIM, GDELAY), enable the port; returns the
        CTRL write that enables it."""
        writes, enable = tm.fe_writes(port, self.cfg["fe_taps_per_phase"])
        await self.wr_list(writes)
        await self.wr(band_reg(0, sbm.TMAP), self.DECIM | self.GDELAY << 16)
        await self.wr(*enable)
        return enable

    async def widx(self, band=0):
        lo = await self.rd(band_reg(band, sbm.WIDX_LO))
        hi = await self.rd(band_reg(band, sbm.WIDX_HI))
        return hi << 32 | lo

    async def wait_widx(self, n, band=0, limit=400000):
        for _ in range(limit // 200):
            w = await self.widx(band)
            if w >= n:
                return w
            await self.cycles("clk_bus", 200)
        self.error(f"band {band}: write index below {n}")
        return None

    async def segment(self, band=0):
        """(SEG_SIDX, SEG_TIME, DECIM, GDELAY) of a band (the mapping inputs)."""
        s_lo = await self.rd(band_reg(band, sbm.SEG_SIDX_LO))
        s_hi = await self.rd(band_reg(band, sbm.SEG_SIDX_HI))
        t_lo = await self.rd(band_reg(band, sbm.SEG_TIME_LO))
        t_hi = await self.rd(band_reg(band, sbm.SEG_TIME_HI))
        tmap = await self.rd(band_reg(band, sbm.TMAP))
        return s_hi << 32 | s_lo, t_hi << 32 | t_lo, tmap & 0xFFFF, tmap >> 16

    # ---- captures --------------------------------------------------------------------------
    async def snap_wr(self, off, v):
        await self.wr(snm.SNAP_BASE + off, v)

    async def snap_rd(self, off):
        return await self.rd(snm.SNAP_BASE + off)

    async def program_capture(self, mode, blocks, band=0, sidx=0, time=0):
        await self.snap_wr(snm.SNAP_CTRL, snm.ctrl(mode, band))
        await self.snap_wr(snm.SNAP_BLOCKS, blocks)
        await self.snap_wr(snm.SNAP_SIDX_LO, sidx & 0xFFFF_FFFF)
        await self.snap_wr(snm.SNAP_SIDX_HI, (sidx >> 32) & 0xFFFF)
        await self.snap_wr(snm.SNAP_TIME_LO, time & 0xFFFF_FFFF)
        await self.snap_wr(snm.SNAP_TIME_HI, (time >> 32) & 0xFFFF_FFFF)

    async def start_capture(self):
        await self.snap_wr(snm.SNAP_CMD, snm.CMD_START)

    async def wait_done(self, limit=200000):
        """Poll SNAP_STATUS until STATE = DONE; returns the status."""
        st = 0
        for _ in range(limit // 100):
            st = await self.snap_rd(snm.SNAP_STATUS)
            if snm.status_state(st) == snm.ST_DONE:
                return st
            await self.cycles("clk_bus", 100)
        self.error(f"capture not DONE (SNAP_STATUS 0x{st:08x})")
        return st

    async def start_regs(self):
        """(SNAP_START, SNAP_TTAG, SNAP_SAMPLES, SNAP_DROP)."""
        s = await self.snap_rd(snm.SNAP_START_LO) | await self.snap_rd(snm.SNAP_START_HI) << 32
        t = await self.snap_rd(snm.SNAP_TTAG_LO) | await self.snap_rd(snm.SNAP_TTAG_HI) << 32
        return s, t, await self.snap_rd(snm.SNAP_SAMPLES), await self.snap_rd(snm.SNAP_DROP)

    async def read_ring3(self, since=0):
        """Records committed in ring 3 from offset 'since' to WR_IDX: list of (type, beats)."""
        wr = await self.rd(RING3 + R_WR_IDX)
        data = self.mem.read(self.ring3.base + since, wr - since)
        beats = [int.from_bytes(data[k:k + 16], "little") for k in range(0, len(data), 16)]
        return snm.split_records(beats), wr

    def check_capture(self, name, exp, got):
        """Ring-3 records of one capture against the model's, in order; returns the number of
        data samples compared."""
        n = 0
        if len(got) != len(exp):
            self.error(f"{name}: {len(got)} records in ring 3, {len(exp)} expected")
        for k, ((kind, eb), (typ, gb)) in enumerate(zip(exp, got)):
            if eb != gb:
                diff = [f"beat {b}: 0x{g:032x}, expected 0x{e:032x}"
                        for b, (e, g) in enumerate(zip(eb, gb)) if e != g]
                if len(eb) != len(gb):
                    diff.append(f"{len(gb)} beats, {len(eb)} expected")
                self.error(f"{name}: record {k} ({kind}, type 0x{typ:02x}): "
                           + "; ".join(diff[:3]))
            elif isinstance(kind, tuple):
                n += 16 * (len(gb) - 1)
        return n

    async def check_status(self, name, want_id, flags=0, samples=None):
        st = await self.snap_rd(snm.SNAP_STATUS)
        want = snm.ST_DONE | flags | (want_id & 0xFF) << 16
        mask = 0xFF0F03
        if st & mask != want & mask:
            self.error(f"{name}: SNAP_STATUS 0x{st:08x}, 0x{want:08x} expected (flags and ID)")
        if samples is not None:
            v = await self.snap_rd(snm.SNAP_SAMPLES)
            if v != samples:
                self.error(f"{name}: SNAP_SAMPLES {v}, {samples} expected")
        return st

    # ---- time-capture strobe -------------------------------------------------------------
    async def strobe(self, width=4):
        """Raise the time-capture input between sample edges for 'width' sample cycles;
        returns the (lo, hi) window of the CAP value the time base may latch (front-end
        chapter: 2 to 3 edges after the rise, the top-level count lagging the RF monitor's
        edge numbers by the reset synchronizer)."""
        await RisingEdge(self.dut.clk_smp)
        await Timer(PERIOD_SAMPLE_PS // 3, unit="ps")
        t_rise = get_sim_time("ps")
        self.dut.time_capture.value = 1
        first = (t_rise - self.rf.mon.t0_ps) // PERIOD_SAMPLE_PS + 1
        await self.cycles("clk_smp", width)
        self.dut.time_capture.value = 0
        lo, hi = fem.time_capture_window(first)
        return lo - TOP_RESET_SYNC_EDGES, hi - TOP_RESET_SYNC_EDGES

    async def read_cap(self):
        cnt = await self.rd(TB_BASE + 0x010)
        cap = await self.rd(TB_BASE + 0x008) | await self.rd(TB_BASE + 0x00C) << 32
        return cap, cnt

    async def ring3_drop(self):
        return await self.rd(RING3 + R_DROP)
