Front-end conditioner and sample time base
==========================================

This chapter specifies the front-end conditioner (``acg_fe``, one instance per RF port) and
the sample time base (``acg_timebase``, one instance) bit-exactly. The reference model and
the unit testbench are written from this chapter, not from the RTL; where the RTL and this
chapter differ, the RTL is wrong.

Both units run in the sample clock domain (81.84 MHz). The conditioner's output crosses into
the core clock domain through an asynchronous FIFO inside ``acg_fe``.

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
3. IF translation: multiply by ``exp(-j * phase)`` from a 32-bit phase accumulator and a
   256-entry sin/cos table (or bypass for zero IF).
4. Polyphase decimating FIR: decimation factor D (4 .. ``CFG.fe_max_decim``), P * D taps with
   P = ``CFG.fe_taps_per_phase``; only the kept outputs are computed (one output every D
   accepted samples).
5. Requantization to the stored width with gain and shift, with saturation counts.
6. AGC histograms of the input and the output magnitude codes, double-buffered.
7. Packing of eight output samples into one ``acg_pkg::acg_sword_t`` with a time tag and a
   discontinuity flag, written into the asynchronous FIFO; a word that finds the FIFO full is
   dropped and counted.

The decimation brings the 81.84 Msps input to a small multiple of the chip rate for the
correlators (Eerola, Design and Silicon Area Optimization of Time-Domain GNSS Receiver
Baseband Architectures, section 4.3.5): D = 4 gives 20.46 Msps (GPS L5 / Galileo E5a,
2 samples per chip), D = 20 gives 4.092 Msps (GPS L1 C/A / Galileo E1, 4 samples per chip of
1.023 Mcps). Every integer D from 4 to ``CFG.fe_max_decim`` (32 in both shipped
configurations) is supported.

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
================================ ============ ============ ===================================

Elaboration checks (``acg_fe``): ``acg_pkg::cfg_ok(CFG)``, 1 <= P <= 16,
4 <= ``CFG.fe_max_decim`` <= 32. The coefficient window below relies on the last two.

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
core_clk_i           in     logic                      core clock
core_rst_ni          in     logic                      core-domain reset, active low, async
word_valid_o         out    logic                      FIFO read side: a word is available
word_o               out    ``acg_pkg::acg_sword_t``   the word (first-word fall-through)
word_ready_i         in     logic                      the sample buffer takes the word
==================== ====== ========================== ==========================================

``word_ready_i`` must be high whenever ``word_valid_o`` is high (the sample buffer never
back-pressures); an assertion checks it. The two resets must overlap (the asynchronous FIFO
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

Mixer, with c = COS[k], s = SIN[k] and (xI, xQ) after blanking:

* ``CTRL.MIX_EN`` = 1::

      vI = xI * c + xQ * s                 # |vI| <= 2700
      vQ = xQ * c - xI * s
      yI = (vI + 8) >>> 4                  # round half up, |yI| <= 169
      yQ = (vQ + 8) >>> 4

* ``CTRL.MIX_EN`` = 0 (bypass): ``yI = 8 * xI``, ``yQ = 8 * xQ`` (|y| <= 120), the same scale
  as c = 128, s = 0.

The mixer output y is 9-bit signed (range -255 .. 255, reached values +-169). The phase
accumulator advances for every accepted sample in both modes.

8. Polyphase decimating FIR
---------------------------

Coefficients h[m], m = 0 .. P*D - 1, are 12-bit two's complement integers (-2048 .. 2047).
Output o (o = 0, 1, 2, ...) is produced when sample ``n_o = o * D + D - 1`` is accepted::

    Y[o] = sum over m = 0 .. P*D-1 of h[m] * y[n_o - m]       (complex y, real h)

with ``y[n] = 0`` for n < 0 (stream start). The sum is exact: |Y| <= 169 * 2048 * 512 <
2**28, held in a 32-bit signed accumulator; there is no rounding inside the filter.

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
FIFO holds 4 words; the core side sees a written word 2 to 3 core cycles later.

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
  ``BLANK_WIN``, ``AGC_IN_WIN``, ``AGC_OUT_WIN``).

Reads have no side effects. Timing: a register access is answered (``ready``) in the cycle
after the request is first seen; a coefficient access in the third cycle. A write takes effect
at the edge that ends the cycle in which the request is first seen.

12.2 Map
~~~~~~~~

====== =========== ==== =========== =======================================================
Offset Name        Type Reset       Fields
====== =========== ==== =========== =======================================================
0x000  CTRL        RW   see below   [0] EN, [1] FMT2, [2] MIX_EN, [3] BLANK_EN
0x004  CMD         WO   -           [0] APPLY, [1] CLR_CNT (write 1; reads 0)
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
0x100  HIST_IN     RO   0           16 words: 0x100 + 0x20 * c + 4 * m holds bin (c, m)
                                    in [15:0] (c = 0 I, 1 Q; m = 0 .. 7)
0x140  HIST_OUT    RO   0           16 words at 0x140 + 0x20 * c + 4 * m, as HIST_IN
0x800  COEF        RW   undefined   coefficient window: 0x800 + 0x40 * r + 4 * p holds
                                    row r, tap p (r < ``CFG.fe_max_decim``, p < P) as
                                    [11:0], read sign-extended to 32 bits
====== =========== ==== =========== =======================================================

Every other offset answers err = 1, including COEF offsets with p >= P or r >=
``CFG.fe_max_decim``.

CTRL: reset value EN = 0, FMT2 = 1 if ``CFG.smp_bits`` = 2 else 0, MIX_EN = 0, BLANK_EN = 0
(0x0000_0000 main, 0x0000_0002 small). FMT2 = 1 selects the 2-bit input format; in a
configuration with ``CFG.smp_bits`` = 2 it is read-only 1. FMT2, MIX_EN and BLANK_EN are
static: a CTRL write while EN = 1 (before the write) writes EN only and ignores the other bits
(answers OKAY); a single write may set them together with EN = 1.

CMD: APPLY requests the transfer of the dynamic registers to the datapath (section 12.3);
while the port is disabled it has no effect. CLR_CNT sets CNT_BLANK, CNT_SAT_I, CNT_SAT_Q,
CNT_DROP and CNT_WORD to 0 (an event in the same cycle is not counted).

STATUS: RUN = CTRL.EN; APPLY_BUSY = an APPLY is pending or its update has not yet reached
every stage; FIFO_FULL = the FIFO write side is full in this cycle; FMT4_OK = 1 when
``CFG.smp_bits`` = 4; P and MAX_DECIM give ``CFG.fe_taps_per_phase`` and
``CFG.fe_max_decim``. Reset value main 0x0020_1008, small 0x0020_0800 (RUN, APPLY_BUSY and
FIFO_FULL 0).

The counters are reset to 0 by ``rst_ni`` and by CLR_CNT only (not by stream start).

12.3 When a change takes effect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

*Static* registers (``DECIM``, ``BLANK_WIN``, ``AGC_IN_WIN``, ``AGC_OUT_WIN``, the coefficient
RAM, and the CTRL fields FMT2, MIX_EN, BLANK_EN) change only while the port is disabled and
are used from the next stream start.

*Dynamic* registers (``NCO_FREQ``, ``BLANK_THR``, ``BLANK_EXT``, ``GAIN``) are written into
host registers at any time and read back from there. The datapath uses a working copy:

* While the port is disabled the working copy follows the host registers, so a stream starts
  with the values written before the enable.
* While the port runs, writing ``CMD.APPLY`` = 1 sets APPLY_BUSY. The next accepted sample
  n0 for which no earlier update is still in progress takes a snapshot of all four host
  registers; ``APPLY_IDX`` = n0 mod 2**32. The snapshot then applies, all registers together:

  * NCO_FREQ: ``F[n] = new`` for n >= n0 (so ``phi[n0]`` is still the old accumulation and
    ``phi[n0+1] = phi[n0] + F_new``);
  * BLANK_THR, BLANK_EXT: to the decision of samples n >= n0 (EXT is used whenever ``e`` is
    reloaded from sample n0 on);
  * GAIN: to outputs o with ``n_o >= n0`` (the first output whose block contains n0).

  APPLY_BUSY clears when the output that first uses the new GAIN has been requantized. Further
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

===== ================ ============================================================
Edge  Register         Work in the cycle before the edge
===== ================ ============================================================
e0    IN               port sample; branch counter, output position, sample index,
                       apply flag, time tag capture (``time_i``) for a word's first
                       output
e1    BLK              unpack, magnitude, moving sum, threshold, blanking
e2    MIX              NCO table look-up, complex multiply, rounding, phase update
e3    FH               history and coefficient RAM read (address from MIX)
e4    FP               history row shift and write-back, 2 * P products (12 x 9 bits)
e5    FS               adder tree of P products (I and Q)
e6    FO               branch accumulation; valid for the sample with r = 0
e7    RQ1              gain product (32 x 8 bits)
e8    RQ2              shift, saturation, code; output histogram input
e9    PK               packing; the word is offered to the FIFO in the next cycle
===== ================ ============================================================

The input histogram is fed from IN, the blanking counter from BLK. Latency from the accepting
edge of the sample that completes a word to the FIFO write edge: 10 sample cycles; then 2 to 3
core cycles to ``word_valid_o``. RAMs: two ``acg_ram_1r1w`` of ``CFG.fe_max_decim`` words
(coefficients P * 12 bits, history P * 18 bits). The history RAM is written (row of sample n
at e4) in the cycle in which the next sample's row is read; the rows differ because D >= 4
makes consecutive samples use different rows, and a row is read again only D samples later.
The time tag captured at e0 is held in one register until the word's first output reaches PK
(9 cycles); the next capture comes at least 8 * D >= 32 cycles later.

15. Assertions
--------------

Each module ends with concurrent assertions (Verilator checks them in every test):

* ``acg_fe``: ``word_ready_i`` is high whenever ``word_valid_o`` is high; the time tag
  register is not captured again before the word that owns it has taken it, and a word
  never starts without a captured tag.
* ``acg_fe_regs``: ``ready`` only while the request is valid, for one cycle per access;
  coefficient accesses only while disabled; the access state is known.
* ``acg_fe_unpack``: the branch row stays within 0 .. D-1 and D within its range while
  running; an update is taken only when none is in flight, and completes only when one is.
* ``acg_fe_blank``: the window is 0 .. 4 while running; the moving sum stays within 0 .. 480.
* ``acg_fe_mix``: the rounded mixer outputs stay within +-169.
* ``acg_fe_fir``: the history RAM row written and the row read in one cycle differ; sample
  rows are within 0 .. D-1; a block has a first and a last sample that differ; no host
  coefficient access while running.
* ``acg_fe_requant``: filter outputs stay within +-2**28; 2-bit codes have mag[1:0] = 0.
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

16. Verification status
-----------------------

Run on this RTL: Verilator ``--lint-only -Wall`` and slang, both shipped configurations
(through a wrapper holding ``acg_fe`` and ``acg_timebase``), and the Yosys elaboration check
(no latch, loop, undriven or multiply driven net). Two Verilator warnings remain, both
waived at the project level: unused parameters of ``acg_pkg``, and SYNCASYNCNET on the two
resets, which Verilator reports because the ``disable iff`` of the assertions (here and in
the common cells) reads them besides their use as asynchronous resets. The unit test is ``dv/tests/test_fe.py`` (model
``dv/acg_model/fe.py``, written from this chapter).
