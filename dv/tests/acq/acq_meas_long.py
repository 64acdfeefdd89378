"""Throughput on a longer dwell: the measurement of acq_meas (GPS L1 C/A, samples already
buffered, SPC 2, every bin, one window of all code phases, one pass without verification or
map dump) with as many blocks as the sample buffer holds: main 240 blocks of 128 (15.0 ms of
4.092 Msps data, the longest prebuffered dwell: the buffer holds 16 ms there, so a 20 ms
dwell cannot be prebuffered), smallest 120 blocks of 64 (3.75 ms).
Prints ACQ_MEAS: the partial correlations per busy cycle (S x N, the sections' products while
they are busy), CYC_BUSY, CYC_JOB, CYC_WAIT, the busy fraction CYC_BUSY / CYC_JOB and the
average partial correlations per job cycle. The main configuration's target is a busy fraction
of at least 90% (a failing figure fails the test); the smallest configuration's figure is
printed only. The result is also checked bit-exact against the model."""

import pyuvm

from acq import acq_meas

DWELL = {"main": (20, 12), "small": (10, 12)}  # COH, NONCOH


@pyuvm.test()
class AcqMeasLong(acq_meas.AcqMeasBase):
    SEED = 8315
    WATCHDOG_CYCLES = 1200000
    DWELL = DWELL
    DWELL_TEXT = ", long dwell"
