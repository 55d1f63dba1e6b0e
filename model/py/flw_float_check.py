#!/usr/bin/env python3
# =============================================================================
# flw_float_check.py : plant and float detector against theory
# =============================================================================
"""Check the C plant and the floating-point detector against theory.

The library is the floating-point build of the C model (make model-float-lib).
Every check prints its figure and its bound; any failure gives a non-zero exit.
"""

import argparse
import ctypes
import math
import sys

import numpy as np
from scipy import special, stats

N_BITS = 36864
PATTERNS = 16
PW50 = 1.0


class Rng(ctypes.Structure):
    _fields_ = [("state", ctypes.c_uint64)]


class Field(ctypes.Structure):
    _fields_ = [("hard", ctypes.c_uint8), ("value", ctypes.c_float)]


class DetCfg(ctypes.Structure):
    _fields_ = [("g1", ctypes.c_int), ("g2", ctypes.c_int),
                ("p1", ctypes.c_int * PATTERNS), ("p2", ctypes.c_int * PATTERNS),
                ("scale", ctypes.c_int * PATTERNS), ("bias", ctypes.c_int * PATTERNS),
                ("k_ext", ctypes.c_int), ("k_ap", ctypes.c_int), ("k_dec", ctypes.c_int),
                ("later", ctypes.c_int), ("erase_start", ctypes.c_int),
                ("erase_len", ctypes.c_int)]


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(path)
        self.lib.flw_plant_samples.argtypes = [
            ctypes.POINTER(ctypes.c_uint8), ctypes.c_double, ctypes.c_double,
            ctypes.POINTER(Rng), ctypes.POINTER(ctypes.c_float)]
        self.lib.flw_plant_det_cfg.argtypes = [ctypes.c_double, ctypes.c_double,
                                               ctypes.POINTER(DetCfg)]
        self.lib.flw_det_pass.argtypes = [ctypes.POINTER(DetCfg), ctypes.POINTER(ctypes.c_float),
                                          ctypes.POINTER(Field)]
        self.lib.flw_rng_seed.argtypes = [ctypes.POINTER(Rng), ctypes.c_uint64]

    def samples(self, bits, sigma, seed):
        rng = Rng()
        self.lib.flw_rng_seed(ctypes.byref(rng), seed)
        bits = np.ascontiguousarray(bits, dtype=np.uint8)
        out = np.zeros(N_BITS, dtype=np.float32)
        self.lib.flw_plant_samples(bits.ctypes.data_as(ctypes.POINTER(ctypes.c_uint8)), PW50,
                                   sigma, ctypes.byref(rng),
                                   out.ctypes.data_as(ctypes.POINTER(ctypes.c_float)))
        return out.astype(np.float64) / 8.0

    def detect(self, samples, sigma):
        cfg = DetCfg()
        self.lib.flw_plant_det_cfg(PW50, sigma, ctypes.byref(cfg))
        values = np.ascontiguousarray(samples * 8.0, dtype=np.float32)
        fields = (Field * N_BITS)()
        self.lib.flw_det_pass(ctypes.byref(cfg),
                              values.ctypes.data_as(ctypes.POINTER(ctypes.c_float)), fields)
        hard = np.array([f.hard for f in fields], dtype=np.uint8)
        llr = np.array([f.value for f in fields]) * 64.0 / (16.0 * cfg.k_ext)
        return hard, llr


# =============================================================================
# Theory
# =============================================================================


def pulse(t, pw50=PW50):
    c = 2.0 * math.sqrt(math.log(2.0)) / pw50
    return (special.erf(c * t) - special.erf(c * (t - 1.0))) / 2.0


def readback(bits, span=4):
    nrz = 2.0 * bits - 1.0
    taps = pulse(np.arange(-span, span + 1)) / pulse(0.0)
    return np.convolve(nrz, taps)[span:span + len(bits)]


def q_function(x):
    return 0.5 * special.erfc(x / math.sqrt(2.0))


# =============================================================================
# Checks
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", required=True)
    parser.add_argument("--sectors", type=int, default=4)
    args = parser.parse_args()

    model = Model(args.lib)
    rand = np.random.default_rng(7)
    failures = []

    def check(name, value, low, high):
        verdict = "ok" if low <= value <= high else "FAIL"
        print(f"{name:40s} {value:12.5g}   bound {low:.5g} to {high:.5g}   {verdict}")
        if verdict != "ok":
            failures.append(name)

    # Transition width: the erf step has a Gaussian derivative of FWHM PW50
    t = np.linspace(-3.0, 3.0, 60001)
    slope = np.gradient(special.erf(2.0 * math.sqrt(math.log(2.0)) * t / PW50), t)
    above = t[slope >= slope.max() / 2.0]
    check("transition FWHM / PW50", (above[-1] - above[0]) / PW50, 0.999, 1.001)

    # Noiseless plant against an independent convolution
    bits = rand.integers(0, 2, N_BITS, dtype=np.uint8)
    clean = model.samples(bits, 0.0, 1)
    check("plant error vs. NumPy, max abs", float(np.max(np.abs(clean - readback(bits)))), 0.0, 1e-5)

    # Noise level and shape
    sigma = 0.5
    noise = model.samples(bits, sigma, 2) - clean
    check("noise sigma / set sigma", float(np.std(noise)) / sigma, 0.98, 1.02)
    check("noise KS p-value", float(stats.kstest(noise / sigma, "norm").pvalue), 1e-3, 1.0)

    # Detector bit error rate against the union estimate of ML detection on 1 + D.
    # Every error event of length k has the minimum distance and weight k at an
    # input probability of 2^(1 - k), so the estimate is 4 Q(sqrt(2) / sigma).
    for snr_db in (8.0, 9.0):
        sigma = 10.0 ** (-snr_db / 20.0)
        errors = 0
        consistent = 0
        for sector in range(args.sectors):
            bits = rand.integers(0, 2, N_BITS, dtype=np.uint8)
            hard, llr = model.detect(model.samples(bits, sigma, 100 + sector), sigma)
            errors += int(np.sum(hard != bits))
            consistent += int(np.sum((llr < 0) == (hard == 1)))
        total = args.sectors * N_BITS
        bound = q_function(math.sqrt(2.0) / sigma)
        check(f"BER / Q(sqrt(2)/sigma) at {snr_db:.0f} dB", errors / total / bound, 2.0, 8.0)
        check(f"LLR sign agrees with decision, {snr_db:.0f} dB", consistent / total, 0.9999, 1.0)

    if failures:
        print("failed: " + ", ".join(failures))
        sys.exit(1)
    print("float model checks passed")


if __name__ == "__main__":
    main()
