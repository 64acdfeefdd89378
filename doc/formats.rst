Numeric formats and record layouts
==================================

This chapter fixes, bit for bit, the numbers that pass through the tracking path and the
acquisition results: sample levels, code and carrier oscillators, replica and finger
functions, lane accumulation, discriminators, loop filters, lock, C/N0, bit and
secondary-code synchronization, and the layouts of the epoch record, the acquisition
result record and the snapshot records. The Python reference model implements these formulas exactly; the RTL matches
the model. Where a unit chapter and this chapter differ, this chapter is right and the unit
chapter is corrected.

The front-end and sample-buffer formats (unpacking, mixing, filtering, requantization, time
tags, buffer layout) are in the chapters *Front-end conditioner and sample time base* and
*Sample buffer*; this chapter starts at the band-buffer samples.

.. contents::
   :local:

Notation
--------

All arithmetic is exact integer arithmetic on two's complement values unless a width is
stated.

==================== ====================================================================
Notation             Meaning
==================== ====================================================================
``x >>> s``          arithmetic right shift: ``floor(x / 2^s)``
``x >> s``           logical right shift of a non-negative value (same as ``>>>`` there)
``x << s``           ``x * 2^s``
``trunc(a / b)``     division rounded toward zero
``rhu(x, s)``        round half up: ``(x + 2^(s-1)) >>> s`` (s >= 1)
``sat_w(x)``         clamp to the signed w-bit range ``[-2^(w-1), 2^(w-1) - 1]``
``ssat_w(x)``        symmetric clamp to ``[-(2^(w-1) - 1), 2^(w-1) - 1]``
``usat_w(x)``        clamp to ``[0, 2^w - 1]``
``x mod m``          non-negative remainder
``bitlen(x)``        number of bits of a non-negative x: 0 for 0, else ``floor(log2 x) + 1``
``[a:b]``            bit field, bit a the most significant
``|x|``              absolute value
==================== ====================================================================

A "turn" is a full cycle (2 pi rad). "Word" is one lane input word of ``L = CFG.lane_smp``
samples (8 in the main configuration, 4 in the smallest). "Epoch" is one coherent
integration interval of a channel.

Sample levels
-------------

The band buffers hold sign/magnitude codes (``acg_pkg::acg_smp_code_t``: sign, mag[2:0]).
The lane converts each component code to a signed level:

* 4-bit stored codes (``CFG.smp_bits = 4``, main configuration):
  ``level = (sign ? -1 : +1) * (2 * mag + 1)``, one of +-1, +-3, ..., +-15 (5-bit signed).
* 2-bit stored codes (``CFG.smp_bits = 2``, smallest configuration): only sign and mag[2]
  are stored (mag[1:0] read 0): ``level = (sign ? -1 : +1) * (2 * mag[2] + 1)``, one of +-1,
  +-3.

A sample word from the buffer that has ``overrun = 1`` carries zero codes; the lane does not
accumulate it (section *Lane accumulation*), so its levels never matter.

Code NCO
--------

Each channel has one code numerically controlled oscillator (NCO). It tracks the code phase
of the *prompt* replica at each sample instant.

State (in the channel's dynamic context):

============ ====== ===========================================================================
Field        Bits   Meaning
============ ====== ===========================================================================
CP_FRAC      32     chip fraction of the prompt at the next sample to process, unit 2^-32 chip
CP_IDX       14     chip index of the prompt in the primary code, 0 .. CODE_LEN - 1
SEC_IDX      7      index of the current primary period in the secondary code, 0 .. SEC_LEN - 1
EP_CHIP      18     whole chips of the prompt elapsed since the epoch started, 0 .. EPOCH_CHIPS - 1
CODE_STEP    32     chips per sample as an unsigned fraction, unit 2^-32 chip per sample
============ ====== ===========================================================================

Configuration: CODE_LEN (14 bits, 32 .. 16383: 1023 for L1 C/A, 4092 for E1, 10230 for L5 and
E5a), EPOCH_CHIPS (18 bits, 32 .. 262143), SEC_LEN (7 bits, code 0 means 128). Software keeps
either EPOCH_CHIPS a multiple of CODE_LEN or CODE_LEN a multiple of EPOCH_CHIPS (for example
1023 of 4092 gives 1 ms epochs on the 4 ms E1 code); the hardware does not check it.

Step encoding: ``CODE_STEP = round(f_code / f_s * 2^32)``, 1 .. 2^32 - 1, so the code advances
by less than one chip per sample. Examples: GPS L1 C/A at 4.092 Msps, nominal: 0x4000_0000
(0.25 chip per sample); GPS L5 at 20.46 Msps: 0x8000_0000 (0.5 chip per sample). A step below
one chip per sample means the prompt chip count increases by 0 or 1 from one sample to the
next.

Per-sample phase. For the samples n = 0, 1, ... of a word (n = 0 is the word's first
sample, which is the context's next sample):

::

    A[n]    = CP_FRAC + n * CODE_STEP          # up to 35 bits, n = 0 .. L
    c[n]    = A[n] >> 32                       # whole chips advanced by sample n, 0 .. L
    frac[n] = A[n] mod 2^32                    # prompt chip fraction at sample n
    e[n]    = EP_CHIP + c[n]                   # chips of the epoch elapsed at sample n

Epoch membership and rollover. ``e[0] = EP_CHIP`` is always below EPOCH_CHIPS. Let r be the
smallest n in 1 .. L with ``e[n] >= EPOCH_CHIPS``; because c grows by at most 1 per sample,
``e[r] = EPOCH_CHIPS`` exactly. If r exists the word is the epoch's *boundary word*: its
samples 0 .. r - 1 are the last samples of the closing epoch, and sample r is the *boundary
sample*, the first sample of the next epoch (for r = L it is the first sample of the
following word). Samples r .. L - 1 of a boundary word are not accumulated; they are
processed again as the first samples of the next epoch's first slot. If no such n exists
(r = L without boundary) all L samples belong to the current epoch.

Advance. After a word with no boundary (m = L), or after the boundary word (m = r):

::

    A'        = CP_FRAC + m * CODE_STEP             # m = L, or m = r for a boundary word
    c'        = A' >> 32
    CP_FRAC   = A' mod 2^32
    wrap      = (CP_IDX + c' >= CODE_LEN)                     # at most one wrap (CODE_LEN >= 32)
    CP_IDX    = wrap ? CP_IDX + c' - CODE_LEN : CP_IDX + c'
    SEC_IDX   = wrap ? (SEC_IDX + 1 == SEC_LEN ? 0 : SEC_IDX + 1) : SEC_IDX
    EP_CHIP   = boundary word ? 0 : EP_CHIP + c'

At a boundary the new EP_CHIP is 0 and CP_FRAC is the code phase of the boundary sample, in
``[0, CODE_STEP)``. The epoch's *time tag* is the band sample index of the boundary sample
(48 bits) together with CP_FRAC, CP_IDX and SEC_IDX at that sample: the receiver's code phase
at a known sample instant.

Primary code chips
------------------

A chip is a bit b: b = 0 stands for +1, b = 1 for -1. The primary code p[i], i = 0 ..
CODE_LEN - 1, comes from one of two sources (CODE_SRC).

Dual LFSR (CODE_SRC = 0). Two Fibonacci linear-feedback shift registers of up to 14 stages,
each configured by four 14-bit fields: FB (feedback taps), OUT (output taps), INIT (initial
state) and SHORT (short-cycle length). Bit j - 1 of a field stands for stage j (j = 1 .. 14);
stage 1 is the input stage.

::

    out(S)   = XOR of S[j] over the stages j in OUT
    shift(S) = S' with S'[1] = XOR of S[j] over j in FB, S'[j] = S[j-1] for j = 2 .. 14
    S_k(i)   = shift^(i mod SHORT_k)(INIT_k)     if SHORT_k != 0
             = shift^i(INIT_k)                   if SHORT_k == 0
    p[i]     = out_1(S_1(i)) XOR out_2(S_2(i))

Both registers restart from INIT at i = 0 (every code period). Examples (stage numbers):

============================ ================================ =================== ============
Code                         FB                               OUT                 SHORT
============================ ================================ =================== ============
GPS C/A G1                   3, 10                            10                  0
GPS C/A G2                   2, 3, 6, 8, 9, 10                the PRN's two phase 0
                                                              selector stages
GPS L5 XA                    9, 10, 12, 13                    13                  8190
GPS L5 XB                    1, 3, 4, 6, 7, 8, 12, 13         13                  0
============================ ================================ =================== ============

with INIT all ones for C/A G1, G2 and L5 XA, and the PRN's initial state for L5 XB; the
Galileo E5a registers are programmed the same way from their polynomials, with CODE_LEN =
10230.

Memory code (CODE_SRC = 1). ``p[i]`` = bit i of memory-code slot MEM_SLOT (``CFG.code_slots``
slots of ``CFG.code_chips`` = 4096 chips); CODE_LEN must not exceed 4096. Galileo E1-B and
E1-C use this source (4092 chips).

Secondary code: SEC_CODE (128 bits; chip k is bit k, k = 0 .. SEC_LEN - 1), applied when
SEC_EN = 1.

Replica delay line
------------------

The replica of channel position k (k = 0 .. 15) at a sample is the code at a phase offset
from the prompt. SPACING (3 bits, 0 .. 4; values 5 .. 7 act as 4) sets the spacing
``Delta = 2^-SPACING`` chip (1, 1/2, 1/4, 1/8, 1/16 chip). Position k is advanced by
``(8 - k) * Delta`` chips: position 8 is the prompt, positions 0 .. 7 are early (advanced),
9 .. 15 late (delayed).

For sample n of a word with prompt chip fraction ``frac[n]`` and whole-chip advance ``c[n]``
(section *Code NCO*), and the word's starting prompt chip index ``P`` (CP_IDX at the word's
first sample):

::

    B       = frac[n] + (8 - k) * 2^(32 - SPACING)       # signed, -2^36 < B < 2^36
    o       = B >>> 32                                   # chip offset, -7 .. +8
    h       = B[31]                                      # second half of the chip
    i       = (P + c[n] + o) mod CODE_LEN                # primary chip index of position k
    sec     = SEC_EN and SEC_CODE[s[n]]                  # secondary chip of the prompt
    boc     = BOC_EN and h                               # BOC(1,1) subcarrier, sine phased
    r[k][n] = p[i] XOR sec XOR boc                       # 1 means -1

where ``s[n]`` is the secondary index of the prompt at sample n: SEC_IDX, plus one (modulo
SEC_LEN) if ``P + c[n] >= CODE_LEN``. The secondary chip is that of the *prompt*'s primary
period at the sample, for every position: near a period boundary an early or late position
that falls in the neighbouring period still takes the prompt's secondary chip. This is exact
by definition (the model does the same); it affects at most ``8 * Delta`` chips per period
symmetrically for early and late positions.

The BOC(1,1) subcarrier is +1 in the first half of each chip and -1 in the second
(sine-phased, subcarrier rate equal to the chip rate).

Finger functions
----------------

Each finger f (f = 0 .. ``CFG.num_fingers`` - 1) combines up to four delay-line positions with
weights 0, +-1, +-2 into one replica value (correlator finger functions: Eerola, Design and
Silicon Area Optimization of Time-Domain GNSS Receiver Baseband Architectures, section 4.2.4,
Tables 9 and 10). Its configuration is four taps t = 0 .. 3 of 7 bits: POS[3:0] (position
0 .. 15) and WEIGHT[2:0]:

======== ======= ======================================================================
WEIGHT   Value   Note
======== ======= ======================================================================
3'b000   0       tap unused
3'b001   +1
3'b010   +2
3'b111   -1
3'b110   -2
others   0       reserved; the channel's CFG_ERR status bit is set when loaded
======== ======= ======================================================================

::

    R[f][n] = sum over t of w(WEIGHT_t) * (r[POS_t][n] ? -1 : +1)      # -8 .. +8, 5-bit signed

The strobes of the correlator thesis (Table 9) map onto one finger each, with ``r[C - m]`` =
position 8 - m and ``r[C + m]`` = position 8 + m:

======================== ======================================== ==========================
Strobe                   Generation                               Taps (position: weight)
======================== ======================================== ==========================
prompt                   r[C]                                     8: +1
early, late (spacing d)  r[C - d], r[C + d]                       8 - d: +1 / 8 + d: +1
simple (narrow E - L)    r[C-1] - r[C+1]                          7: +1, 9: -1
bipolar symmetrical      r[C-2] - 2r[C-1] + 2r[C+1] - r[C+2]      6: +1, 7: -2, 9: +2, 10: -1
asymmetrical             r[C-2] - 2r[C-1] + 2r[C+2] - r[C+4]      6: +1, 7: -2, 10: +2, 12: -1
======================== ======================================== ==========================

Lane accumulation
-----------------

Code wipe-off, pre-integration and decimation by L (the rearranged, time-multiplexed
correlator: code mixing first, decimation, then carrier mixing at the low rate; Eerola, Design
and Silicon Area Optimization of Time-Domain GNSS Receiver Baseband Architectures, section
4.2.3). For each finger f and word, with ``xI[n]``, ``xQ[n]`` the sample levels and
``mask[n] = 1`` for n < r (samples of the current epoch), else 0:

::

    uI[f][n] = xI[n] * R[f][n]                      # |u| <= 120, 8-bit signed (main)
    uQ[f][n] = xQ[n] * R[f][n]
    SI[f]    = sum over n < L of mask[n] * uI[f][n] # |S| <= 960, 11-bit signed (main)
    SQ[f]    = sum over n < L of mask[n] * uQ[f][n]

Smallest configuration (levels +-3, L = 4): ``|u| <= 24``, ``|S| <= 96``.

Carrier NCO and the word's phase. State: CAR_PHASE (32 bits, unit 2^-32 turn, the carrier
phase at the word's first sample) and CAR_FW (32-bit signed, turns per sample, unit 2^-32:
``CAR_FW = round(f / f_s * 2^32)`` for a residual carrier f). The phase used for a word is the
NCO phase at the word's centre, ``(L - 1) / 2`` samples after its first sample, kept exact
with one more fraction bit:

::

    PC    = (2 * CAR_PHASE + (L - 1) * CAR_FW) mod 2^33     # centre phase, unit 2^-33 turn
    k     = PC >> 27                                       # table index, 0 .. 63
    CAR_PHASE' = (CAR_PHASE + m * CAR_FW) mod 2^32         # m = L, or r at the boundary word

The centre is that of the word's L sample instants, also in the boundary word. At a boundary
the next epoch starts with the phase ``(CAR_PHASE + r * CAR_FW) mod 2^32`` of the boundary
sample (the closed epoch's CAR_FW is used up to the boundary sample, the new word after it).

Sine/cosine table, 64 entries of 8-bit signed values at the centres of the table bins
(no argument is a tie)::

    COS[k] = floor(127 * cos(2 * pi * (k + 0.5) / 64) + 0.5)
    SIN[k] = floor(127 * sin(2 * pi * (k + 0.5) / 64) + 0.5)

COS[0 .. 63]::

     127  126  123  120  115  109  102   94   85   76   65   54   43   31   19    6
      -6  -19  -31  -43  -54  -65  -76  -85  -94 -102 -109 -115 -120 -123 -126 -127
    -127 -126 -123 -120 -115 -109 -102  -94  -85  -76  -65  -54  -43  -31  -19   -6
       6   19   31   43   54   65   76   85   94  102  109  115  120  123  126  127

SIN[k] = COS[(k + 48) mod 64], that is SIN[0 .. 15] = 6 19 31 43 54 65 76 85 94 102 109 115
120 123 126 127, followed by SIN[16 .. 31] = SIN[15 .. 0] and SIN[32 .. 63] = -SIN[0 .. 31].
The largest ``|COS| + |SIN|`` is 179.

Carrier mixing (multiplication by ``exp(-j * 2 * pi * phase)``) and rounding, per finger:

::

    MI = SI * COS[k] + SQ * SIN[k]          # |M| <= 960 * 179 = 171,840: 19-bit signed
    MQ = SQ * COS[k] - SI * SIN[k]
    VI = rhu(MI, 7)                         # (MI + 64) >>> 7, |V| <= 1343: 12-bit signed
    VQ = rhu(MQ, 7)

Per-finger accumulators: ``ACC_I[f]``, ``ACC_Q[f]``, 32-bit signed, cleared at the start of
each epoch:

::

    ACC = ssat_32(ACC + V)                  # symmetric saturation at +-(2^31 - 1)
    SAT[f] = SAT[f] or (saturation happened for ACC_I[f] or ACC_Q[f])

Accumulator width: the longest supported epoch is 20 ms at 20.46 Msps, 409,200 samples =
51,150 words; the worst case is ``51,150 * 1,343 = 68,694,450 < 2^27``, which needs 28 bits
signed. The 32-bit accumulators leave 4 bits of headroom (20 ms at 81.84 Msps would need 30
bits). Saturation never wraps; the SAT flag of each finger is reported in the epoch record.
In the smallest configuration ``|V| <= 135`` and the same 32-bit accumulators are used.

The carrier NCO and the table sit in the lane; no NCO phase is ever rounded: every phase and
step above is exact modulo its width.

Block normalization
-------------------

Before the CORDIC and the multipliers the loop engine scales groups of values by a common
power of two, keeping their ratios:

::

    norm_N(v_1 .. v_j):  b = max over i of bitlen(|v_i|)
                         s = max(0, b - (N - 1))
                         v_i' = v_i >>> s          (every v_i' fits N bits signed)

The shift is computed from the OR of the magnitudes (same bit length as the maximum).

CORDIC parameters
-----------------

The loop engine uses one ``acg_cordic_vec`` instance (chapter *Common cells*, which gives
the exact integer algorithm) with IN_W = 24, ITER = 16, PH_W = 16 and GUARD = 2. Phase
output: atan2(y, x) as a two's complement fraction of a turn, 2^16 = one turn (LSB
0.0055 degree). Magnitude output: 26 bits unsigned, ``K * sqrt(x^2 + y^2)`` with the CORDIC
gain K (about 1.6468) not compensated; the engine only uses ratios of magnitudes, in which K
cancels. Latency 17 cycles, one input a cycle. Where an input pair is (0, 0), the engine
replaces the phase by 0.

Divider parameters
------------------

``acg_div`` (chapter *Common cells*): ``q = trunc(num * 2^FRAC / den)`` saturated to Q_W
bits signed.

===================== ====== ====== ==== ===== ============ =================================
Use                   NUM_W  DEN_W  Q_W  FRAC  Latency      Zero denominator
===================== ====== ====== ==== ===== ============ =================================
DLL discriminator     27     27     17   15    19 cycles    result replaced by 0
C/N0 power ratio      33     32     17   10    19 cycles    result replaced by 0
C/N0 mu ratio         17     16     33   16    35 cycles    cannot occur (guarded)
===================== ====== ====== ==== ===== ============ =================================

Discriminators
--------------

Inputs per epoch: the 32-bit finger sums of the channel's prompt, early and late fingers
(selected by FSEL_P, FSEL_E, FSEL_L) and the previous epoch's prompt sums (loop state).

Costas phase discriminator: two-quadrant arctangent, insensitive to data-bit sign (Leon
Huaca, Doppler-effect mitigation algorithm for GPS receivers on FPGA, section 3.4.1, the
last discriminator of Table 3.1):

::

    x, y      = |I_P|, (I_P >= 0 ? Q_P : -Q_P)      # right half-plane; |I_P| <= 2^31 - 1
    x', y'    = norm_24(x, y)
    E_P       = (x' == 0 and y' == 0) ? 0 : phase(x', y')   # -16384 .. 16384, 2^-16 turn

Cross-dot frequency discriminator: the four-quadrant arctangent of cross and dot (same thesis,
section 3.4.2, Table 3.2):

::

    a, b, c, d = norm_11(I_P[n-1], Q_P[n-1], I_P[n], Q_P[n])    # each -1024 .. 1023
    cross      = a * d - c * b                                    # |.| <= 2^21
    dot        = a * c + b * d
    if FLL_FOLD and dot < 0:  cross, dot = -cross, -dot           # data-bit insensitive
    dot', cross' = norm_24(dot, cross)
    E_F        = (dot' == 0 and cross' == 0) ? 0 : phase(dot', cross')   # 2^-16 turn per epoch

E_F is the phase change of the prompt over one epoch (from the previous epoch's centre to
this one's). With FLL_FOLD = 1 (data channels) E_F lies in -16384 .. 16384 and a data-bit sign
change between the two epochs has no effect; with FLL_FOLD = 0 (pilots) the range is the full
turn. E_F = 0, and the frequency terms are skipped, when FLL_EN = 0 or when the previous
prompt is not valid (first epoch after a start, after an overrun, after an idle period).

Normalized early-minus-late envelope (same thesis, section 3.5.1, last discriminator of
Table 3.3):

::

    iE, qE, iL, qL = norm_24(I_E, Q_E, I_L, Q_L)       # one shift for all four
    mE = mag(iE, qE), mL = mag(iL, qL)                 # 26-bit, gain K in both
    D  = (mE + mL == 0) ? 0 : div(mE - mL, mE + mL)    # Q1.15, -32768 .. 32768

D = 32768 is +1.0. With DLL_EN = 0 the code filter uses 0 instead of D; D is still reported.

Loop filters
------------

The carrier loop is a phase-locked loop assisted by a frequency-locked loop, of third order
(PLL) with a second-order FLL, or of second order with a first-order FLL (the structure of
Leon Huaca, Doppler-effect mitigation algorithm for GPS receivers on FPGA, section 3.4.3,
with the coefficients there derived from the noise bandwidth: omega_0p = B_n / 0.7845 and
a3 = 1.1, b3 = 2.4 for the third-order PLL; omega_0f = B_n / 0.53 and a2 = 1.414 for the
second-order FLL). The code loop is a carrier-aided delay-locked loop (same thesis, section
3.5, and the code NCO input of its equation 3.6). Software turns bandwidths, epoch length and
sample rate into the integer coefficients below.

Coefficient format. A coefficient K is a pair (M, S): M 16-bit signed mantissa, S 5-bit
left shift (0 .. 31). Applied to an error value e:

::

    T(K, e) = (e * M) << S            # 64-bit signed; |e| <= 2^15 and |M| <= 2^15 keep it exact

Seven coefficients form a *bank*: KP1 (PLL proportional), KP2 (PLL to velocity), KP3 (PLL to
acceleration), KF1 (FLL to velocity), KF2 (FLL to acceleration), KD1 (DLL proportional),
KD2 (DLL integral). A loop profile (trk chapter) holds two banks and ORDER3. The bank used for
an epoch is bank 1 when the channel's pessimistic phase lock was set after the previous epoch
(BANK_MODE = 0, automatic), or the bank forced by BANK_MODE (2: bank 0, 3: bank 1; 1 acts as
0). A FIRST epoch has no previous epoch and uses bank 0 under BANK_MODE 0, whatever lock the
channel's previous generation left. With ORDER3 = 0 the terms of KP3 and KF2 are 0 (second
order).

Units. Carrier states ``a`` (acceleration, per epoch) and ``v`` (frequency) are 64-bit signed in
units of 2^-64 turn per sample; ``w`` the filter output, likewise. Code state ``ci`` (DLL
integrator) is 64-bit signed in 2^-64 chip per sample. E_P and E_F are in 2^-16 turn, D in
2^-15. So, for a proportional PLL gain ``g`` (turns per sample per turn of phase error), the
mantissa and shift satisfy ``M * 2^S = g * 2^48``. Example: B_n = 10 Hz, 1 ms epochs, 4.092
Msps: ``b3 * omega_0p / f_s * 2^48`` = 2.104e9, M = 32110, S = 16.

Carrier update, per epoch. Every sum of 64-bit terms is evaluated exactly and then clamped
with ``sat_64``; ``aid = AID_EN ? AID_FW : 0``:

::

    ep   = PLL_EN ? E_P : 0
    ef   = (FLL_EN and prev valid) ? E_F : 0
    if OVR_CARR:                                  # host override: loop held, bumpless
        a_new   = a
        v_new   = sat_32(CARR_FW_HOST - aid) << 32
        FW_loop = sat_32(CARR_FW_HOST - aid)
        FW_next = CARR_FW_HOST
    else:
        a_new   = sat_64(a + T(KP3, ep) + T(KF2, ef))
        v_mid   = sat_64(v + ((a + a_new) >>> 1) + T(KP2, ep) + T(KF1, ef) + (AID_DFW << 16))
        w       = sat_64(((v + v_mid) >>> 1) + T(KP1, ep))
        FW_loop = w >>> 32                                   # 32-bit signed
        v_new   = sat_64(v_mid + (FL_CORR << 32))            # false-lock correction
        FW_next = sat_32(FW_loop + aid + FL_CORR)

FL_CORR (lock unit, below) is 0 except in an epoch in which a false lock is detected; it is
not applied under override.

The integrators use the averaged (bilinear) output ``(x + x_new) >>> 1``. An epoch with
RESUME (first epoch after a duty-cycle idle, power chapter) makes no update: a, v and ci are
kept, FW_next = CAR_FW and CODE_STEP_next = CODE_STEP of the epoch, and the stored previous
prompt is marked invalid. At the channel's first epoch (FIRST flag) the engine replaces the
stored state by ``a = 0``, ``v = (CAR_FW - (AID_EN ? AID_FW : 0)) << 32`` with CAR_FW the
word used in that epoch, ``ci = 0`` and no valid previous prompt, and then updates as above.
After every update other than OVERRUN the epoch's prompt (I_P, Q_P) is stored as the
previous prompt, valid (invalid after RESUME).

Code update, per epoch (after the carrier update):

::

    fd   = FW_next - IF_FW                        # carrier Doppler, 33-bit signed
    caid = (fd * CAR_AID) >>> 28                  # CAR_AID 24-bit unsigned: f_code/f_carrier * 2^28
    dd   = DLL_EN ? D : 0
    if OVR_CODE:
        ci_new = ci
    else:
        ci_new = sat_64(ci + T(KD2, dd))
    CODE_CORR = sat_32(sat_64(ci_new + T(KD1, dd)) >>> 32)
    CODE_STEP_next = OVR_CODE ? CODE_STEP_HOST
                   : min(max(CODE_STEP_NOM + caid + CODE_CORR, 1), 2^32 - 1)

CAR_AID examples: GPS L1 C/A and Galileo E1, 1.023 / 1575.42 = 1/1540: 174309
(``round(2^28 / 1540)``); GPS L5 and Galileo E5a, 10.23 / 1176.45 = 1/115: 2334221.
IF_FW is the carrier word of zero Doppler in the band (0 for a zero-IF band). CODE_STEP_NOM
is the nominal step (for example 0x4000_0000). CODE_CORR is the DLL output in code NCO
units; the lock unit integrates it for false-lock detection.

Host aiding and override (per channel, shadowed):

* AID_EN with AID_FW: AID_FW (signed 32, carrier NCO units) is added to the loop output, so
  the loop tracks only the residual; software updates it through shadow commits.
* AID_DFW (signed 32, unit 2^-48 turn per sample per epoch) is added to ``v`` every epoch:
  a feed-forward frequency-rate aid. 0 disables it.
* OVR_CARR / OVR_CODE: the NCO word used in the epochs after the commit is CARR_FW_HOST /
  CODE_STEP_HOST; the loop states follow the host word so that releasing the override is
  bumpless. Discriminators are still computed and reported.

NCO write-back rule. For the epoch closed at boundary sample B, the engine writes
``FW_next``, ``CODE_STEP_next`` and the synchronization actions (carrier half-turn, secondary
index reset) back to the channel's NCO shadow. The channel is not scheduled again until this
write-back has arrived; at the start of the next epoch (the epoch that begins at B) the
channel unit applies, in this order: the host shadow commit captured at that boundary (if
any), then the NCO words: ``CAR_FW = OVR_CARR ? CARR_FW_HOST : FW_next`` and ``CODE_STEP =
OVR_CODE ? CODE_STEP_HOST : CODE_STEP_next``, using the override bits and host words of the
configuration that is active from B on; then ``CAR_PHASE = CAR_PHASE + (flip ? 2^31 : 0)``
and, with a secondary reset, ``SEC_IDX = 0``. The new words act from sample B on.

Lock detectors
--------------

Per channel and epoch, from the prompt sums ``I_P``, ``Q_P`` (Leon Huaca, Doppler-effect
mitigation algorithm for GPS receivers on FPGA, section 3.7.1). Parameters (profile): K1
(16-bit unsigned, unit 2^-16; reset 1619 = round(0.0247 * 2^16)), K2 (16-bit, unit 2^-16;
reset 43647 = round(0.666 * 2^16)), LO (8 bits, reset 50), LP (8 bits, reset 240).

State: LI, LQ (40-bit unsigned, unit 2^-8 of the accumulator LSB), C_OPT, C_PESS (8-bit
counters), OPT_LOCK, PESS_LOCK; all 0 at the channel's first epoch (before its update).

::

    LI   = LI + ((K1 * ((|I_P| << 8) - LI)) >>> 16)      # low-pass filter of |I|
    LQ   = LQ + ((K1 * ((|Q_P| << 8) - LQ)) >>> 16)      # low-pass filter of |Q|
    A    = (K2 * LI) >> 16
    good = A > LQ                                        # phase error below atan(0.666)
    if good:
        OPT_LOCK = 1;  C_OPT = 0
        C_PESS = min(C_PESS + 1, 255);  if C_PESS > LP: PESS_LOCK = 1
    else:
        PESS_LOCK = 0; C_PESS = 0
        C_OPT = min(C_OPT + 1, 255);    if C_OPT > LO: OPT_LOCK = 0

The optimistic lock is set by the first good epoch and cleared after LO + 1 = 51 consecutive
bad epochs; the pessimistic lock is set after LP + 1 = 241 consecutive good epochs and cleared
by the first bad one. LI and LQ never become negative (K1 < 2^16).

C/N0 estimator
--------------

Narrowband over wideband power over M epoch sums (same thesis, section 3.7.2, equations 3.7 to
3.10). Parameters (profile): M (5 bits, 2 .. 31; reset 20), LOG2K (3 bits, K = 2^LOG2K blocks
averaged; reset 5), CN0_OFS (16-bit signed, unit 1/256 dB; reset 7680 = 30 dB, that is
10 log10(1/T) for T = 1 ms; software sets it from the channel's epoch length).

Per block of M consecutive epochs (block position 0 .. M - 1):

::

    at block position 0:
        s = max(0, bitlen(max(LI >> 8, LQ >> 8, |I_P|, |Q_P|)) - 11)   # LI, LQ before this epoch
    I' = ssat_16(I_P >>> s),  Q' = ssat_16(Q_P >>> s)
    SI += I',  SQ += Q',  WB += I'^2 + Q'^2            # SI, SQ 21-bit; WB 37-bit unsigned
    at block position M - 1:
        NB  = SI^2 + SQ^2                              # 42-bit unsigned
        t   = max(0, bitlen(NB | WB) - 32)
        NP  = (WB >> t == 0) ? 0 : div(NB >> t, WB >> t)    # FRAC 10: 0 .. M * 1024
        MU_SUM += NP;  count += 1;  clear SI, SQ, WB
        when count reaches K:
            mu = MU_SUM >> LOG2K;  MU_SUM = 0;  count = 0
            CN0 = cn0(mu);  CN0_VALID = 1

with

::

    cn0(mu):
        if mu <= 1024:      return 0                         # at or below the floor
        if mu >= M * 1024:  return 65535                     # above the estimator's range
        R  = div(mu - 1024, M * 1024 - mu)                   # FRAC 16, R >= 2
        e  = bitlen(R) - 1
        m6 = (e >= 6) ? (R >> (e - 6)) & 63 : (R << (6 - e)) & 63
        L8 = (e - 16) * 256 + LOG2_TAB[m6]                   # log2(R / 2^16), unit 1/256
        dB = (L8 * 197283 + 32768) >>> 16                    # 10 log10(2) = 197283 / 2^16
        return usat_16(dB + CN0_OFS)                         # dB-Hz, unit 1/256 dB

    LOG2_TAB[j] = floor(256 * log2(1 + j / 64) + 0.5), j = 0 .. 63:
        0   6  11  17  22  28  33  38  44  49  54  59  63  68  73  78
       82  87  92  96 100 105 109 113 118 122 126 130 134 138 142 146
      150 154 157 161 165 169 172 176 179 183 186 190 193 197 200 203
      207 210 213 216 220 223 226 229 232 235 238 241 244 247 250 253

Block alignment: when bit synchronization is declared (below), the current block is discarded
and the next block starts at the first epoch with bit position 0; with M equal to the bit
length the blocks then stay aligned to data bits. Before bit synchronization a block can span
a bit transition and the estimate reads low. CN0 keeps its last value between updates; the
epoch record carries the value after the epoch's own update.

False-frequency-lock detector
-----------------------------

Same thesis, section 3.7.3, equation 3.11: a carrier loop locked on a false frequency makes
the carrier-aided code drift, which the DLL keeps correcting; the mean DLL correction scaled
by the carrier-to-code frequency ratio is the carrier frequency error. Parameters (profile):
FL_LOG2N (4 bits, N = 2^FL_LOG2N epochs; reset 10), FL_RATIO (11-bit unsigned,
f_carrier / f_code: 1540 for L1 C/A and E1, 115 for L5 and E5a; reset 1540), FL_THR (31-bit
unsigned, carrier NCO units; reset 26240, about 25 Hz at 4.092 Msps). Channel enable FL_EN.

::

    FL_SUM += CODE_CORR                  # 42-bit signed, per epoch
    at the N-th epoch of the window:
        f_err = sat_32((FL_SUM >>> FL_LOG2N) * FL_RATIO)
        FL_SUM = 0
        if FL_EN and OPT_LOCK and |f_err| > FL_THR:
            FL_CORR = f_err                  # applied by the engine in this epoch's update
            FALSE_LOCK event; the window restarts

FL_CORR is 0 in every other epoch. The sign works out so that adding f_err to the carrier
word removes the error (a carrier word too high by x makes the mean CODE_CORR about
``-x / FL_RATIO``).

Bit synchronization (GPS L1 C/A)
--------------------------------

Energy search over the bit-start hypotheses (same thesis, section 3.8, equations 3.12 to
3.16), for channels with BS_EN and epochs of one 1 ms code period. Parameters (profile):
NB = BS_EPOCHS (5 bits, epochs per data bit; reset 20), BS_WIN (7 bits, windows per
hypothesis in one search; reset 50, 1 s), BS_CONFIRM (3 bits; reset 2), BS_MAX (4 bits,
searches before giving up; reset 8). The lock unit has a pool of search contexts (lock
chapter); a channel's search starts at the first epoch at which it holds one, epoch count
j = 0 from there.

::

    at j = 0:   s = max(0, bitlen(max(LI >> 8, LQ >> 8, |I_P|, |Q_P|)) - 10)
                H[*] = 0;  SX = SY = 0;  E[*] = 0
    every epoch j:
        k  = j mod NB
        I', Q' = ssat_16(I_P >>> s), ssat_16(Q_P >>> s)
        SX = SX + I' - H[k].I;  SY = SY + Q' - H[k].Q;  H[k] = (I', Q')   # sums of the last NB
        if j >= NB - 1:                                       # a complete window ends at j
            E[k] = usat_32(E[k] + ((SX^2 + SY^2) >> 16))      # hypothesis k
            (running maximum over the search's final round, strict >, first wins)
    a search is NB * BS_WIN consecutive complete windows; at its last window:
        h = index of the largest E (ties: the first updated in the final round)
        confirm = (h == previous h) ? confirm + 1 : 1;  previous h = h
        if confirm >= BS_CONFIRM:  BIT_SYNC, bit boundary after every epoch with k == h
        else if searches == BS_MAX: BS_FAIL
        else: E[*] = 0 and the next search starts with the next window (H, SX, SY continue)

Hypothesis k means that a data bit ends with the epochs of count ``j = k (mod NB)``. From
the epoch of the decision on, the channel keeps a bit position ``BIT_POS = (j - h - 1) mod NB``
(0 for the first epoch of a bit; the unit counts it, no modulo), reported in every epoch
record, and releases the search context. A channel's FIRST epoch clears BIT_SYNC and
BS_FAIL.

Secondary-code synchronization (E1-C, L5, E5a)
----------------------------------------------

For channels with SC_EN, epochs of one primary code period and SEC_EN = 0. Parameters:
SEC_LEN and SEC_CODE from the channel configuration; SC_ERR (4 bits, chip errors allowed;
reset 0) and SC_CONFIRM (3 bits; reset 2) from the profile.

::

    every epoch:  SH = ((SH << 1) | (I_P < 0)) mod 2^128;  fill = min(fill + 1, 128)
    if fill >= SEC_LEN:
        mis = sum over i < SEC_LEN of SH[i] XOR SEC_CODE[SEC_LEN - 1 - i]
        pos = mis <= SC_ERR;  neg = mis >= SEC_LEN - SC_ERR
        candidate: this epoch is the last chip of the secondary code (polarity + or -)
    state: count, pol, age (epochs since the last counted candidate; 0 at FIRST)
    age = min(age + 1, 255)
    if pos or neg:                                   # pos takes precedence if both
        p = pos ? + : -
        if count > 0 and age == SEC_LEN and p == pol:  count = count + 1
        else:                                        count = 1;  pol = p
        age = 0
    else if age >= SEC_LEN:
        count = 0
    if count == SC_CONFIRM and not SEC_SYNC:
        SEC_SYNC = 1, SEC_NEG = (pol == -); the write-back of this epoch resets SEC_IDX to 0
        for the next epoch and, for polarity -, adds a half turn to the carrier

After SEC_SYNC the code generator keeps SEC_IDX; software enables secondary wipe-off (SEC_EN)
and longer epochs through an ordinary shadow commit.

Symbol extraction
-----------------

With SYM_EN, the lock unit sums the prompt over SYM_EPOCHS epochs (5 bits, code 0 means 32;
reset 1) and decides the symbol (same thesis, section 3.9): ``SYM_SUM = sum of I_P`` (37-bit
signed), symbol bit ``SYM_BIT = (SYM_SUM < 0)`` (0 for a sum of zero or more, 1 below),
soft value ``SYM_SOFT = ssat_16(SYM_SUM >>> SYM_SHIFT)`` (SYM_SHIFT 5 bits, reset 8). A
symbol starts at the first epoch with bit position 0 after bit synchronization, at the first
epoch with SEC_IDX 0 after secondary synchronization, or otherwise at the channel's first
epoch, and then every SYM_EPOCHS epochs. The epoch record of a symbol's last epoch carries
SYM_VALID = 1 with the bit and the soft value.

Epoch record
------------

One record per closed epoch on ring 0 (RING_EPOCH): 8 beats of 128 bits (128 bytes). Beat b
is at byte offset 16 b of the record; within a beat, bit i is bit i mod 8 of byte i / 8
(little-endian, as AXI). Reserved bits are 0.

Beat 0:

=========== ===== ===========================================================================
Bits        Width Field
=========== ===== ===========================================================================
[7:0]       8     TYPE = 0x01 (epoch record)
[11:8]      4     LEN_M1 = 7 (beats minus one)
[15:12]     4     GEN: channel generation, increments at every start or handover
[22:16]     7     CHAN: channel number
[23]        1     reserved
[25:24]     2     BAND
[31:26]     6     reserved
[63:32]     32    EPOCH_CNT: epoch number since the start, 0 for the first
[111:64]    48    TAG_SIDX: band sample index of the boundary sample
[125:112]   14    TAG_CP_IDX: CP_IDX at the boundary sample
[127:126]   2     reserved
=========== ===== ===========================================================================

Beat 1:

=========== ===== ===========================================================================
[31:0]      32    TAG_CP_FRAC: CP_FRAC at the boundary sample (code phase, 2^-32 chip)
[38:32]     7     TAG_SEC_IDX: SEC_IDX at the boundary sample
[43:39]     5     BIT_POS: bit position of this epoch (valid with BIT_SYNC)
[59:44]     16    SYM_SOFT: soft symbol (valid with SYM_VALID)
[63:60]     4     reserved
[95:64]     32    TAG_CAR_PHASE: carrier phase at the boundary sample (2^-32 turn)
[127:96]    32    CAR_FW: carrier word used in this epoch
=========== ===== ===========================================================================

Beat 2:

=========== ===== ===========================================================================
[31:0]      32    CODE_STEP: code step used in this epoch
[63:32]     32    CAR_FW_NEXT: FW_next written back
[95:64]     32    CODE_STEP_NEXT: CODE_STEP_next written back
[111:96]    16    E_P: Costas discriminator (2^-16 turn)
[127:112]   16    E_F: FLL discriminator (2^-16 turn per epoch)
=========== ===== ===========================================================================

Beat 3:

=========== ===== ===========================================================================
[16:0]      17    D_DLL: DLL discriminator D (Q1.15)
[17]        1     RESUME: first (partial) epoch after a duty-cycle idle; no filter update
[31:18]     14    reserved
[63:32]     32    CODE_CORR: DLL output (code NCO units)
[95:64]     32    CAR_LOOP: FW_loop (carrier NCO units)
[111:96]    16    CN0: C/N0 in dB-Hz, unit 1/256 dB (valid with CN0_VALID)
[112]       1     OVERRUN: the channel fell behind; the epoch is partial and the channel
                  stopped
[113]       1     FIRST: first epoch after a start
[114]       1     FLL_VALID: E_F was computed from a valid previous prompt
[115]       1     OPT_LOCK (after this epoch)
[116]       1     PESS_LOCK (after this epoch)
[117]       1     FALSE_LOCK: a false-frequency lock was detected and corrected at this epoch
[118]       1     BIT_SYNC
[119]       1     SEC_SYNC
[120]       1     CN0_VALID
[121]       1     SYM_VALID
[122]       1     SYM_BIT
[123]       1     BANK: coefficient bank used
[124]       1     OVR: a carrier or code override was active
[125]       1     SAT: a finger accumulator saturated
[126]       1     SEC_NEG: secondary synchronization found negative polarity (with SEC_SYNC
                  in the epoch of synchronization)
[127]       1     CFG_ERR: a reserved finger weight was configured
=========== ===== ===========================================================================

Beats 4 .. 7: finger sums. Finger f is in beat ``4 + f / 2``; even f at bits [31:0] (ACC_I)
and [63:32] (ACC_Q), odd f at [95:64] (ACC_I) and [127:96] (ACC_Q). Fingers at and above
``CFG.num_fingers`` (4 .. 7 in the smallest configuration) are 0.

An OVERRUN record carries the partial sums up to the point where the channel stopped; its
loop fields (E_P, E_F, D_DLL, CODE_CORR, CAR_LOOP) are 0, CAR_FW_NEXT and CODE_STEP_NEXT
repeat the epoch's words, BANK is the bank selected for the epoch (no filter uses it), and no
loop state is updated.


Two-component epoch record (specified, not built)
-------------------------------------------------

A two-component channel (pilot and data component, COMP_MODE = 2; code generator chapter,
section *Two-component channels*) writes a record of TYPE 0x08 on ring 0 instead of TYPE
0x01. It is specified here and not built: no RTL writes it yet, and the reference model
(``acg_model.trk.record_beats2``, ``unpack_record2``) is its only producer.

Decision: a new record TYPE, not a flag in TYPE 0x01. The reserved bits of the eight beats
(27 in all: beat 0 [23], [31:26], [127:126]; beat 1 [63:60]; beat 3 [31:18]) cannot hold the
two 32-bit data prompt values, and a flag that lengthens TYPE 0x01 would make a fixed-length
record variable for software that checks TYPE and LEN_M1 together (the driver's record
functions return ``ACG_E_FORMAT`` on an unexpected TYPE or length). TYPE 0x01 keeps its 8
beats for one-component channels; TYPE 0x08 has 9 beats (LEN_M1 = 8, 144 bytes, below the
DMA's MAX_REC of 16 beats) and keeps every field of beats 0 .. 7 at its TYPE 0x01 offset,
so one parser reads both.

Beats 0 .. 7: as section *Epoch record*, with TYPE = 0x08 and LEN_M1 = 8, and these
readings for a two-component channel:

* E_P: the discriminator of the epoch (PLL_4Q below): Costas -16384 .. 16384 or four-quadrant
  -32768 .. 32767, both 2^-16 turn (loop-engine chapter, section *Two-component channels*).
* E_F, D_DLL: the combined values when FLL_SRC or DLL_SRC is set.
* BIT_SYNC, BIT_POS, SYM_VALID, SYM_BIT, SYM_SOFT: the data component's symbol alignment and
  symbols (lock chapter, section *Two-component channels*); CN0, OPT_LOCK, PESS_LOCK,
  SEC_SYNC and SEC_NEG are the pilot's.
* Finger sums: each finger of its component (FCOMP); TAG_SEC_IDX is the pilot's SEC_IDX.

Beat 8:

=========== ===== ===========================================================================
Bits        Width Field
=========== ===== ===========================================================================
[31:0]      32    DP_I: ``I_D'``, the data prompt in the pilot's carrier frame (signed)
[63:32]     32    DP_Q: ``Q_D'`` (signed)
[68:64]     5     TAG_SEC2_IDX: SEC2_IDX at the boundary sample
[69]        1     TAG_SEC2_VALID: the data secondary index is aligned to the pilot's
[70]        1     PLL_4Q: E_P is the four-quadrant discriminator (0: Costas)
[71]        1     FLL_SRC: E_F combines both components
[72]        1     DLL_SRC: D_DLL combines both components
[74:73]     2     DROT of the epoch's configuration
[77:75]     3     FSEL_D: finger of the data prompt
[127:78]    50    reserved (0)
=========== ===== ===========================================================================

An OVERRUN record of a two-component channel carries DP_I and DP_Q of the partial sums, like
the finger sums; its loop fields are 0 as in TYPE 0x01. The arithmetic behind the new fields
(second code, finger component select, four-quadrant discriminator, rotation, combined FLL
and DLL, data symbols) is specified in the sections *Two-component channels* of the code
generator, lane, loop-engine and lock chapters; it belongs to this chapter's definition and
moves here when it is built.

The layout is checked on the reference model by ``test_dual_engine_defaults`` and
``test_dual_layouts`` (``dv/tests/test_dual_model.py``); no RTL writes the record.

Software. The register header and the driver (``sw/``) are to carry, when the feature is
built: the record TYPE 0x08 with its beat-8 field macros and a decoder of DP_I, DP_Q and
the flags; the channel configuration's new words (register chapter, section
*Two-component channels*) in ``acg_chan_cfg_t``; and a default two-component configuration
with the reset finger assignment of the lane chapter. They are not updated yet
(doc/known_issues.rst).

Acquisition engine
------------------

The group correlator of the acquisition engine (Eerola, Design and Silicon Area Optimization
of Time-Domain GNSS Receiver Baseband Architectures, section 4.4, Figures 24 to 29), its
input decimation (same thesis, section 4.3.5) and its post-integrator (sections 4.1 and
4.3.4). Notation: ``S = CFG.acq_sections``, ``N = CFG.acq_taps`` (even), ``B =
CFG.acq_bins`` (a power of two, at least 4). A job's fields are those of the descriptor (job
queue chapter); ``SPC = 2^LOG2_SPC`` samples per chip (1, 2 or 4) and ``LC = CODE_LEN * SPC``
replica samples per code period.

Job checks. A job is refused with STATUS 7 (descriptor error, no sample read) when
LOG2_SPC = 3, GROUP > log2 S, COH = 0, NONCOH = 0, DOP_PASSES = 0, PHASE_COUNT = 0,
``PHASE_START >= LC``, ``PHASE_COUNT > LC``, SEC_EN with ``SEC_START >= SL`` for any code group g < NG (each with its own SEC_START and SL), CODE_LEN < 32, ``CODE_STEP * SPC >= 2^32``, BAND
>= ``CFG.num_ports``, ``NW * DOP_PASSES > 255`` (NW below: every pass number, the verification
pass's included, fits the 8-bit PASS field), or, for a memory code, CODE_LEN >
``CFG.code_chips`` or a slot of any code group at or above ``CFG.code_slots``.

Code groups. The sections form ``NG = S / G`` groups of ``G = 2^GROUP`` sections; section s
is rank ``r = s mod G`` of group ``g = s >> GROUP``. Group 0 uses the descriptor's code.
Group g >= 1 uses it with, for a memory code, slot ``MEM_SLOT + g``, and for a dual LFSR,
LFSR 2's INIT and OUT fields taken from the engine register ACQ_GRP_L2 g. A group covers
``G * N`` code phases per pass.

Input levels and coarse carrier removal. Band samples are converted to levels as in section
*Sample levels* (``x = xI + j xQ``). Within a pass, input sample n (n = 0 for the pass's first
sample) is mixed with the pass's carrier word FW (turns per input sample, 2^-32):

::

    psi[n] = (n * FW) mod 2^32;   k = psi[n] >> 26                 # table of section Lane accumulation
    yI[n]  = xI[n] * COS[k] + xQ[n] * SIN[k]                        # |y| <= 15 * 179: 13-bit signed
    yQ[n]  = xQ[n] * COS[k] - xI[n] * SIN[k]

Decimation to SPC samples per chip (integrate and dump with a code-rate NCO). State: residue
RES (32 bits, 0 at the pass start unless stated below) and the sums (aI, aQ), 0 at the pass
start. Step ``DS = CODE_STEP * SPC`` (below 2^32). For every input sample n in order:

::

    aI += yI[n];  aQ += yQ[n];  T = RES + DS
    if T >= 2^32:                                   # dump: decimated sample m is complete
        zI[m] = q(aI);  zQ[m] = q(aQ);  m += 1;  aI = aQ = 0
    RES = T mod 2^32
    q(a) = ssat_4(RQ_SHIFT == 0 ? a : rhu(a, RQ_SHIFT))            # -7 .. +7

The first input sample of decimated sample m is the one after the dump of m - 1 (n = 0 for
m = 0). A pass takes ``MP = NONCOH * COH * N`` decimated samples (NONCOH coherent intervals
of COH data blocks of N samples). The pass reads input samples only until its last dump.

Code replica. ``c[u]`` for ``u = 0 .. LC - 1``: chip ``i = u >> LOG2_SPC``, sub-sample ``h = u
mod SPC``; ``c[u] = p[i] XOR (BOC_EN and SPC >= 2 and h >= SPC / 2)`` (1 stands for -1),
with p the group's primary code (section *Primary code chips*).

Secondary code (SEC_EN, descriptor word ACQ_CFG). Without SEC_EN the replica is periodic in LC
and ``C[U] = c[U mod LC]`` for every integer U. With SEC_EN the replica is the primary code
wiped by one secondary chip per primary period: SEC_LEN (7 bits, code 0 means 128; ``SL`` below,
``SL = 1`` without SEC_EN), SEC_START (7 bits, ``SEC_START < SL``, else STATUS 7) and the
secondary code SEC_CODE (128 bits, chip k is bit k, k = 0 .. SL - 1). Each code group has its
own: group 0 takes SEC_LEN and SEC_START from the descriptor and SEC_CODE from the engine
registers ACQ_SEC_CODE 0 .. 3; group g >= 1 takes SEC_LEN and SEC_START from ACQ_SEC_CFG g and
SEC_CODE from ACQ_SEC_CODE g 0 .. 3 (acquisition chapter, registers; latched at the job's
start like ACQ_GRP_L2). SEC_EN (descriptor) applies to every group. Below, SL, SEC_START and
SEC_CODE are those of the cell's group:

::

    C[U] = c[U mod LC] XOR (SEC_EN and SEC_CODE[(SEC_START + floor(U / LC)) mod SL])

U is the *unreduced* replica index ``PHASE_START + ph + m`` of data sample m at cell phase ph
(below), so SEC_START is the secondary chip of the primary period that holds replica samples
0 .. LC - 1 at data sample 0, that is the job's hypothesis of the secondary phase; a cell phase
with ``PHASE_START + ph >= LC`` starts in the period after it. A job searches one secondary
phase; software runs one job per hypothesis it wants (or SEC_EN = 0 with a coherent interval
within one primary period). In hardware each section's code feeder starts at its first
replica sample ``u0 = U0 mod LC`` with the secondary index ``(SEC_START + floor(U0 / LC)) mod
SL`` and steps the index (modulo SL) at every wrap of its replica sample from LC - 1 to 0; the
sign is applied to the feeder's sample before it enters the code holding register. The control
forms the secondary indices without a divide: ``(N div LC) mod SL`` and ``(G N div LC) mod SL``
come from the quotient bits of the restoring subtractions that give N mod LC and G N mod LC
(reduced modulo SL one bit at a time), and every addition of a remainder that wraps past LC
adds one more (one conditional subtraction of SL each).

Phases. Let W be the pass's phase window offset (below). Section s tap position t
(0 .. N - 1) in cycle j (0 .. N - 1) of block k (data samples ``kN .. kN + N - 1``) correlates
with the replica advanced by the *cell phase*

::

    ph[s][j] = W + r * N + j                        # offset from PHASE_START, 1/SPC chip
    u(s, j, k, t) = (PHASE_START + ph[s][j] + kN + t) mod LC
    P[s][j][k] = sum over t < N of z[kN + t] * (c[u(s, j, k, t)] ? -1 : +1)   # |P| <= 7 N

so that a cell phase ph means: data sample m lines up with replica sample
``(PHASE_START + ph + m) mod LC``. With SEC_EN, ``c[u(s, j, k, t)]`` above stands for ``C[U]``
with the unreduced index ``U = PHASE_START + ph[s][j] + kN + t`` (section *Secondary code*
above). In hardware each section's code holding register holds
``c[(PHASE_START + W + r N + kN + j + t) mod LC]`` at tap t in cycle j of block k: it shifts by
one replica sample a cycle and runs on unbroken from block to block (the delay hypothesis
``-ph`` falls by one every cycle, the sweep of section 4.4.1 of the thesis), fed by one code
feeder per section that starts at ``(PHASE_START + W + r N) mod LC``.

Doppler bins. The signed bin number of bin b (0 .. B - 1) is ``beta = b - B/2``. For block k,
``nk`` is the index (from the pass start) of the first input sample of decimated sample kN.
The partial correlation of every section is rotated for each bin:

::

    theta1[k] = (nk * DOP_STEP) mod 2^32;   th = (beta * theta1[k]) mod 2^32;   e = th >> 26
    RI[s][j][k][b] = rhu(PI * COS[e] + PQ * SIN[e], 7)             # 12-bit signed (|.| <= 1254)
    RQ[s][j][k][b] = rhu(PQ * COS[e] - PI * SIN[e], 7)

Post-integrator, per cell (s, j, b) of a pass. Coherent sums CI, CQ (16-bit signed) and the
non-coherent sum NC (32-bit unsigned):

::

    at the first block of a coherent interval:  CI = CQ = 0 (before the addition)
    CI = ssat_16(CI + RI);  CQ = ssat_16(CQ + RQ)            # SAT flag when a clamp acts
    at the last block of a coherent interval:
        mx = max(|CI|, |CQ|);  mn = min(|CI|, |CQ|)
        A  = mx + (mn >> 2) + (mn >> 3)                        # amplitude, 17 bits
        NC = usat_32((first interval ? 0 : NC) + A)            # NC_SAT flag when it clamps

After the pass's last block, MAG = NC of each cell.

Passes. ``NW = ceil(PHASE_COUNT / (G * N))`` phase windows (a shift: G N is a power of two)
and DOP_PASSES Doppler passes give ``NW * DOP_PASSES`` search passes, numbered
``p = d * NW + w``: window ``W = w * G * N`` and carrier word ``FW = DOP_CENTRE + d * B *
DOP_STEP`` (mod 2^32). Every search pass reads the same input samples from the job's start
sample with RES = 0. A cell is *valid* when ``ph < PHASE_COUNT``; cells of the last window at
or above PHASE_COUNT are computed and ignored.

Peak list and noise. Over the valid cells of all search passes: SUM (64-bit) and CNT of
their MAG values, ``NOISE = trunc(SUM / CNT)`` (``acg_div``), saturated to 32 bits.

Cell key and order. A valid cell has the key (MAG, p, g, ph, b), ordered: larger MAG first;
equal MAG: lower p, then lower g, then lower ph, then lower b. ``K(c) > K(e)`` means c comes
first. Each entry of a list records ph (PHASE, 16 bits), beta (BIN), g (SECTION), p (PASS)
and MAG.

Group bests. ``BEST[g]`` is the first cell, in key order, of the valid cells of code group g
over all search passes (no zone, no floor); groups g >= NG have none. The job's *best entry*
is the first of the BEST[g] in key order: the first valid cell of the whole search.

Exclusion zone (engine register ACQ_PEAK_CFG: ZC code cells, 0 .. 7, reset 2; ZB bins, 0 ..
3, reset 1). The absolute bin of a cell of search pass p is ``x = d * B + b`` with ``d = p div
NW`` its Doppler pass; its phase ph includes the window (``ph = W + r N + j``). Cells c and e
are in one zone when ``g_c = g_e``, ``|ph_c - ph_e| <= ZC`` and ``|x_c - x_e| <= ZB``. Zones
never span code groups and do not wrap at the ends of the code period or of the Doppler range.

Visiting order and steps. The cells of a job's search passes are visited in *steps*: search
pass by search pass in pass order, and within a pass step j = 0 .. N - 1 holds the cells of
phase index j of every section, visited in order of section s, then bin b (ascending). Steps
are numbered ``t = q * N + j`` over the job, q = 0, 1, .. the position of the pass among the
job's search passes (the verification pass has no steps).

Distinct peak list L (at most eight entries, in key order, empty at the job's start). The
*threshold of step t* is ``T_t = max(FLOOR, MAG of the eighth entry)`` of L as it stood after
every candidate of the steps up to ``t - 1 - DL`` had been processed (``DL = 3``, a fixed lag;
for ``t <= DL`` L is the empty list), where the MAG of the eighth entry counts 0 while L has
fewer than eight entries and FLOOR is the engine register ACQ_PEAK_FLOOR (reset 0). A valid
cell of step t is a *candidate* when ``MAG >= T_t``; only candidates are processed, in the
visiting order, each against L as it stands then:

::

    Z = the entries of L in the candidate's zone
    if Z is not empty:
        if K(c) > K(e) for every e in Z:  remove every entry of Z;  insert c
        else:                             drop c
    elif L has fewer than 8 entries:      insert c
    elif K(c) > K(L[7]):                  remove L[7];  insert c
    else:                                 drop c

so that L never holds two entries of one zone. The lag DL lets the hardware filter a step
while the candidates of the previous steps are still being inserted; it is part of the
definition, so the list does not depend on timing. A candidate is never dropped for lack of
room in the hardware: when its candidate queue is full, or the threshold of its step is not
yet known (the candidates of step t - 1 - DL are still being processed), the search waits, and
the cycles it waits are counted as SRCH_STALL (result record, register ACQ_SRCH_STALL); a job
whose steps have no candidate has SRCH_STALL 0. With FLOOR at most
the best entry's MAG, L[0] is the best entry.

Detection: the best entry is detected when ``MAG * 256 >= DET * NOISE`` (THRESH [15:0],
2^-8), otherwise STATUS 0. RATIO = ``NOISE == 0 ? 2^32 - 1 : usat_32(trunc(MAG * 256 /
NOISE))``.

Verification dwell (VERIFY_EN and detected). One more pass, numbered ``p = NW * DOP_PASSES``,
with every section running the best entry's group code (with that group's secondary code, SL and
SEC_START) as one group of S sections (window
start ``PHASE_START + ph - 1`` (mod LC), that is cell phases ``ph - 1 + r N + j``), carrier
word ``FW_v = FW(best pass) + BIN * DOP_STEP`` and the data that follow the search data: it
starts at the input sample and residue RES at which the search passes' MP-th decimated sample
ended, and its replica index is advanced by MP (so ``u = (PHASE_START + ph - 1 + r N + j +
MP + kN + t) mod LC``; the engine counts MP mod LC while the first pass runs, no modulo
operator). With SEC_EN its replica is ``C[U]`` with the unreduced ``U = PHASE_START + ph - 1 +
r N + j + MP + kN + t`` (``floor`` of a negative U / LC is -1: PHASE_START = ph = 0), so the
secondary chips continue from the search data; the engine counts ``floor(MP / LC) mod SL``
beside MP mod LC. Its cells with ``r N + j`` in 0 .. 2 and beta in -1 .. 1 are the candidates; the
largest MAG wins (ties: lower phase, then lower beta). Confirmed when ``MAG_v * 256 >= CONF *
NOISE`` (THRESH [31:16]): STATUS 2 and the best peak fields report the verification cell:
PHASE = ``(ph - 1 + r N + j) mod 2^16``, BIN = ``BIN + beta_v``, PASS = the verification pass,
CAR_FW = ``FW_v + beta_v * DOP_STEP``, MAG = MAG_v, RATIO from MAG_v. Not confirmed: STATUS 1
and the best peak fields stay those of the search. Without VERIFY_EN a detection is STATUS 1.

Handover start values (confirmed peaks). From the verification data's first input sample
``SV`` (band sample index), the replica chip phase of each candidate phase ``q = ph - 1 + i``
(i = 0, 1, 2) at SV is ``U = (PHASE_START + q + MP) mod LC`` replica samples plus the fraction that the decimation
NCO has reached at SV, ``(RES_v + DS) / 2^32`` of a replica sample (RES_v the residue after the
last search dump): in code NCO units ``V = (U << (32 - LOG2_SPC)) + ((RES_v + DS) >>
LOG2_SPC)`` (2^-32 chip, 47 bits), ``CF = V mod 2^32`` and ``CI = V >> 32``, less CODE_LEN
if it reaches CODE_LEN (this reduction is not a period start). These are the phases of sample
SV; three trackers advance them over the band's samples SV + 1, SV + 2, ... as the writer
writes them, one input sample at a time in model terms:

::

    A = CF + CODE_STEP;  CF = A mod 2^32;  CI = CI + (A >> 32)
    if CI >= CODE_LEN:  CI = CI - CODE_LEN;  EPOCH_SIDX = this sample's index;  EPOCH_CF = CF

so each tracker keeps the most recent sample at which its code period started (EPOCH_SIDX,
with the code fraction EPOCH_CF there). A tracker processes every sample the writer has
written, up to ``wr_sidx``; at confirmation the winner's tracker gives the handover start
values: HO_SIDX = EPOCH_SIDX, HO_CP_FRAC = EPOCH_CF, HO_FW = the confirmed CAR_FW and HO_STEP
``= CODE_STEP + (((CAR_FW - DOP_CENTRE) * CAR_AID) >>> 28)`` (CAR_FW - DOP_CENTRE as a 32-bit
signed difference, CAR_AID the engine register ACQ_CAR_AID). The result is given once the
trackers have processed every sample below the writer's index taken at the confirmation. The
start values are valid only if EPOCH_SIDX is still in the buffer (``wr_sidx - EPOCH_SIDX <=
CFG.sbuf_words * 8`` with the writer's index at the result) and a period start has been seen;
otherwise the result is STATUS 2 without handover values.
The handover start values are those of the primary code: HO_SIDX is the start of a primary
period and no secondary index is handed over, also with SEC_EN (the tracking channel takes
SEC_EN from its template, which software sets to 0 for a signal with a secondary code, and
finds the secondary phase by its secondary-code synchronization, section *Secondary-code
synchronization*).

Overrun and waiting. A reader word that reports overrun (its samples were overwritten before
they were read, or a discontinuity) ends the job with STATUS 6; nothing of the pass is
reported. Words not yet delivered (samples not yet written, or, with a single bank, the bank
serving the writer or another port) are waited for; the cycles spent waiting are counted
(CYC_WAIT, acquisition chapter, Control) and excluded from the busy fraction.

Busy. CYC_BUSY counts the cycles in which the sections produce partial correlations of the
job; CYC_JOB the cycles from the job's start to its result, less the CYC_WAIT cycles.

Correlation-map dump (MAP_DUMP). After each search pass the MAG values of all its cells go to
ring 2 as records of ``1 + B`` beats, one record per section and four consecutive j (``j0 =
4 i``): beat 0 [7:0] TYPE = 0x03, [11:8] LEN_M1 = B, [23:16] JOB_ID, [31:24] PASS, [35:32]
section s, [47:40] j0, [63:48] ph of j0; beat ``1 + q * B / 4 + b / 4`` holds the MAG of
(j0 + q, b) at bits ``[32 (b mod 4) +: 32]``. A pass's records leave section by section
(s = 0 first), j0 ascending within a section. A record that finds ring 2's staging full is
dropped whole and counted by the DMA; the engine never waits for the dump.

Acquisition result record
-------------------------

One record per finished job on ring 1 (RING_ACQ), 8 beats, layout conventions as above.
Code phases are in units of ``1 / SPC`` chip (SPC: the job's samples per chip after the
acquisition reader's decimation) counted from the job's PHASE_START; Doppler bins are signed
bin numbers around the pass's Doppler centre.

Beat 0:

=========== ===== ===========================================================================
[7:0]       8     TYPE = 0x02 (acquisition result)
[11:8]      4     LEN_M1 = 7 + ceil(S / 2) (main 15, smallest 8)
[15:12]     4     PEAKS: entries in the distinct peak list (0 .. 8)
[23:16]     8     JOB_ID
[27:24]     4     STATUS: 0 no detection, 1 detected not confirmed, 2 confirmed, 3 confirmed
                  and handed over, 4 confirmed, handover refused (no free channel, or
                  HO_CTRL.HO_EN = 0), 5 aborted by software, 6 samples overwritten before
                  use, 7 descriptor error
[28]        1     SAT: a coherent sum of any pass of the job, the verification pass included,
                  was clamped
[29]        1     NC_SAT: a non-coherent sum of any pass of the job, the verification pass
                  included, was clamped
[31:30]     2     reserved
[38:32]     7     HO_CHAN: channel of the handover (STATUS 3)
[42:39]     4     HO_GEN: its generation
[47:43]     5     reserved
[95:48]     48    START_SIDX: first band sample of the job
[127:96]    32    NOISE: noise floor (mean non-coherent amplitude, unit as MAG)
=========== ===== ===========================================================================

Beat 1 (best peak; confirmed value when STATUS >= 2):

=========== ===== ===========================================================================
[15:0]      16    PHASE: code phase
[23:16]     8     BIN: Doppler bin (signed)
[31:24]     8     PASS: pass number
[63:32]     32    CAR_FW: carrier word of the peak (band carrier NCO units)
[95:64]     32    MAG: non-coherent amplitude sum
[127:96]    32    RATIO: MAG / NOISE, unit 2^-8
=========== ===== ===========================================================================

Beats 2 .. 5: the distinct peak list L, entry q (q = 0 .. 7, first in key order first) in beat
``2 + q / 2`` at bits [63:0] (even q) or [127:64] (odd q): [15:0] PHASE, [23:16] BIN, [27:24]
SECTION (the code group g), [31:28] PASS (low 4 bits), [63:32] MAG; entries q >= PEAKS are 0.

Beat 6 (handover start values, STATUS 2 to 4 when valid): [47:0] HO_SIDX, the channel's start
sample; [79:48] HO_STEP, the aided code step; [111:80] HO_FW, the carrier word; [112]
HO_VALID; [127:113] SRCH_STALL, cycles the search waited on its candidate queue or its step
threshold (saturates at 2^15 - 1; ACQ_SRCH_STALL has the full count).

Beat 7 (throughput): [31:0] CYC_BUSY, cycles in which the engine computed partial
correlations; [63:32] CYC_JOB, cycles from job start to result; [95:64] BLOCKS, data blocks
processed; [127:96] HO_CP_FRAC, the code fraction at HO_SIDX (2^-32 chip). CYC_BUSY / CYC_JOB
is the busy fraction measured against the target of at least 90% (CYC_JOB excludes the cycles
spent waiting for the writer).

Beats 8 .. 7 + ceil(S / 2): the group bests, BEST[g] (g = 0 .. S - 1) in beat ``8 + g / 2`` at
bits [63:0] (even g) or [127:64] (odd g), entry layout as beats 2 .. 5 (SECTION = g); groups g
>= NG are 0.

Snapshot records
----------------

Snapshot capture (sample-buffer chapter, section *Snapshot capture*) writes three record types
on ring 3 (RING_SNAP), layout conventions as for the epoch record (beat b at byte offset 16 b,
little-endian, reserved bits 0). A capture is one header record, data records 0, 1, ... in
order, and one end record; any of them can be missing if the DMA dropped it (the end record's
DROPS and the capture's SNAP_DROP register count the dropped header and data records).
``SNAP_ID`` (8 bits) identifies the capture in all three.

Header record, 2 beats. Beat 0:

=========== ===== ===========================================================================
Bits        Width Field
=========== ===== ===========================================================================
[7:0]       8     TYPE = 0x04 (snapshot header)
[11:8]      4     LEN_M1 = 1
[13:12]     2     MODE: trigger mode (0 NOW, 1 SIDX, 2 TIME, 3 TCAP)
[15:14]     2     BAND
[23:16]     8     SNAP_ID
[24]        1     TTAG_VALID: TTAG is the start sample's time (the start index is in the band's
                  current segment)
[31:25]     7     reserved
[55:32]     24    BLOCKS: the capture is 16 * BLOCKS samples
[63:56]     8     reserved
[111:64]    48    START_SIDX: band sample index S of the capture's first sample
[127:112]   16    DECIM used for the time mapping (0 shown as 0, used as 1)
=========== ===== ===========================================================================

Beat 1: [63:0] TTAG, sample-clock time of sample START_SIDX (0 unless TTAG_VALID);
[127:64] TRIG_TIME: the trigger time T (MODE TIME: SNAP_TIME; MODE TCAP: CAP + SNAP_TIME;
0 in MODE NOW and SIDX).

Data record, 1 + n beats (n = 1 .. 15). Beat 0:

=========== ===== ===========================================================================
[7:0]       8     TYPE = 0x05 (snapshot data)
[11:8]      4     LEN_M1 = n: number of data beats
[15:12]     4     reserved
[23:16]     8     SNAP_ID
[31:24]     8     reserved
[63:32]     32    SEQ: data record number in the capture, 0 for the first
[111:64]    48    FIRST_SIDX = START_SIDX + 240 SEQ: band sample index of the first sample
[127:112]   16    reserved
=========== ===== ===========================================================================

Beats 1 .. n: 16 samples each; data beat p (p = 1 .. n) holds samples
``FIRST_SIDX + 16 (p - 1) + j``, j = 0 .. 15, sample j in byte j (bits [8j + 7 : 8j]): bits
[8j + 7 : 8j + 4] the I code and [8j + 3 : 8j] the Q code, each ``{sign, mag[2:0]}``
(``acg_smp_code_t``; smallest configuration: ``mag[1:0] = 0``, level +-1 or +-3). Every data
record has n = 15 (240 samples) except the capture's last, which has the remaining beats. In a
capture that stopped (overrun or abort) the last record's samples after the last sample
received are 0 (padding to its n); the end record's SAMPLES gives how many are valid.

End record, 1 beat:

=========== ===== ===========================================================================
[7:0]       8     TYPE = 0x06 (snapshot end)
[11:8]      4     LEN_M1 = 0
[13:12]     2     END: 0 complete, 1 stopped on an overrun word, 2 aborted by software
[15:14]     2     reserved
[23:16]     8     SNAP_ID
[31:24]     8     reserved
[63:32]     32    SAMPLES: samples received and written into data records (a multiple of 8)
[95:64]     32    DROPS: header and data records of this capture dropped at DMA staging
[127:96]    32    RECORDS: data records presented (dropped ones included)
=========== ===== ===========================================================================

Spectrum records
----------------

A spectrum dump of front-end port p (front-end chapter, section *Spectrum dump*) writes
``max(1, N / 32)`` spectrum records on ring 3 (RING_SNAP), N = ``CFG.fe_mon_points``, layout
conventions as for the epoch record. Record r (r = 0 .. max(1, N/32) - 1) is 1 + n beats,
n = min(8, N / 4). Beat 0:

=========== ===== ===========================================================================
Bits        Width Field
=========== ===== ===========================================================================
[7:0]       8     TYPE = 0x07 (spectrum)
[11:8]      4     LEN_M1 = n: number of data beats (8; 4 for N = 16)
[13:12]     2     PORT: front-end port p
[15:14]     2     reserved
[23:16]     8     DUMP_ID: the port's ``DUMP_CNT`` mod 256 when the dump started
[31:24]     8     SEQ = r: record number in the dump, 0 for the first
[63:32]     32    GROUP: the dumped group's number (``MON_RES_CNT`` after it was stored)
[92:64]     29    FLOOR: the group's detector floor
[95:93]     3     reserved
[99:96]     4     L = log2 N
[127:100]   28    reserved
=========== ===== ===========================================================================

Beats 1 .. n: data beat q (q = 1 .. n) holds bins ``k = 32 r + 4 (q - 1) + i``, i = 0 .. 3,
bin i in bits [32 i + 28 : 32 i] as P[k] (29 bits, front-end chapter, section *Power and
averaging*), bits [32 i + 31 : 32 i + 29] reserved (0). Bins k >= N/2 are the negative
frequencies ``(k - N) * 81.84 MHz / N``.

A dump's records are presented in order of SEQ, each whole; records of another port's dump
or of a snapshot capture never interleave with a record but may come between two records of
a dump. Any record may be missing if the DMA staging dropped it (REC_DROP).

Status
------

This chapter is the specification. The code generator, lanes, channel state, scheduler and
loop engine are built to it and their unit tests compare the RTL with the reference model
bit for bit (test plan). The acquisition engine is built and its unit test compares it with
the model bit for bit (acquisition chapter, status). The lock unit is built to its formats
here and test_lock compares it with the model bit for bit.
