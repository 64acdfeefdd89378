"""Spreading and secondary codes for the signal generator and the code-generator model.

Chips are returned as int8 arrays of logic values (0 or 1); chip_to_level() maps logic 0 to +1
and logic 1 to -1, the usual GNSS convention.

What is standard and what is a test code:
- GPS L1 C/A: Gold codes of the two 10-stage LFSRs G1 = 1 + x^3 + x^10 and
  G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10 with the standard G2 phase-selector taps of
  PRN 1..32 (GPS interface specification IS-GPS-200, Table 3-Ia). The first ten chips of every
  PRN are checked against the octal values of that table (ca_first10_octal()).
- GPS L5: primary codes from the 13-stage XA (1 + x^9 + x^10 + x^12 + x^13, short-cycled to
  8190 chips) and XB (1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13) registers, 10230
  chips. The per-PRN XB initial states of the interface specification are not typed in: test
  codes take an XB initial state given by the caller. Secondary codes are the standard
  Neuman-Hofman codes NH10 (I5) and NH20 (Q5).
- Galileo E5a: primary codes from two 14-stage registers with the polynomials of the Galileo
  OS SIS ICD (octal 40503 and 50661), 10230 chips; the per-code start values of register 2
  are not typed in and are given by the caller. E5a-I secondary code: the 20-chip code of the
  ICD (hex 842E9); E5a-Q 100-chip secondary codes are memory codes of this package.
- Galileo E1-B and E1-C: the real memory codes are not available here, so memory_code()
  makes pseudo-random codes of the right length (4092 chips) from a fixed seed. The E1-C
  secondary code is the 25-chip code CS25 of the ICD (hex 380AD90, first 25 bits).
"""

import numpy as np

# G2 phase-selector taps (stage numbers 1..10) of GPS PRN 1..32.
CA_G2_TAPS = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7), 14: (7, 8), 15: (8, 9),
    16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9),
    23: (1, 3), 24: (4, 6), 25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6),
    30: (2, 7), 31: (3, 8), 32: (4, 9),
}

# First ten chips of each C/A code, octal, as listed in IS-GPS-200 Table 3-Ia.
CA_FIRST10_OCTAL = {
    1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455, 7: 0o1131, 8: 0o1454,
    9: 0o1626, 10: 0o1504, 11: 0o1642, 12: 0o1750, 13: 0o1764, 14: 0o1772, 15: 0o1775,
    16: 0o1776, 17: 0o1156, 18: 0o1467, 19: 0o1633, 20: 0o1715, 21: 0o1746, 22: 0o1763,
    23: 0o1063, 24: 0o1706, 25: 0o1743, 26: 0o1761, 27: 0o1770, 28: 0o1774, 29: 0o1127,
    30: 0o1453, 31: 0o1625, 32: 0o1712,
}

CA_LEN = 1023
L5_LEN = 10230
E5A_LEN = 10230
E1_LEN = 4092

# Feedback taps (stage numbers, stage 1 is the input end) of the standard registers.
G1_TAPS = (3, 10)
G2_TAPS = (2, 3, 6, 8, 9, 10)
L5_XA_TAPS = (9, 10, 12, 13)
L5_XB_TAPS = (1, 3, 4, 6, 7, 8, 12, 13)
L5_XA_SHORT = 8190
E5A_R1_OCTAL = 0o40503
E5A_R2_OCTAL = 0o50661

NH10 = "0000110101"
NH20 = "00000100110101001110"
E5A_I_SEC_HEX = ("842E9", 20)
E1C_SEC_HEX = ("380AD90", 25)


def bits_from_string(text):
    """'0101' -> int8 array [0, 1, 0, 1]."""
    return np.array([int(c) for c in text], dtype=np.int8)


def bits_from_hex(hex_text, length):
    """First 'length' bits of a hexadecimal string, most significant bit first."""
    value = int(hex_text, 16)
    total = 4 * len(hex_text)
    bits = [(value >> (total - 1 - k)) & 1 for k in range(length)]
    return np.array(bits, dtype=np.int8)


def chip_to_level(chips):
    """Logic chips (0/1) to levels (+1/-1) as int8."""
    return (1 - 2 * np.asarray(chips, dtype=np.int8)).astype(np.int8)


class Lfsr:
    """Fibonacci shift register, stages numbered 1..n from the input end.

    Each step outputs the state of stage n (or the XOR of the 'out_taps' stages when given),
    then shifts by one: stage 1 takes the XOR of the feedback stages. The state is a list of
    0/1 values, element k for stage k+1."""

    def __init__(self, stages, fb_taps, init):
        self.stages = stages
        self.fb_taps = tuple(fb_taps)
        self.state = [int(b) & 1 for b in init]
        assert len(self.state) == stages, "initial state length differs from the stage count"

    def output(self, out_taps=None):
        taps = (self.stages,) if out_taps is None else out_taps
        val = 0
        for t in taps:
            val ^= self.state[t - 1]
        return val

    def step(self):
        fb = 0
        for t in self.fb_taps:
            fb ^= self.state[t - 1]
        self.state = [fb] + self.state[:-1]


def gold_code(length, taps1, init1, taps2, init2, out_taps2=None, stages=10, reset1_at=None):
    """Generic dual-LFSR Gold code: chip = out(reg1) XOR out(reg2).

    out_taps2 selects the stages of register 2 whose XOR forms its output (G2 phase
    selection); reset1_at short-cycles register 1 back to its initial state after that many
    chips (GPS L5 XA)."""
    r1 = Lfsr(stages, taps1, init1)
    r2 = Lfsr(stages, taps2, init2)
    chips = np.zeros(length, dtype=np.int8)
    for k in range(length):
        if reset1_at is not None and k > 0 and k % reset1_at == 0:
            r1 = Lfsr(stages, taps1, init1)
        chips[k] = r1.output() ^ r2.output(out_taps2)
        r1.step()
        r2.step()
    return chips


def gps_ca(prn):
    """GPS L1 C/A code of PRN 1..32, 1023 logic chips."""
    return gold_code(CA_LEN, G1_TAPS, [1] * 10, G2_TAPS, [1] * 10, out_taps2=CA_G2_TAPS[prn])


def ca_first10_octal(chips):
    """First ten chips as the octal number of IS-GPS-200 Table 3-Ia (first chip is the MSB)."""
    val = 0
    for c in chips[:10]:
        val = (val << 1) | int(c)
    return val


def gps_l5_primary(xb_init):
    """GPS L5 primary code (10230 chips) for an XB initial state of 13 bits (stage 1 first)."""
    return gold_code(L5_LEN, L5_XA_TAPS, [1] * 13, L5_XB_TAPS, xb_init, stages=13,
                     reset1_at=L5_XA_SHORT)


def _octal_taps(poly_octal, stages):
    """Feedback stages of a polynomial given in octal (bit k = coefficient of x^k)."""
    return tuple(k for k in range(1, stages + 1) if (poly_octal >> k) & 1)


def galileo_e5a_primary(r2_init):
    """Galileo E5a primary code (10230 chips) for a 14-bit register-2 start value."""
    return gold_code(E5A_LEN, _octal_taps(E5A_R1_OCTAL, 14), [1] * 14,
                     _octal_taps(E5A_R2_OCTAL, 14), r2_init, stages=14)


def memory_code(length, seed):
    """Pseudo-random memory code of 'length' logic chips from a fixed seed (E1-B, E1-C,
    E5a-Q secondary codes and short test codes)."""
    rng = np.random.default_rng(seed)
    return rng.integers(0, 2, size=length, dtype=np.int8)


def random_state(stages, seed):
    """A non-zero LFSR initial state from a fixed seed."""
    rng = np.random.default_rng(seed)
    while True:
        st = [int(b) for b in rng.integers(0, 2, size=stages)]
        if any(st):
            return st


def self_check():
    """Check the typed-in C/A tables against each other; raise AssertionError on a mismatch.
    Also checks the Gold property of the 1023-chip codes (balanced to one chip)."""
    for prn in CA_G2_TAPS:
        code = gps_ca(prn)
        got = ca_first10_octal(code)
        assert got == CA_FIRST10_OCTAL[prn], f"C/A PRN {prn}: first chips {got:o}"
        ones = int(code.sum())
        assert ones == 512, f"C/A PRN {prn}: {ones} ones, expected 512"
    l5 = gps_l5_primary([1] * 13)
    assert len(l5) == L5_LEN
    assert bits_from_hex(*E1C_SEC_HEX).size == 25


# ------------------------------------------------------------------------------------------
# Secondary codes of the two-component channels (code generator chapter, section
# Two-component channels). Typed in from the interface specifications: NH10 and NH20 in
# binary (IS-GPS-705), CS20 of E5a-I and CS25 of E1-C in hexadecimal (Galileo OS SIS ICD,
# secondary codes table; the hexadecimal form is padded with zeros after the last chip). The
# E5a-Q 100-chip codes are per satellite and are not typed in: sec_code("E5AQ", seed) gives
# a 100-chip memory code in their place.
# ------------------------------------------------------------------------------------------
SEC_CODE_DEFS = {
    "NH10": ("bin", NH10, 10),
    "NH20": ("bin", NH20, 20),
    "CS20": ("hex",) + E5A_I_SEC_HEX,
    "CS25": ("hex",) + E1C_SEC_HEX,
}

# Properties of the typed-in codes that the specification states (code generator chapter):
# peak aperiodic autocorrelation sidelobe, smallest Hamming distance between the code and a
# non-zero cyclic shift of it, and between the code and the complement of any cyclic shift.
SEC_CODE_PROPS = {
    "NH10": dict(psl=2, dmin=4, dneg=4, sc_err_max=1),
    "NH20": dict(psl=2, dmin=8, dneg=8, sc_err_max=3),
    "CS20": dict(psl=4, dmin=8, dneg=8, sc_err_max=3),
    "CS25": dict(psl=2, dmin=12, dneg=11, sc_err_max=5),
}


def sec_code(name, seed=None):
    """Logic chips (0/1) of a named secondary code; "E5AQ" is a 100-chip memory code from
    'seed' (the real codes are not typed in)."""
    if name == "E5AQ":
        return memory_code(100, 11 if seed is None else seed)
    kind, text, length = SEC_CODE_DEFS[name]
    if kind == "bin":
        bits = bits_from_string(text)
        assert bits.size == length
        return bits
    return bits_from_hex(text, length)


def sec_code_word(chips):
    """Chips to a register word: chip k at bit k (SEC_CODE, SEC2_CODE)."""
    w = 0
    for k, c in enumerate(chips):
        w |= (int(c) & 1) << k
    return w


def aperiodic_psl(chips):
    """Peak sidelobe of the aperiodic autocorrelation of the levels (+1 for 0, -1 for 1)."""
    lv = chip_to_level(chips).astype(np.int64)
    n = lv.size
    return max(abs(int(np.dot(lv[:n - k], lv[k:]))) for k in range(1, n))


def shift_distances(chips):
    """(dmin, dneg): the smallest Hamming distance between the code and a non-zero cyclic
    shift of it, and between the code and the complement of any cyclic shift."""
    b = np.asarray(chips, dtype=np.int8)
    n = b.size
    dmin = min(int(np.sum(b != np.roll(b, k))) for k in range(1, n))
    dneg = min(int(np.sum(b != (1 - np.roll(b, k)))) for k in range(n))
    return dmin, dneg


def sec_code_properties(name):
    """The specification's properties of a typed-in secondary code, computed: psl, dmin,
    dneg and the largest SC_ERR for which the synchronization's match is unique (every
    other shift and every complemented shift lies more than 2 SC_ERR chips away)."""
    chips = sec_code(name)
    dmin, dneg = shift_distances(chips)
    return dict(psl=aperiodic_psl(chips), dmin=dmin, dneg=dneg,
                sc_err_max=(min(dmin, dneg) - 1) // 2)


def sec_self_check():
    """Slow checks of the secondary codes against their defining properties: lengths, the
    hexadecimal padding of the ICD's notation, the Neuman-Hofman codes' aperiodic sidelobe of
    2, the distances that bound SC_ERR, and the tiered periods of the two-component signals
    (the pilot's secondary period a whole number of data periods)."""
    for name, props in SEC_CODE_PROPS.items():
        got = sec_code_properties(name)
        assert got == props, f"{name}: {got} != {props}"
    for name in ("CS20", "CS25"):
        _, text, length = SEC_CODE_DEFS[name]
        total = 4 * len(text)
        value = int(text, 16)
        assert total - length < 4 and value & ((1 << (total - length)) - 1) == 0, \
            f"{name}: hexadecimal form not zero-padded after chip {length}"
        assert sec_code(name).size == length
    # NH10 and NH20: the binary strings of IS-GPS-705 as numbers
    assert int(NH10, 2) == 0x35 and int(NH20, 2) == 0x04D4E
    # The data period divides the pilot period: L5 (NH20 over NH10), E5a (100 over CS20);
    # E1-B has no secondary code (a symbol is a 4 ms primary period, CS25 of E1-C 25 of them).
    assert 20 % sec_code("NH10").size == 0 and 100 % sec_code("CS20").size == 0
    assert sec_code("E5AQ").size == 100
    # chip k at bit k round trip
    for name in SEC_CODE_DEFS:
        c = sec_code(name)
        w = sec_code_word(c)
        assert [(w >> k) & 1 for k in range(c.size)] == [int(x) for x in c]
