"""Seed override of a test run (make test-seeds). Every testbench has fixed seeds: the one that
run_tb passes to Verilator (+verilator+seed) and to cocotb, and the ones with which the Python
environments create their random generators. With ACG_SEED unset (make test) every seed is
that fixed value. With ACG_SEED=<n> each fixed seed s is replaced by a seed drawn from n and s
(so generators with different fixed seeds stay different, and one n reproduces one run)."""

import hashlib
import os

ENV = "ACG_SEED"


def run_seed():
    """The run's seed override (an integer), or None when ACG_SEED is unset or empty."""
    text = os.environ.get(ENV, "").strip()
    if not text:
        return None
    try:
        return int(text, 0)
    except ValueError as exc:
        raise ValueError(f"{ENV}={text!r}: not an integer") from exc


def seed(fixed):
    """The seed to use in place of the fixed seed `fixed` (an integer): `fixed` itself without
    an override, else 31 bits of SHA-256 of the override and `fixed`, never 0 (Verilator's
    +verilator+seed+0 picks a seed of its own)."""
    n = run_seed()
    if n is None:
        return fixed
    digest = hashlib.sha256(f"{n}:{int(fixed)}".encode()).digest()
    return (int.from_bytes(digest[:4], "little") & 0x7FFF_FFFF) or 1
