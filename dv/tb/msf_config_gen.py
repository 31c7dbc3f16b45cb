#!/usr/bin/env python3
"""Top-level test configuration generator."""

import argparse
import os
import random
import sys
from fractions import Fraction

# Take the build sizes from the reference model's table
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from msf_model import BUILDS  # noqa: E402

TESTS = (
    "random",
    "same_cell",
    "lateness",
    "saturation",
    "orbit_wrap",
    "reset_mid",
    "burst",
    "flood",
    "bin_edge",
    "loss",
    "efficiency",
    "epoch",
    "fcmd",
    "bcr_move",
    "orbit",
    "resync",
    "watchdog_burst",
    "watchdog_stall",
    "watchdog_close",
    "watchdog_close_late",
    "watchdog_close_slot",
    "calibration",
    "epoch_resync",
    "regs",
    "reset_alone",
    "reset_ports",
    "epoch_double",
    "epoch_partial",
    "epoch_rewrite",
    "upsets",
    "accumulator_upsets",
    "dr5_upsets",
    "marker_upsets",
    "sweep_upsets",
    "i2c_upsets",
    "pairs",
    "hitbuf_overflow",
    "epoch_in_flight",
    "table_errors",
    "queue_budget",
    "queue_limit",
    "table_errors_occupancy",
    "pairs_width_one",
    "queue_limit_every_port",
)

# Tests that run on the configuration of another test
SAME_CONFIG = {
    "table_errors_occupancy": "table_errors",
    "pairs_width_one": "pairs",
    "queue_limit_every_port": "queue_limit",
}

# Bank layout offsets
MASK_BASE = 0x0000
MASK_STRIDE = 64
OFFSET_BASE = 0x0200
Z_BASE = 0x0600
THRESHOLD = 0x0610
CLUSTER_WIDTH = 0x0611
ROAD_WIDTH = 0x0612
MIN_LAYERS = 0x0613
QUAL_LAYERS = 0x0614
QUAL_CHI2 = 0x0615
COEF_BASE = 0x1000
COEF_STRIDE = 16

# Global registers
ORBIT_LENGTH = 0x8004
BCR_VALUE = 0x8006
CAL_DELAY = 0x8008
WATCHDOG = 0x8009
SHORT_ORBIT = 16

# Global registers of the command tests, per build where they differ
COMMAND_GLOBALS = {
    "fcmd": {CAL_DELAY: 3, ORBIT_LENGTH: 4095, BCR_VALUE: 4092},
    "bcr_move": {BCR_VALUE: 100},
    "orbit": {ORBIT_LENGTH: 40, BCR_VALUE: {"large": 39, "small": 45}},
    "resync": {CAL_DELAY: 6},
    "watchdog_burst": {WATCHDOG: 1},
    "watchdog_stall": {WATCHDOG: 2},
    "watchdog_close": {WATCHDOG: 2},
    "watchdog_close_late": {WATCHDOG: 4},
    "watchdog_close_slot": {WATCHDOG: 8},
    "calibration": {CAL_DELAY: {"large": 5, "small": 0}},
}

# Tests that start with the shadow bank equal to the live bank
BOTH_BANKS = ("epoch", "fcmd", "epoch_resync", "regs", "reset_alone", "reset_ports", "epoch_double",
              "epoch_partial", "epoch_rewrite", "i2c_upsets", "pairs", "epoch_in_flight")

# Strips that the pair test masks on every layer, one odd and one even
PAIR_MASKED = (41, 52)

SLOPE_LIMIT = 8  # 1/8 strips per z unit at 45 degrees
PITCH_Z = 32
# A chamber this narrow takes a layer pitch of an eighth of its strips, so that
# a track at 45 degrees crosses every layer inside it
NARROW_STRIPS = 8 * PITCH_Z


def round_half_away(value):
    """Round a Fraction to the nearest integer, halves away from zero."""
    if value >= 0:
        return int(value + Fraction(1, 2))
    return -int(-value + Fraction(1, 2))


def z_positions(layers, strips):
    pitch = PITCH_Z if strips >= NARROW_STRIPS else strips // 8
    first = -pitch * (layers - 1) // 2
    return [first + pitch * layer for layer in range(layers)]


def slope_centre(slope_bin, slopes):
    width = Fraction(2 * SLOPE_LIMIT, slopes)
    return -SLOPE_LIMIT + width * slope_bin + width / 2


def coefficients(mask, z_pos):
    chosen = [z for layer, z in enumerate(z_pos) if mask >> layer & 1]
    count = len(chosen)
    sum_z = sum(chosen)
    sum_zz = sum(z * z for z in chosen)
    det = count * sum_zz - sum_z * sum_z
    if det == 0:
        return 0, 0, 0
    scale = 1 << 28
    return (
        round_half_away(Fraction(scale * count, det)),
        round_half_away(Fraction(-scale * sum_z, det)),
        round_half_away(Fraction(scale * sum_zz, det)),
    )


def cuts(build, test):
    large = BUILDS[build].layers == 8
    values = {
        THRESHOLD: 3 if large else 2,
        CLUSTER_WIDTH: 3,
        ROAD_WIDTH: 48 if large else 64,
        MIN_LAYERS: 4 if large else 3,
        QUAL_LAYERS: 6 if large else 4,
        QUAL_CHI2: 40,
    }
    if test == "saturation":
        values[THRESHOLD] = 2
        values[MIN_LAYERS] = 2
    return values


def generate(build, test, seed):
    sizes = BUILDS[build]
    layers = sizes.layers
    slopes = sizes.slopes
    rng = random.Random(seed * 7919 + TESTS.index(test))
    bank = {}

    # Write geometry
    z_pos = z_positions(layers, sizes.strips)
    for layer, z in enumerate(z_pos):
        bank[Z_BASE + layer] = z & 0xFF

    # Write offsets at slope bin centres
    offset_mask = (1 << sizes.offset_width) - 1
    for layer, z in enumerate(z_pos):
        for slope_bin in range(slopes):
            value = round_half_away(slope_centre(slope_bin, slopes) * z) & offset_mask
            address = OFFSET_BASE + 2 * (64 * layer + slope_bin)
            bank[address] = value & 0xFF
            bank[address + 1] = value >> 8

    # Write cuts
    bank.update(cuts(build, test))

    # Write coefficients per layer mask
    for mask in range(1 << layers):
        packed = 0
        for index, coef in enumerate(coefficients(mask, z_pos)):
            packed |= (coef & ((1 << 40) - 1)) << (40 * index)
        for byte in range(15):
            bank[COEF_BASE + COEF_STRIDE * mask + byte] = packed >> (8 * byte) & 0xFF

    # Mask a few strips in the random test
    if test == "random":
        for layer in range(layers):
            for _ in range(2):
                strip = rng.randrange(sizes.strips)
                address = MASK_BASE + MASK_STRIDE * layer + strip // 8
                bank[address] = bank.get(address, 0) | 1 << (strip % 8)

    # Mask an odd and an even strip of every layer in the pair test
    if test == "pairs":
        for layer in range(layers):
            for strip in PAIR_MASKED:
                address = MASK_BASE + MASK_STRIDE * layer + strip // 8
                bank[address] = bank.get(address, 0) | 1 << (strip % 8)

    globals_ = {}
    if test == "orbit_wrap":
        globals_[ORBIT_LENGTH] = SHORT_ORBIT & 0xFF
        globals_[ORBIT_LENGTH + 1] = SHORT_ORBIT >> 8
    for address, value in COMMAND_GLOBALS.get(test, {}).items():
        if isinstance(value, dict):
            value = value[build]
        globals_[address] = value & 0xFF
        if address in (ORBIT_LENGTH, BCR_VALUE):
            globals_[address + 1] = value >> 8

    return bank, globals_


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--test", choices=TESTS, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    test = SAME_CONFIG.get(args.test, args.test)
    print(f"config: {args.build} {args.test} seed {args.seed}, configuration of {test}")
    bank, globals_ = generate(args.build, test, args.seed)
    with open(args.out, "w", encoding="ascii") as out:
        # Start the epoch test with the shadow equal to the live bank
        physical_banks = (0, 1) if test in BOTH_BANKS else (0,)
        for physical in physical_banks:
            for address in sorted(bank):
                if bank[address]:
                    out.write(f"B {physical} {address:x} {bank[address]:x}\n")
        for address in sorted(globals_):
            out.write(f"G {address:x} {globals_[address]:x}\n")
    print(f"config: wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
