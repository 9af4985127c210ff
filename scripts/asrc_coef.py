#!/usr/bin/env python3
# =============================================================================
# asrc_coef.py : converter filter design and tables
# =============================================================================
"""Designs the two filters of the sample-rate converter, writes them as the
constant tables rdn_asrc_coef and rdn_asrc_hb_coef and prints a design
report.

The Farrow kernel h(t) runs at twice the input (or output) rate and covers
-6 <= t < 6 in twelve quintic pieces. Piece s covers s - 6 <= t < s - 5 and
is h(s - 6 + mu) = sum over m of C[m][s] mu^m / 2^24. The six pieces of
t >= 0 are designed by a constrained least-squares fit in the frequency
domain, with continuous value (the slope is left free, which lowers the
images near the band edges), then quantized and mirrored exactly in
integers. A last integer correction makes the twelve pieces sum to exactly
2^24 at every mu. coefficients() returns C as six lists of twelve ints.

The half-band filter has 159 taps, designed by the Parks-McClellan method
as a one-band filter of 80 taps that is then interleaved with the centre
tap. halfband() returns its 40 distinct computed-phase taps G[j] as ints,
value G[j] / 2^26. Tap j (0 to 79) of the computed phase is G[min(j, 79 - j)].

coefficients() is plain Python. halfband() needs scipy.signal.remez."""

import argparse
import math
import os
import sys

TAPS = 12
DEGREE = 5
BRANCHES = DEGREE + 1
FRAC_BITS = 24
ONE = 1 << FRAC_BITS
COEF_LIMIT = 1 << 27
BRANCH_SUM_LIMIT = 1 << 31

# -----------------------------------------------------------------------------
# Design settings
# -----------------------------------------------------------------------------
# Frequencies are in samples of the doubled rate. The passband runs to
# PASS_EDGE (20 kHz at 88.2 kHz), the stopband covers every image band
# [k - PASS_EDGE, k + PASS_EDGE] up to STOP_LAST, and each band is weighted
# as below.
PASS_EDGE = 0.2268
STOP_LAST = 12
PASS_WEIGHT = 1.0
STOP_WEIGHT = 1e4
GRID_STEP = 0.0025
# the kernel reproduces polynomials to this degree, which gives the
# response a zero of that order plus one at every image centre
REPRODUCE = 1
REPRO_WEIGHT = 1e6

# Half-band: 159 taps, 80 in the computed phase. Its band edges are 20 kHz
# and 24.1 kHz at 44.1 kHz, in samples of the doubled rate.
HB_TAPS = 80
HB_HALF = HB_TAPS // 2
HB_MID = HB_HALF - 1
HB_FRAC = 26
HB_PASS = 20.0 / 88.2
HB_STOP = 24.1 / 88.2
SUBINTERVALS = 4

# Gauss-Legendre nodes and weights of ten points on [-1, 1]
GAUSS_NODES = (
    -0.9739065285171717, -0.8650633666889845, -0.6794095682990244,
    -0.4333953941292472, -0.1488743389816312, 0.1488743389816312,
    0.4333953941292472, 0.6794095682990244, 0.8650633666889845,
    0.9739065285171717)
GAUSS_WEIGHTS = (
    0.0666713443086881, 0.1494513491505806, 0.2190863625159820,
    0.2692667193099963, 0.2955242247147529, 0.2955242247147529,
    0.2692667193099963, 0.2190863625159820, 0.1494513491505806,
    0.0666713443086881)


# -----------------------------------------------------------------------------
# Linear algebra
# -----------------------------------------------------------------------------
def solve(matrix, vector):
    """Gaussian elimination with partial pivoting on copies."""
    size = len(vector)
    rows = [list(matrix[r]) + [vector[r]] for r in range(size)]
    for col in range(size):
        pivot = max(range(col, size), key=lambda r: abs(rows[r][col]))
        if abs(rows[pivot][col]) < 1e-300:
            raise ValueError("singular design system")
        rows[col], rows[pivot] = rows[pivot], rows[col]
        for r in range(col + 1, size):
            factor = rows[r][col] / rows[col][col]
            if factor != 0.0:
                for c in range(col, size + 1):
                    rows[r][c] -= factor * rows[col][c]
    result = [0.0] * size
    for r in range(size - 1, -1, -1):
        acc = rows[r][size]
        for c in range(r + 1, size):
            acc -= rows[r][c] * result[c]
        result[r] = acc / rows[r][r]
    return result


# -----------------------------------------------------------------------------
# Continuous design
# -----------------------------------------------------------------------------
# Unknown index j * BRANCHES + k is the coefficient of mu^k of the piece on
# j <= t < j + 1, for j = 0 to 3.
HALF = TAPS // 2
UNKNOWNS = HALF * BRANCHES


def quadrature_points():
    points = []
    for sub in range(SUBINTERVALS):
        low = sub / SUBINTERVALS
        width = 1.0 / SUBINTERVALS
        for node, weight in zip(GAUSS_NODES, GAUSS_WEIGHTS):
            points.append((low + width * (node + 1.0) / 2.0, weight * width / 2.0))
    return points


def basis_response(freq, points):
    """Fourier transform of every unknown's symmetric basis function."""
    row = []
    for j in range(HALF):
        sums = [0.0] * BRANCHES
        for mu, weight in points:
            value = 2.0 * weight * math.cos(2.0 * math.pi * freq * (j + mu))
            power = 1.0
            for k in range(BRANCHES):
                sums[k] += value * power
                power *= mu
        row.extend(sums)
    return row


def frequency_grid():
    grid = []
    steps = int(round(PASS_EDGE / GRID_STEP))
    for i in range(steps + 1):
        grid.append((i * GRID_STEP, 1.0, PASS_WEIGHT))
    for band in range(1, STOP_LAST + 1):
        for i in range(-steps, steps + 1):
            grid.append((band + i * GRID_STEP, 0.0, STOP_WEIGHT))
    return grid


def constraints():
    """Partition of unity and continuity of h, zero at the ends."""
    rows = []
    values = []

    # sum over all eight pieces is one, an even function of mu - 1/2
    for mu in (0.0, 0.25, 0.5):
        row = [0.0] * UNKNOWNS
        for j in range(HALF):
            for k in range(BRANCHES):
                row[j * BRANCHES + k] += mu ** k + (1.0 - mu) ** k
        rows.append(row)
        values.append(1.0)

    # value continuity at every integer t and zero at the ends
    for j in range(HALF):
        row = [0.0] * UNKNOWNS
        for k in range(BRANCHES):
            row[j * BRANCHES + k] += 1.0
        if j + 1 < HALF:
            row[(j + 1) * BRANCHES] -= 1.0
        rows.append(row)
        values.append(0.0)

    return rows, values


def reproduction_rows():
    """Moments sum over taps of h(d) d^q, zero for q = 1 to REPRODUCE, at
    sampled mu; each is a polynomial identity in mu, kept as a heavy
    penalty because the sampled rows are not independent."""
    result = []
    for q in range(1, REPRODUCE + 1):
        for step in range(16):
            mu = (step + 0.5) / 16
            row = [0.0] * UNKNOWNS
            for i in range(TAPS):
                d = HALF - 1 - i + mu
                j = int(math.floor(abs(d)))
                local = abs(d) - j
                if j >= HALF:
                    continue
                for k in range(BRANCHES):
                    row[j * BRANCHES + k] += d ** q * local ** k
            result.append((row, 0.0))
    return result


def design_continuous():
    points = quadrature_points()
    normal = [[0.0] * UNKNOWNS for _ in range(UNKNOWNS)]
    target = [0.0] * UNKNOWNS
    for freq, desired, weight in frequency_grid():
        row = basis_response(freq, points)
        for a in range(UNKNOWNS):
            scaled = weight * row[a]
            target[a] += scaled * desired
            for b in range(UNKNOWNS):
                normal[a][b] += scaled * row[b]

    for row, value in reproduction_rows():
        for a in range(UNKNOWNS):
            scaled = REPRO_WEIGHT * row[a]
            target[a] += scaled * value
            for b in range(UNKNOWNS):
                normal[a][b] += scaled * row[b]

    rows, values = constraints()
    size = UNKNOWNS + len(rows)
    kkt = [[0.0] * size for _ in range(size)]
    rhs = [0.0] * size
    for a in range(UNKNOWNS):
        for b in range(UNKNOWNS):
            kkt[a][b] = normal[a][b]
        rhs[a] = target[a]
    for c, row in enumerate(rows):
        for a in range(UNKNOWNS):
            kkt[UNKNOWNS + c][a] = row[a]
            kkt[a][UNKNOWNS + c] = row[a]
        rhs[UNKNOWNS + c] = values[c]
    return solve(kkt, rhs)[:UNKNOWNS]


# -----------------------------------------------------------------------------
# Integer table
# -----------------------------------------------------------------------------
def binomial(n, k):
    return math.comb(n, k)


def mirror(poly):
    """Coefficients of p(1 - mu), exact in integers."""
    result = [0] * BRANCHES
    for k, value in enumerate(poly):
        for m in range(k + 1):
            result[m] += value * binomial(k, m) * (-1) ** m
    return result


def quantize(solution):
    # upper pieces s = 4 to 7 hold t = 0 to 4
    upper = []
    for j in range(HALF):
        upper.append([int(round(solution[j * BRANCHES + k] * ONE))
                      for k in range(BRANCHES)])

    # residual of the partition of unity, symmetric about mu = 1/2
    def pieces_of(upper_pieces):
        lower = [mirror(upper_pieces[HALF - 1 - j]) for j in range(HALF)]
        return lower + upper_pieces

    pieces = pieces_of(upper)
    residual = [sum(pieces[s][m] for s in range(TAPS)) for m in range(BRANCHES)]
    residual[0] -= ONE
    if residual[BRANCHES - 1] != 0:
        raise ValueError("partition residual is not symmetric")

    # subtract R(mu) (1 - mu) from the piece at t = 0; its mirror then loses
    # R(mu) mu, so the total changes by exactly -R(mu)
    correction = [0] * BRANCHES
    for m in range(BRANCHES - 1):
        correction[m] += residual[m]
        correction[m + 1] -= residual[m]
    upper[0] = [upper[0][m] - correction[m] for m in range(BRANCHES)]
    pieces = pieces_of(upper)

    # table[m][s]
    return [[pieces[s][m] for s in range(TAPS)] for m in range(BRANCHES)]


def check(table):
    for m in range(BRANCHES):
        total = sum(table[m])
        if total != (ONE if m == 0 else 0):
            raise ValueError("branch %d sums to %d" % (m, total))
        if sum(abs(c) for c in table[m]) >= BRANCH_SUM_LIMIT:
            raise ValueError("branch %d magnitude sum too large" % m)
        for c in table[m]:
            if abs(c) >= COEF_LIMIT:
                raise ValueError("coefficient %d too large" % c)
    for s in range(TAPS):
        mirrored = mirror([table[m][TAPS - 1 - s] for m in range(BRANCHES)])
        if mirrored != [table[m][s] for m in range(BRANCHES)]:
            raise ValueError("piece %d is not the mirror of its partner" % s)


_TABLE = None


def coefficients():
    """Integer table C[m][s]: six lists (branches) of eight ints (pieces)."""
    global _TABLE
    if _TABLE is None:
        table = quantize(design_continuous())
        check(table)
        _TABLE = table
    return [list(row) for row in _TABLE]


# -----------------------------------------------------------------------------
# Half-band filter
# -----------------------------------------------------------------------------
_HALFBAND = None


def halfband():
    """Integer taps G[0..36] of the computed phase, value G / 2^HB_FRAC."""
    global _HALFBAND
    if _HALFBAND is None:
        from scipy.signal import remez
        # one band of the doubled edge; a type II filter is zero at 1/2
        taps = remez(HB_TAPS, [0.0, 2.0 * HB_PASS], [1.0], fs=1.0, maxiter=200)
        table = [int(round(float(taps[j]) * (1 << HB_FRAC))) for j in range(HB_HALF)]
        for j in range(HB_HALF):
            if abs(table[j]) >= COEF_LIMIT:
                raise ValueError("half-band tap %d too large" % j)
        _HALFBAND = table
    return list(_HALFBAND)


def halfband_taps():
    """The computed-phase taps in order, tap j = G[min(j, HB_TAPS - 1 - j)]."""
    table = halfband()
    return [table[min(j, HB_TAPS - 1 - j)] for j in range(HB_TAPS)]


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def kernel(table, t):
    s = int(math.floor(t)) + HALF
    if s < 0 or s >= TAPS:
        return 0.0
    mu = t - math.floor(t)
    value = 0.0
    for m in range(BRANCHES - 1, -1, -1):
        value = value * mu + table[m][s] / ONE
    return value


def response(table, freq, points=64):
    total = 0.0
    for s in range(TAPS):
        for i in range(points):
            mu = (i + 0.5) / points
            t = s - HALF + mu
            total += kernel(table, t) * math.cos(2.0 * math.pi * freq * t) / points
    return total


def halfband_response(table, freq):
    """Gain of the 147-tap filter as an interpolator by two, DC about 1."""
    total = 0.5
    for j in range(HB_HALF):
        offset = 2 * (HB_HALF - j) - 1
        total += table[j] / (1 << HB_FRAC) * math.cos(2.0 * math.pi * freq * offset)
    return total


def report(table, half):
    print("Farrow kernel: %d taps, degree %d, %d fractional bits"
          % (TAPS, DEGREE, FRAC_BITS))
    print("passband edge %.4f, stopband images to %d, weights %g / %g"
          % (PASS_EDGE, STOP_LAST, PASS_WEIGHT, STOP_WEIGHT))
    largest = max(abs(c) for row in table for c in row)
    print("largest |C| %d (limit %d)" % (largest, COEF_LIMIT))
    for m in range(BRANCHES):
        print("branch %d: sum %d, sum |C| %d (limit %d)"
              % (m, sum(table[m]), sum(abs(c) for c in table[m]), BRANCH_SUM_LIMIT))
    dc = response(table, 0.0)
    print("response at the passband edge: %+.3f dB"
          % (20.0 * math.log10(abs(response(table, PASS_EDGE)) / dc)))
    for k in range(1, 5):
        worst = max(abs(response(table, k + PASS_EDGE * (i / 20.0 - 1.0)))
                    for i in range(41))
        print("worst image in %d +- %.4f: %.1f dB"
              % (k, PASS_EDGE, 20.0 * math.log10(worst / dc)))

    print("half-band: %d taps, %d computed, %d fractional bits"
          % (2 * HB_TAPS - 1, HB_TAPS, HB_FRAC))
    print("computed-phase sum %d (2^%d = %d)" % (2 * sum(half), HB_FRAC, 1 << HB_FRAC))
    steps = 400
    ripple = max(abs(halfband_response(half, HB_PASS * i / steps) - 1.0)
                 for i in range(steps + 1))
    stop = max(abs(halfband_response(half, HB_STOP + (0.5 - HB_STOP) * i / steps))
               for i in range(steps + 1))
    print("passband ripple to %.4f: %.1f dB" % (HB_PASS, 20.0 * math.log10(ripple)))
    print("stopband from %.4f: %.1f dB" % (HB_STOP, 20.0 * math.log10(stop)))


# -----------------------------------------------------------------------------
# Verilog table
# -----------------------------------------------------------------------------
def signed_literal(value, width):
    if value < 0:
        return "-%d'sd%d" % (width, -value)
    return "%d'sd%d" % (width, value)


def write_verilog(table, path):
    lines = [
        "// " + "=" * 77,
        "// rdn_asrc_coef.v : converter Farrow coefficients",
        "// " + "=" * 77,
        "// Generated by scripts/asrc_coef.py. Do not edit.",
        "",
        "module rdn_asrc_coef (",
        "    input      [ 2:0] branch,",
        "    input      [ 3:0] piece,",
        "    output reg [27:0] coef",
        ");",
        "",
        "  always @(*) begin",
        "    case ({branch, piece})",
    ]
    for m in range(BRANCHES):
        for s in range(TAPS):
            lines.append("      7'h%02x: coef = %s;" % ((m << 4) | s, signed_literal(table[m][s], 28)))
    lines += [
        "      default: coef = 28'sd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def write_halfband(half, path):
    lines = [
        "// " + "=" * 77,
        "// rdn_asrc_hb_coef.v : converter half-band coefficients",
        "// " + "=" * 77,
        "// Generated by scripts/asrc_coef.py. Do not edit.",
        "",
        "module rdn_asrc_hb_coef (",
        "    input      [ 5:0] index,",
        "    output reg [27:0] coef",
        ");",
        "",
        "  always @(*) begin",
        "    case (index)",
    ]
    for j in range(HB_HALF):
        lines.append("      6'd%d: coef = %s;" % (j, signed_literal(half[j], 28)))
    lines += [
        "      default: coef = 28'sd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    parser.add_argument("--out", default=os.path.join(root, "rtl", "asrc",
                                                      "rdn_asrc_coef.v"))
    parser.add_argument("--hb-out", default=os.path.join(root, "rtl", "asrc",
                                                         "rdn_asrc_hb_coef.v"))
    parser.add_argument("--no-report", action="store_true")
    args = parser.parse_args()
    table = coefficients()
    half = halfband()
    write_verilog(table, args.out)
    write_halfband(half, args.hb_out)
    if not args.no_report:
        report(table, half)
    return 0


if __name__ == "__main__":
    sys.exit(main())
