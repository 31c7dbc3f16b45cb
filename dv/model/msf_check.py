#!/usr/bin/env python3
"""Medway-SF frame checker."""

import argparse
import os
import sys
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import msf_model as msf  # noqa: E402

OPTIONS = ("noframes", "efficiency", "fit")
EFFICIENCY_TARGET = 98.0
EFFICIENCY_HIT_DISTANCE = 12
FIT_TOLERANCE = 1.0
SLOPE_SCALE = 64
MISMATCH_DETAIL = 5
ERROR_DETAIL = 10
PROGRESS_STEP = 20000
REQUIRED_COUNTERS = (0, 1, 2, 3, 4, 5)
APPLIES = 12
APPLIES_REFUSED = 13
RESYNCS = 14
WATCHDOG_RESYNCS = 15
FCMD_CORRECTED = 16
FCMD_DROPPED = 17
ORBITS = 18
ORBIT_ERRORS = 19
PAIRS_AT_LAST_STRIP = 32
I2C_MAX_KHZ = 1000
COMMAND_COUNTERS = (RESYNCS, WATCHDOG_RESYNCS, FCMD_CORRECTED, FCMD_DROPPED, ORBITS, ORBIT_ERRORS)

# Counters of parity drops, corrections and votes, which the upset records predict
UPSET_COUNTERS = tuple(range(6, 12)) + tuple(range(20, 31))


class LogError(Exception):
    """A run log record that cannot be used."""


class Run:
    """Records between one reset and the next."""

    def __init__(self, line):
        self.line = line
        self.hits = []
        self.frames = {}
        self.duplicates = []
        self.truths = []
        self.counters = {}
        self.applies = []
        self.updates = []
        self.transfers = []
        self.pulses = []
        self.withheld = []
        self.held = []
        self.stores = []
        self.reads = []
        self.upsets = set()
        self.upset_counts = {}
        self.vote_upsets = []
        self.unpredicted = set()
        self.upset_records = False


class Log:
    """Parsed run log."""

    def __init__(self):
        self.runs = []
        self.options = set()
        self.skipped_frames = 0
        self.errors = []
        self.error_count = 0


def parse_hit(fields, build):
    crossing = int(fields[1])
    port = int(fields[2], 16)
    layer = int(fields[3], 16)
    strip = int(fields[4], 16)
    bcid = int(fields[5], 16)
    bcr = int(fields[6], 16)
    pair = int(fields[7]) if len(fields) > 7 else 0
    if not 0 <= port < build.ports:
        raise LogError("port out of range")

    # Accept the layer within the port or the chamber layer
    if layer in (2 * port, 2 * port + 1):
        pass
    elif layer in (0, 1):
        layer += 2 * port
    else:
        raise LogError("layer not served by this port")
    if not 0 <= strip < build.strips or not 0 <= bcid < 4096 or not 0 <= bcr < 8 or pair not in (0, 1):
        raise LogError("field out of range")
    return (crossing, layer, strip, bcid, bcr, pair)


def parse_log(path, build):
    log = Log()
    current = None
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            try:
                if tag == "R" and len(fields) == 1:
                    current = Run(number)
                    log.runs.append(current)
                elif tag == "C" and len(fields) == 2:
                    if fields[1] not in OPTIONS:
                        raise LogError("unknown option")
                    log.options.add(fields[1])
                elif tag == "F" and len(fields) == 2 + msf.FRAME_WORDS:
                    if current is None:
                        log.skipped_frames += 1
                        continue
                    slot = int(fields[1])
                    words = tuple(int(field, 16) for field in fields[2:])
                    if any(word > build.word_mask or word < 0 for word in words):
                        raise LogError("word wider than the link")
                    if slot in current.frames:
                        current.duplicates.append(slot)
                    current.frames[slot] = words
                elif current is None:
                    raise LogError("record before the first reset")
                elif tag == "H" and len(fields) in (7, 8):
                    current.hits.append(parse_hit(fields, build))
                elif tag == "T" and len(fields) == 5:
                    current.truths.append((int(fields[1]), float(fields[2]), float(fields[3]),
                                           int(fields[4], 16)))
                elif tag == "A" and len(fields) == 2:
                    current.applies.append(int(fields[1]))
                elif tag == "K" and len(fields) == 4:
                    phase = int(fields[2])
                    word = int(fields[3], 16)
                    if not 0 <= phase < msf.XING_CYCLES or not 0 <= word <= 0xFF:
                        raise LogError("command field out of range")
                    current.transfers.append((int(fields[1]), phase, word))
                elif tag == "P" and len(fields) == 3:
                    current.pulses.append((int(fields[1]), int(fields[2])))
                elif tag == "W" and len(fields) == 2:
                    current.withheld.append(int(fields[1]))
                elif tag == "O" and len(fields) == 2:
                    current.held.append(int(fields[1]))
                elif tag == "E" and len(fields) == 2:
                    current.upsets.add(int(fields[1]))
                    current.upset_records = True
                elif tag == "V" and len(fields) == 4:
                    upset = (int(fields[1]), int(fields[2]), int(fields[3]))
                    if not msf.VOTES_FIRST <= upset[1] <= msf.VOTES_LAST or upset[0] < 0:
                        raise LogError("not a voted-register upset")
                    current.vote_upsets.append(upset)
                    current.upset_records = True
                elif tag in ("Y", "X") and len(fields) == 2:
                    counter = int(fields[1])
                    if counter not in UPSET_COUNTERS:
                        raise LogError("not an upset counter")
                    if tag == "Y":
                        current.upset_counts[counter] = current.upset_counts.get(counter, 0) + 1
                    else:
                        current.unpredicted.add(counter)
                    current.upset_records = True
                elif tag in ("S", "Q") and len(fields) == 5 or tag == "Q" and len(fields) == 6:
                    access = (int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16))
                    if not 0 <= access[1] < msf.XING_CYCLES or not 0 <= access[2] <= 0xFFFF \
                            or not 0 <= access[3] <= 0xFF:
                        raise LogError("register access field out of range")
                    if len(fields) == 6:
                        khz = int(fields[5])
                        if not 0 < khz <= I2C_MAX_KHZ:
                            raise LogError("bus speed out of range")
                        access += (khz,)
                    (current.stores if tag == "S" else current.reads).append(access)
                elif tag == "U" and len(fields) == 5:
                    bank = int(fields[2], 16)
                    offset = int(fields[3], 16)
                    value = int(fields[4], 16)
                    if bank not in (0, 1) or not 0 <= offset < msf.BANK_BYTES or not 0 <= value <= 0xFF:
                        raise LogError("bank byte out of range")
                    current.updates.append((int(fields[1]), bank, offset, value))
                elif tag == "N" and len(fields) == 3:
                    index = int(fields[1], 16)
                    if index >= msf.COUNTER_BASE:
                        index = (index - msf.COUNTER_BASE) // 2
                    if not 0 <= index < len(msf.COUNTER_NAMES):
                        raise LogError("unknown counter")
                    current.counters[index] = int(fields[2], 16)
                else:
                    raise LogError("unknown record")
            except (ValueError, LogError) as error:
                log.error_count += 1
                if len(log.errors) < ERROR_DETAIL:
                    log.errors.append(f"line {number}: {error}: {line.strip()}")
    return log


def frame_problems(build, frame):
    """Return the layout rules that a decoded live frame breaks."""
    problems = []
    if frame["header"] != 1:
        problems.append("header bit clear")
    if frame["crc"] != frame["crc_expected"]:
        problems.append(f"CRC {frame['crc']:04x}, expected {frame['crc_expected']:04x}")
    if frame["flags"] & 0x80:
        problems.append("flag bit 7 set")
    if frame["reserved"]:
        problems.append("word 0 bits 2:0 set")
    if frame["count"] > build.segments:
        problems.append(f"segment count {frame['count']}")
    idle = 1 if frame["count"] == 0 and frame["flags"] == 0 else 0
    if frame["idle"] != idle:
        problems.append(f"idle bit {frame['idle']}, expected {idle}")
    for index, fields in enumerate(frame["segments"]):
        if index >= frame["count"]:
            if any(fields.values()):
                problems.append(f"unused segment slot {index} not zero")
            continue
        for name in msf.field_overflows(build, fields):
            problems.append(f"segment {index} {name} {fields[name]} not extended from the build's width")
    return problems


class Checker:
    """Compares a run log with the reference model."""

    def __init__(self, build, log):
        self.build = build
        self.log = log
        self.noframes = "noframes" in log.options
        self.failures = []
        self.mismatches = []
        self.mismatch_count = 0
        self.frames_compared = 0
        self.frames_checked = 0
        self.alignment_checked = 0
        self.unpredictable = 0
        self.upset_frames = 0
        self.counter_mismatches = 0
        self.counters_compared = 0
        self.counter_records = 0
        self.efficiency_found = 0
        self.efficiency_total = 0
        self.efficiency_excluded = 0
        self.fit_segments = 0
        self.fit_worst_slope = 0.0
        self.fit_worst_intercept = 0.0
        self.fit_outside = 0
        self.fit_mask_mismatches = 0
        self.fit_degenerate = 0
        self.fit_saturated = 0
        self.fit_skipped = 0
        self.fit_other_coefficients = 0
        self.fit_other_worst = 0.0
        self.fit_other_outside = 0
        self.geometry_cache = {}
        self.late_hits = 0
        self.out_of_window_hits = 0
        self.reads_compared = 0
        self.read_mismatches = 0
        self.held_starts = set()
        self.held_frames = 0
        self.held_overflows = 0

    def fail(self, reason):
        self.failures.append(reason)
        print(f"check: error: {reason}")

    def mismatch(self, slot, crossing, reason, expected, seen):
        self.mismatch_count += 1
        if len(self.mismatches) < MISMATCH_DETAIL:
            self.mismatches.append((slot, crossing, reason, expected, seen))

    # Frame slots

    def check_slots(self, run, index):
        slots = sorted(run.frames)
        if run.duplicates:
            self.fail(f"run {index}: {len(run.duplicates)} slots sent twice, first {run.duplicates[0]}")
        if slots and slots[-1] - slots[0] + 1 != len(slots):
            missing = next(slot for slot in range(slots[0], slots[-1] + 1) if slot not in run.frames)
            self.fail(f"run {index}: frame slots not contiguous, first missing slot {missing}")
        return slots

    def check_alignment(self, slot, words):
        self.alignment_checked += 1
        expected = msf.alignment_frame(self.build)
        if words != expected:
            self.mismatch(slot, None, "alignment frame expected", expected, words)

    def check_predicted_fields(self, slot, result, frame, words):
        """Compare the fields that frame loss or hit-buffer order cannot change."""
        problems = frame_problems(self.build, frame)
        if frame["bcid"] != result.bcid:
            problems.append(f"bcid {frame['bcid']}, expected {result.bcid}")
        if frame["epoch"] != result.epoch & 0xF:
            problems.append(f"epoch {frame['epoch']}, expected {result.epoch & 0xF}")
        fixed = msf.FLAG_LATE | msf.FLAG_TABLE | msf.FLAG_CAL | msf.FLAG_EPOCH
        if (frame["flags"] ^ result.flags) & fixed:
            problems.append(f"flags {msf.format_flags(frame['flags'])}, "
                            f"expected {msf.format_flags(result.flags)}")
        elif frame["flags"] & msf.FLAG_QUEUE and self.noframes:
            if frame["status"] > result.status:
                problems.append(f"status {frame['status']} above {result.status} clusters")
        elif frame["flags"] != result.flags:
            problems.append(f"flags {msf.format_flags(frame['flags'])}, "
                            f"expected {msf.format_flags(result.flags)}")
        elif frame["status"] != result.status:
            problems.append(f"status {frame['status']}, expected {result.status}")
        if problems:
            self.mismatch(slot, result.crossing, "; ".join(problems), result.words, words)

    def check_held_fields(self, slot, result, frame, words):
        """Compare the frame of a crossing that never closed, which has no fit result.

        Ghost removal and ranking run at the close, so the CANDIDATES flag must
        be clear. Clusters of a later crossing may still wait behind the held
        close, so its status is only bounded.
        """
        problems = frame_problems(self.build, frame)
        if frame["bcid"] != result.bcid:
            problems.append(f"bcid {frame['bcid']}, expected {result.bcid}")
        if frame["epoch"] != result.epoch & 0xF:
            problems.append(f"epoch {frame['epoch']}, expected {result.epoch & 0xF}")
        if frame["count"]:
            problems.append(f"segment count {frame['count']} without a close")
        if frame["flags"] != result.flags:
            problems.append(f"flags {msf.format_flags(frame['flags'])}, "
                            f"expected {msf.format_flags(result.flags)}")
        first = result.crossing in self.held_starts
        if (first and frame["status"] != result.status) or frame["status"] > result.status:
            problems.append(f"status {frame['status']}, expected {result.status}")
        if problems:
            self.mismatch(slot, result.crossing, "; ".join(problems), result.words, words)

    # Targets

    def segment_hits(self, model, result, fields, bank):
        # Repeat the road choice of a sent segment, or None for bins out of range
        if fields["slope_bin"] >= self.build.slopes or fields["intercept_bin"] >= self.build.bins:
            return None
        return model.choose_hits(fields["slope_bin"], fields["intercept_bin"], result.hit_buffer, bank)

    def coefficients_from_z(self, bank, mask):
        # Segments whose mask coefficients were not computed from the bank's
        # own Z_POS registers are outside the accuracy rule of Fit arithmetic.
        key = (tuple(bank.z_pos), bank.coefficients[mask], mask)
        if key not in self.geometry_cache:
            chosen = [z for layer, z in enumerate(bank.z_pos) if mask >> layer & 1]
            count = len(chosen)
            sum_z = sum(chosen)
            sum_zz = sum(z * z for z in chosen)
            det = count * sum_zz - sum_z * sum_z
            if det == 0:
                exact = (Fraction(0), Fraction(0), Fraction(0))
            else:
                scale = 1 << 28
                exact = (Fraction(scale * count, det), Fraction(-scale * sum_z, det),
                         Fraction(scale * sum_zz, det))
            self.geometry_cache[key] = all(abs(Fraction(stored) - value) <= Fraction(1, 2)
                                           for stored, value in zip(bank.coefficients[mask], exact))
        return self.geometry_cache[key]

    def measure_fit(self, model, result, frame):
        bank = model.bank_of(result.crossing)
        for index in range(min(frame["count"], self.build.segments)):
            fields = frame["segments"][index]
            chosen = self.segment_hits(model, result, fields, bank)
            if chosen is None:
                self.fit_mask_mismatches += 1
                continue
            mask = sum(1 << layer for layer in chosen)
            if mask != fields["mask"]:
                self.fit_mask_mismatches += 1
                continue
            z_values = [bank.z_pos[layer] for layer in sorted(chosen)]
            x_values = [chosen[layer] for layer in sorted(chosen)]
            if len(set(z_values)) < 2:
                self.fit_degenerate += 1
                continue

            # Fit the hits, or evaluate the stored coefficients in floating point
            geometry = self.coefficients_from_z(bank, mask)
            if geometry:
                slope, intercept = np.polyfit(np.array(z_values, dtype=float),
                                              np.array(x_values, dtype=float), 1)
            else:
                centre = 32 * fields["intercept_bin"] + 16
                sum_v = float(sum(x - centre for x in x_values))
                sum_zv = float(sum(z * (x - centre) for z, x in zip(z_values, x_values)))
                coef_a, coef_b, coef_c = (float(value) for value in bank.coefficients[mask])
                slope = (coef_a * sum_zv + coef_b * sum_v) / float(1 << 28)
                intercept = (coef_b * sum_zv + coef_c * sum_v) / float(1 << 28) + centre
            slope *= SLOPE_SCALE
            slope_limit = 1 << (msf.SLOPE_WIDTH - 1)
            intercept_limit = 1 << (self.build.intercept_width - 1)
            if abs(slope) >= slope_limit - 1 or abs(intercept) >= intercept_limit - 1:
                self.fit_saturated += 1
                continue

            # Judge against the fit or against the stored coefficients
            slope_error = abs(fields["slope"] - slope)
            intercept_error = abs(fields["intercept"] - intercept)
            if geometry:
                self.fit_segments += 1
                self.fit_worst_slope = max(self.fit_worst_slope, slope_error)
                self.fit_worst_intercept = max(self.fit_worst_intercept, intercept_error)
                if max(slope_error, intercept_error) > FIT_TOLERANCE + 1e-9:
                    self.fit_outside += 1
            else:
                self.fit_other_coefficients += 1
                self.fit_other_worst = max(self.fit_other_worst, slope_error, intercept_error)
                if max(slope_error, intercept_error) > FIT_TOLERANCE + 1e-9:
                    self.fit_other_outside += 1

    def measure_efficiency(self, run, decoded, model, results):
        # A track is found when one segment of its frame was fitted to at
        # least MIN_LAYERS hits that lie on the track, so the measure judges
        # the finding and leaves resolution to the fit target.
        for crossing, intercept, slope, mask in run.truths:
            if bin(mask).count("1") < self.build.track_layers:
                continue
            frame = decoded.get(crossing + msf.LATENCY)
            result = results.get(crossing)
            if (crossing < msf.FIRST_LIVE or frame is None or frame["alignment"] or result is None
                    or result.held):
                self.efficiency_excluded += 1
                continue
            self.efficiency_total += 1
            bank = model.bank_of(crossing)
            for index in range(min(frame["count"], self.build.segments)):
                chosen = self.segment_hits(model, result, frame["segments"][index], bank)
                if chosen is None:
                    continue
                on_track = sum(1 for layer, centroid in chosen.items()
                               if abs(centroid - (intercept + slope * bank.z_pos[layer]))
                               <= EFFICIENCY_HIT_DISTANCE)
                if on_track >= max(bank.min_layers, 1):
                    self.efficiency_found += 1
                    break

    # Counters

    def check_counters(self, model, run, index, intake, results, logged, schedule):
        if not run.counters:
            return
        self.counter_records += len(run.counters)
        seen = run.counters
        limit = msf.COUNTER_MAX

        def bounds(attribute):
            low = sum(getattr(results[crossing], attribute) for crossing in results if crossing in logged)
            high = sum(getattr(results[crossing], attribute) for crossing in results)
            return min(low, limit), min(high, limit)

        def exact(value):
            return (min(value, limit),) * 2

        hitbuf = bounds("hitbuf_overflows")
        candidates = bounds("candidate_overflow")
        commands = model.commands
        expected = {
            0: (min(intake.late_hits - intake.uncertain_late, limit), min(intake.late_hits, limit)),
            1: (min(intake.out_of_window_hits - intake.uncertain_out_of_window, limit),
                min(intake.out_of_window_hits, limit)),
            APPLIES: exact(len(schedule.accepted)),
            APPLIES_REFUSED: exact(len(schedule.refused)),
            RESYNCS: exact(len(model.command_resyncs)),
            WATCHDOG_RESYNCS: exact(len(model.watchdog_resyncs)),
            FCMD_CORRECTED: exact(commands.corrected),
            FCMD_DROPPED: exact(commands.dropped),
            ORBITS: exact(len(commands.orbit_acts)),
            ORBIT_ERRORS: exact(len(model.orbit_errors)),
            PAIRS_AT_LAST_STRIP: exact(intake.pairs_at_last_strip),
        }
        queue_drops = seen.get(2)
        if not self.noframes and not run.upsets:
            expected[2] = (0, 0)
            expected[4] = (0, 0)
        if not self.noframes or queue_drops == 0:
            expected[3] = hitbuf
            expected[5] = candidates
        else:
            expected[3] = (0, hitbuf[1])
            expected[5] = (0, candidates[1])
        if run.upsets:
            # A crossing hit by an upset may gain or lose one overflow
            spread = len(run.upsets)
            for counter in (3, 5):
                low, high = expected[counter]
                expected[counter] = (max(0, low - spread), min(high + spread, limit))

        # Each upset record adds one to its counter, the model counts the voted registers
        # corrected, and a run with upsets expects no other count
        if run.upset_records:
            votes = msf.vote_upset_counts(run.vote_upsets)
            if run.vote_upsets:
                print(f"check: run {index}: {len(run.vote_upsets)} voted-register upsets, "
                      f"{votes.get(msf.VOTE_MISMATCHES, 0)} registers corrected")
            for counter in UPSET_COUNTERS:
                if counter not in run.unpredicted:
                    expected[counter] = exact(run.upset_counts.get(counter, 0) + votes.get(counter, 0))

        for counter in sorted(seen):
            name = msf.COUNTER_NAMES[counter]
            value = seen[counter]
            if counter not in expected:
                print(f"check: run {index}: counter {name} = {value} (not predicted)")
                continue
            low, high = expected[counter]
            self.counters_compared += 1
            text = f"{low}" if low == high else f"{low} to {high}"
            if low <= value <= high:
                print(f"check: run {index}: counter {name} = {value}, expected {text}")
            else:
                self.counter_mismatches += 1
                self.fail(f"run {index}: counter {name} = {value}, expected {text}")
        required = REQUIRED_COUNTERS + ((APPLIES, APPLIES_REFUSED) if run.applies else ())
        if intake.pair_transfers:
            required += (PAIRS_AT_LAST_STRIP,)
        if run.upset_records:
            required += tuple(counter for counter in UPSET_COUNTERS if counter not in run.unpredicted)
        if run.transfers or run.withheld or run.held:
            required += (APPLIES, APPLIES_REFUSED) + COMMAND_COUNTERS
        for counter in required:
            if counter not in seen:
                self.fail(f"run {index}: counter {msf.COUNTER_NAMES[counter]} not logged")

        # Check drop counters against flagged frames
        if self.noframes and queue_drops is not None:
            forced = seen.get(4)
            flagged = sum(1 for crossing in logged
                          if crossing in results and results[crossing].seen_queue)
            deficit = sum(results[crossing].deficit for crossing in logged if crossing in results)
            if queue_drops < max(flagged, deficit):
                self.fail(f"run {index}: QUEUE_DROPS {queue_drops} below {max(flagged, deficit)} "
                          "clusters missing from flagged frames")
            if forced is not None and forced < flagged:
                self.fail(f"run {index}: FORCED_CLOSES {forced} below {flagged} QUEUE frames")
            if forced == 0 and queue_drops > 0:
                self.fail(f"run {index}: QUEUE_DROPS {queue_drops} without a forced close")

    # Runs

    def start_schedule(self, model, run, index):
        schedule = model.start_run(run.applies, run.updates, run.transfers, run.withheld,
                                   run.stores, run.reads, run.held)
        self.held_starts = set(run.held)
        if run.stores or run.reads:
            print(f"check: run {index}: {len(run.stores)} register bytes written, "
                  f"{schedule.posted} of them held through a drain, {len(run.reads)} read")
        self.report_commands(model, run, index)
        if run.updates:
            print(f"check: run {index}: {len(run.updates)} bank bytes deposited")
        for crossing in schedule.ignored:
            print(f"check: run {index}: apply in crossing {crossing} ignored in initialization")
        for crossing in schedule.refused:
            print(f"check: run {index}: apply in crossing {crossing} refused")
        for epoch in schedule.epochs[1:]:
            print(f"check: run {index}: epoch {epoch.number} from crossing {epoch.start} "
                  f"in bank {epoch.physical}")
        for problem in schedule.problems:
            self.fail(f"run {index}: {problem}")
        return schedule

    def report_commands(self, model, run, index):
        commands = model.commands
        if not run.transfers and not run.withheld and not run.held:
            return
        print(f"check: run {index}: {len(run.transfers)} command transfers, {commands.ignored} "
              f"in initialization, {commands.corrected} corrected, {commands.dropped} dropped")
        for crossing, phase, word, code, note in commands.decoded:
            action = (f"{msf.FCMD_NAMES[code]} acting in crossing {crossing + msf.FCMD_DELAY}"
                      if code is not None else "dropped")
            print(f"check: run {index}: command {word:02x} in crossing {crossing} phase {phase}: "
                  f"{note}, {action}")
        for acting in commands.cal_dropped:
            print(f"check: run {index}: calibration acting in crossing {acting} dropped, "
                  "a pulse is pending")
        for crossing in run.withheld:
            print(f"check: run {index}: fit result of crossing {crossing} lost before its frame")
        for crossing in run.held:
            print(f"check: run {index}: closes held back from crossing {crossing}")
        for resync in model.resyncs:
            source = []
            if resync in model.command_resyncs:
                source.append("command")
            if resync in model.watchdog_resyncs:
                source.append("watchdog")
            print(f"check: run {index}: resync by {' and '.join(source)} in crossing {resync}, "
                  f"alignment frames in slots {resync} to {resync + msf.LATENCY - 1}")

    def check_pulses(self, model, run, index):
        """Compare the calibration pulses seen with those predicted up to the last slot."""
        if not run.frames:
            return
        last = max(run.frames)
        predicted = [crossing for crossing in model.commands.cal_pulses if crossing <= last]
        seen = []
        for crossing, phase in run.pulses:
            if phase != 0:
                self.fail(f"run {index}: calibration pulse in crossing {crossing} phase {phase}")
            seen.append(crossing)
        if seen != predicted:
            self.fail(f"run {index}: calibration pulses in crossings {seen}, expected {predicted}")
        elif predicted:
            print(f"check: run {index}: calibration pulses in crossings {seen} as expected")

    def check_reads(self, model, run, index):
        """Compare every register read with the model's register file at its fetch."""
        compared = 0
        skipped = {}
        for read, expected, note in model.schedule.read_results:
            crossing, phase, address, value = read[:4]

            # Counters read at the end of a run must equal their final records
            if note == "counter":
                counter, byte = divmod(address - msf.COUNTER_BASE, 2)
                if counter in run.counters:
                    expected = run.counters[counter] >> (8 * byte) & 0xFF
                    note = "counter against its final record"
                else:
                    note = "counter without a final record"
            if expected is None:
                skipped[note] = skipped.get(note, 0) + 1
                continue
            compared += 1
            if value != expected:
                self.read_mismatches += 1
                self.fail(f"run {index}: read of {address:04x} ({note}) in crossing {crossing} "
                          f"phase {phase} gave {value:02x}, expected {expected:02x}")
        self.reads_compared += compared
        if run.reads:
            print(f"check: run {index}: {compared} of {len(run.reads)} register reads compared "
                  "with the model")
        for note, count in sorted(skipped.items()):
            print(f"check: run {index}: {count} reads not compared ({note})")

    def check_epoch_changes(self, model, run, index, intake, results):
        """Report how many frames of each new epoch the switch changed."""
        schedule = model.schedule
        for position, epoch in enumerate(schedule.epochs[1:], 1):
            end = (schedule.epochs[position + 1].start if position + 1 < len(schedule.epochs)
                   else max(results, default=epoch.start) + 1)
            previous = schedule.epochs[position - 1]
            changed = 0
            compared = 0
            for crossing in range(epoch.start, end):
                result = results.get(crossing)
                if result is None or not result.predictable:
                    continue
                epoch.bank, saved = previous.bank, epoch.bank
                try:
                    old = model.crossing(crossing, intake)
                finally:
                    epoch.bank = saved
                compared += 1
                if old.segments and [segment.fields() for segment in old.segments] != \
                        [segment.fields() for segment in result.segments]:
                    changed += 1
            print(f"check: run {index}: epoch {epoch.number}: {changed} of {compared} frames "
                  "differ in their segments from the previous bank")

    def check_run(self, model, run, index):
        build = self.build
        print(f"check: run {index} (line {run.line}): {len(run.hits)} transfers, "
              f"{len(run.frames)} frames, {len(run.truths)} truth tracks")
        schedule = self.start_schedule(model, run, index)
        self.held_frames = 0
        self.held_overflows = 0
        self.check_reads(model, run, index)
        intake = model.intake(run.hits)
        self.late_hits = intake.late_hits
        self.out_of_window_hits = intake.out_of_window_hits
        print(f"check: run {index}: {intake.accepted_hits} hits accepted, {intake.masked_hits} masked, "
              f"{intake.late_hits} late, {intake.out_of_window_hits} out of window, "
              f"{sum(len(clusters) for clusters in intake.clusters.values())} clusters")
        print(f"check: run {index}: {intake.pair_transfers} pairs, "
              f"{intake.pairs_at_last_strip} of them at the last strip")
        if intake.early_transfers:
            self.fail(f"run {index}: {intake.early_transfers} hits transferred before crossing "
                      f"{msf.FIRST_LIVE}")

        slots = self.check_slots(run, index)
        unpredictable = self.unpredictable
        model.prepare(intake, [crossing for crossing in intake.clusters if crossing >= msf.FIRST_LIVE])
        results = {}
        logged = set()
        decoded = {}

        # Compare every frame slot
        for count, slot in enumerate(slots, 1):
            words = run.frames[slot]
            if count % PROGRESS_STEP == 0:
                print(f"check: run {index}: {count} of {len(slots)} slots")
            if model.alignment_slot(slot):
                self.check_alignment(slot, words)
                continue
            crossing = slot - msf.LATENCY
            result = model.crossing(crossing, intake)
            result.seen_queue = False
            result.deficit = 0
            results[crossing] = result
            logged.add(crossing)
            frame = msf.decode_frame(build, words)
            decoded[slot] = frame
            if frame["alignment"]:
                self.mismatch(slot, crossing, "alignment frame in a live slot", result.words, words)
                continue
            if result.held:
                self.held_frames += 1
                self.held_overflows += result.unclosed_overflow
                self.frames_checked += 1
                self.check_held_fields(slot, result, frame, words)
                continue
            if self.noframes:
                self.frames_checked += 1
                if frame["flags"] & msf.FLAG_QUEUE:
                    result.seen_queue = True
                    result.deficit = max(0, result.status - frame["status"])
                self.check_predicted_fields(slot, result, frame, words)
            elif result.predictable and crossing in run.upsets and words != result.words:
                # An upset in this crossing's own state may change its frame, but not its layout
                self.upset_frames += 1
                self.frames_checked += 1
                problems = frame_problems(build, frame)
                if frame["bcid"] != result.bcid:
                    problems.append(f"bcid {frame['bcid']}, expected {result.bcid}")
                if problems:
                    self.mismatch(slot, crossing, "; ".join(problems), result.words, words)
                continue
            elif result.predictable:
                self.frames_compared += 1
                if words != result.words:
                    differing = [word for word in range(msf.FRAME_WORDS) if words[word] != result.words[word]]
                    self.mismatch(slot, crossing, f"words {differing} differ", result.words, words)
            else:
                self.unpredictable += 1
                self.frames_checked += 1
                self.check_predicted_fields(slot, result, frame, words)

            # Measure the fit of every sent segment
            predictable = result.predictable and not frame["flags"] & msf.FLAG_QUEUE
            if frame["count"]:
                if predictable:
                    self.measure_fit(model, result, frame)
                else:
                    self.fit_skipped += frame["count"]

        # Predict crossings whose frames were not logged
        for crossing in intake.clusters:
            if crossing >= msf.FIRST_LIVE and crossing not in results:
                result = model.crossing(crossing, intake)
                result.seen_queue = False
                result.deficit = 0
                results[crossing] = result
        if self.held_frames:
            print(f"check: run {index}: {self.held_frames} frames of crossings without a close "
                  f"checked without their segments, {self.held_overflows} of them with more "
                  "candidates than segments had they closed")
        if self.unpredictable > unpredictable:
            print(f"check: run {index}: {self.unpredictable - unpredictable} crossings overflow the hit buffer, "
                  "their segments are not compared")

        if len(schedule.epochs) > 1:
            self.check_epoch_changes(model, run, index, intake, results)
        self.measure_efficiency(run, decoded, model, results)
        self.check_counters(model, run, index, intake, results, logged, schedule)
        self.check_pulses(model, run, index)

    def run(self, model):
        for index, run in enumerate(self.log.runs):
            self.check_run(model, run, index)

        # Report the first mismatches
        for slot, crossing, reason, expected, seen in self.mismatches:
            label = f"crossing {crossing}" if crossing is not None else "alignment"
            print(f"check: mismatch in slot {slot} ({label}): {reason}")
            for word in range(msf.FRAME_WORDS):
                marker = "" if expected[word] == seen[word] else "  <--"
                print(f"check:   word {word}: expected {expected[word]:0{self.build.link_width // 4}x} "
                      f"seen {seen[word]:0{self.build.link_width // 4}x}{marker}")
            for line in msf.describe_frame(self.build, expected):
                print(f"check:   expected {line}")
            for line in msf.describe_frame(self.build, seen):
                print(f"check:   seen     {line}")
        if self.mismatch_count:
            self.fail(f"{self.mismatch_count} frames differ from the model")


def efficiency_percent(checker):
    if not checker.efficiency_total:
        return 0.0
    return 100.0 * checker.efficiency_found / checker.efficiency_total


def write_report(path, checker, build, verdict):
    worst = max(checker.fit_worst_slope, checker.fit_worst_intercept)
    lines = [
        f"build: {build.name}",
        f"options: {' '.join(sorted(checker.log.options)) or 'none'}",
        f"runs: {len(checker.log.runs)}",
        f"frames_compared: {checker.frames_compared}",
        f"frames_checked: {checker.frames_checked}",
        f"alignment_frames: {checker.alignment_checked}",
        f"frame_mismatches: {checker.mismatch_count}",
        f"hitbuf_unpredictable: {checker.unpredictable}",
        f"latency_crossings: {msf.LATENCY}",
        f"counters_compared: {checker.counters_compared}",
        f"reads_compared: {checker.reads_compared}",
        f"read_mismatches: {checker.read_mismatches}",
        f"counter_mismatches: {checker.counter_mismatches}",
        f"late_hits: {checker.late_hits}",
        f"out_of_window_hits: {checker.out_of_window_hits}",
        f"efficiency_found: {checker.efficiency_found}",
        f"efficiency_total: {checker.efficiency_total}",
        f"efficiency_percent: {efficiency_percent(checker):.2f}",
        f"fit_segments: {checker.fit_segments}",
        f"fit_worst_slope_lsb: {checker.fit_worst_slope:.3f}",
        f"fit_worst_intercept_lsb: {checker.fit_worst_intercept:.3f}",
        f"fit_worst_lsb: {worst:.3f}",
        f"fit_outside_1_lsb: {checker.fit_outside}",
        f"fit_other_coefficients: {checker.fit_other_coefficients}",
        f"fit_other_worst_lsb: {checker.fit_other_worst:.3f}",
        f"result: {verdict}",
    ]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Compare a Medway-SF run log with the reference model.")
    parser.add_argument("--build", choices=sorted(msf.BUILDS), required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--report")
    args = parser.parse_args()
    build = msf.BUILDS[args.build]

    # Load the configuration
    try:
        config = msf.Config.read(args.config)
        model = msf.Model(build, config)
    except (OSError, msf.ConfigError) as error:
        print(f"check: {error}")
        print("FAIL configuration not usable")
        return 1
    print(f"check: {build.name} build, orbit length {model.timer.orbit_length}, "
          f"threshold {model.bank.threshold}, road width {model.bank.road_width}")

    # Parse the run log
    try:
        log = parse_log(args.log, build)
    except OSError as error:
        print(f"check: {error}")
        print("FAIL run log not readable")
        return 1
    print(f"check: {len(log.runs)} runs, options {' '.join(sorted(log.options)) or 'none'}")
    if log.skipped_frames:
        print(f"check: {log.skipped_frames} frames before the first reset not checked")

    checker = Checker(build, log)
    for error in log.errors:
        checker.fail(error)
    if log.error_count > len(log.errors):
        checker.fail(f"{log.error_count - len(log.errors)} more unparsed lines")
    if not log.runs:
        checker.fail("no reset record")
    checker.run(model)

    # Check that every required part ran
    live = sum(1 for run in log.runs for slot in run.frames if slot >= msf.FIRST_LIVE_SLOT)
    if not live:
        checker.fail("no live frame in the log")
    if not checker.counter_records:
        checker.fail("no counter record in the log")

    # Judge the fit
    worst = max(checker.fit_worst_slope, checker.fit_worst_intercept)
    print(f"check: fit: {checker.fit_segments} segments, worst slope {checker.fit_worst_slope:.3f} LSB, "
          f"worst intercept {checker.fit_worst_intercept:.3f} LSB, {checker.fit_degenerate} with one z, "
          f"{checker.fit_saturated} saturated, {checker.fit_skipped} not predictable, "
          f"{checker.fit_other_coefficients} with coefficients not computed from Z_POS")
    if checker.fit_other_coefficients:
        print(f"check: fit: {checker.fit_other_coefficients} segments judged against their stored "
              f"coefficients in floating point, worst {checker.fit_other_worst:.3f} LSB")
    if checker.fit_mask_mismatches:
        checker.fail(f"{checker.fit_mask_mismatches} segments use hits other than the road choice")
    if "fit" in log.options:
        if not checker.fit_segments:
            checker.fail("fit: no segment to measure")
        elif checker.fit_outside:
            checker.fail(f"fit: {checker.fit_outside} segments beyond {FIT_TOLERANCE:g} LSB, "
                         f"worst {worst:.3f} LSB")
        if checker.fit_other_outside:
            checker.fail(f"fit: {checker.fit_other_outside} segments beyond {FIT_TOLERANCE:g} LSB "
                         f"of their stored coefficients, worst {checker.fit_other_worst:.3f} LSB")

    # Judge the efficiency
    percent = efficiency_percent(checker)
    if checker.efficiency_total or "efficiency" in log.options:
        print(f"check: efficiency: {checker.efficiency_found} of {checker.efficiency_total} "
              f"tracks found ({percent:.2f}%), {checker.efficiency_excluded} without a logged frame")
    if "efficiency" in log.options:
        if not checker.efficiency_total:
            checker.fail("efficiency: no truth track with a logged frame")
        elif percent < EFFICIENCY_TARGET:
            checker.fail(f"efficiency {percent:.2f}% below {EFFICIENCY_TARGET:g}%")

    print(f"check: {checker.frames_compared} frames compared, {checker.frames_checked} checked, "
          f"{checker.alignment_checked} alignment frames, {checker.counters_compared} counters compared, "
          f"{checker.reads_compared} register reads compared")
    if checker.upset_frames:
        print(f"check: {checker.upset_frames} frames of crossings named by an upset differ from the model")
    verdict = "PASS" if not checker.failures else f"FAIL {checker.failures[0]}"
    if args.report:
        write_report(args.report, checker, build, verdict)
        print(f"check: wrote {args.report}")
    print(verdict)
    return 0 if not checker.failures else 1


if __name__ == "__main__":
    sys.exit(main())
