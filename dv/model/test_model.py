#!/usr/bin/env python3
"""Reference model self-test."""

import os
import random
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import msf_model as msf  # noqa: E402
from msf_crc import crc16  # noqa: E402

REPO = os.path.dirname(os.path.dirname(HERE))
BUILD_DIR = os.path.join(REPO, "build", "model")

failures = []


def check(name, seen, expected):
    if seen == expected:
        print(f"test: {name}: ok")
    else:
        print(f"test: {name}: got {seen!r}, expected {expected!r}")
        failures.append(name)


def bitwise_crc(words, width):
    crc = 0xFFFF
    for word in words:
        for bit in range(width - 1, -1, -1):
            feedback = (crc >> 15 ^ word >> bit) & 1
            crc = (crc << 1) & 0xFFFF
            if feedback:
                crc ^= 0x1021
    return crc


def make_config(build, z_pos, cuts, coefficients=None, masked=(), orbit_length=None):
    config = msf.Config()
    for layer, z in enumerate(z_pos):
        config.set_bank_byte(0, msf.Z_BASE + layer, z & 0xFF)
    for offset, value in cuts.items():
        config.set_bank_byte(0, offset, value)
    for mask, values in (coefficients or {}).items():
        packed = 0
        for index, value in enumerate(values):
            packed |= (value & ((1 << 40) - 1)) << (40 * index)
        for byte in range(15):
            config.set_bank_byte(0, msf.COEF_BASE + 16 * mask + byte, packed >> (8 * byte) & 0xFF)
    for layer, strip in masked:
        address = msf.MASK_BASE + 64 * layer + strip // 8
        config.banks[0][address] |= 1 << (strip % 8)
    if orbit_length is not None:
        config.set_global_byte(msf.ORBIT_LENGTH, orbit_length & 0xFF)
        config.set_global_byte(msf.ORBIT_LENGTH + 1, orbit_length >> 8)
    return config


CUTS = {
    msf.THRESHOLD: 3,
    msf.CLUSTER_WIDTH: 3,
    msf.ROAD_WIDTH: 20,
    msf.MIN_LAYERS: 3,
    msf.QUAL_LAYERS: 4,
    msf.QUAL_CHI2: 10,
}


def test_crc():
    check("crc check value", crc16(b"123456789"), 0x29B1)
    words = [0x8191, 0x0004, 0x033F, 0x8313, 0x4328, 0, 0, 0]
    check("crc table against bitwise", crc16(b"".join(w.to_bytes(2, "big") for w in words)),
          bitwise_crc(words, 16))


def test_alignment():
    large = msf.alignment_frame(msf.BUILDS["large"])
    small = msf.alignment_frame(msf.BUILDS["small"])
    check("alignment large word 0", large[0], 0x3CA505C3)
    check("alignment large word 8", large[8], 0x3CA585C3)
    check("alignment small word 0", small[0], 0x30A5)
    check("alignment small word 8", small[8], 0x38A5)
    check("alignment top bit clear", [w >> 31 for w in large] + [w >> 15 for w in small], [0] * 18)


def test_small_frame():
    build = msf.BUILDS["small"]
    coefficients = {0xF: (13421773, 0, 67108864)}
    model = msf.Model(build, make_config(build, [-3, -1, 1, 3], CUTS, coefficients))

    # One track on four layers of crossing 100
    hits = [(100, 0, 100, 100, 0), (100, 1, 101, 100, 0), (100, 2, 101, 100, 0),
            (100, 3, 102, 100, 0)]
    intake = model.intake(hits)
    result = model.crossing(100, intake)
    segments = [(s.slope_bin, s.intercept_bin, s.mask, s.quality, s.chi2, s.slope, s.intercept)
                for s in result.segments]
    check("small frame candidates", [c[:2] for c in result.candidates], [(0, 25)])
    check("small frame segment", segments, [(0, 25, 0xF, 3, 3, 154, 808)])
    words = [0x8191, 0x0004, 0x033F, 0x8313, 0x4328, 0x0000, 0x0000, 0x0000]
    words.append(bitwise_crc(words, 16))
    check("small frame words", list(result.words), words)

    # Idle frame of an empty crossing
    idle = model.crossing(101, intake)
    words = [0x8000 | 0x4000 | 101 << 2, 0, 0, 0, 0, 0, 0, 0]
    words.append(bitwise_crc(words, 16))
    check("small idle frame", list(idle.words), words)


def test_reduced_frame():
    build = msf.BUILDS["reduced"]
    fields = {"slope_bin": 3, "intercept_bin": 15, "mask": 0xB, "quality": 2, "chi2": 100,
              "slope": -5, "intercept": -300}

    # Small-frame fields, the 11-bit intercept sign-extended to 13 bits
    segment = (3 << 43 | 15 << 37 | 0xB << 33 | 2 << 31 | 100 << 24 | (2048 - 5) << 13
               | (8192 - 300))
    block = segment << 48
    words = [0x8000 | 77 << 2 | 1, 0x2000 | 0x40 << 4 | 9]
    words += [block >> (16 * (5 - word)) & 0xFFFF for word in range(6)]
    words.append(bitwise_crc(words, 16))
    frame = msf.pack_frame(build, 77, 2, 0x40, 9, [fields])
    check("reduced frame words", list(frame), words)
    decoded = msf.decode_frame(build, frame)
    check("reduced frame fields", decoded["segments"][0], fields)
    check("reduced frame fits its fields", msf.field_overflows(build, decoded["segments"][0]), [])

    # An intercept zero-extended from 11 bits reads as a value the build cannot produce
    zero_extended = list(words)
    zero_extended[4] = words[4] & ~0x1800
    decoded = msf.decode_frame(build, zero_extended)
    check("reduced frame zero-extended intercept", msf.field_overflows(build, decoded["segments"][0]),
          ["intercept"])


def test_clusters():
    build = msf.BUILDS["large"]
    model = msf.Model(build, make_config(build, [0] * 8, CUTS, masked=[(3, 71)]))
    hits = [
        (100, 0, 10, 100, 0), (100, 0, 11, 100, 0),
        (100, 1, 300, 100, 0),
        (100, 0, 12, 100, 0), (100, 0, 13, 100, 0),
        (100, 2, 50, 100, 0), (100, 2, 51, 99, 0), (100, 2, 51, 100, 0),
        (100, 3, 70, 100, 0), (100, 3, 71, 100, 0), (100, 3, 72, 100, 0),
        (100, 4, 20, 100, 0), (100, 4, 19, 100, 0),
        (100, 5, 40, 100, 0), (100, 5, 40, 100, 0),
    ]
    intake = model.intake(hits)
    check("clusters crossing 100", sorted(intake.clusters[100]),
          sorted([(0, 88), (0, 104), (1, 2400), (2, 400), (2, 408), (3, 560), (3, 576),
                  (4, 160), (4, 152), (5, 320), (5, 320)]))
    check("clusters crossing 99", intake.clusters[99], [(2, 408)])
    check("masked hits", intake.masked_hits, 1)

    # Width 0 acts as 1
    cuts = dict(CUTS)
    cuts[msf.CLUSTER_WIDTH] = 0
    model = msf.Model(build, make_config(build, [0] * 8, cuts))
    intake = model.intake([(100, 0, 10, 100, 0), (100, 0, 11, 100, 0)])
    check("cluster width 0", intake.clusters[100], [(0, 80), (0, 88)])

    # Saturate the count with duplicate clusters
    model = msf.Model(build, make_config(build, [0] * 8, CUTS))
    hits = [(100, 0, 30, 100, 0)] * 9 + [(100, 1, 30, 100, 0), (100, 2, 30, 100, 0)]
    intake = model.intake(hits)
    cells = model.vote([(100, intake.clusters[100])])[100]
    check("saturated cells", sorted(set((cell[1], cell[2], cell[3]) for cell in cells)), [(7, 7, 7)])
    check("saturated slopes", len(cells), build.slopes)


def test_lateness():
    build = msf.BUILDS["large"]
    model = msf.Model(build, make_config(build, [0] * 8, CUTS))
    timer = model.timer
    check("lateness 6", timer.lateness(100, 94, 0), 6)
    check("lateness 7", timer.lateness(100, 93, 0), 7)
    check("lateness 8 unmatched", timer.lateness(100, 92, 0), None)
    check("future crossing unmatched", timer.lateness(100, 101, 0), None)
    check("wrong bcr unmatched", timer.lateness(100, 100, 1), None)

    hits = [
        (100, 0, 5, 94, 0),
        (100, 0, 9, 93, 0),
        (100, 0, 9, 101, 0),
        (66, 0, 9, 60, 0),
        (70, 0, 9, 63, 0),
        (71, 0, 9, 64, 0),
    ]
    intake = model.intake(hits)
    check("lateness 6 cluster", intake.clusters.get(94), [(0, 40)])
    check("late hits", intake.late_hits, 2)
    check("out of window hits", intake.out_of_window_hits, 3)
    check("late crossings", sorted(intake.late_crossings), [64, 93])
    words = [0x81740008, 0, 0, 0, 0, 0, 0, 0]
    value = 0
    for word in words:
        value = value << 32 | word
    words.append(bitwise_crc([value << 16], 272))
    check("late frame words", list(model.crossing(93, intake).words), words)

    # Wrap at a short orbit
    model = msf.Model(build, make_config(build, [0] * 8, CUTS, orbit_length=16))
    check("orbit wrap bcid", model.timer.bcid(100), 4)
    check("orbit wrap lateness", model.timer.lateness(100, 15, 0), 5)
    check("orbit wrap bcid above orbit", model.timer.lateness(100, 20, 0), None)


def test_pairs():
    build = msf.BUILDS["large"]
    last = build.strips - 1

    # Extend the open cluster, split at the width and meet another crossing
    model = msf.Model(build, make_config(build, [0] * 8, CUTS))
    hits = [
        (100, 0, 10, 100, 0, 0), (100, 0, 11, 100, 0, 1),
        (100, 1, 20, 100, 0, 0), (100, 1, 21, 100, 0, 0), (100, 1, 22, 100, 0, 1),
        (100, 2, 80, 99, 0, 0), (100, 2, 81, 100, 0, 1),
        (100, 3, 40, 100, 0, 1), (100, 3, 42, 100, 0, 1),
    ]
    intake = model.intake(hits)
    check("pair extends the open cluster", sorted(c for c in intake.clusters[100] if c[0] == 0),
          [(0, 88)])
    check("pair split at width 3", sorted(c for c in intake.clusters[100] if c[0] == 1),
          [(1, 168), (1, 184)])
    check("pair after another crossing",
          (intake.clusters[99], [c for c in intake.clusters[100] if c[0] == 2]), ([(2, 640)], [(2, 652)]))
    check("adjacent pairs", [c for c in intake.clusters[100] if c[0] == 3], [(3, 328), (3, 344)])
    check("pair hits", (intake.accepted_hits, intake.pair_transfers, intake.pairs_at_last_strip),
          (14, 5, 0))

    # Split pairs at widths 1 and 2, width 0 acting as 1
    for width, expected in ((0, [(0, 232), (0, 240), (0, 248)]), (1, [(0, 232), (0, 240), (0, 248)]),
                            (2, [(0, 236), (0, 248)])):
        cuts = dict(CUTS)
        cuts[msf.CLUSTER_WIDTH] = width
        model = msf.Model(build, make_config(build, [0] * 8, cuts))
        intake = model.intake([(100, 0, 29, 100, 0, 0), (100, 0, 30, 100, 0, 1)])
        check(f"pair at width {width}", intake.clusters[100], expected)

    # Mask each strip of a pair on its own
    masked = [(1, 60), (1, 71), (2, 5), (2, 6)]
    model = msf.Model(build, make_config(build, [0] * 8, CUTS, masked=masked))
    hits = [(100, 1, 59, 100, 0, 0), (100, 1, 60, 100, 0, 1), (100, 1, 70, 100, 0, 1),
            (100, 2, 5, 100, 0, 1)]
    intake = model.intake(hits)
    check("pair with one strip masked", intake.clusters[100], [(1, 472), (1, 488), (1, 560)])
    check("masked pair hits", (intake.masked_hits, intake.accepted_hits), (4, 3))

    # Take a pair at the last strip as one hit, late and on time
    model = msf.Model(build, make_config(build, [0] * 8, CUTS))
    hits = [(100, 4, last - 1, 100, 0, 0), (100, 4, last, 100, 0, 1),
            (100, 5, last, 100, 0, 1),
            (100, 6, last, 93, 0, 1), (100, 6, 7, 93, 0, 1),
            (100, 7, last, 101, 0, 1), (100, 7, 7, 101, 0, 1),
            (100, 7, 30, 94, 0, 1)]
    intake = model.intake(hits)
    check("pair at the last strip", sorted(intake.clusters[100]),
          [(4, 8 * last - 4), (5, 8 * last)])
    check("pair at lateness 6", intake.clusters[94], [(7, 244)])
    check("pairs at the last strip counted", intake.pairs_at_last_strip, 4)
    check("late and out-of-window pairs", (intake.late_hits, intake.out_of_window_hits), (3, 3))
    check("late crossing of a pair", sorted(intake.late_crossings), [93])

    small = msf.BUILDS["small"]
    model = msf.Model(small, make_config(small, [0] * 4, CUTS))
    intake = model.intake([(100, layer, small.strips - 1, 100, 0, 1) for layer in range(4)])
    check("small pairs at the last strip", (sorted(intake.clusters[100]), intake.pairs_at_last_strip),
          ([(layer, 8 * (small.strips - 1)) for layer in range(4)], 4))


def test_pair_checker():
    os.makedirs(BUILD_DIR, exist_ok=True)
    build = msf.BUILDS["small"]
    config_lines = ["B 0 600 fd", "B 0 601 ff", "B 0 602 1", "B 0 603 3"]
    config_lines += [f"B 0 {offset:x} {value:x}" for offset, value in CUTS.items()]
    packed = 13421773 | 67108864 << 80
    config_lines += [f"B 0 {0x10f0 + byte:x} {packed >> (8 * byte) & 0xFF:x}" for byte in range(15)]

    # Write a log with a track of pairs and a pair at the last strip in crossing 100
    alignment = " ".join(f"{word:x}" for word in msf.alignment_frame(build))
    log = ["R"] + [f"F {slot} {alignment}" for slot in range(msf.FIRST_LIVE_SLOT)]
    transfers = [(100, 0, 0, 100, 1), (100, 0, 1, 101, 1), (100, 1, 0, 101, 1), (100, 1, 1, 102, 0),
                 (100, 1, 1, build.strips - 1, 1)]
    model = msf.Model(build, msf.Config.parse(config_lines))
    intake = model.intake([(x, 2 * p + l, s, 100, 0, pair) for x, p, l, s, pair in transfers])
    for slot in range(msf.FIRST_LIVE_SLOT, 130):
        if slot == 100:
            log += [f"H {x} {p} {l} {s:x} 64 0 {pair}" for x, p, l, s, pair in transfers]
        words = model.crossing(slot - msf.LATENCY, intake).words
        log.append(f"F {slot} " + " ".join(f"{word:x}" for word in words))
    log += [f"N {counter} 0" for counter in range(6)] + ["N 20 1", "C fit"]

    check("checker passes with pairs", run_checker("pairs", config_lines, log), (0, "PASS"))
    bad = [line if line != "N 20 1" else "N 20 0" for line in log]
    code, last = run_checker("pairs_counter", config_lines, bad)
    check("checker catches PAIRS_AT_LAST_STRIP", (code, last.startswith("FAIL")), (1, True))
    bad = [line for line in log if line != "N 20 1"]
    code, last = run_checker("pairs_missing", config_lines, bad)
    check("checker needs PAIRS_AT_LAST_STRIP", (code, last.startswith("FAIL")), (1, True))
    bad = [line.replace(" 64 0 1", " 64 0 0") if line.startswith("H 100 0 0 64 ") else line
           for line in log]
    code, last = run_checker("pairs_bit", config_lines, bad)
    check("checker catches a lost pair bit", (code, last.startswith("FAIL")), (1, True))


def test_candidates():
    build = msf.BUILDS["large"]
    model = msf.Model(build, make_config(build, [0] * 8, CUTS))
    cells = [
        (5, 30, 0x1F, 5),
        (5, 11, 0x0F, 5),
        (5, 10, 0x0F, 4),
        (6, 12, 0x0F, 6),
        (6, 40, 0x07, 3),
        (7, 41, 0x07, 7),
        (20, 0, 0x03, 7),
        (30, 5, 0x07, 3),
        (31, 50, 0x07, 3),
    ]
    survivors, overflow = model.select_candidates(cells)
    check("candidates after ghosts", survivors,
          [(5, 30, 0x1F, 5), (6, 12, 0x0F, 6), (7, 41, 0x07, 7), (30, 5, 0x07, 3)])
    check("candidates overflow", overflow, True)


def test_vote_random():
    build = msf.BUILDS["large"]
    generator = random.Random(5)
    config = make_config(build, [0] * 8, CUTS)
    for layer in range(build.layers):
        for slope in range(build.slopes):
            value = generator.randrange(-600, 600) & 0x1FFF
            config.set_bank_byte(0, msf.OFFSET_BASE + 2 * (64 * layer + slope), value & 0xFF)
            config.set_bank_byte(0, msf.OFFSET_BASE + 2 * (64 * layer + slope) + 1, value >> 8)
    model = msf.Model(build, config)

    # Vote by plain loops
    batch = []
    expected = {}
    for crossing in range(64, 264):
        clusters = [(generator.randrange(8), 4 * generator.randrange(1024))
                    for _ in range(generator.randrange(0, 30))]
        cells = {}
        for layer, centroid in clusters:
            for slope in range(build.slopes):
                difference = centroid - model.bank.offset_list[layer][slope]
                if 0 <= difference < 32 * build.bins:
                    mask, count = cells.get((slope, difference // 32), (0, 0))
                    cells[(slope, difference // 32)] = (mask | 1 << layer, min(7, count + 1))
        expected[crossing] = sorted((key[0], key[1], value[0], value[1])
                                    for key, value in cells.items()
                                    if bin(value[0]).count("1") >= CUTS[msf.THRESHOLD])
        batch.append((crossing, clusters))
    seen = {crossing: sorted(cells) for crossing, cells in model.vote(batch).items()}
    check("batch vote against loops", seen, expected)


def test_fit():
    build = msf.BUILDS["small"]
    coefficients = {0x7: (33554432, -67108864, 223696213)}
    model = msf.Model(build, make_config(build, [0, 2, 4, 6], CUTS, coefficients))
    segment = model.fit(3, 10, {0: 336, 1: 344, 2: 352})
    check("tiny fit", (segment.mask, segment.slope, segment.intercept, segment.chi2, segment.quality),
          (0x7, 256, 336, 0, 1))
    check("fit below min layers", model.fit(3, 10, {0: 336, 1: 344}), None)
    check("slope saturation", (msf.saturate(5000, 11), msf.saturate(-5000, 11)), (1023, -1024))

    # Nearest hit with the lower centroid on a tie
    chosen = model.choose_hits(3, 10, [[326, 346], [300, 352], [], []])
    check("road tie and width", chosen, {0: 326, 1: 352})


def run_checker(name, config_lines, log_lines):
    config_path = os.path.join(BUILD_DIR, f"{name}.cfg")
    log_path = os.path.join(BUILD_DIR, f"{name}.log")
    with open(config_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(config_lines) + "\n")
    with open(log_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(log_lines) + "\n")
    process = subprocess.run(
        [sys.executable, os.path.join(HERE, "msf_check.py"), "--build", "small",
         "--config", config_path, "--log", log_path],
        capture_output=True, text=True, check=False)
    last = process.stdout.strip().splitlines()[-1] if process.stdout.strip() else ""
    return process.returncode, last


def test_checker():
    os.makedirs(BUILD_DIR, exist_ok=True)
    build = msf.BUILDS["small"]
    config_lines = ["B 0 600 fd", "B 0 601 ff", "B 0 602 1", "B 0 603 3"]
    config_lines += [f"B 0 {offset:x} {value:x}" for offset, value in CUTS.items()]
    packed = 13421773 | 67108864 << 80
    config_lines += [f"B 0 {0x10f0 + byte:x} {packed >> (8 * byte) & 0xFF:x}" for byte in range(15)]

    # Write a log with one track in crossing 100
    alignment = " ".join(f"{word:x}" for word in msf.alignment_frame(build))
    log = ["R"] + [f"F {slot} {alignment}" for slot in range(msf.FIRST_LIVE_SLOT)]
    hits = [(100, 0, 0, 100), (100, 0, 1, 101), (100, 1, 0, 101), (100, 1, 1, 102)]
    model = msf.Model(build, msf.Config.parse(config_lines))
    intake = model.intake([(x, 2 * p + l, s, 100, 0) for x, p, l, s in hits])
    for slot in range(msf.FIRST_LIVE_SLOT, 130):
        if slot == 100:
            log += [f"H {x} {p} {l} {s:x} 64 0" for x, p, l, s in hits]
            log.append("T 100 808.0 2.4 f")
        words = model.crossing(slot - msf.LATENCY, intake).words
        log.append(f"F {slot} " + " ".join(f"{word:x}" for word in words))
    log += [f"N {counter} 0" for counter in range(6)] + ["C fit", "C efficiency"]

    check("checker passes", run_checker("pass", config_lines, log), (0, "PASS"))
    bad = list(log)
    index = next(i for i, line in enumerate(bad) if line.startswith("F 114 "))
    fields = bad[index].split()
    fields[4] = f"{int(fields[4], 16) ^ 1:x}"
    bad[index] = " ".join(fields)
    code, last = run_checker("word", config_lines, bad)
    check("checker catches a word", (code, last.startswith("FAIL")), (1, True))
    bad = [line for line in log if not line.startswith("F 90 ")]
    code, last = run_checker("slot", config_lines, bad)
    check("checker catches a missing slot", (code, last.startswith("FAIL")), (1, True))
    bad = [line if line != "N 0 0" else "N 0 1" for line in log]
    code, last = run_checker("counter", config_lines, bad)
    check("checker catches a counter", (code, last.startswith("FAIL")), (1, True))
    bad = [line for line in log if line != "N 3 0"]
    code, last = run_checker("missing", config_lines, bad)
    check("checker needs every predicted counter", (code, last.startswith("FAIL")), (1, True))

    # Drop a cluster of crossing 100 in a test without frame comparison
    noframes = [line for line in log if not line.startswith("C ")] + ["C noframes"]
    index = next(i for i, line in enumerate(noframes) if line.startswith("F 114 "))
    words = [int(field, 16) for field in noframes[index].split()[2:]]
    words[1] = words[1] | msf.FLAG_QUEUE << 4
    words[1] -= 1
    words[8] = bitwise_crc(words[:8], 16)
    noframes[index] = "F 114 " + " ".join(f"{word:x}" for word in words)
    counted = [line.replace("N 2 0", "N 2 1").replace("N 4 0", "N 4 1") for line in noframes]
    check("noframes with counted drop", run_checker("noframes", config_lines, counted), (0, "PASS"))
    code, last = run_checker("uncounted", config_lines, noframes)
    check("noframes catches an uncounted drop", (code, last.startswith("FAIL")), (1, True))

    bad = log + ["X 1"]
    code, last = run_checker("record", config_lines, bad)
    check("checker rejects an unknown record", (code, last.startswith("FAIL")), (1, True))

    # Count two voted registers of one unit corrected in one cycle as two
    upsets = ["V 1000 21 5", "V 1000 21 6", "V 1000 21 6", "V 2000 20 1", "Y 6"]
    values = {6: 1, 9: 3, 20: 1, 21: 2}
    counted = log + upsets + [f"N {counter:x} {values.get(counter, 0):x}"
                              for counter in list(range(6, 12)) + list(range(20, 31))]
    check("checker counts corrected registers",
          run_checker("votes", config_lines, counted), (0, "PASS"))
    cycles = [line.replace("N 15 2", "N 15 1").replace("N 9 3", "N 9 2") for line in counted]
    code, last = run_checker("vote_cycles", config_lines, cycles)
    check("checker catches a count of cycles", (code, last.startswith("FAIL")), (1, True))
    bad = log + ["V 1000 9 5"]
    code, last = run_checker("vote_counter", config_lines, bad)
    check("checker rejects a vote upset of another counter", (code, last.startswith("FAIL")), (1, True))


def held_log(build, config_lines, held, model_held):
    # Write a log with a track in crossing 100 whose closes the testbench holds back
    model = msf.Model(build, msf.Config.parse(config_lines))
    model.start_run(held=model_held)
    hits = [(100, 0, 0, 100), (100, 0, 1, 101), (100, 1, 0, 101), (100, 1, 1, 102)]
    intake = model.intake([(x, 2 * p + l, s, 100, 0) for x, p, l, s in hits])
    alignment = " ".join(f"{word:x}" for word in msf.alignment_frame(build))
    log = ["R", f"O {held}"]
    for slot in range(130):
        if slot == 100:
            log += [f"H {x} {p} {l} {s:x} 64 0" for x, p, l, s in hits]
        if model.alignment_slot(slot):
            log.append(f"F {slot} {alignment}")
            continue
        words = model.crossing(slot - msf.LATENCY, intake).words
        log.append(f"F {slot} " + " ".join(f"{word:x}" for word in words))
    counters = {msf.COUNTER_NAMES.index("WATCHDOG_RESYNCS"): len(model.watchdog_resyncs)}
    log += [f"N {counter:x} {counters.get(counter, 0):x}" for counter in range(20)]
    return log


def test_held_checker():
    os.makedirs(BUILD_DIR, exist_ok=True)
    build = msf.BUILDS["small"]
    config_lines = ["B 0 600 fd", "B 0 601 ff", "B 0 602 1", "B 0 603 3"]
    config_lines += [f"B 0 {offset:x} {value:x}" for offset, value in CUTS.items()]
    packed = 13421773 | 67108864 << 80
    config_lines += [f"B 0 {0x10f0 + byte:x} {packed >> (8 * byte) & 0xFF:x}" for byte in range(15)]

    # Expect alignment frames from the resync of the close check
    margin_lines = config_lines + ["G 8009 2"]
    log = held_log(build, margin_lines, 100, [100])
    check("held close passes", run_checker("held", margin_lines, log), (0, "PASS"))
    unheld = held_log(build, margin_lines, 100, [])
    code, last = run_checker("held_missing", margin_lines, unheld)
    check("held close needs its resync", (code, last.startswith("FAIL")), (1, True))
    bad = [line for line in log if not line.startswith("O ")]
    code, last = run_checker("held_record", margin_lines, bad)
    check("checker needs the O record", (code, last.startswith("FAIL")), (1, True))

    # Send the frame of the held crossing without segments before a later resync
    margin_lines = config_lines + ["G 8009 6"]
    log = held_log(build, margin_lines, 100, [100])
    check("held frame passes", run_checker("held_frame", margin_lines, log), (0, "PASS"))
    index = next(i for i, line in enumerate(log) if line.startswith("F 114 "))
    words = msf.decode_frame(build, [int(field, 16) for field in log[index].split()[2:]])
    check("held frame has no segment", (words["count"], words["status"]), (0, 4))
    bad = list(log)
    bad[index] = next(line for line in unheld if line.startswith("F 114 "))
    code, last = run_checker("held_segments", margin_lines, bad)
    check("checker catches segments of a held crossing", (code, last.startswith("FAIL")), (1, True))
    flagged = msf.pack_frame(build, words["bcid"], words["epoch"], words["flags"] | msf.FLAG_CANDIDATES,
                             words["status"], [])
    bad[index] = "F 114 " + " ".join(f"{word:x}" for word in flagged)
    code, last = run_checker("held_candidates", margin_lines, bad)
    check("checker catches the CANDIDATES flag on a held crossing", (code, last.startswith("FAIL")),
          (1, True))


def test_vote_upsets():
    check("one upset", msf.vote_upset_counts([(10, 20, 3)]), {20: 1, 9: 1})
    check("two registers of one unit in one cycle",
          msf.vote_upset_counts([(10, 28, 3), (10, 28, 4)]), {28: 2, 9: 2})
    check("one register flipped twice in one cycle",
          msf.vote_upset_counts([(10, 23, 7), (10, 23, 7)]), {23: 1, 9: 1})
    check("one register in two cycles",
          msf.vote_upset_counts([(10, 23, 7), (11, 23, 7)]), {23: 2, 9: 2})
    check("two units in one cycle",
          msf.vote_upset_counts([(10, 21, 1), (10, 30, 2)]), {21: 1, 30: 1, 9: 2})
    check("no upset", msf.vote_upset_counts([]), {})


def test_epoch():
    build = msf.BUILDS["small"]
    config = make_config(build, [0] * 4, CUTS)
    config.banks[1][:] = config.banks[0]
    model = msf.Model(build, config)

    # Switch from S = k + 2 and copy after the drain
    updates = [(100, 1, msf.ROAD_WIDTH, 30), (200, 0, msf.THRESHOLD, 2), (300, 1, msf.MIN_LAYERS, 4)]
    schedule = model.start_run([60, 110, 120, 210, 310], updates)
    check("apply in initialization ignored", schedule.ignored, [60])
    check("apply in the drain refused", schedule.refused, [120])
    check("epoch starts", [(epoch.start, epoch.physical, epoch.number) for epoch in schedule.epochs],
          [(0, 0, 0), (112, 1, 1), (212, 0, 2), (312, 1, 3)])
    check("old bank before S", model.bank_of(111).road_width, 20)
    check("new bank from S", model.bank_of(112).road_width, 30)
    check("copy carries the first update", (model.bank_of(212).road_width, model.bank_of(212).threshold),
          (30, 2))
    check("second epoch holds every update",
          (model.bank_of(400).road_width, model.bank_of(400).threshold, model.bank_of(400).min_layers),
          (30, 2, 4))
    check("epoch flag on S only", (schedule.first_of_epoch(112), schedule.first_of_epoch(113),
                                   schedule.first_of_epoch(0)), (True, False, False))
    check("no problems", schedule.problems, [])

    # Carry the epoch and flag in the frame
    intake = model.intake([])
    result = model.crossing(312, intake)
    frame = msf.decode_frame(build, result.words)
    check("epoch frame header", (frame["epoch"], frame["flags"], frame["idle"]),
          (3, msf.FLAG_EPOCH, 0))

    # Flag a deposit into a bank in use and an apply in the copy window
    schedule = model.start_run([110, 140], [(105, 0, msf.ROAD_WIDTH, 1)])
    check("deposit into the live bank flagged", len(schedule.problems), 2)


def test_fcmd_decode():
    codewords = [msf.fcmd_encode(code) for code in range(16)]
    check("codeword of apply", codewords[msf.FCMD_APPLY], 0x3C)
    distances = [bin(a ^ b).count("1") for a in codewords for b in codewords if a != b]
    check("codeword distance at least 4", min(distances), 4)
    clean = [msf.fcmd_decode(word) for word in codewords]
    check("clean codewords", clean, [(code, False) for code in range(16)])
    single = {msf.fcmd_decode(word ^ 1 << bit) for word in codewords for bit in range(8)
              if msf.fcmd_decode(word ^ 1 << bit)[0] != msf.fcmd_decode(word)[0]}
    check("single errors corrected", single, set())
    corrected = all(msf.fcmd_decode(word ^ 1 << bit)[1] for word in codewords for bit in range(8))
    check("single errors counted", corrected, True)
    double = {msf.fcmd_decode(word ^ (1 << first | 1 << second))
              for word in codewords for first in range(8) for second in range(first + 1, 8)}
    check("double errors dropped", double, {(None, False)})


def test_commands():
    encode = msf.fcmd_encode
    transfers = [
        (30, 0, encode(msf.FCMD_BCR)),
        (70, 3, encode(msf.FCMD_ORBIT)),
        (70, 5, encode(msf.FCMD_BCR)),
        (72, 0, encode(msf.FCMD_BCR) ^ 0x40),
        (74, 8, encode(msf.FCMD_ORBIT) ^ 0x41),
        (76, 1, encode(7) ^ 0x02),
        (78, 1, encode(msf.FCMD_CAL)),
        (79, 1, encode(msf.FCMD_CAL)),
        (84, 1, encode(msf.FCMD_CAL)),
        (90, 2, encode(msf.FCMD_RESYNC)),
        (95, 2, encode(msf.FCMD_APPLY)),
    ]
    commands = msf.Commands(transfers, cal_delay=4)
    check("command counts", (commands.ignored, commands.corrected, commands.dropped), (1, 2, 4))
    check("command actions", (commands.bcr_acts, commands.orbit_acts, commands.resyncs,
                              commands.applies), ([74], [72], [92], [95]))
    check("calibration pulses", (commands.cal_pulses, commands.cal_dropped), ([84, 90], [81]))

    # Load the BCID and count crossing resets
    timer = msf.Timer(40, 100, [74, 80])
    check("bcid before a load", [timer.bcid(x) for x in (0, 39, 40, 73)], [0, 39, 0, 33])
    check("bcid above the orbit", [timer.bcid(x) for x in (74, 75, 79, 80, 81)], [100, 0, 4, 100, 0])
    check("bcr count", [timer.bcr(x) for x in (73, 74, 80)], [0, 1, 2])
    timer = msf.Timer(3564, 100, [103 + 4 * load for load in range(9)])
    check("bcr count wraps", timer.bcr(200), 1)
    check("moved bcid", [timer.bcid(x) for x in range(101, 108)], [101, 102, 100, 101, 102, 103, 100])
    check("lateness by pair", (timer.lateness(107, 101, 0), timer.lateness(107, 101, 1),
                               timer.lateness(107, 100, 2), timer.lateness(107, 100, 1)),
          (6, 3, 0, 4))


def test_resync():
    build = msf.BUILDS["small"]
    config = make_config(build, [0] * 4, CUTS)
    config.set_global_byte(msf.CAL_DELAY, 3)
    model = msf.Model(build, config)
    encode = msf.fcmd_encode
    transfers = [(97, 0, encode(msf.FCMD_CAL)), (98, 4, encode(msf.FCMD_RESYNC))]
    model.start_run(transfers=transfers)
    check("resync crossing", model.resyncs, [100])
    check("alignment slots", [model.alignment_slot(slot) for slot in (77, 78, 99, 100, 113, 114)],
          [True, False, False, True, True, False])
    check("first live", (model.first_live(99), model.first_live(100)), (64, 100))
    check("discarded crossings", [model.discarded(n) for n in (85, 86, 99, 100)],
          [False, True, True, False])
    hits = [(99, 0, 5, 95, 0), (99, 1, 5, 92, 0), (100, 0, 6, 95, 0), (101, 2, 7, 101, 0),
            (103, 0, 6, 100, 0)]
    intake = model.intake(hits)
    check("hits after a resync", (intake.out_of_window_hits, intake.late_hits,
                                  intake.uncertain_late, sorted(intake.clusters)),
          (1, 1, 1, [95, 100, 101]))
    result = model.crossing(102, intake)
    check("pending pulse kept", (result.flags, msf.decode_frame(build, result.words)["idle"]),
          (msf.FLAG_CAL, 0))

    # Withhold a fit result and let the watchdog resync
    config.set_global_byte(msf.WATCHDOG, 1)
    model = msf.Model(build, config)
    model.start_run(withheld=[150])
    check("watchdog resync", (model.watchdog_resyncs, model.resyncs), ([166], [166]))
    model.start_run(transfers=[(140, 0, encode(msf.FCMD_RESYNC))], withheld=[135])
    check("no watchdog resync for a discarded crossing", model.watchdog_resyncs, [])

    # Hold every close from one crossing on and let the watchdog resync
    for margin, resync in ((1, 162), (2, 163), (4, 165), (5, 166), (9, 166), (255, 166)):
        config.set_global_byte(msf.WATCHDOG, margin)
        model = msf.Model(build, config)
        model.start_run(held=[150])
        check(f"held close, margin {margin}", (model.watchdog_resyncs, model.resyncs),
              ([resync], [resync]))
    check("held crossings", [model.held_close(n) for n in (149, 150, 165, 166)],
          [False, True, True, False])
    config.set_global_byte(msf.WATCHDOG, 2)
    model = msf.Model(build, config)
    model.start_run(transfers=[(153, 0, encode(msf.FCMD_RESYNC))], held=[150])
    check("no watchdog resync for a discarded held crossing", (model.watchdog_resyncs, model.resyncs),
          ([], [155]))
    check("closes resume after a resync", [model.held_close(n) for n in (154, 155)], [True, False])
    model.start_run(transfers=[(161, 0, encode(msf.FCMD_RESYNC))], held=[150])
    check("held close and command resync in one crossing",
          (model.command_resyncs, model.watchdog_resyncs, model.resyncs), ([163], [163], [163]))
    model.start_run(transfers=[(160, 0, encode(msf.FCMD_RESYNC))], held=[150])
    check("command resync before the close check", (model.watchdog_resyncs, model.resyncs),
          ([], [162]))
    model.start_run(withheld=[140], held=[150])
    check("withheld fit first", (model.watchdog_resyncs, model.resyncs), ([156], [156]))
    model.start_run(withheld=[150], held=[145])
    check("held close first", (model.watchdog_resyncs, model.resyncs), ([158], [158]))
    model.start_run(withheld=[150], held=[148])
    check("both in one check", (model.watchdog_resyncs, model.resyncs), ([161], [161]))

    # Leave the candidates of a crossing that never closes uncollected
    hits = [(150, 2 * layer, 100 + layer, 150, 0) for layer in range(2)]
    intake = model.intake(hits)
    model.start_run(held=[150])
    result = model.crossing(150, intake)
    check("held crossing", (result.held, result.candidates, result.candidate_overflow,
                            result.segments, result.status), (True, [], False, [], 2))

    config.set_global_byte(msf.WATCHDOG, 0)
    model = msf.Model(build, config)
    model.start_run(withheld=[150])
    check("watchdog off", model.resyncs, [])
    model.start_run(held=[150])
    check("watchdog off, held close", model.resyncs, [])

    # End a drain by a resync and accept the next apply after the copy
    config.banks[1][:] = config.banks[0]
    model = msf.Model(build, config)
    schedule = model.start_run(applies=[120, 187, 195],
                               transfers=[(125, 0, encode(msf.FCMD_RESYNC))])
    check("drain ended by a resync", (schedule.accepted, schedule.refused, schedule.copies),
          ([120, 187], [195], [127, 203]))
    check("no schedule problems", schedule.problems, [])


def test_registers():
    build = msf.BUILDS["small"]
    config = make_config(build, [0] * 4, CUTS)
    config.banks[1][:] = config.banks[0]
    model = msf.Model(build, config)
    offset = msf.OFFSET_BASE + 2 * (64 * 1 + 3)
    FIRST = 100

    # Write globals and the shadow, a byte at 1 MHz being 360 crossings
    def at(byte):
        return (FIRST + 400 * byte, 3)

    stores = [(*at(0), 0x8004, 15), (*at(1), 0x8005, 0), (*at(4), 0x8006, 0x34),
              (*at(8), 0x8007, 0xFA), (*at(10), offset, 0xFF), (*at(11), offset + 1, 0xFF),
              (*at(12), 0x800A, 0xFE), (*at(13), msf.THRESHOLD, 0xF7)]
    reads = [(*at(2), 0x8010, 0x10, 1000), (*at(3), 0x8010, 0, 1000),
             (*at(5), 0x8006, 0, 1000), (*at(6), 0x8007, 0, 1000),
             (*at(9), 0x8006, 0x34, 1000), (FIRST + 3800, 3, 0x8007, 0x0A, 1000),
             (*at(14), offset + 1, 0, 1000), (*at(15), offset, 0xFF, 1000),
             (*at(16), offset + 1, 0x0F, 1000), (*at(17), offset + 0x4000, 0, 1000),
             (*at(18), 0x800A, 0, 1000), (*at(19), msf.THRESHOLD, 7, 1000),
             (*at(20), 0x8003, 0, 1000), (*at(21), 0x8002, 1, 1000),
             (*at(22), 0xC000, 0, 1000), (*at(23), 0x8100, 0, 1000)]

    # Apply, read around the switch, in the drain and after the copy
    apply = FIRST + 400 * 30
    switch = apply + msf.APPLY_DELAY
    reads += [(switch + 330, 0, 0x8011, 0, 1000), (switch + 600, 0, 0x8011, 1, 1000),
              (switch + 420, 0, 0x8010, 3, 1000), (switch + 800, 0, 0x8010, 1, 1000),
              (switch + 1200, 0, msf.THRESHOLD + 0x4000, 7, 1000),
              (switch + 3600, 0, msf.THRESHOLD, 7, 100)]
    schedule = model.start_run(applies=[apply], stores=stores, reads=reads)
    results = [(read[2], expected, note) for read, expected, note in schedule.read_results]
    check("register reads", [expected for _, expected, _ in results],
          [0x10, 0, 0, 0, 0x34, 0x0A, None, 0xFF, 0x0F, 0, 0, 7, 0, 1, 0, None,
           None, 1, None, 1, 7, None])
    check("read notes", [note for _, _, note in results if note not in ("bank", "global")],
          ["not captured", "unused", "unused", "counter", "epoch, fetched near an epoch event",
           "epoch", "status, fetched near an epoch event",
           "bank, fetched near an epoch event"])
    check("no register problems", schedule.problems, [])


def main():
    for test in (test_crc, test_alignment, test_small_frame, test_reduced_frame, test_clusters,
                 test_lateness, test_pairs, test_pair_checker, test_candidates, test_vote_random, test_fit,
                 test_checker, test_held_checker,
                 test_vote_upsets, test_epoch, test_fcmd_decode, test_commands, test_resync,
                 test_registers):
        print(f"test: {test.__name__}")
        try:
            test()
        except Exception as error:  # noqa: BLE001
            print(f"test: {test.__name__}: raised {type(error).__name__}: {error}")
            failures.append(test.__name__)
    if failures:
        print(f"FAIL {len(failures)} checks: {', '.join(failures)}")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
