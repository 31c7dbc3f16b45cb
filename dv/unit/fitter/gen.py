#!/usr/bin/env python3
"""Fitter unit-test vectors."""

import argparse
import os
import random
import sys
from fractions import Fraction

import numpy as np

BUILDS = {
    "large": dict(layers=8, strips=512, slopes=64, bins=128, segments=4,
                  link=32, slots=8),
    "small": dict(layers=4, strips=256, slopes=32, bins=64, segments=2,
                  link=16, slots=12),
}

COEF_W = 40
SLOPE_FIELD_W = 11
XING_CYCLES = 9
LAST_WRITE_CYCLE = 90


def clog2(value):
    return (value - 1).bit_length()


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, value))


def round_half_up(fraction):
    return (fraction + Fraction(1, 2)).__floor__()


class Build:
    def __init__(self, name):
        params = BUILDS[name]
        self.name = name
        self.layers = params["layers"]
        self.strips = params["strips"]
        self.slopes = params["slopes"]
        self.bins = params["bins"]
        self.segments = params["segments"]
        self.slots = params["slots"]
        self.strip_w = clog2(self.strips)
        self.cent_w = self.strip_w + 3
        self.slope_w = clog2(self.slopes)
        self.bin_w = clog2(self.bins)
        self.offset_w = self.cent_w + 1
        self.fit_int_w = self.cent_w + 2
        self.chi2_w = 8 if params["link"] == 32 else 7
        self.chi2_max = (1 << self.chi2_w) - 1
        self.seg_w = (self.slope_w + self.bin_w + self.layers + 2
                      + self.chi2_w + SLOPE_FIELD_W + self.fit_int_w)
        self.max_centroid = 8 * (self.strips - 1)


def coefficients(z_list):
    """Return (CA, CB, CC) of one mask from the z of its layers."""
    count = len(z_list)
    sum_z = sum(z_list)
    sum_zz = sum(z * z for z in z_list)
    denom = count * sum_zz - sum_z * sum_z
    if denom == 0:
        return 0, 0, 0
    scale = 1 << 28
    return (round_half_up(Fraction(scale * count, denom)),
            round_half_up(Fraction(-scale * sum_z, denom)),
            round_half_up(Fraction(scale * sum_zz, denom)))


class Bank:
    def __init__(self, build, rng, stress):
        layers = build.layers
        self.stress = stress
        if not stress:
            # Chamber centred on z = 0, slopes of plus or minus 45 degrees
            self.z = [-16 * (layers - 1) + 32 * l for l in range(layers)]
            self.slope_range = 1.0
            self.road = 24
            self.min_layers = 4 if layers == 8 else 3
            self.qual_layers = 6 if layers == 8 else 4
            self.qual_chi2 = 40
        else:
            # Chamber far from z = 0 with steep slopes and wide roads
            self.z = [10 + 16 * l for l in range(layers)]
            self.slope_range = 24.0 if layers == 8 else 16.0
            self.road = 255
            self.min_layers = 2
            self.qual_layers = layers - 1
            self.qual_chi2 = 100
        self.slope_of = [
            (s - build.slopes // 2) * 2.0 * self.slope_range / build.slopes
            for s in range(build.slopes)]
        limit = (1 << (build.offset_w - 1)) - 1
        self.offset = [[max(-limit - 1, min(limit, round(self.slope_of[s] * z)))
                        for s in range(build.slopes)] for z in self.z]
        self.coef = []
        for mask in range(1 << layers):
            z_list = [self.z[l] for l in range(layers) if mask >> l & 1]
            values = coefficients(z_list)

            # Scale or replace stress-bank coefficients to reach saturation.
            # Segments of this bank are not compared with NumPy.
            if stress and values != (0, 0, 0):
                pick = rng.random()
                if pick < 0.3:
                    shift = rng.randint(1, 8)
                    values = tuple(sat(v << shift, COEF_W) for v in values)
                elif pick < 0.5:
                    values = tuple(rng.randint(-(1 << (COEF_W - 1)),
                                               (1 << (COEF_W - 1)) - 1)
                                   for _ in range(3))
            self.coef.append(values)


def fit_candidate(build, bank, seen, slope_bin, inter_bin):
    """Specified road choice and fit arithmetic for one candidate."""
    base = 32 * inter_bin + 16
    chosen = {}
    for layer in range(build.layers):
        centre = base + bank.offset[layer][slope_bin]
        best = None
        for x in seen[layer]:
            dist = abs(x - centre)
            if dist <= bank.road and (best is None or (dist, x) < best):
                best = (dist, x)
        if best is not None:
            chosen[layer] = best[1]
    mask = sum(1 << l for l in chosen)
    count = len(chosen)
    if count < bank.min_layers:
        return None
    v = {l: x - base for l, x in chosen.items()}
    sum_v = sum(v.values())
    sum_zv = sum(bank.z[l] * v[l] for l in v)
    coef_a, coef_b, coef_c = bank.coef[mask]
    prod_s = coef_a * sum_zv + coef_b * sum_v
    prod_i = coef_b * sum_zv + coef_c * sum_v
    slope = sat((prod_s + (1 << 21)) >> 22, SLOPE_FIELD_W)
    inter_raw = (prod_i + (1 << 27)) >> 28
    intercept = sat(inter_raw + base, build.fit_int_w)
    sum_e2 = sum((64 * v[l] - (64 * inter_raw + slope * bank.z[l])) ** 2
                 for l in v)
    chi2 = min(build.chi2_max, sum_e2 >> 14)
    quality = (int(count >= bank.qual_layers) << 1) | int(chi2 <= bank.qual_chi2)
    fields = [
        (slope_bin, build.slope_w),
        (inter_bin, build.bin_w),
        (mask, build.layers),
        (quality, 2),
        (chi2, build.chi2_w),
        (slope & ((1 << SLOPE_FIELD_W) - 1), SLOPE_FIELD_W),
        (intercept & ((1 << build.fit_int_w) - 1), build.fit_int_w),
    ]
    word = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), "segment field out of range"
        word = (word << width) | value
    saturated = (slope != (prod_s + (1 << 21)) >> 22
                 or intercept != inter_raw + base)
    return dict(word=word, slope=slope, intercept=intercept, chosen=chosen,
                saturated=saturated)


class Crossing:
    def __init__(self, bank_index):
        self.bank = bank_index
        self.cands = []
        self.hits = []


def centroid_of(build, x):
    cent = 4 * int(round(x / 4.0))
    if cent < 0 or cent > build.max_centroid:
        return None
    return cent


def track_hits(build, bank, rng, intercept, slope, efficiency=0.9):
    hits = []
    for layer in range(build.layers):
        if rng.random() > efficiency:
            continue
        cent = centroid_of(build, intercept + slope * bank.z[layer]
                           + rng.gauss(0.0, 3.0))
        if cent is not None:
            hits.append((layer, cent))
    return hits


def track_candidate(build, bank, rng, intercept, slope):
    slope_bin = min(range(build.slopes),
                    key=lambda s: abs(bank.slope_of[s] - slope))
    inter_bin = int(intercept // 32)
    if rng.random() < 0.2:
        slope_bin += rng.choice((-1, 1))
    if rng.random() < 0.2:
        inter_bin += rng.choice((-1, 1))
    slope_bin = max(0, min(build.slopes - 1, slope_bin))
    inter_bin = max(0, min(build.bins - 1, inter_bin))
    return slope_bin, inter_bin


def random_crossing(build, banks, rng):
    bank_index = 1 if rng.random() < 0.25 else 0
    bank = banks[bank_index]
    xing = Crossing(bank_index)
    span = build.max_centroid
    tracks = rng.choices((0, 1, 2), weights=(35, 50, 15))[0]
    for _ in range(tracks):
        slope = rng.uniform(-bank.slope_range, bank.slope_range)
        z_low = min(bank.z)
        z_high = max(bank.z)
        low = max(-slope * z_low, -slope * z_high) + 8
        high = min(span - slope * z_low, span - slope * z_high) - 8
        if low >= high:
            continue
        intercept = rng.uniform(low, high)
        xing.hits += track_hits(build, bank, rng, intercept, slope)
        xing.cands.append(track_candidate(build, bank, rng, intercept, slope))
    for layer in range(build.layers):
        if rng.random() < 0.15:
            xing.hits.append((layer, 4 * rng.randint(0, span // 4)))
    while rng.random() < 0.3:
        xing.cands.append((rng.randrange(build.slopes),
                           rng.randrange(build.bins)))
    if rng.random() < 0.05:
        layer = rng.randrange(build.layers)
        for _ in range(build.slots + rng.randint(1, 4)):
            xing.hits.append((layer, 4 * rng.randint(0, span // 4)))
    rng.shuffle(xing.hits)
    unique = []
    for cand in xing.cands:
        if cand not in unique:
            unique.append(cand)
    rng.shuffle(unique)
    xing.cands = unique[:build.segments]
    return xing


def directed_crossings(build, banks):
    """Bin edges, ties, road edges, cuts, overflow and empty crossings."""
    layers = build.layers
    flat = build.slopes // 2
    road = banks[0].road
    min_layers = banks[0].min_layers
    result = []

    # Nearest hit across the bin edge
    xing = Crossing(0)
    xing.cands = [(flat, 31)]
    xing.hits = [(0, 990), (0, 1016)] + [(l, 1016) for l in range(1, layers)]
    result.append(xing)

    xing = Crossing(0)
    xing.cands = [(flat, 31)]
    xing.hits = [(0, 1016), (0, 990)] + [(l, 1012) for l in range(1, layers)]
    result.append(xing)

    # Equal distances choose the lower centroid
    for order in (0, 1):
        xing = Crossing(0)
        xing.cands = [(flat, 40)]
        centre = 32 * 40 + 16
        pair = [(l, centre - 8) for l in range(layers)]
        pair += [(l, centre + 8) for l in range(layers)]
        if order:
            pair.reverse()
        xing.hits = pair + [(0, centre - 8)]
        result.append(xing)

    # Road edges at exactly the road width and one beyond
    xing = Crossing(0)
    xing.cands = [(flat, 20)]
    centre = 32 * 20 + 16
    for l in range(layers):
        xing.hits.append((l, centre + road if l % 2 else centre - road))
    xing.hits += [(0, centre + road + 1), (1, centre - road - 1)]
    result.append(xing)

    xing = Crossing(0)
    xing.cands = [(flat, 20)]
    for l in range(layers):
        xing.hits.append((l, centre + road + 1 if l % 2 else centre - road - 1))
    result.append(xing)

    # A cut candidate lets the following ones move up
    xing = Crossing(0)
    xing.cands = [(flat, 10), (flat, 60), (flat, 11)][:build.segments]
    for l in range(min_layers - 1):
        xing.hits.append((l, 32 * 10 + 16 + l))
    for l in range(layers):
        xing.hits.append((l, 32 * 60 + 16 - 2 * l))
    result.append(xing)

    # Exactly the minimum number of layers
    xing = Crossing(0)
    xing.cands = [(flat, 50)]
    for l in range(min_layers):
        xing.hits.append((l, 32 * 50 + 16 + 4 * l))
    result.append(xing)

    # Every candidate slot filled, extreme bins
    xing = Crossing(0)
    edges = [(0, 0), (build.slopes - 1, build.bins - 1), (flat, 0),
             (flat, build.bins - 1)]
    xing.cands = edges[:build.segments]
    for slope_bin, inter_bin in xing.cands:
        for l in range(layers):
            cent = 32 * inter_bin + 16 + banks[0].offset[l][slope_bin]
            cent = max(0, min(build.max_centroid, cent))
            xing.hits.append((l, cent))
    result.append(xing)

    # Hit-buffer overflow hides the hit that arrives last
    xing = Crossing(0)
    xing.cands = [(flat, build.bins - 6)]
    centre = 32 * (build.bins - 6) + 16
    for _ in range(build.slots):
        xing.hits.append((0, centre - 200))
    xing.hits += [(0, centre), (0, centre + 1), (0, centre + 2)]
    xing.hits += [(l, centre) for l in range(1, layers)]
    result.append(xing)

    # Empty crossings
    result.append(Crossing(0))
    xing = Crossing(1)
    xing.hits = [(l, 100 * l) for l in range(layers)]
    result.append(xing)

    # Residuals of exactly 2^11 with a flat fit through the bin centre
    for spread in (32, 31):
        xing = Crossing(1)
        xing.cands = [(flat, 30)]
        centre = 32 * 30 + 16
        for l in range(layers):
            outer = l % 4 in (0, 3)
            xing.hits.append((l, centre + spread if outer else centre - spread))
        result.append(xing)

    # Steep tracks in the stress bank saturate the slope
    bank = banks[1]
    for slope_bin in (0, build.slopes - 1, 1, build.slopes - 2):
        xing = Crossing(1)
        slope = bank.slope_of[slope_bin]
        z_mid = (min(bank.z) + max(bank.z)) / 2.0
        intercept = build.max_centroid / 2.0 - slope * z_mid
        inter_bin = max(0, min(build.bins - 1, int(intercept // 32)))
        xing.cands = [(slope_bin, inter_bin)]
        for l in range(layers):
            cent = 32 * inter_bin + 16 + bank.offset[l][slope_bin]
            cent = max(0, min(build.max_centroid, cent + 4 * (l % 3)))
            xing.hits.append((l, cent))
        result.append(xing)
    return result


def schedule(build, crossings, rng):
    """Give every cluster a write cycle, one a cycle, before cycle 90."""
    last = -1
    dropped = 0
    for index, xing in enumerate(crossings):
        start = XING_CYCLES * index + (0 if index % 7 == 0 else rng.randint(0, 6))
        deadline = XING_CYCLES * index + LAST_WRITE_CYCLE
        kept = []
        for layer, cent in xing.hits:
            cycle = max(last + 1, start)
            if kept and cycle < start + 20 and rng.random() < 0.2:
                cycle += rng.randint(1, 3)
            if cycle > deadline:
                dropped += 1
                continue
            kept.append((layer, cent, cycle))
            last = cycle
        xing.hits = kept
    return dropped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--crossings", type=int, default=1500)
    args = parser.parse_args()

    build = Build(args.build)
    rng = random.Random(args.seed)
    banks = [Bank(build, rng, False), Bank(build, rng, True)]

    # Generate crossings
    crossings = directed_crossings(build, banks)
    while len(crossings) < args.crossings:
        crossings.append(random_crossing(build, banks, rng))
    dropped = schedule(build, crossings, rng)
    print(f"gen: {args.build} build, seed {args.seed}, {len(crossings)} "
          f"crossings, {dropped} clusters past the write window")

    # Compute expected segments
    lines = [f"B {build.layers} {build.slopes} {build.bins} {build.slots} "
             f"{build.segments} {build.seg_w}",
             f"N {len(crossings)}"]
    for index, bank in enumerate(banks):
        lines.append(f"R {index} {bank.road} {bank.min_layers} "
                     f"{bank.qual_layers} {bank.qual_chi2}")
        for layer in range(build.layers):
            lines.append(f"Z {index} {layer} {bank.z[layer]}")
            for slope_bin in range(build.slopes):
                lines.append(f"O {index} {layer} {slope_bin} "
                             f"{bank.offset[layer][slope_bin]}")
        mask_bits = (1 << COEF_W) - 1
        for mask, (coef_a, coef_b, coef_c) in enumerate(bank.coef):
            lines.append(f"F {index} {mask} {coef_c & mask_bits:x} "
                         f"{coef_b & mask_bits:x} {coef_a & mask_bits:x}")

    totals = dict(segments=0, saturated=0, overflow=0, compared=0)
    worst = dict(slope=0.0, intercept=0.0)
    failures = []
    for index, xing in enumerate(crossings):
        bank = banks[xing.bank]
        seen = [[] for _ in range(build.layers)]
        overflow = 0
        for layer, cent, _ in xing.hits:
            if len(seen[layer]) < build.slots:
                seen[layer].append(cent)
            else:
                overflow += 1
        totals["overflow"] += overflow
        segments = []
        for slope_bin, inter_bin in xing.cands:
            fit = fit_candidate(build, bank, seen, slope_bin, inter_bin)
            if fit is None:
                continue
            segments.append(fit["word"])
            totals["saturated"] += int(fit["saturated"])

            # Compare with a double-precision least-squares fit
            if bank.stress or fit["saturated"] or len(fit["chosen"]) < 2:
                continue
            z_values = np.array([bank.z[l] for l in fit["chosen"]], dtype=float)
            x_values = np.array(list(fit["chosen"].values()), dtype=float)
            slope_ref, inter_ref = np.polyfit(z_values, x_values, 1)
            dev_slope = abs(fit["slope"] - 64.0 * slope_ref)
            dev_inter = abs(fit["intercept"] - inter_ref)
            worst["slope"] = max(worst["slope"], dev_slope)
            worst["intercept"] = max(worst["intercept"], dev_inter)
            totals["compared"] += 1
            if dev_slope > 1.0 or dev_inter > 1.0:
                failures.append((index, slope_bin, inter_bin, dev_slope,
                                 dev_inter))
        totals["segments"] += len(segments)
        lines.append(f"X {index} {xing.bank} {len(xing.cands)} "
                     f"{len(xing.hits)} {overflow}")
        for slope_bin, inter_bin in xing.cands:
            lines.append(f"C {slope_bin} {inter_bin}")
        for layer, cent, cycle in xing.hits:
            lines.append(f"H {layer} {cent} {cycle}")
        words = segments + [0] * (build.segments - len(segments))
        lines.append("E " + str(len(segments)) + " "
                     + " ".join(f"{word:x}" for word in words))
        if (index + 1) % 500 == 0:
            print(f"gen: {index + 1} crossings, {totals['segments']} segments")

    os.makedirs(args.outdir, exist_ok=True)
    path = os.path.join(args.outdir, f"fit_{args.build}_s{args.seed}.txt")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")

    print(f"gen: {totals['segments']} segments, {totals['saturated']} saturated, "
          f"{totals['overflow']} clusters past the hit buffer")
    print(f"gen: NumPy check on {totals['compared']} segments of bank 0, worst "
          f"deviation slope {worst['slope']:.3f} LSB, intercept "
          f"{worst['intercept']:.3f} LSB")
    print(f"gen: wrote {path}")
    if totals["compared"] == 0:
        print("FAIL no segment compared with NumPy")
        return 1
    if failures:
        for index, slope_bin, inter_bin, dev_slope, dev_inter in failures[:10]:
            print(f"gen: crossing {index} candidate ({slope_bin}, {inter_bin}) "
                  f"slope off by {dev_slope:.3f}, intercept by {dev_inter:.3f}")
        print(f"FAIL {len(failures)} segments more than 1 LSB from NumPy")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
