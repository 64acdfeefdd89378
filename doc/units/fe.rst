Front-end conditioner and sample time base
==========================================

This chapter specifies the front-end conditioner (``acg_fe``, one instance per RF port) and
the sample time base (``acg_timebase``, one instance) bit-exactly. The reference model and
the unit testbench are written from this chapter, not from the RTL; where the RTL and this
chapter differ, the RTL is wrong.

Both units run in the sample clock domain (81.84 MHz). The conditioner's output crosses into
the core clock domain through an asynchronous FIFO inside ``acg_fe`` (``acg_fe_cdc``).

Notation: ``>>>`` is an arithmetic (sign-preserving, flooring) right shift of a two's
complement integer; ``floor`` rounds towards minus infinity; ``mod`` is the non-negative
remainder; ``[a:b]`` is a bit field. All arithmetic below is exact integer arithmetic unless a
width is stated; no stage can overflow its stated width (the bounds are given).

1. Function
-----------

Per port, in this order:

1. Accept a sample (``rf_valid_i`` high while the port is enabled) and unpack its I and Q
   sign/magnitude codes to signed levels (2- or 4-bit input format per port).
2. Pulse blanking: a moving sum of ``|I| + |Q|`` over a power-of-two window is compared with a
   threshold; the sample is zeroed while the sum exceeds the threshold and for a programmed
   number of samples after.
   In parallel, a spectrum monitor (section 17) transforms blocks of the blanked samples,
   averages the power per bin and reports the strongest bins against the floor.
3. Notch cascade: ``CFG.fe_notches`` adaptive complex notch filters (section 16), each engaged
   by the host or by the monitor, tracking its tone with a sign-LMS frequency loop.
4. IF translation: multiply by ``exp(-j * phase)`` from a 32-bit phase accumulator and a
   256-entry sin/cos table (or bypass for zero IF).
5. Polyphase decimating FIR: decimation factor D (4 .. ``CFG.fe_max_decim``), P * D taps with
   P = ``CFG.fe_taps_per_phase``; only the kept outputs are computed (one output every D
   accepted samples).
6. Requantization to the stored width with gain and shift, with saturation counts.
7. AGC histograms of the input and the output magnitude codes, double-buffered; a wideband
   jamming indicator on the output histogram's power (section 18).
8. Packing of eight output samples into one ``acg_pkg::acg_sword_t`` with a time tag and a
   discontinuity flag, written into the asynchronous FIFO; a word that finds the FIFO full is
   dropped and counted.
9. Interference status and an interference interrupt cause per port (section 19); the
   averaged spectrum is readable through the registers and dumped as records on the snapshot
   ring (section 20).

The decimation brings the 81.84 Msps input to a small multiple of the chip rate for the
correlators (Eerola, Design and Silicon Area Optimization of Time-Domain GNSS Receiver
Baseband Architectures, section 4.3.5): D = 4 gives 20.46 Msps (GPS L5 / Galileo E5a,
2 samples per chip), D = 20 gives 4.092 Msps (GPS L1 C/A / Galileo E1, 4 samples per chip of
1.023 Mcps). Every integer D from 4 to ``CFG.fe_max_decim`` (32 in both shipped
configurations) is supported.

Modules (``rtl/fe``, one ``acg_fe`` per port):

================== ==============================================================================
Module             Function
================== ==============================================================================
acg_fe             top: connects the modules below; update completion (GAIN and notch values)
acg_fe_regs        register file: decode, control and status, counters, coefficient access
acg_fe_unpack      input stage: unpack, stream counters, time tag capture, update snapshot
acg_fe_blank       pulse blanking
acg_fe_intf        interference detection and mitigation: notch cascade (acg_fe_notch,
                   acg_fe_nctl), spectrum monitor (acg_fe_mon), detector (acg_fe_det), dump
                   (acg_fe_dump), jamming indicator (acg_fe_jam), interference registers
                   (acg_fe_iregs) and the interference event
acg_fe_mix         IF translation
acg_fe_fir         polyphase decimating FIR and its coefficient RAM
acg_fe_requant     requantization
acg_fe_agc         AGC histogram (input and output instances)
acg_fe_pack        packing of eight samples with time tag, drop on a full FIFO
acg_fe_cdc         crossing into the core domain: word and dump-beat asynchronous FIFOs,
                   core-side output registers, registered drop event
================== ==============================================================================

2. Configuration dependence
---------------------------

================================ ============ ============ ===================================
Item                             main         small        rule
================================ ============ ============ ===================================
input formats                    2- or 4-bit  2-bit only   ``CFG.smp_bits``
stored (output) code             4-bit        2-bit        ``CFG.smp_bits``
P, taps per phase                16           8            ``CFG.fe_taps_per_phase``
largest decimation factor        32           32           ``CFG.fe_max_decim``
filter length P * D              64 .. 512    32 .. 256
NN, notch filters                2            1            ``CFG.fe_notches`` (0 .. 4)
N, monitor points (L = log2 N)   256 (8)      64 (6)       ``CFG.fe_mon_points`` (16 .. 1024)
monitor bin spacing              319.7 kHz    1.279 MHz    81.84 MHz / N
sample-path latency (section 14) 10 cycles    10 cycles    the notches share the MIX cycle
================================ ============ ============ ===================================

Elaboration checks (``acg_fe``): ``acg_pkg::cfg_ok(CFG)``, 1 <= P <= 16,
4 <= ``CFG.fe_max_decim`` <= 32, NN <= 4, N a power of two in 16 .. 1024. The coefficient
window below relies on the second and third, the notch window (0x180 + 0x10 j) on the fourth.

RAMs added per port: the monitor's transform RAM (N words of 2 * XW bits), its accumulation
RAM (N words of PW + 4 bits) and result RAM (N words of PW bits), all ``acg_ram_1r1w``, with
XW = L + 6 and PW = 2 L + 9 when ``CFG.smp_bits`` = 4, XW = L + 4 and PW = 2 L + 5 when it is 2
(section 17.2): main 256 x 28, 256 x 29 and 256 x 25 bits, small 64 x 20, 64 x 21 and
64 x 17 bits. An array that the RAM wrapper would keep in flops (4,096 bits or fewer) is padded
in depth up to 128 words (the deepest one-read one-write macro) and then in width to just over
4,096 bits, so that it maps onto one fakeregfile_128x64 (small: 128 x 33 bits each; the words
past N are never addressed, the added bits are written 0 and never read). Logic added per notch: four 18 x 14 multipliers
(coefficient products), two 14 x 15 (gradient), a serial CORDIC. The cells each adds are
measured by synthesis (section 17.8).

3. Ports
--------

``acg_fe``

Parameters: ``CFG`` (``acg_pkg::acg_cfg_t``, default ``ACG_CFG_MAIN``), ``req_t`` and
``rsp_t`` (register port structs, default ``acg_pkg::acg_reg_req_t`` / ``acg_reg_rsp_t``),
``BASE`` (``logic [19:0]``, byte address of the port's register range, default 0x10000; port
p uses 0x10000 + 0x1000 * p).

==================== ====== ========================== ==========================================
Port                 Dir    Type                       Description
==================== ====== ========================== ==========================================
clk_i                in     logic                      sample clock
rst_ni               in     logic                      sample-domain reset, active low, async
rf_valid_i           in     logic                      a sample is presented this cycle
rf_i_i               in     logic [3:0]                I code (sign/magnitude, ``acg_smp_code_t``)
rf_q_i               in     logic [3:0]                Q code
time_i               in     logic [63:0]               time base count (``acg_timebase.time_o``)
reg_req_i            in     req_t                      register port request (sample domain)
reg_rsp_o            out    rsp_t                      register port response
drop_evt_o           out    logic                      one-cycle pulse: a word was dropped
intf_evt_o           out    logic                      one-cycle pulse: an unmasked
                                                           interference cause (section 19)
core_clk_i           in     logic                      core clock
core_rst_ni          in     logic                      core-domain reset, active low, async
word_valid_o         out    logic                      FIFO read side: a word is available
word_o               out    ``acg_pkg::acg_sword_t``   the word (first-word fall-through)
word_ready_i         in     logic                      the sample buffer takes the word
spec_valid_o         out    logic                      spectrum-dump beat port (core domain,
                                                           registered): a beat
spec_o               out    ``acg_rec_beat_t``         the beat (``acg_pkg``; valid =
                                                           spec_valid_o, last marks a record's
                                                           final beat; data), from a register
spec_ready_i         in     logic                      the merger takes the beat
==================== ====== ========================== ==========================================

``word_ready_i`` must be high whenever ``word_valid_o`` is high (the sample buffer never
back-pressures); an assertion checks it. Every output leaves a flop: ``word_valid_o``,
``word_o``, ``spec_valid_o`` and ``spec_o`` come from a core-domain output register behind
each FIFO's read side (it takes the FIFO's oldest entry when it is empty or its entry is taken
in the same cycle, so one entry a cycle passes; ``word_ready_i`` and ``spec_ready_i`` reach
the FIFO's read pointer through one gate), ``drop_evt_o`` and ``intf_evt_o`` from sample-domain
flops (``drop_evt_o`` one cycle after the drop), ``reg_rsp_o`` from the response register. The two resets must overlap (the asynchronous FIFO
is reset from both sides). ``drop_evt_o`` pulses are at least 8 * D >= 32 sample cycles
apart.

``acg_timebase``

Parameters: ``req_t``, ``rsp_t``, ``BASE`` (default 0x18000).

==================== ====== ========================== ==========================================
Port                 Dir    Type                       Description
==================== ====== ========================== ==========================================
clk_i                in     logic                      sample clock
rst_ni               in     logic                      sample-domain reset, active low, async
tcap_i               in     logic                      time-capture strobe, asynchronous
time_o               out    logic [63:0]               count, to every ``acg_fe.time_i``
cap_valid_o          out    logic                      one-cycle pulse in the cycle after a
                                                           capture: CAP holds the new value (to
                                                           snapshot capture)
cap_time_o           out    logic [63:0]               CAP (held until the next capture)
reg_req_i            in     req_t                      register port request (sample domain)
reg_rsp_o            out    rsp_t                      register port response
==================== ====== ========================== ==========================================

4. Stream control and sample indices
------------------------------------

The port runs while ``CTRL.EN`` = 1. A sample is *accepted* at a sample-clock edge at which
``rf_valid_i`` = 1 and ``CTRL.EN`` = 1. Accepted samples are numbered n = 0, 1, 2, ... from
the enable; nothing below depends on clock cycles, only on accepted samples (gaps in
``rf_valid_i`` are invisible to the arithmetic, they only shift time tags).

Stream start (``CTRL.EN`` written from 0 to 1): every state variable starts from its initial
value stated below (phase 0, blanking sum and history 0, filter history 0, branch counter,
packing position 0, discontinuity pending, AGC windows empty). This state, except the AGC
histograms (section 11), is held at its initial value for as long as the port is disabled,
so a re-enable always starts a fresh stream. The first sample that can be accepted is the
one presented in the cycle in which the ``CTRL`` write is answered (``ready`` high).

Stream stop (``CTRL.EN`` written from 1 to 0): from the cycle in which the write is answered,
no sample is accepted and no word is written into the FIFO; the samples inside the pipeline
and the partly filled word are discarded. Words already in the FIFO are still delivered.
Counters keep their values.

Software can locate the stream in time through the time tags (section 10); in particular,
with ``rf_valid_i`` continuously high, sample n = 0 was presented ``D - 1`` sample cycles
before the first word's ``ttag``.

5. Unpack
---------

Per component (I from ``rf_i_i``, Q from ``rf_q_i``), with ``c`` the 4-bit code:

* 4-bit format (``CTRL.FMT2`` = 0): sign s = c[3], magnitude code m = c[2:0];
  level ``x = (s ? -1 : +1) * (2 * m + 1)``, one of +-1, +-3, ..., +-15.
* 2-bit format (``CTRL.FMT2`` = 1): s = c[3], magnitude code m = {c[2], 2'b00} (c[1:0] are
  ignored); level ``x = (s ? -1 : +1) * (2 * c[2] + 1)``, one of +-1, +-3.

Levels are 5-bit signed. The input histogram (section 11) counts the magnitude code m.

6. Pulse blanking
-----------------

Magnitude of sample n: ``a[n] = |xI[n]| + |xQ[n]|`` (2 .. 30), from the unpacked levels
(before blanking). ``a[n] = 0`` for n < 0.

Moving sum over W = 2 ** ``BLANK_WIN`` samples (W = 1, 2, 4, 8 or 16):
``S[n] = a[n] + a[n-1] + ... + a[n-W+1]`` (0 .. 480, 9 bits), the current sample included.

Decision, with an extension counter ``e`` (16 bits, ``e`` = 0 at stream start) and THR, EXT
the values in effect for sample n (section 12.3)::

    over[n]  = S[n] > THR
    blank[n] = BLANK_EN and (over[n] or e > 0)        # e before the update below
    e        = EXT        if over[n]
             = e - 1      else if e > 0
             = e          otherwise

The counter ``e`` is updated whether or not ``BLANK_EN`` is set. A blanked sample has
``xI = xQ = 0`` from here on (mixer input); ``CNT_BLANK`` counts blanked samples. The decision
for sample n is taken from the window that ends with sample n and is applied to sample n
itself; the pipeline delays the samples to line them up with the decision. A pulse thus
starts to be blanked at the first sample at which the windowed sum crosses the threshold, and
EXT samples after the last sample over the threshold are also blanked. With THR = 1023 (the
reset value) nothing is ever over the threshold.

7. IF translation (NCO mixer)
-----------------------------

Phase accumulator, 32 bits, one step per accepted sample::

    phi[0]   = 0
    phi[n+1] = (phi[n] + F[n]) mod 2**32

where ``F[n]`` is ``NCO_FREQ`` in effect for sample n (section 12.3). The frequency is
``F * 81.84 MHz / 2**32`` (19.05 mHz resolution); the mixer multiplies by
``exp(-j*2*pi*phi/2**32)``, so a signal at +F is moved to 0 Hz. Zero IF: ``CTRL.MIX_EN``
= 0 (bypass, below), or ``NCO_FREQ`` = 0 (scale 127/16 instead of 8).

Table index ``k = phi[n][31:24]`` (0 .. 255, truncation). Table values (8-bit signed)::

    COS[k] = floor(127 * cos(2*pi*k/256) + 0.5)
    SIN[k] = floor(127 * sin(2*pi*k/256) + 0.5)

No argument gives an exact tie, so the table is quarter-wave symmetric. With the quarter
table ``Q[i] = COS[i]`` for i = 0 .. 64, and k = 64 * quad + i (quad = k[7:6], i = k[5:0])::

    quad 0: COS = +Q[i],     SIN = +Q[64 - i]
    quad 1: COS = -Q[64 - i], SIN = +Q[i]
    quad 2: COS = -Q[i],     SIN = -Q[64 - i]
    quad 3: COS = +Q[64 - i], SIN = -Q[i]

Q[0 .. 64]::

    127 127 127 127 126 126 126 125 125 124 123 122 122 121 120 118
    117 116 115 113 112 111 109 107 106 104 102 100  98  96  94  92
     90  88  85  83  81  78  76  73  71  68  65  63  60  57  54  51
     49  46  43  40  37  34  31  28  25  22  19  16  12   9   6   3
      0

Mixer, with c = COS[k], s = SIN[k] and z = (zI, zQ) the notch cascade output (section 16:
14-bit signed, 8 fractional bits; ``z = 256 * x`` with (xI, xQ) after blanking when no notch
is engaged):

* ``CTRL.MIX_EN`` = 1::

      vI = zI * c + zQ * s                 # |vI| < 2**21 (23-bit signed)
      vQ = zQ * c - zI * s
      yI = (vI + 2**11) >>> 12             # round half up
      yQ = (vQ + 2**11) >>> 12

* ``CTRL.MIX_EN`` = 0 (bypass): ``yI = (zI + 16) >>> 5``, ``yQ = (zQ + 16) >>> 5``, the same
  scale as c = 128, s = 0.

With ``z = 256 * x`` these are exactly ``yI = (xI * c + xQ * s + 8) >>> 4`` (``|yI| <= 169``) and
``yI = 8 * xI`` (``|y| <= 120``): the path with every notch disengaged is the path without
notches. With a notch engaged ``|z| <= 8192`` per component gives ``|y| <= 361`` (mixer on) or
256 (bypass). The mixer output y is 10-bit signed (-511 .. 511). The phase accumulator advances
for every accepted sample in both modes.

8. Polyphase decimating FIR
---------------------------

Coefficients h[m], m = 0 .. P*D - 1, are 12-bit two's complement integers (-2048 .. 2047).
Output o (o = 0, 1, 2, ...) is produced when sample ``n_o = o * D + D - 1`` is accepted::

    Y[o] = sum over m = 0 .. P*D-1 of h[m] * y[n_o - m]       (complex y, real h)

with ``y[n] = 0`` for n < 0 (stream start). The sum is exact: ``|Y| <= 361 * 2048 * 512 <
2**29`` (169 * 2048 * 512 < 2**28 without an engaged notch), held in a 32-bit signed
accumulator; there is no rounding inside the filter.

Storage (this fixes the coefficient window of section 12.6): the coefficient RAM has
``CFG.fe_max_decim`` rows of P coefficients; **row r, tap p holds h[r + D * p]**
(r = 0 .. D-1, p = 0 .. P-1). Rows r >= D are not used.

Structure (for the RTL; the result is the formula above). A branch counter r runs
D-1, D-2, ..., 0, D-1, ... over the accepted samples (r = D-1 for sample 0), so sample n uses
row ``r = D - 1 - (n mod D)`` and the output is produced after the sample with r = 0. The
history RAM has one row per r of P complex samples: after sample n (row r) it holds
``y[n], y[n-D], ..., y[n-(P-1)*D]``. For each sample the row is read, shifted by one position
with y[n] entering at position 0, written back, and the P products
``h[r + D*p] * y[n - D*p]`` (p = 0 .. P-1) are summed by an adder tree into a partial sum;
the partial sums of the D samples of a block are accumulated into Y. A row not yet written
since the stream start reads as zeros (a per-row valid flag). Only kept outputs are computed:
one output every D samples with P real-by-complex products per sample.

Group delay: with a linear-phase (symmetric) filter, ``h[m] = h[P*D - 1 - m]``, the group
delay is ``(P*D - 1) / 2`` input samples.

9. Requantization
-----------------

For each output Y (I and Q alike), with G = ``GAIN.GAIN`` (8-bit unsigned) and
SH = ``GAIN.SHIFT`` (0 .. 31) in effect for that output (section 12.3)::

    t      = (Y * G) >>> SH                  # 40-bit signed product, flooring shift
    neg    = t < 0
    mr     = neg ? (-t - 1) : t              # that is, the bitwise complement of t when negative
    MAXM   = 7 (4-bit stored code) or 1 (2-bit stored code)
    sat    = mr > MAXM
    mq     = min(mr, MAXM)

Output code: sign = neg; magnitude = mq (4-bit stored code) or {mq[0], 2'b00} (2-bit stored
code, ``acg_pkg`` encoding). The code's level ``(2*mq+1)`` (or ``2*mq+1`` with mq in 0..1 for
2-bit) represents ``t + 1/2``: this is a symmetric mid-rise quantizer with thresholds at
multiples of ``2**SH / G`` in units of Y. ``CNT_SAT_I`` (``CNT_SAT_Q``) counts outputs whose I
(Q) component has sat = 1. G = 0 gives t = 0 for every output (all codes +, magnitude 0).

10. Packing and time tag
------------------------

Word w (w = 0, 1, ...) holds outputs 8w .. 8w+7: ``smp[k] = output 8w + k`` (smp[0] oldest),
``smp[k].i`` and ``smp[k].q`` the requantized codes.

``ttag`` = the value of ``time_i`` in the cycle in which sample ``n = 8w * D + D - 1`` (the
sample that completes output 8w) was presented on the port, that is, at the edge at which it
was accepted. Pipeline latency does not enter the tag.

Aligning to the signal: with ``rf_valid_i`` continuously high, the input sample presented at
time ``ttag - j`` is sample ``n_{8w} - j``. For a symmetric filter the output smp[0]
corresponds to the input signal at time ``ttag - (P*D - 1) / 2`` sample cycles (group delay
of section 8). The sample buffer records the decimation and base time of the stream to map
band sample indices to sample time.

``disc`` = 1 for the first word written after stream start and for the first word written
after one or more dropped words; otherwise 0.

FIFO write and drop: a completed word is offered to the FIFO in one cycle. If the FIFO is full
(write side not ready) in that cycle, the word is dropped: ``CNT_DROP`` increments,
``drop_evt_o`` is high for that one cycle, and the next word that is written has disc = 1.
Otherwise it is written and ``CNT_WORD`` increments. Nothing in the conditioner waits. The
FIFO holds 4 words; the core side sees a written word 3 to 4 core cycles later (2 to 3 to the
FIFO's read side, one more through the output register of section 3).

11. AGC histograms
------------------

Two histograms, each of 16 bins of 16 bits: bin (c, m) counts samples whose component c
(0 = I, 1 = Q) has magnitude code m (0 .. 7). The input histogram counts the unpacked
magnitude codes of accepted samples (before blanking; in 2-bit format only m = 0 and m = 4
occur). The output histogram counts the requantized output codes (2-bit stored code: m = 0
and 4 only).

Each histogram has a window of N samples (input: ``AGC_IN_WIN`` accepted samples; output:
``AGC_OUT_WIN`` outputs), N = 1 .. 65535. The sample that completes a window is counted in it.
When a window completes, its 16 counts are copied to the read bank (``HIST_IN`` /
``HIST_OUT``), the accumulating counts restart from 0 with the next sample, and the window
counter (``AGC_IN_CNT`` / ``AGC_OUT_CNT``, 32 bits, wraps) increments. The counts of one bin
never exceed N, so they never wrap. At stream start the accumulating counts, the read bank
and the window counter are set to 0; while the port is disabled they keep their values, so
the histograms of the last stream stay readable after it is stopped (a partly filled window
is never copied to the read bank).

Software reads the window counter, the bins, then the window counter again; if both reads
agree the bins are the window of that number (windows are counted from 1).

12. Registers
-------------

12.1 Access rules
~~~~~~~~~~~~~~~~~

The port decodes ``addr - BASE`` (offset 0x000 .. 0xFFF; address bits [1:0] ignored) and
follows the block's register rules (register map chapter): ``wstrb`` is honoured per byte
(the written value is the register's read value with the strobed bytes replaced by
``wdata``); reserved bits read 0 and writes to them are ignored; a write to an RO register is
ignored and answers OKAY (err = 0); a read of a WO register returns 0; an offset that maps to
nothing answers err = 1 (read data 0, a write changes nothing). In addition, the
conditioner answers err = 1 and changes nothing for:

* a write to a static register (section 12.3) or a coefficient access (read or write) while
  ``CTRL.EN`` = 1;
* a write whose resulting field value is outside the field's stated range (``DECIM``,
  ``BLANK_WIN``, ``AGC_IN_WIN``, ``AGC_OUT_WIN``, and the fields of ``NOTCH_CFG``,
  ``HYST_CNT``, ``MON_CTRL``, ``MON_INT``, ``MON_IDX`` and ``NOTCH_CTRL_j`` with a stated
  range; reserved bits do not count).

Reads have no side effects. Timing: a register access is answered (``ready``) in the cycle
after the request is first seen; a coefficient access and a ``MON_BIN`` read in the third
cycle. A write takes effect
at the edge that ends the cycle in which the request is first seen. A CTRL write that sets EN
while the port is disabled is answered only once the notch coefficients of the host values
are computed: at most 11 cycles after the last write of ``NOTCH_FREQ_j`` or ``NOTCH_CFG.K``
(or the reset), otherwise at once.

12.2 Map
~~~~~~~~

====== =========== ==== =========== =======================================================
Offset Name        Type Reset       Fields
====== =========== ==== =========== =======================================================
0x000  CTRL        RW   see below   [0] EN, [1] FMT2, [2] MIX_EN, [3] BLANK_EN
0x004  CMD         WO   -           [0] APPLY, [1] CLR_CNT, [2] DUMP (write 1; reads 0)
0x008  STATUS      RO   see below   [0] RUN, [1] APPLY_BUSY, [2] FIFO_FULL, [3] FMT4_OK,
                                    [15:8] P, [23:16] MAX_DECIM
0x00C  DECIM       RW   0x0000_0004 [5:0] D, 4 .. ``CFG.fe_max_decim``; static
0x010  NCO_FREQ    RW   0x0000_0000 [31:0] F; dynamic
0x014  BLANK_THR   RW   0x0000_03FF [9:0] THR; dynamic
0x018  BLANK_EXT   RW   0x0000_0000 [15:0] EXT; dynamic
0x01C  BLANK_WIN   RW   0x0000_0004 [2:0] WIN, 0 .. 4 (W = 2**WIN); static
0x020  GAIN        RW   0x0000_0001 [7:0] GAIN, [12:8] SHIFT; dynamic
0x024  APPLY_IDX   RO   0x0000_0000 [31:0] n0 mod 2**32 of the last applied update
0x028  AGC_IN_WIN  RW   0x0000_1000 [15:0] N, 1 .. 65535; static
0x02C  AGC_OUT_WIN RW   0x0000_0400 [15:0] N, 1 .. 65535; static
0x030  AGC_IN_CNT  RO   0x0000_0000 [31:0] completed input windows since stream start
0x034  AGC_OUT_CNT RO   0x0000_0000 [31:0] completed output windows since stream start
0x040  CNT_BLANK   RO   0x0000_0000 [31:0] blanked samples (wraps)
0x044  CNT_SAT_I   RO   0x0000_0000 [31:0] outputs with I saturated (wraps)
0x048  CNT_SAT_Q   RO   0x0000_0000 [31:0] outputs with Q saturated (wraps)
0x04C  CNT_DROP    RO   0x0000_0000 [31:0] dropped words (wraps)
0x050  CNT_WORD    RO   0x0000_0000 [31:0] words written into the FIFO (wraps)
0x054  NOTCH_CFG   RW   0x0000_0C08 [3:0] K, 2 .. 12 (rho = 1 - 2**-K); [12:8] STEP,
                                    0 .. 24 (tracking step 2**STEP); dynamic
0x058  ENG_RATIO   RW   0x0000_0200 [15:0] engage threshold (ratio * 16); dynamic
0x05C  REL_RATIO   RW   0x0000_0100 [15:0] release threshold (ratio * 16); dynamic
0x060  HYST_CNT    RW   0x0000_0302 [3:0] ENG_CNT, 1 .. 15; [11:8] REL_CNT, 1 .. 15;
                                    dynamic
0x064  MON_CTRL    RW   0x0000_0020 [0] EN, [6:4] AVG, 0 .. 4 (M = 2**AVG); static
0x068  MON_INT     RW   0x0001_0000 [23:0] R, a multiple of 32, 2N(L+2)+512 .. 2**24-32;
                                    static
0x06C  DET_RATIO   RW   0x0000_0100 [15:0] detection threshold (ratio * 16); static
0x070  MON_CNT     RO   0x0000_0000 [31:0] completed monitor groups since stream start
0x074  MON_RES_CNT RO   0x0000_0000 [31:0] number of the group held in the result RAM
                                    (0: none yet)
0x078  MON_IDX     RW   0x0000_0000 [9:0] bin read by MON_BIN, 0 .. N-1
0x07C  MON_BIN     RO   0           [28:0] P[MON_IDX] of the result RAM (third cycle)
0x080  DET_FLOOR   RO   0x0000_0000 [28:0] FLOOR of the last group
0x084  DET_STAT    RO   0x0000_0000 [2:0] NUM, [6:4] NDET of the last group
0x088  DET0 .. 3   RO   0x0000_0000 4 words at 0x088 + 4 i: [9:0] BIN, [14] VALID,
                                    [15] DETECTED, [31:16] RATIO of entry i
0x098  JAM_CTRL    RW   0x0004_0200 [0] EN, [11:4] RATIO (4 fractional bits), [19:16]
                                    TC; static
0x09C  JAM_E       RO   0x0000_0000 [24:0] E of the last output window
0x0A0  JAM_REF     RO   0x0000_0000 [24:0] REF after the last output window
0x0A4  INTF_CAUSE  W1C  0x0000_0000 [0] ENGAGE, [1] RELEASE, [2] DETECT, [3] JAM, [4] NSAT
0x0A8  INTF_MASK   RW   0x0000_001F [4:0] causes that pulse ``intf_evt_o``
0x0AC  INTF_STAT   RO   see below   [3:0] ENGAGED, [8] JAM_NOW, [9] DUMP_BUSY,
                                    [18:16] NOTCHES (NN), [23:20] L
0x0B0  CNT_NSAT    RO   0x0000_0000 [31:0] samples saturated in a notch (wraps)
0x0B4  DUMP_CNT    RO   0x0000_0000 [31:0] completed spectrum dumps
0x100  HIST_IN     RO   0           16 words: 0x100 + 0x20 * c + 4 * m holds bin (c, m)
                                    in [15:0] (c = 0 I, 1 Q; m = 0 .. 7)
0x140  HIST_OUT    RO   0           16 words at 0x140 + 0x20 * c + 4 * m, as HIST_IN
0x180  NOTCH_CTRL  RW   0x0000_0004 notch j (j < NN) at 0x180 + 0x10 j: [1:0] MODE (0 OFF,
                                    1 FORCE, 2 AUTO), [2] TRACK; dynamic
0x184  NOTCH_FREQ  RW   0x0000_0000 at 0x184 + 0x10 j: [31:0] host frequency word; dynamic
0x188  NOTCH_STAT  RO   0x0000_0000 at 0x188 + 0x10 j: [0] ENGAGED, [3:2] MODE in effect,
                                    [7:4] ENGC, [11:8] RELC, [25:16] bin b (section 17.5)
0x18C  NOTCH_THETA RO   0x0000_0000 at 0x18C + 0x10 j: [31:0] TH of the current block
0x800  COEF        RW   undefined   coefficient window: 0x800 + 0x40 * r + 4 * p holds
                                    row r, tap p (r < ``CFG.fe_max_decim``, p < P) as
                                    [11:0], read sign-extended to 32 bits
====== =========== ==== =========== =======================================================

Every other offset answers err = 1, including COEF offsets with p >= P or r >=
``CFG.fe_max_decim`` and notch offsets 0x180 + 0x10 j .. + 0xC with j >= NN (0x180 .. 0x1BF
are the only notch offsets).

CTRL: reset value EN = 0, FMT2 = 1 if ``CFG.smp_bits`` = 2 else 0, MIX_EN = 0, BLANK_EN = 0
(0x0000_0000 main, 0x0000_0002 small). FMT2 = 1 selects the 2-bit input format; in a
configuration with ``CFG.smp_bits`` = 2 it is read-only 1. FMT2, MIX_EN and BLANK_EN are
static: a CTRL write while EN = 1 (before the write) writes EN only and ignores the other bits
(answers OKAY); a single write may set them together with EN = 1.

CMD: APPLY requests the transfer of the dynamic registers to the datapath (section 12.3);
while the port is disabled it has no effect. CLR_CNT sets CNT_BLANK, CNT_SAT_I, CNT_SAT_Q,
CNT_DROP, CNT_WORD and CNT_NSAT to 0 (an event in the same cycle is not counted). DUMP
requests a spectrum dump (section 20); while the port is disabled it has no effect.

STATUS: RUN = CTRL.EN; APPLY_BUSY = an APPLY is pending or its update has not yet reached
every stage; FIFO_FULL = the FIFO write side is full in this cycle; FMT4_OK = 1 when
``CFG.smp_bits`` = 4; P and MAX_DECIM give ``CFG.fe_taps_per_phase`` and
``CFG.fe_max_decim``. Reset value main 0x0020_1008, small 0x0020_0800 (RUN, APPLY_BUSY and
FIFO_FULL 0).

INTF_STAT: reset value main 0x0082_0000, small 0x0061_0000 (NOTCHES = NN, L = log2 N, the
other fields 0). INTF_CAUSE: W1C (write 1 clears the bit; section 19). The stream-start
values of the monitor, detector, notch and jamming state are those of sections 16 .. 18;
MON_CNT, MON_RES_CNT, DET_*, JAM_E, JAM_REF, NOTCH_STAT and NOTCH_THETA keep their values
after a stream stop until the next stream start.

The counters (CNT_*) are reset to 0 by ``rst_ni`` and by CLR_CNT only (not by stream
start). DUMP_CNT is reset by ``rst_ni`` only.

12.3 When a change takes effect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Static* registers (``DECIM``, ``BLANK_WIN``, ``AGC_IN_WIN``, ``AGC_OUT_WIN``, ``MON_CTRL``,
``MON_INT``, ``DET_RATIO``, ``JAM_CTRL``, the coefficient RAM, and the CTRL fields FMT2,
MIX_EN, BLANK_EN) change only while the port is disabled and
are used from the next stream start.

*Dynamic* registers (``NCO_FREQ``, ``BLANK_THR``, ``BLANK_EXT``, ``GAIN``, and the notch
registers ``NOTCH_CFG``, ``ENG_RATIO``, ``REL_RATIO``, ``HYST_CNT``, ``NOTCH_CTRL_j``,
``NOTCH_FREQ_j``) are written into host registers at any time and read back from there. The
datapath uses a working copy:

* While the port is disabled the working copy follows the host registers, so a stream starts
  with the values written before the enable.
* While the port runs, writing ``CMD.APPLY`` = 1 sets APPLY_BUSY. The next accepted sample
  n0 for which no earlier update is still in progress takes a snapshot of all the dynamic host
  registers; ``APPLY_IDX`` = n0 mod 2**32. The snapshot then applies, all registers together:

  * NCO_FREQ: ``F[n] = new`` for n >= n0 (so ``phi[n0]`` is still the old accumulation and
    ``phi[n0+1] = phi[n0] + F_new``);
  * BLANK_THR, BLANK_EXT: to the decision of samples n >= n0 (EXT is used whenever ``e`` is
    reloaded from sample n0 on);
  * GAIN: to outputs o with ``n_o >= n0`` (the first output whose block contains n0);
  * the notch registers: from notch block ``floor(n0 / 32) + 2`` (section 16.6).

  APPLY_BUSY clears when the output that first uses the new GAIN has been requantized and the
  notch block that first uses the new notch values has started. Further
  host writes after the snapshot do not affect it; an APPLY written while APPLY_BUSY = 1 is
  held (APPLY_BUSY stays 1) and is taken by the first accepted sample after the previous
  update has completed. If the stream stops first, APPLY_BUSY clears and the next stream
  starts with the host values.

12.4 Decimation
~~~~~~~~~~~~~~~

``DECIM.D`` = D, 4 .. ``CFG.fe_max_decim``. A write of any other 32-bit value (after the byte
merge) answers err = 1 and keeps the old value.

12.5 AGC windows
~~~~~~~~~~~~~~~~

``AGC_IN_WIN``, ``AGC_OUT_WIN``: N in [15:0], 1 .. 65535; a write of 0 or of a value with bits
[31:16] set answers err = 1 and keeps the old value. ``BLANK_WIN``: 0 .. 4, other values
answer err = 1.

12.6 Coefficients
~~~~~~~~~~~~~~~~~

The coefficient RAM is not reset: software writes rows 0 .. D-1, taps 0 .. P-1 before enabling
(row r, tap p = h[r + D*p]). A write stores ``value[11:0]`` (value = byte-merged data, the
old value being the current coefficient sign-extended); a read returns the coefficient
sign-extended to 32 bits. Coefficient accesses are allowed only while the port is disabled.
The hardware reads and rewrites the whole row of P coefficients for every coefficient write.

13. Sample time base
--------------------

``time_o`` is a 64-bit count: 0 while ``rst_ni`` is low and in the first cycle after its
release, incremented by 1 at every sample-clock edge after that (wraps after 2**64 cycles).
It cannot be written.

Time capture: ``tcap_i`` is asynchronous; it is synchronized by ``acg_sync_2ff`` and its rising
edge is detected. In the cycle in which the synchronized strobe is first seen high, ``time_o``
of that cycle is copied into CAP and ``CAP_CNT`` increments. If the strobe rises during the
cycle in which ``time_o`` = T, CAP = T + 2 when the first synchronizer flop takes the new
level at the next edge, or T + 3 when it takes it one edge later (a strobe edge close to the
clock edge). The strobe must stay high at least 2 sample cycles and low at least 2 sample
cycles between captures.

Registers (offset from ``BASE`` = 0x18000; range 0x000 .. 0xFFF; rules of 12.1):

====== =========== ==== =========== =======================================================
Offset Name        Type Reset       Fields
====== =========== ==== =========== =======================================================
0x000  TIME_LO     RO   -           [31:0] time_o[31:0] in the cycle the read is first seen
0x004  TIME_HI     RO   -           [31:0] time_o[63:32] in the cycle the read is first seen
0x008  CAP_LO      RO   0           [31:0] captured time [31:0]
0x00C  CAP_HI      RO   0           [31:0] captured time [63:32]
0x010  CAP_CNT     RO   0           [31:0] captures since reset (wraps)
====== =========== ==== =========== =======================================================

Every other offset answers err = 1. Reads have no side effects. A coherent 64-bit time read
is TIME_HI, TIME_LO, TIME_HI (repeat if the two TIME_HI values differ). A coherent capture
read is CAP_CNT, CAP_LO, CAP_HI, CAP_CNT (repeat if the counts differ).

14. Pipeline
------------

Every stage advances every sample-clock cycle (valid-tagged, no stall); each stage has one
cycle for its work. Edge e0 is the edge at which the sample is accepted.

======== ========== ============================================================
Edge     Register   Work in the cycle before the edge
======== ========== ============================================================
e0       IN         port sample; branch counter, output position, sample index,
                    apply flag, time tag capture (``time_i``) for a word's first
                    output
e1       BLK        unpack, magnitude, moving sum, threshold, blanking
e2       MIX        notch cascade: per notch the sum, rounding and clamp of
                    ``u * 2**16 + (q - p)``, where p = a u[n-1] and q = b v[n-1]
                    (8 products of 18 x 14 bits) come from the notch's state
                    registers; then the NCO table look-up, complex multiply,
                    rounding, phase update; notch state and block position
e3       FH         history and coefficient RAM read (address from MIX)
e4       FP         history row shift and write-back, 2 * P products (12 x 10 bits)
e5       FS         adder tree of P products (I and Q)
e6       FO         branch accumulation; valid for the sample with r = 0
e7       RQ1        gain product (32 x 8 bits)
e8       RQ2        shift, saturation, code; output histogram input
e9       PK         packing; the word is offered to the FIFO in the next cycle
======== ========== ============================================================

The cascade adds no cycle: between the blanked sample and the mixer each notch puts one
34-bit add, the rounding and the clamp (the products depend on the previous sample only and
are formed from registers); NN = 2 such steps and the mixer fit the 12.22 ns cycle.

Beside the sample path: the notch gradient (two 14 x 16 products and the block sum) one cycle
after MIX; the block boundary update of section 16.5 at the first sample of a block; the
serial CORDIC (two iterations a cycle, plus a cycle for b) during the block before the one
that uses the coefficient (a block lasts at least 32 cycles); the monitor's capture write
from BLK into its transform RAM; the transform, power, averaging and detector passes between
captures (at most N (L + 1) + 8 L + 200 cycles: N/2 * L butterflies of two cycles each on
the RAM's one read and one write port, their four twiddle products on two multipliers in
those two cycles, a drain of 8 cycles between stages, one power pass of N + 8 cycles whose
squares use the same two multipliers, four divisions); the jamming energy two cycles after an output window completes.

The input histogram is fed from IN, the blanking counter from BLK. Latency from the accepting
edge of the sample that completes a word to the FIFO write edge: 10 sample cycles, with or
without notches; then 3 to 4 core cycles to ``word_valid_o`` (the last through the output
register). RAMs: two ``acg_ram_1r1w`` of
``CFG.fe_max_decim`` words (coefficients P * 12 bits, history P * 20 bits), and the three
monitor RAMs of section 2. The history RAM is written (row of sample n
at e4) in the cycle in which the next sample's row is read; the rows differ because D >= 4
makes consecutive samples use different rows, and a row is read again only D samples later.
The time tag captured at e0 is held in one register until the word's first output reaches PK
(9 cycles); the next capture comes at least 8 * D >= 32 cycles later.

15. Assertions
--------------

Each module ends with concurrent assertions (Verilator checks them in every test):

* ``acg_fe``: the time tag register is not captured again before the word that owns it has
  taken it, and a word never starts without a captured tag.
* ``acg_fe_cdc``: ``word_ready_i`` is high whenever ``word_valid_o`` is high; each core-side
  output register holds its word or beat until it is taken.
* ``acg_fe_intf``: the host and the dump never read the monitor's result RAM in one cycle.
* ``acg_fe_regs``: ``ready`` only while the request is valid, for one cycle per access;
  coefficient accesses only while disabled; the access state is known.
* ``acg_fe_unpack``: the branch row stays within 0 .. D-1 and D within its range while
  running; an update is taken only when none is in flight, and completes only when one is.
* ``acg_fe_blank``: the window is 0 .. 4 while running; the moving sum stays within 0 .. 480.
* ``acg_fe_mix``: the rounded mixer outputs stay within +-361, and within +-169 (mixer on)
  or +-120 (bypass) for an input that is a multiple of 256 (no notch engaged).
* ``acg_fe_notch``: the coefficient is ready (its CORDIC finished) before the block that uses
  it starts; the state of a disengaged notch is 0; the clamped output stays within 14 bits.
* ``acg_fe_mon``: a capture never starts while the transform of the previous one is running;
  the RAM read and write addresses of a butterfly stage differ from the words in flight; the
  averaging count stays within its group.
* ``acg_fe_det``: at most four entries, in decreasing power; the divider is free when a
  ratio starts; a decision is taken only when the previous one has been applied.
* ``acg_fe_jam``: the window energy stays below 2**25.
* ``acg_fe_dump``: the crossing FIFO write is held while it is full (never dropped); a dump
  never starts while one is running.
* ``acg_fe_fir``: the history RAM row written and the row read in one cycle differ; sample
  rows are within 0 .. D-1; a block has a first and a last sample that differ; no host
  coefficient access while running.
* ``acg_fe_requant``: filter outputs stay within +-2**29; 2-bit codes have mag[1:0] = 0.
* ``acg_fe_agc``: the window is not 0 and the position stays inside it while running; no
  sample arrives in the first cycle of a stream (the clear).
* ``acg_fe_pack``: a word is offered before the next one completes; the FIFO write valid is
  known.
* ``acg_timebase``: ``ready`` only while the request is valid; the synchronized strobe is
  known.

The asynchronous FIFO (``acg_fifo_async``) carries its own pointer and handshake assertions.

Simulation note: a testbench wrapper must not let the design see a rising clock edge before
the test drives the resets (the simulator's random initial state can start a clock input
high, which it takes as an edge at time 0 with random register contents).

16. Notch filters
-----------------

16.1 Place, format and bypass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cascade of NN = ``CFG.fe_notches`` notch filters (0 .. 4; main 2, small 1) sits between
pulse blanking and the IF mixer. All cascade values are complex pairs of 14-bit signed
integers (-8192 .. 8191) with F = 8 fractional bits (a level of 1 is 256). The cascade input
is ``u_0[n] = (256 * xI[n], 256 * xQ[n])`` with (xI, xQ) the blanked levels of section 6
(``|u_0| <= 3840`` per component); notch j (j = 0 .. NN-1) maps ``u_j`` to ``u_{j+1}``; the
mixer input is ``z = u_NN`` (section 7). A notch that is not engaged passes its input unchanged
(``u_{j+1}[n] = u_j[n]``). With NN = 0, or with every notch disengaged (the state at reset
and, unless a notch is forced, at stream start), ``z = 256 * x`` and the conditioner's output is
bit-identical to the path without notches.

Headroom: a 14-bit value holds +-32 levels, twice the largest 4-bit level (15) and ten times
the largest 2-bit level (3); a notch output beyond that is clamped (section 16.3).

16.2 Notch blocks
~~~~~~~~~~~~~~~~~

Notch control works on *blocks* of B = 32 accepted samples: block k holds samples
32k .. 32k + 31, counted from the stream start (section 4). For each notch j and block k the
state is: E (engaged), TH (32-bit frequency word), PEND (32-bit step to add at the next block
boundary), the hysteresis counters ENGC and RELC (4 bits each) and the applied host values
MODE, FREQ, TRACK, K and STEP (sections 16.6 and 17.6). The coefficient, E and TH are constant
within a block.

16.3 Arithmetic of an engaged notch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The notch is the first-order complex notch ``H(z) = (1 - a z^-1) / (1 - rho a z^-1)`` with
``a = exp(j 2 pi TH / 2**32)`` and pole contraction ``rho = 1 - 2**-K``: a zero on the unit
circle at the frequency ``TH * 81.84 MHz / 2**32`` (the convention of ``NCO_FREQ``: a tone
``exp(+j 2 pi f t)`` at f is removed when TH = f * 2**32 / 81.84 MHz) and a pole just inside it.

Coefficients, for block k (K from ``NOTCH_CFG.K``, 2 .. 12)::

    (aI, aQ) = CS(TH)                        # section 16.4, 18-bit signed, 1.0 = 65536
    bI = aI - (aI >>> K)                     # rho * a, flooring shift
    bQ = aQ - (aQ >>> K)

For sample n of block k, with ``u = u_j`` the notch input, ``u[n-1]`` the notch input of the
previous accepted sample (engaged or not; ``u[-1] = 0`` at stream start) and ``v[n-1]`` the
notch output of sample n-1 if the notch was engaged for sample n-1, else 0::

    pI = aI * uI[n-1] - aQ * uQ[n-1]         # a * u[n-1], exact, |p| < 2**31
    pQ = aI * uQ[n-1] + aQ * uI[n-1]
    qI = bI * vI[n-1] - bQ * vQ[n-1]         # rho a * v[n-1], exact, |q| < 2**31
    qQ = bI * vQ[n-1] + bQ * vI[n-1]
    sI = uI[n] * 2**16 - pI + qI             # |s| < 2**32 (34-bit signed)
    sQ = uQ[n] * 2**16 - pQ + qQ
    tI = (sI + 2**15) >>> 16                 # one rounding, half up
    tQ = (sQ + 2**15) >>> 16
    vI[n] = min(max(tI, -8192), 8191)        # clamp to 14 bits
    vQ[n] = min(max(tQ, -8192), 8191)
    sat[n] = (vI[n] != tI) or (vQ[n] != tQ)

The notch output is ``u_{j+1}[n] = v[n]``. ``CNT_NSAT`` counts the samples n for which sat[n]
is 1 in at least one notch (one count per sample) and each such sample raises the NSAT cause
(section 19). The state v of a notch that is not engaged is 0, so an engaging notch starts
from ``v[n-1] = 0`` and the previous input.

Steady state: with a constant TH the response at the zero is 0 to the precision of CS
(section 16.4: the zero sits up to 1.6 kHz from TH, which frequency tracking closes, and
``|a|`` departs from 1 by up to 1.24 * 2**-15, which limits the depth of the zero to about
``1.24 * 2**(K-15)``, -40 dB at K = 8); the notch's 3-dB width is about
``2**-K * 81.84 MHz / pi`` (K = 8: 100 kHz) and it removes about ``2**-(K+1)`` of a white
input's power.

16.4 Coefficient generation CS(TH)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rotation CORDIC of 16 iterations on the 18-bit phase ``p = TH[31:14]`` (a full turn is
2**18)::

    qd = ((p + 2**15) >> 16) mod 4           # nearest quarter turn
    z  = ((p - qd * 2**16 + 2**17) mod 2**18) - 2**17      # -2**15 <= z < 2**15 (+-45 deg)
    (x, y) = (C, 0), (0, C), (-C, 0), (0, -C)  for qd = 0, 1, 2, 3;  C = 159188
    for i = 0 .. 15:
        if z >= 0:  (x, y, z) = (x - (y >>> i), y + (x >>> i), z - T[i])
        else:       (x, y, z) = (x + (y >>> i), y - (x >>> i), z + T[i])
    aI = (x + 2) >>> 2
    aQ = (y + 2) >>> 2

``C = round(2**18 / prod_{i=0..15} sqrt(1 + 2**-2i))`` and
``T[i] = round(2**18 * atan(2**-i) / (2 pi))``::

    T = 32768 19344 10221 5188 2604 1303 652 326 163 81 41 20 10 5 3 1

x and y stay within +-2**19 (21-bit signed), z within +-2**16; aI and aQ are within
-65540 .. 65540 (18-bit signed). Precision, the largest errors of this algorithm over 20,000
random words (the truncated shifts of 16 iterations and the rounded angle table; the reference
model's self-check holds it to 2**-14 and 2**-15 turn): ``|a|`` = 1 within 1.24 * 2**-15, the
angle of a within 2.6 * 2**-17 turn of TH (1.6 kHz at 81.84 MHz). The RTL computes CS serially
(two iterations a cycle) while the previous block runs (section 16.5 fixes when).

16.5 Frequency tracking (block sign LMS)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each sample n of a block in which the notch is engaged, with u = u_j and v of section
16.3::

    g[n] = vQ[n] * uI[n] - vI[n] * uQ[n]     # Im(v[n] * conj(u[n])), exact, |g| <= 2**27

``G_k`` is the sum of g over the 32 samples of block k (``|G| <= 2**32``, 34-bit signed) and
``d_k`` its sign (+1, 0 or -1). ``g`` has the sign of the gradient of the residual tone power
with respect to the notch frequency, reversed. With ``y = u - v``, the part of the input that
the notch removes (a one-pole band-pass at TH of gain 1 at its centre),
``Im(v conj(u)) = -Im(y conj(u))``:

* a tone ``A exp(j w n)`` at angular offset ``delta = 2 pi (TH - f) / 2**32`` from the zero
  gives ``|A|**2 Im(H(w))``, about ``-|A|**2 delta c / (c**2 + delta**2)`` with
  ``c = 2**-K``: the sign of -delta, so adding ``d * 2**STEP`` to TH moves the zero onto the
  tone and keeps it on a swept tone;
* white noise adds nothing on average (the band-pass has no delay-free term) and little
  variance (y holds about ``2**-(K+1)`` of its power);
* a second signal at angular distance D from the zero (another tone, a quantizer harmonic)
  adds about ``|A2|**2 c / D`` of its power, which holds the zero at about
  ``c**2 |A2|**2 / (D |A|**2)`` from the tone (K = 8, a tone 6 dB weaker 2.2 MHz away:
  0.3 kHz, a residual of about -45 dB).

The frequency word moves by at most ``2**STEP`` per block of 32 samples (0.391 us): STEP = 12
is 4096 words, 78.0 Hz per block, 200 kHz per ms.

Block boundary: at the first sample of block k+1 the state of every notch is updated from the
state of block k, in this order:

1. Tracking::

       TH'   = (TH_k + PEND_k) mod 2**32
       PEND' = d_k * 2**STEP_k   if E_k = 1 and TRACK_k = 1,  else 0    (mod 2**32)
       E'    = E_k

   (STEP_k, TRACK_k: values in effect for block k). The step of block k thus reaches TH at
   block k+2: ``TH_{k+2} = TH_{k+1} + d_k * 2**STEP``.

2. Host effects scheduled for block k+1 (an applied update, section 16.6).

3. A monitor decision scheduled for block k+1 (section 17.7).

The result is the state of block k+1. The hardware needs ``d_k`` only at the boundary of
block k+2 and computes the coefficient of block k+1 during block k; a host or monitor load of
TH is therefore always scheduled one block ahead (sections 16.6 and 17.7).

Stream start (block 0): for each notch, TH = FREQ, PEND = 0, ENGC = RELC = 0, and E = 1 if
MODE = FORCE, else 0, from the host registers (which the working copy follows while the port
is disabled); the coefficient of block 0 is CS(FREQ) with the host K, also when the stream
before ended with another TH. ``NOTCH_STAT``, ``NOTCH_THETA`` and ``INTF_STAT.ENGAGED`` show
the current block's state: after a stream stop the state of the stream's last block, from the
next stream start (``CTRL.EN`` written 1) this stream-start state, from each block boundary
the new block's (section 12.2).

16.6 Host control and updates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per notch j: ``NOTCH_CTRL_j.MODE`` (0 OFF, 1 FORCE, 2 AUTO), ``NOTCH_CTRL_j.TRACK`` and
``NOTCH_FREQ_j``; per port: ``NOTCH_CFG`` (K, STEP), ``ENG_RATIO``, ``REL_RATIO``,
``HYST_CNT``. These are *dynamic* registers (section 12.3): the datapath uses a working copy
that follows the host registers while the port is disabled, and while the port runs takes
them in the ``CMD.APPLY`` snapshot of sample n0 together with the other dynamic registers.
The snapshot's notch values take effect at block ``k_h = floor(n0 / 32) + 2`` (step 2 of the
boundary update entering k_h); until then the previous values apply. Effects per notch, with
MODE_old and FREQ_old the values in effect for block k_h - 1:

* MODE = OFF: E' = 0, PEND' = 0.
* MODE = FORCE: if MODE_old != FORCE or FREQ != FREQ_old: E' = 1, TH' = FREQ, PEND' = 0;
  otherwise no change (a forced notch keeps its tracked TH across unrelated updates).
* MODE = AUTO: if MODE_old != AUTO: E' = 0, PEND' = 0; otherwise no change.
* ENGC and RELC are set to 0 if MODE != MODE_old.
* TRACK, K, STEP, the ratios and counts are used from block k_h on (K for the coefficient of
  block k_h, STEP and TRACK for the step computed at the end of block k_h).

``APPLY_BUSY`` (section 12.3) now clears when both the output that first uses the new GAIN has
been requantized and block k_h has started (its first sample has reached the notch cascade); an
APPLY written meanwhile is held as before. A write of MODE = 3 answers err = 1 and keeps the
old value, as does K outside 2 .. 12 or STEP outside 0 .. 24 (section 12.1).

17. Spectrum monitor
--------------------

17.1 Capture
~~~~~~~~~~~~

The monitor runs while ``MON_CTRL.EN`` = 1 (static) and the port is enabled. N =
``CFG.fe_mon_points`` (main 256, small 64; 16 .. 1024), L = log2 N. It takes the blanked
levels (xI, xQ) of section 6, before the notch cascade, so a notch that engages does not
change what the monitor sees. Capture c (c = 0, 1, 2, ...) holds the N consecutive samples
``x_c[i] = x[c * R + i]``, i = 0 .. N-1, with R = ``MON_INT.R`` (static; a multiple of 32,
``2 N (L + 2) + 512 <= R <= 2**24 - 32``, main at least 5,632, small at least 1,536; the
bound leaves
the hardware at least R - N sample cycles to transform the capture, more than it needs,
before the next one starts).

17.2 Transform
~~~~~~~~~~~~~~

Radix-2 decimation in time, computed in place in a RAM of N complex words (XW-bit signed I
and Q, below), with this exact integer arithmetic. Input: ``X^0[bitrev_L(i)] = x_c[i]`` (the sample
written at the bit-reversed address). Stage s = 1 .. L, with h = 2**(s-1): for every group
base g = 0, 2h, 4h, ... and every j = 0 .. h-1, with ``m = j * N / (2h)``, the butterfly on
A = X^{s-1}[g + j], B = X^{s-1}[g + j + h]::

    C = COSN[m],  S = SINN[m]                # twiddle W = (C - j S) / 127
    TI = C * BI + S * BQ                     # W * B, exact
    TQ = C * BQ - S * BI
    X^s[g + j]     = ((127 * AI + TI + 64) >>> 7, (127 * AQ + TQ + 64) >>> 7)
    X^s[g + j + h] = ((127 * AI - TI + 64) >>> 7, (127 * AQ - TQ + 64) >>> 7)

Both outputs of a butterfly carry the same gain 127/128 (A is scaled by 127 like the twiddle),
so ``X[k] = X^L[k]`` is ``(127/128)**L * sum_i x_c[i] * exp(-j 2 pi k i / N)`` up to the
rounding, in natural order. There is no other scaling: each stage at most doubles the
magnitude (bound ``M_s <= 1.99 M_{s-1} + 0.71`` from ``M_0 = 15 sqrt 2``), so every component
stays within +-21,400 (16-bit signed) for N <= 1024.

Widths. With input levels of at most 15 (``CFG.smp_bits`` = 4) the bound gives ``M_L <
2**(L+5)`` for every L from 4 to 10 (L = 8: 5,393; L = 10: 21,359); with levels of at most 3
(``CFG.smp_bits`` = 2, the 2-bit format only: ``M_0 = 3 sqrt 2``) ``M_L < 2**(L+3)`` (L = 6:
307). Every component of every stage is at most M_L in magnitude (M_s grows with s), so the
transform RAM holds components of XW = L + 6 bits (L + 4 when ``CFG.smp_bits`` = 2), signed:
main 14, small 10 bits. A constant input at the largest level reaches
``N * 15 sqrt 2 * (127/128)**L``, close to M_L (L = 8: 5,100 of 5,393), so one bit fewer
would not hold it (the model's self-check runs these bounds for N = 16 .. 1024 and both level
sets). The butterfly's twiddle products are exact in XW + 9 bits; the RTL forms the four of a
butterfly on two multipliers of XW x XW bits in two cycles (C BI and S BQ, then C BQ and S BI).

Twiddle table: ``COSN[m] = floor(127 * cos(2 pi m / N) + 0.5)``,
``SINN[m] = floor(127 * sin(2 pi m / N) + 0.5)``, m = 0 .. N/2 - 1. No argument gives an exact
tie (the closest is 0.001 away for N = 1024). For N <= 256 the table is the mixer's:
``COSN[m] = COS[m * 256 / N]``, ``SINN[m] = SIN[m * 256 / N]`` from Q[0 .. 64] of section 7.
For N = 512 and 1024 the quarter table ``QN[i] = floor(127 * cos(2 pi i / N) + 0.5)``,
i = 0 .. N/4, takes the place of Q with the same quadrant rule (index k of an N-point circle,
quad = k / (N/4)); the RTL computes it at elaboration from this formula.

A tone ``A exp(+j 2 pi f t)`` appears at bin ``k = f * N / 81.84 MHz`` (mod N); bins
k >= N/2 are negative frequencies ``(k - N) * 81.84 MHz / N``. There is no window.

17.3 Power and averaging
~~~~~~~~~~~~~~~~~~~~~~~~

``|X[k]|^2 = XI[k]^2 + XQ[k]^2`` (exact, < 2**29; at most ``M_L**2``, below 2**PW with
PW = 2 L + 9, or 2 L + 5 when ``CFG.smp_bits`` = 2: main 25, small 17 bits). M = 2**AVG
captures (``MON_CTRL.AVG``, 0 .. 4, static) form group g (captures gM .. gM + M - 1)::

    ACC[k] = sum over the group's captures of |X_c[k]|^2          # < 2**33, < 2**(PW+4)
    P[k]   = ACC[k] >> AVG                                        # < 2**29, < 2**PW

The RTL squares XI and XQ on the transform's two multipliers and holds ACC in PW + 4 bits and
P in PW bits (the result RAM, the detector's entries and sums); registers and records carry P
and FLOOR zero-extended in their 29-bit fields.

The group completes with its last capture c = gM + M - 1. ``MON_CNT`` counts completed groups
since stream start (32 bits, wraps). The group's P is written to the result RAM, which
``MON_BIN`` reads (``MON_IDX`` selects the bin) and the spectrum dump sends (section 20),
except while a dump is reading it (section 20): then P of that group is not stored and
``MON_RES_CNT``, the number of the group held in the result RAM, keeps its value. The
detector (section 17.4) always runs. Results are visible to the host before sample
(c + 1) * R is accepted.

17.4 Detector
~~~~~~~~~~~~~

On the group's P[0 .. N-1]:

* Local maximum: bin k with ``P[k] > P[(k-1) mod N]`` and ``P[k] >= P[(k+1) mod N]`` (of two
  equal neighbouring peak bins the lower index is the maximum; a flat spectrum has none).
  The DC bin is not excluded.
* Reported entries: the up to four local maxima of largest P, in decreasing P, equal P in
  increasing k. NUM = their number (0 .. 4); entry i has bin ``BIN_i`` and power ``PK_i``.
* Floor: ``FLOOR = (sum_k P[k] - sum_{i<NUM} PK_i) >> L`` (the mean with the reported peaks
  counted as 0; the sum < 2**39). A tone's leakage bins next to its peak stay in the floor.
* Ratio of entry i: ``RATIO_i = min(floor(16 * PK_i / FLOOR), 65535)`` if FLOOR > 0, else
  65535 (a local maximum has PK > 0). Unsigned fixed point with 4 fractional bits (16 = ratio
  1). The RTL uses an iterative divider (no divide operator).
* Detected: ``RATIO_i >= DET_RATIO`` (static, 16 bits, same format). The group raises the
  DETECT cause (section 19) if at least one entry is detected.

Registers: ``DET_STAT`` (NUM, NDET = number of detected entries), ``DET0 .. DET3`` (BIN,
VALID = i < NUM, DETECTED, RATIO; entries i >= NUM read BIN 0, RATIO 0), ``DET_FLOOR``.
They change together when a group completes and are set to 0 at stream start.

Resolution: bins are 81.84 MHz / N apart (main 319.7 kHz, small 1.279 MHz). Two tones are
reported as two entries when their peaks are separate local maxima, which needs their bins at
least two apart: of two adjacent bins at most one is a local maximum. Tones 1 MHz apart are
3.1 bins apart in the main configuration; in the smallest they are 0.78 bin apart (1.5 and
2.5 MHz fall in bins 1 and 2) and give at most one entry.

17.5 Bin of a notch
~~~~~~~~~~~~~~~~~~~

A notch's bin is ``b = ((TH + 2**(31-L)) mod 2**32) >> (32 - L)`` (0 .. N-1, the nearest bin).
Entry i is *near* the notch if ``(BIN_i - b) mod N`` is N-1, 0 or 1. The frequency word of
bin k is ``k * 2**(32-L)`` (as a 32-bit word; bins k >= N/2 give the negative frequency).

17.6 Automatic engage and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only notches in MODE AUTO are engaged and released by the monitor; the thresholds are
``ENG_RATIO`` and ``REL_RATIO`` (16 bits, ratio format of section 17.4; REL_RATIO should be
below ENG_RATIO) and the counts ``HYST_CNT.ENG_CNT`` and ``REL_CNT`` (1 .. 15), all dynamic.

17.7 Decision
~~~~~~~~~~~~~

When group g completes with capture c, its decision is made at the block boundary
``k_t = (c + 1) * R / 32`` and scheduled for block ``k_t + 1`` (step 3 of section 16.5). It
uses the entries of the group and, for each notch j, the state of block k_t + 1 after steps 1
and 2 (E', TH', MODE, ratios and counts in effect for block k_t + 1), b_j from
that TH'. Notches are processed in order of j.

Release, for each notch j with MODE = AUTO and E' = 1:

* ``ratio_j`` = RATIO of the first entry (in entry order) near notch j; 0 if there is none.
* If ``ratio_j < REL_RATIO``: RELC = min(RELC + 1, 15), else RELC = 0.
* If RELC >= REL_CNT: the notch releases: E' = 0, PEND' = 0, RELC = 0, ENGC = 0; RELEASE
  cause.

Engage: an entry is *claimed* if it is near a notch that is engaged (E' = 1) after the release
step, whatever its mode. For each notch j with MODE = AUTO and E' = 0 that did not release in
this decision:

* the candidate is the first entry (in entry order) with ``RATIO >= ENG_RATIO`` that is not
  claimed and not taken by a lower-numbered notch in this decision;
* if there is a candidate: it is taken by notch j; ENGC = min(ENGC + 1, 15); if
  ENGC >= ENG_CNT the notch engages: E' = 1, TH' = ``BIN * 2**(32-L)`` of the candidate,
  PEND' = 0, ENGC = 0, RELC = 0; ENGAGE cause;
* if there is none: ENGC = 0.

A notch that engages tracks from the bin frequency (TRACK = 1); the bin is at most half a bin
(N = 256: 160 kHz) from the tone, which the tracking closes at up to 2**STEP per block.

17.8 Size of the interference units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by a generic Yosys synthesis of ``acg_fe`` alone in the smallest configuration, with
the ASAP7 RAM mapping and the RAM macros as black boxes, hierarchy kept (cells of Yosys's
internal gate library, per module; one run each, on the tree before and after the changes of
sections 17.2, 17.3 and 18 and the RAM padding of section 2)::

    yosys -p "read_slang --keep-hierarchy -DACG_ASAP7 -DACG_CFG=acg_pkg::ACG_CFG_SMALL
      -Irtl/common -f rtl/common/common.f -f rtl/fe/fe.f -f rtl/common/tech/asap7/asap7.f
      -f rtl/common/tech/asap7/models/models.f --blackboxed-module <m> (each macro m of
      ACG_MACROS in syn/config.mk) --top acg_fe -G CFG=acg_pkg::ACG_CFG_SMALL;
      synth -top acg_fe; stat"

================================================ ======== ========
Module (smallest configuration)                  before   after
================================================ ======== ========
``acg_fe_mon`` without its RAMs                  8,401    3,098
its three ``acg_ram_1r1w`` (flops; after: the    18,135   201
read-data logic of three fakeregfile_128x64)
``acg_fe_det``                                   5,389    3,747
``acg_fe_jam``                                   4,219    2,410
``acg_fe_iregs``                                 1,706    1,723
``acg_fe_dump``                                  651      649
spectrum-dump ``acg_fifo_async``                 1,346    1,346
``acg_fe`` own logic (after: the core-side       21       287
output registers of section 3)
``acg_fe_notch`` and ``acg_fe_nctl`` (unchanged) 23,295   23,295
interference units together                      63,142   36,469
``acg_fe`` whole                                 107,120  80,680
flops of ``acg_fe``                              15,848   9,862
RAM macros of ``acg_fe``                         4        7
================================================ ======== ========

The monitor's cut comes from its RAMs (padded onto one 128-word macro each instead of 6,080
bits of flops), the narrower components and powers (sections 17.2 and 17.3) and the four
twiddle multipliers and two squarers replaced by two shared multipliers; the detector's from
the narrower powers; the jamming indicator's from the 2-bit bins (section 18). The transform
still takes two cycles a butterfly, so the processing time of section 14 and the minimum
repetition interval (``2 N (L + 2) + 512``: main 5,632, small 1,536 sample cycles, section
17.1 and ``MON_INT``) are unchanged. The rest of ``acg_fe`` is unchanged; with the largest
parts being the notch (21,261 cells), the filter (15,952) and its coefficient RAM in flops
(9,709), the front end stays above the smallest configuration's guide of 25,000 cells
(known-issues chapter). The layout flow's synthesis of the same two trees (``make synth
SYN_CFG=small SYN_UNITS=fe SYN_CORES=2``, ``acg_fe`` flattened, ASAP7 cells, one run each):
127,111 cells, 14,767 flops, 4 RAM macros, 16,998.8 um2 before; 86,745 cells, 8,520 flops,
7 RAM macros, 12,420.9 um2 after.

18. Wideband jamming indicator
------------------------------

Runs while ``JAM_CTRL.EN`` = 1 (static). At each completed output-histogram window (section
11), with H[c][m] the window's counts::

    E = sum over c = 0, 1 and m = 0 .. 7 of H[c][m] * (2 * m' + 1)**2
        m' = m (4-bit stored code) or m >> 2 (2-bit stored code: levels 1 and 3)

the in-band power of the window in stored-level units (E < 2**25). The first window of a
stream sets ``REF = E`` and is not compared. Each later window::

    over = 16 * E > REF * JAM_CTRL.RATIO          # RATIO: 8 bits, 4 fractional (0x20 = 2.0)
    if over:  JAM_NOW = 1, JAM cause; REF unchanged
    else:     JAM_NOW = 0, REF = REF + ((E - REF) >>> JAM_CTRL.TC)   # signed, flooring

TC = 0 .. 15 (REF follows the clean windows with time constant 2**TC windows). ``JAM_E`` is
E of the last window, ``JAM_REF`` the REF after it, ``INTF_STAT.JAM_NOW`` the last window's
over; the sticky flag is ``INTF_CAUSE.JAM``. At stream start REF, JAM_E and JAM_NOW are 0 and
the next window is a first window. The power is measured after requantization: a host gain
change moves E and should be followed by a stream restart or tolerated as a jump. With 2-bit
stored codes only the magnitude codes 0 and 4 occur (section 9), so the RTL sums the four bins
m = 0 and 4 of I and Q; the other twelve are 0 (asserted).

19. Interference status and interrupt
-------------------------------------

Causes (``INTF_CAUSE``, W1C, sticky, reset 0; set by the event whether or not it is masked):

====== ======= ===============================================================
Bit    Cause   Event
====== ======= ===============================================================
[0]    ENGAGE  a notch engaged in a monitor decision
[1]    RELEASE a notch released in a monitor decision
[2]    DETECT  a completed group with at least one detected entry
[3]    JAM     an output window over the jamming threshold (the sticky jamming flag)
[4]    NSAT    a sample saturated in a notch
====== ======= ===============================================================

``intf_evt_o`` is a one-cycle pulse in each cycle in which at least one cause event occurs
whose ``INTF_MASK`` bit is 1 (reset 0x1F); it sets ``IRQ_STATUS.FE_INTF[p]``
(``acg_pkg::IRQB_FE_INTF + p``, error group, with the interrupt controller's enable and
write-one-to-clear). Clearing ``INTF_CAUSE`` does not clear IRQ_STATUS and the other way
round. A write of 1 to a cause bit in the cycle of a new event of that cause leaves it set.

Status per port: ``INTF_STAT`` (ENGAGED: bit j = E of notch j in the current block; JAM_NOW;
DUMP_BUSY; NOTCHES = NN; L), ``NOTCH_STAT_j`` (E, MODE in effect, ENGC, RELC and bin b of
the current block: a decision made at block k_t shows from block k_t + 1, its counters with
its E and TH), ``NOTCH_THETA_j`` (TH of the current block), ``DET_*``, ``JAM_E``, ``JAM_REF``,
``CNT_NSAT``. "Current block" values change at block boundaries (and at the stream start,
section 16.5) and are read without coherence.

20. Spectrum dump
-----------------

``CMD.DUMP`` (write 1) requests one dump: the next group to complete while the port runs is
dumped (a DUMP written while a dump is pending or in progress is merged into it). The group's
P is written to the result RAM, then the dump sequencer reads it, and until its last bin is
read the result RAM is not written again (later groups update only the detector, section
17.3). ``INTF_STAT.DUMP_BUSY`` is 1 from the command until the last beat has been written into
the crossing FIFO. ``DUMP_CNT`` counts completed dumps (32 bits; its low 8 bits are the next
dump's DUMP_ID; it increments when a dump's last beat is written). A stream stop ends a dump
after the record being written (a record is always written whole); its later records are not
sent, a pending DUMP is dropped, and DUMP_CNT does not count it.

A dump is ``max(1, N / 32)`` spectrum records (format chapter, section *Spectrum records*),
record r holding bins 32r .. 32r + 31 (N = 16: one record of bins 0 .. 15), 4 bins per beat.
The sequencer writes the beats in order into a 4-deep ``acg_fifo_async`` (130-bit entries:
data and last) into the core domain, one per sample cycle while the FIFO has room (it waits
when full; the core side drains faster than it fills). The FIFO's read side feeds the port's
output register (section 3): a beat is on ``spec_o`` one core cycle after the FIFO presents
it, and ``spec_ready_i`` advances the FIFO's read pointer in the cycle the merger takes the
register's beat, so a waiting record passes at one beat a core cycle. The merger's ready is a
decode of its state and port-select registers (one port at a time, asserted), so the port's
core-domain logic starts and ends at flops. In the core domain a spectrum-record
merger (``acg_sbuf_spec`` in rtl/sbuf, specified here) takes whole records from the ports in
round-robin order, holds one record, and forwards it on ring 3 (RING_SNAP) on consecutive
core cycles, starting only while snapshot capture has no record coming (state idle, done, or
waiting for the time-capture strobe: its next record is then at least 54 core cycles away,
more than a spectrum record's 9 beats); snapshot records never wait. A spectrum record
dropped at DMA staging raises REC_DROP like any record and is not counted in a snapshot's
DROPS.

21. Verification status
-----------------------

Run on this RTL: Verilator ``--lint-only -Wall`` and slang, both shipped configurations
(through a wrapper holding ``acg_fe`` and ``acg_timebase``), and the Yosys elaboration check
(no latch, loop, undriven or multiply driven net). Two Verilator warnings remain, both
waived at the project level: unused parameters of ``acg_pkg``, and SYNCASYNCNET on the two
resets, which Verilator reports because the ``disable iff`` of the assertions (here and in
the common cells) reads them besides their use as asynchronous resets. The unit test is
``dv/tests/test_fe.py`` (model
``dv/acg_model/fe.py``, written from this chapter).

Sections 16 .. 20 (notch filters, spectrum monitor, jamming indicator, interference status,
spectrum dump) are the specification of the interference features; the reference model
(``dv/acg_model/fe_intf.py``) and their unit cases in ``dv/tests/fe/`` are written from them.
Built to them: ``acg_fe_notch`` and ``acg_fe_nctl`` (notch cascade and its block control),
``acg_fe_mon`` and ``acg_fe_det`` (monitor and detector), ``acg_fe_jam``, ``acg_fe_iregs``
(registers), ``acg_fe_dump`` with its crossing FIFO (in ``acg_fe_cdc``), all inside
``acg_fe_intf`` but the FIFO, and, in rtl/sbuf, ``acg_sbuf_spec`` (the ring-3 merger).
Lint (both configurations) and the elaboration check cover them.
Narrowband interference (``make test``, test_fe, both configurations): a 100 kHz BPSK carrier
30 dB over the noise of its 200 kHz main lobe (``Bpsk`` of the signal model, checked against
its definition by test_bpsk_generator); fe_bpsk_mon reads the spectrum through ``MON_BIN`` and
the detector registers bit-exact and finds the strongest entry in a main-lobe bin, detected
(ratio 140.7 main, 68.6 smallest, ``DET_RATIO`` 16); fe_bpsk_notch engages notch 0 in AUTO
(K 6, STEP 15), words bit-exact, no notch saturation; the main-lobe suppression of one notch,
printed as FE_BPSK_NOTCH and not a target, is 19.3 dB in both configurations (last 8,192 of
34,000 samples, after tracking from the bin frequency). Which unit
cases pass on this RTL, what fails and what was not run is in the known-issues chapter.
