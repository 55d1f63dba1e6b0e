#!/usr/bin/env python3
# =============================================================================
# gen_farrow.py : Farrow coefficients and preamble tone table
# =============================================================================
"""Farrow design and quarter-wave tone table for flw_itr.

Writes rtl/itr/flw_farrow_pkg.sv and prints the passband error of the design
before and after rounding, the coefficient table and the bounds of the Horner
values. With --check it fails when the committed package differs from a fresh
run instead of writing it.
"""

import argparse
import pathlib
import sys

import numpy as np

TAPS = 14               # samples x[m-6] .. x[m+7]
ORDER = 4               # quartic in the centred fraction
COEF_FRAC = 8           # coefficients in units of 1/256
VALUE_FRAC = 3          # sub-filter and Horner values in units of 1/8 LSB
MU_W = 8                # fraction bits
SAMPLE_MAX = 128        # largest input magnitude
VALUE_LIMIT = 1 << 14   # Horner multiplicands stay below this magnitude
BAND = 0.4375           # upper band edge, fraction of the sample rate
REWEIGHTS = 2           # Lawson steps toward equal ripple
FREQ_POINTS = 96
MU_POINTS = 24
REPORT_FREQS = (0.10, 0.20, 0.30, 0.35, 0.40, 0.4375)
FIRST_TAP = -(TAPS // 2) + 1
TONE_QUARTER = 16       # table steps per quarter period of the preamble tone
TONE_PEAK = 127

HALF = TAPS // 2
OFFSETS = np.arange(TAPS) - (TAPS - 1) / 2   # tap positions from the centre


# =============================================================================
# Design
# =============================================================================

def basis(freqs, taus):
    """Columns multiply the free coefficients c[j][i], i < HALF, of which
    c[j][TAPS-1-i] = (-1)^j c[j][i] follows."""
    columns = []
    for j in range(ORDER + 1):
        for i in range(HALF):
            pair = (np.exp(2j * np.pi * freqs * OFFSETS[i])
                    + (-1) ** j * np.exp(2j * np.pi * freqs * OFFSETS[TAPS - 1 - i]))
            columns.append(taus ** j * pair)
    return np.array(columns).T


def expand(half):
    coef = np.zeros((ORDER + 1, TAPS))
    for j in range(ORDER + 1):
        coef[j, :HALF] = half[j]
        coef[j, HALF:] = (-1) ** j * half[j][::-1]
    return coef


def design():
    """Least squares over the band with a few Lawson reweights, and unit gain
    at DC for every fraction held by heavily weighted rows."""
    freqs, taus = np.meshgrid(np.linspace(0.0, BAND, FREQ_POINTS),
                              (np.arange(MU_POINTS) + 0.5) / MU_POINTS - 0.5)
    freqs = freqs.ravel()
    taus = taus.ravel()
    a = basis(freqs, taus)
    b = np.exp(2j * np.pi * freqs * taus)
    dc_taus = np.linspace(-0.5, 0.5, ORDER + 3)
    dc = basis(np.zeros_like(dc_taus), dc_taus).real * 1e4
    dc_wanted = np.ones_like(dc_taus) * 1e4
    weight = np.ones(len(freqs))
    for _ in range(REWEIGHTS + 1):
        root = np.sqrt(weight)[:, None]
        lhs = np.vstack([a.real * root, a.imag * root, dc])
        rhs = np.concatenate([b.real * root[:, 0], b.imag * root[:, 0], dc_wanted])
        half, *_ = np.linalg.lstsq(lhs, rhs, rcond=None)
        weight = weight * np.abs(a @ half - b)
        weight = weight / weight.mean()
    return expand(half.reshape(ORDER + 1, HALF))


def quantize(coef):
    """Round to the table's units, then move the cheapest symmetric pair until
    row 0 sums to one and rows 2 and 4 to zero (odd rows sum to zero by
    symmetry), so that a constant input passes at every fraction."""
    scale = 1 << COEF_FRAC
    table = np.round(coef * scale).astype(int)
    for j in range(0, ORDER + 1, 2):
        wanted = scale if j == 0 else 0
        while 2 * table[j, :HALF].sum() != wanted:
            step = 1 if 2 * table[j, :HALF].sum() < wanted else -1
            cost = [abs(table[j, i] + step - coef[j, i] * scale)
                    - abs(table[j, i] - coef[j, i] * scale) for i in range(HALF)]
            i = int(np.argmin(cost))
            table[j, i] += step
            table[j, TAPS - 1 - i] = table[j, i]
    return table


# =============================================================================
# Figures
# =============================================================================

def response_error(coef, freq, mus):
    taus = mus - 0.5
    taps = sum(np.outer(taus ** j, coef[j]) for j in range(ORDER + 1))
    return np.abs(taps @ np.exp(2j * np.pi * freq * OFFSETS) - np.exp(2j * np.pi * freq * taus))


def report(coef):
    mus = np.arange(1 << MU_W) / (1 << MU_W)
    figures = [(f"{freq:.4f}", float(response_error(coef, freq, mus).max()))
               for freq in REPORT_FREQS]
    grid = [response_error(coef, freq, mus[::4]) for freq in np.linspace(0.0, BAND, 89)]
    rms = float(np.sqrt(np.mean(np.square(grid))))
    figures.append((f"0 to {BAND}, RMS", rms))
    return figures


def horner_bounds(table):
    """Largest magnitude of v_4 and of u_3, u_2, u_1 and y over every input
    and fraction, in units of 2^-VALUE_FRAC LSB, with one unit per floor."""
    taus = (np.arange(1 << MU_W) - (1 << (MU_W - 1))) / (1 << MU_W)
    shift = 1 << (COEF_FRAC - VALUE_FRAC)
    bounds = []
    for j in range(ORDER, -1, -1):
        rows = sum(np.outer(taus ** (i - j), table[i]) for i in range(j, ORDER + 1))
        worst = np.abs(rows).sum(axis=1).max() * SAMPLE_MAX / shift
        bounds.append(int(np.ceil(worst)) + ORDER + 1)
    return bounds


def tone_table():
    steps = np.arange(TONE_QUARTER + 1)
    return np.round(TONE_PEAK * np.sin(0.5 * np.pi * steps / TONE_QUARTER))


# =============================================================================
# Output
# =============================================================================

def package(table, figures):
    rows = []
    for j in range(ORDER + 1):
        values = ", ".join(str(int(v)) for v in table[j])
        rows.append(f"      '{{{values}}}")
    body = ",\n".join(rows)
    notes = "\n".join(f"//   {name:<18} {value:.4f}" for name, value in figures)
    sine = ",\n".join(f"      {int(v)}" for v in tone_table())
    return f"""// =============================================================================
// flw_farrow_pkg.sv : Farrow and tone tables, generated by scripts/gen_farrow.py
// =============================================================================

// Generated file, do not edit. Least squares over 0 to {BAND} of the sample
// rate with {REWEIGHTS} Lawson reweights and unit gain at DC.
// {TAPS} taps, order {ORDER} in the centred fraction, coefficients in units of 2^-{COEF_FRAC}.
// Worst complex error over all fractions of this table (fs):
{notes}

package flw_farrow_pkg;

  localparam int unsigned FARROW_TAPS = {TAPS};
  localparam int unsigned FARROW_ORDER = {ORDER};
  localparam int FARROW_FIRST_TAP = {FIRST_TAP};
  localparam int unsigned FARROW_COEF_FRAC = {COEF_FRAC};
  localparam int unsigned FARROW_VALUE_FRAC = {VALUE_FRAC};

  // Row j multiplies ((mu - 128) / 256)^j, column i the sample
  // x[m + FARROW_FIRST_TAP + i]
  localparam int FARROW_COEF[FARROW_ORDER+1][FARROW_TAPS] = '{{
{body}
  }};

  // Entry m is round({TONE_PEAK} sin(m pi / {2 * TONE_QUARTER})), a quarter period of the tone
  localparam int unsigned TONE_QUARTER = {TONE_QUARTER};
  localparam int TONE_SINE[TONE_QUARTER+1] = '{{
{sine}
  }};

endpackage
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", type=pathlib.Path,
                        default=pathlib.Path("rtl/itr/flw_farrow_pkg.sv"))
    parser.add_argument("--check", action="store_true",
                        help="fail when the package differs from a fresh run")
    args = parser.parse_args()

    coef = design()
    table = quantize(coef)
    before = report(coef)
    after = report(table / (1 << COEF_FRAC))
    bounds = horner_bounds(table)
    if max(bounds[:-1]) >= VALUE_LIMIT:
        sys.exit(f"gen_farrow: Horner values reach {max(bounds[:-1])}, limit {VALUE_LIMIT}")
    text = package(table, after)
    if args.check:
        if not args.output.exists() or args.output.read_text(encoding="ascii") != text:
            sys.exit(f"gen_farrow: {args.output} differs from a fresh run")
        print(f"gen_farrow: {args.output} matches a fresh run")
        return
    args.output.write_text(text, encoding="ascii")

    print("frequency (fs)        before     after")
    for (name, value), (_, rounded) in zip(before, after):
        print(f"  {name:<18} {value:8.4f}  {rounded:8.4f} ({20 * np.log10(rounded):6.1f} dB)")
    print("bounds of v_4, u_3, u_2, u_1, y:", ", ".join(str(b) for b in bounds))
    for j in range(ORDER + 1):
        print(f"  C[{j}] = " + " ".join(f"{int(v):5d}" for v in table[j]))


if __name__ == "__main__":
    main()
