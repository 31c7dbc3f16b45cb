"""Medway-SF transaction-level reference model."""

import bisect
import heapq

import numpy as np

from msf_crc import crc16, crc16_words


class Frame:
    """Field widths of the frame of one link width."""

    def __init__(self, link_width, segments, slope_bin_width, intercept_bin_width, mask_width,
                 chi2_width, intercept_width, status_width, count_width):
        self.link_width = link_width
        self.segments = segments
        self.status_width = status_width
        self.count_width = count_width

        # Segment fields, most significant first
        self.segment_fields = (
            ("slope_bin", slope_bin_width, False),
            ("intercept_bin", intercept_bin_width, False),
            ("mask", mask_width, False),
            ("quality", 2, False),
            ("chi2", chi2_width, False),
            ("slope", SLOPE_WIDTH, True),
            ("intercept", intercept_width, True),
        )
        self.segment_width = sum(width for _, width, _ in self.segment_fields)


class Build:
    """Sizes of one build."""

    def __init__(self, name, layers, strips, ports, slopes, bins, segments,
                 link_width, hb_slots, strip_width, cent_width, offset_width,
                 slope_bin_width, intercept_bin_width, chi2_width, status_width,
                 track_layers, build_value):
        self.name = name
        self.layers = layers
        self.strips = strips
        self.ports = ports
        self.slopes = slopes
        self.bins = bins
        self.segments = segments
        self.link_width = link_width
        self.hb_slots = hb_slots
        self.strip_width = strip_width
        self.cent_width = cent_width
        self.offset_width = offset_width
        self.slope_bin_width = slope_bin_width
        self.intercept_bin_width = intercept_bin_width
        self.chi2_width = chi2_width
        self.chi2_max = (1 << chi2_width) - 1
        self.status_width = status_width
        self.status_max = (1 << status_width) - 1
        self.intercept_width = cent_width + 2
        self.track_layers = track_layers
        self.build_value = build_value
        self.word_mask = (1 << link_width) - 1
        self.frame = FRAMES[link_width]

        # Segment fields, most significant first, at the widths of the build
        self.segment_fields = (
            ("slope_bin", slope_bin_width, False),
            ("intercept_bin", intercept_bin_width, False),
            ("mask", layers, False),
            ("quality", 2, False),
            ("chi2", chi2_width, False),
            ("slope", SLOPE_WIDTH, True),
            ("intercept", self.intercept_width, True),
        )
        frame_widths = {name: width for name, width, _ in self.frame.segment_fields}
        if (segments > self.frame.segments or status_width != self.frame.status_width
                or any(width > frame_widths[name] for name, width, _ in self.segment_fields)):
            raise ValueError(f"{name} build does not fit the frame of a {link_width}-bit link")


SLOPE_WIDTH = 11

# Frame layouts by link width
FRAMES = {
    32: Frame(32, segments=4, slope_bin_width=6, intercept_bin_width=7, mask_width=8,
              chi2_width=8, intercept_width=14, status_width=16, count_width=3),
    16: Frame(16, segments=2, slope_bin_width=5, intercept_bin_width=6, mask_width=4,
              chi2_width=7, intercept_width=13, status_width=4, count_width=2),
}

# Build sizes, read by the configuration generator as well
BUILDS = {
    "large": Build("large", layers=8, strips=512, ports=4, slopes=64, bins=128,
                   segments=4, link_width=32, hb_slots=8, strip_width=9,
                   cent_width=12, offset_width=13, slope_bin_width=6,
                   intercept_bin_width=7, chi2_width=8, status_width=16,
                   track_layers=6, build_value=0),
    "small": Build("small", layers=4, strips=256, ports=2, slopes=32, bins=64,
                   segments=2, link_width=16, hb_slots=12, strip_width=8,
                   cent_width=11, offset_width=12, slope_bin_width=5,
                   intercept_bin_width=6, chi2_width=7, status_width=4,
                   track_layers=3, build_value=1),
    "reduced": Build("reduced", layers=4, strips=64, ports=2, slopes=4, bins=16,
                     segments=2, link_width=16, hb_slots=8, strip_width=6,
                     cent_width=9, offset_width=10, slope_bin_width=2,
                     intercept_bin_width=4, chi2_width=7, status_width=4,
                     track_layers=3, build_value=1),
}

# Crossing schedule
FIRST_LIVE = 64
LATENCY = 14
FIRST_LIVE_SLOT = FIRST_LIVE + LATENCY
FRAME_WORDS = 9
HISTORY_DEPTH = 8
LATE_LATENESS = 7
BIN_WIDTH = 32
COUNT_MAX = 7
MIN_ORBIT_LENGTH = 16
XING_CYCLES = 9

# Epoch switch
APPLY_DELAY = 2
DRAIN_XINGS = LATENCY
COPY_LIMIT_CYCLES = 520

# Register bus: a byte written over I2C commits within this many cycles of the
# ninth SCL rising edge of the byte
STORE_DELAY_CYCLES = 64
LIVE_BASE = 0x4000
COEF_COMMIT_BYTE = 14
STAGED_GLOBALS = {0x8004: 2, 0x8006: 2}
# A read byte is fetched from the registers between 11 and 8 SCL periods before the
# ninth SCL rising edge of its transfer, which its record carries. A record without a
# bus speed may have been fetched up to 400 crossings earlier.
READ_FETCH_PERIODS = (11, 8)
READ_UNKNOWN_SPEED_CYCLES = 400 * 9
CORE_KHZ = 360000
WRITABLE_GLOBALS = (0x8004, 0x8005, 0x8006, 0x8007, 0x8008, 0x8009, 0x800A)

# Frame flags
FLAG_LATE = 1 << 0
FLAG_QUEUE = 1 << 1
FLAG_HITBUF = 1 << 2
FLAG_CANDIDATES = 1 << 3
FLAG_TABLE = 1 << 4
FLAG_CAL = 1 << 5
FLAG_EPOCH = 1 << 6
FLAG_NAMES = ("LATE", "QUEUE", "HITBUF", "CANDIDATES", "TABLE", "CAL", "EPOCH", "BIT7")

COUNTER_NAMES = (
    "LATE_HITS", "OUT_OF_WINDOW_HITS", "QUEUE_DROPS", "HITBUF_OVERFLOWS",
    "FORCED_CLOSES", "CANDIDATE_OVERFLOWS", "QUEUE_PARITY_DROPS",
    "PIPE_PARITY_DROPS", "CELL_PARITY_ERRORS", "VOTE_MISMATCHES",
    "ECC_CORRECTED", "ECC_UNCORRECTABLE", "APPLIES", "APPLIES_REFUSED",
    "RESYNCS", "WATCHDOG_RESYNCS", "FCMD_CORRECTED", "FCMD_DROPPED",
    "ORBITS", "ORBIT_ERRORS", "VOTES_TIMER", "VOTES_INTAKE", "VOTES_MERGE",
    "VOTES_VOTER", "VOTES_COLLECTOR", "VOTES_FITTER", "VOTES_FRAMER", "VOTES_CONFIG",
    "VOTES_FCMD", "VOTES_I2C", "VOTES_COUNTERS", "I2C_TIMEOUTS", "PAIRS_AT_LAST_STRIP",
)
COUNTER_BASE = 0x8100
COUNTER_MAX = 0xFFFF
VOTE_MISMATCHES = 9
VOTES_FIRST = 20
VOTES_LAST = 30

# Bank layout
BANK_BYTES = 0x4000
MASK_BASE = 0x0000
MASK_STRIDE = 64
OFFSET_BASE = 0x0200
OFFSET_STRIDE = 64
Z_BASE = 0x0600
THRESHOLD = 0x0610
CLUSTER_WIDTH = 0x0611
ROAD_WIDTH = 0x0612
MIN_LAYERS = 0x0613
QUAL_LAYERS = 0x0614
QUAL_CHI2 = 0x0615
COEF_BASE = 0x1000
COEF_STRIDE = 16
COEF_WIDTH = 40

# Global registers
GLOBAL_BASE = 0x8000
GLOBAL_BYTES = 0x100
ORBIT_LENGTH = 0x8004
ORBIT_LENGTH_RESET = 3564
BCR_VALUE = 0x8006
CAL_DELAY = 0x8008
WATCHDOG = 0x8009
BUILD_REGISTER = 0x8002
SCRUB = 0x800A
STATUS = 0x8010
EPOCH = 0x8011
ID_VALUE = 0x5346
STATUS_LIVE = 0x01
STATUS_DRAIN = 0x02
STATUS_ORBIT_REFUSED = 0x10
STATUS_APPLY_REFUSED = 0x20
GLOBAL_RESET = {
    0x8000: 0x46,
    0x8001: 0x53,
    ORBIT_LENGTH: ORBIT_LENGTH_RESET & 0xFF,
    ORBIT_LENGTH + 1: ORBIT_LENGTH_RESET >> 8,
    0x800A: 0x01,
}

# Fast commands
FCMD_BCR = 0x1
FCMD_ORBIT = 0x2
FCMD_APPLY = 0x3
FCMD_CAL = 0x4
FCMD_RESYNC = 0x5
FCMD_NAMES = {FCMD_BCR: "crossing reset", FCMD_ORBIT: "orbit mark", FCMD_APPLY: "apply",
              FCMD_CAL: "calibration", FCMD_RESYNC: "resync"}
FCMD_DELAY = 2

# Watchdog: a frame slot without a fit result is seen in the next crossing,
# and the resync acts one crossing later. An open crossing is a stall once the
# check of crossing c looks back this far plus the margin.
WATCHDOG_SLOT_DELAY = LATENCY + 1
WATCHDOG_CLOSE_DELAY = 10

POPCOUNT = np.array([bin(value).count("1") for value in range(256)], dtype=np.int64)


def vote_upset_counts(upsets):
    """Return the counter increments of voted-register upsets.

    Each upset is (cycle, unit counter, register). Every register corrected in
    a cycle counts once in its unit's VOTES_ counter and once in
    VOTE_MISMATCHES, so two registers of one unit corrected in one cycle count
    two, and two flips of one register in one cycle count one.
    """
    corrected = {}
    for cycle, counter, register in upsets:
        if not VOTES_FIRST <= counter <= VOTES_LAST:
            raise ValueError(f"counter {counter} is not a VOTES_ counter")
        corrected[(cycle, register)] = counter
    counts = {}
    for counter in corrected.values():
        counts[counter] = counts.get(counter, 0) + 1
        counts[VOTE_MISMATCHES] = counts.get(VOTE_MISMATCHES, 0) + 1
    return {counter: min(count, COUNTER_MAX) for counter, count in counts.items()}


class ConfigError(Exception):
    """A configuration file that cannot be used."""


def signed(value, width):
    """Interpret the low width bits of value as two's complement."""
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


def saturate(value, width):
    """Clamp value to the range of a signed width-bit number."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


class Config:
    """Both configuration banks and the global registers of a test."""

    def __init__(self):
        self.banks = [bytearray(BANK_BYTES), bytearray(BANK_BYTES)]
        self.registers = dict(GLOBAL_RESET)

    @classmethod
    def read(cls, path):
        with open(path, encoding="ascii") as handle:
            return cls.parse(handle, path)

    @classmethod
    def parse(cls, lines, name="config"):
        config = cls()
        for number, line in enumerate(lines, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "B" and len(fields) == 4:
                    config.set_bank_byte(int(fields[1], 16), int(fields[2], 16),
                                         int(fields[3], 16))
                elif fields[0] == "G" and len(fields) == 3:
                    config.set_global_byte(int(fields[1], 16), int(fields[2], 16))
                else:
                    raise ConfigError("unknown record")
            except (ValueError, ConfigError) as error:
                raise ConfigError(f"{name}:{number}: {error}: {line.strip()}") from None
        return config

    def set_bank_byte(self, bank, offset, value):
        if bank not in (0, 1) or not 0 <= offset < BANK_BYTES or not 0 <= value <= 0xFF:
            raise ConfigError("bank byte out of range")
        self.banks[bank][offset] = value

    def set_global_byte(self, address, value):
        if not GLOBAL_BASE <= address < GLOBAL_BASE + GLOBAL_BYTES or not 0 <= value <= 0xFF:
            raise ConfigError("global byte out of range")
        self.registers[address] = value

    def register(self, address, size):
        value = 0
        for index in range(size):
            value |= self.registers.get(address + index, 0) << (8 * index)
        return value

    def orbit_length(self):
        value = self.register(ORBIT_LENGTH, 2) & 0xFFF
        if value < MIN_ORBIT_LENGTH:
            raise ConfigError(f"ORBIT_LENGTH {value} is below {MIN_ORBIT_LENGTH}")
        return value

    def bcr_value(self):
        return self.register(BCR_VALUE, 2) & 0xFFF

    def cal_delay(self):
        return self.register(CAL_DELAY, 1)

    def watchdog(self):
        return self.register(WATCHDOG, 1)


def fcmd_encode(code):
    """Return the extended Hamming (8,4) codeword of a 4-bit code."""
    d = [code >> bit & 1 for bit in range(4)]
    word = [0, d[0] ^ d[1] ^ d[3], d[0] ^ d[2] ^ d[3], d[0], d[1] ^ d[2] ^ d[3], d[1], d[2], d[3]]
    word[0] = sum(word) & 1
    return sum(bit << index for index, bit in enumerate(word))


def fcmd_decode(word):
    """Return (code, corrected) of a codeword, code None for a double error."""
    syndrome = 0
    for position in range(1, 8):
        if word >> position & 1:
            syndrome ^= position
    parity = bin(word & 0xFF).count("1") & 1
    corrected = False
    if parity:
        word ^= 1 << syndrome
        corrected = True
    elif syndrome:
        return None, False
    code = (word >> 3 & 1) | (word >> 5 & 1) << 1 | (word >> 6 & 1) << 2 | (word >> 7 & 1) << 3
    return code, corrected


class Commands:
    """Decoded fast commands of one reset and the actions they schedule.

    Transfers are (crossing, phase, codeword) in transfer order.
    """

    def __init__(self, transfers=(), cal_delay=0):
        self.corrected = 0
        self.dropped = 0
        self.decoded = []
        self.ignored = 0
        self.actions = {}
        self.applies = []
        self.bcr_acts = []
        self.orbit_acts = []
        self.resyncs = []
        self.cal_pulses = []
        self.cal_dropped = []
        self.problems = []
        seen = set()

        # Decode the first command of each crossing
        for crossing, phase, word in transfers:
            if crossing < FIRST_LIVE:
                self.ignored += 1
                continue
            if crossing in seen:
                self.dropped += 1
                self.decoded.append((crossing, phase, word, None, "second in its crossing"))
                continue
            seen.add(crossing)
            code, corrected = fcmd_decode(word)
            self.corrected += corrected
            if code is None:
                self.dropped += 1
                self.decoded.append((crossing, phase, word, None, "double error"))
                continue
            if code not in FCMD_NAMES:
                self.dropped += 1
                self.decoded.append((crossing, phase, word, None, f"unassigned code {code:x}"))
                continue
            note = "corrected" if corrected else "clean"
            self.decoded.append((crossing, phase, word, code, note))
            self.actions[crossing + FCMD_DELAY] = code

        # Schedule the actions at k + 2
        pulse_due = None
        for acting in sorted(self.actions):
            code = self.actions[acting]
            if code == FCMD_BCR:
                self.bcr_acts.append(acting)
            elif code == FCMD_ORBIT:
                self.orbit_acts.append(acting)
            elif code == FCMD_APPLY:
                self.applies.append(acting - FCMD_DELAY)
            elif code == FCMD_RESYNC:
                self.resyncs.append(acting)
            elif pulse_due is not None and acting < pulse_due:
                self.dropped += 1
                self.cal_dropped.append(acting)
            else:
                if pulse_due is not None and acting == pulse_due:
                    self.problems.append(f"calibration acting in crossing {acting} meets the "
                                         "pulse of an earlier one")
                pulse_due = acting + cal_delay
                self.cal_pulses.append(pulse_due)


class Bank:
    """Decoded settings of one configuration bank."""

    def __init__(self, build, data):
        layers = build.layers

        # Decode strip masks
        mask_bytes = np.frombuffer(bytes(data[MASK_BASE:MASK_BASE + MASK_STRIDE * layers]),
                                   dtype=np.uint8).reshape(layers, MASK_STRIDE)
        bits = np.unpackbits(mask_bytes, axis=1, bitorder="little")
        self.strip_mask = bits[:, :build.strips].astype(bool).tolist()

        # Decode offsets
        offsets = np.zeros((layers, build.slopes), dtype=np.int64)
        for layer in range(layers):
            for slope in range(build.slopes):
                address = OFFSET_BASE + 2 * (OFFSET_STRIDE * layer + slope)
                raw = data[address] | data[address + 1] << 8
                offsets[layer, slope] = signed(raw, build.offset_width)
        self.offsets = offsets
        self.offset_list = offsets.tolist()

        # Decode geometry and cuts
        self.z_pos = [signed(data[Z_BASE + layer], 8) for layer in range(layers)]
        self.threshold = data[THRESHOLD] & 0xF
        self.cluster_width = max(1, data[CLUSTER_WIDTH] & 0xF)
        self.road_width = data[ROAD_WIDTH]
        self.min_layers = data[MIN_LAYERS] & 0xF
        self.qual_layers = data[QUAL_LAYERS] & 0xF
        self.qual_chi2 = data[QUAL_CHI2]

        # Decode fit coefficients per layer mask
        self.coefficients = []
        for mask in range(1 << layers):
            base = COEF_BASE + COEF_STRIDE * mask
            entry = int.from_bytes(bytes(data[base:base + 15]), "little")
            self.coefficients.append(tuple(
                signed(entry >> (COEF_WIDTH * index), COEF_WIDTH) for index in range(3)))


class Timer:
    """Crossing ID and BCR count of every crossing since reset."""

    def __init__(self, orbit_length, bcr_value=0, bcr_acts=()):
        self.orbit_length = orbit_length
        self.bcr_value = bcr_value
        self.bcr_acts = sorted(bcr_acts)

    def bcid(self, crossing):
        if not self.bcr_acts or crossing < self.bcr_acts[0]:
            return crossing % self.orbit_length
        load = self.bcr_acts[bisect.bisect_right(self.bcr_acts, crossing) - 1]

        # Count on from the loaded value, which wraps at once when at or past the orbit end
        if self.bcr_value < self.orbit_length:
            return (self.bcr_value + crossing - load) % self.orbit_length
        if crossing == load:
            return self.bcr_value
        return (crossing - load - 1) % self.orbit_length

    def bcr(self, crossing):
        return bisect.bisect_right(self.bcr_acts, crossing) % 8

    def lateness(self, crossing, bcid, bcr):
        """Return the history depth at which the pair matches, or None."""
        if self.bcr_acts:
            for distance in range(HISTORY_DEPTH):
                owner = crossing - distance
                if owner < 0:
                    break
                if self.bcid(owner) == bcid and self.bcr(owner) == bcr:
                    return distance
            return None
        distance = (crossing - bcid) % self.orbit_length
        if distance >= HISTORY_DEPTH or crossing - distance < 0:
            return None
        owner = crossing - distance
        if self.bcid(owner) != bcid or self.bcr(owner) != bcr:
            return None
        return distance


class Epoch:
    """A run of crossings that share one bank and epoch number."""

    __slots__ = ("start", "physical", "number", "bank")

    def __init__(self, start, physical, number, bank):
        self.start = start
        self.physical = physical
        self.number = number
        self.bank = bank


def bank_field(build, offset):
    """Return (base, size, top-byte mask) of the bank register holding an offset, or None."""
    if offset < OFFSET_BASE:
        layer, index = divmod(offset - MASK_BASE, MASK_STRIDE)
        return (offset, 1, 0xFF) if layer < build.layers and index < build.strips // 8 else None
    if offset < Z_BASE:
        item = (offset - OFFSET_BASE) // 2
        layer, slope = divmod(item, OFFSET_STRIDE)
        if layer < build.layers and slope < build.slopes:
            return OFFSET_BASE + 2 * item, 2, (1 << (build.offset_width - 8)) - 1
        return None
    if offset < THRESHOLD:
        return (offset, 1, 0xFF) if offset - Z_BASE < build.layers else None
    if offset in (THRESHOLD, CLUSTER_WIDTH, MIN_LAYERS, QUAL_LAYERS):
        return offset, 1, 0x0F
    if offset in (ROAD_WIDTH, QUAL_CHI2):
        return offset, 1, 0xFF
    if COEF_BASE <= offset < COEF_BASE + COEF_STRIDE * (1 << build.layers):
        # Byte 15 of an entry is unused and reads as zero
        return offset - (offset - COEF_BASE) % COEF_STRIDE, COEF_STRIDE, 0x00
    return None


def global_field(address):
    """Return (base, size, kind) of the global register or counter at an address, or None."""
    if address in (GLOBAL_BASE, GLOBAL_BASE + 1):
        return GLOBAL_BASE, 2, "id"
    if address in (ORBIT_LENGTH, ORBIT_LENGTH + 1, BCR_VALUE, BCR_VALUE + 1):
        return address & ~1, 2, "twelve"
    if address == BUILD_REGISTER:
        return address, 1, "build"
    if address in (CAL_DELAY, WATCHDOG):
        return address, 1, "byte"
    if address == SCRUB:
        return address, 1, "scrub"
    if address == STATUS:
        return address, 1, "status"
    if address == EPOCH:
        return address, 1, "epoch"
    if COUNTER_BASE <= address < COUNTER_BASE + 2 * len(COUNTER_NAMES):
        return address & ~1, 2, "counter"
    return None


class Registers:
    """Register bus: COEF collection, staged global registers, status flags and read capture."""

    def __init__(self, build, values):
        self.build = build
        self.coef_bytes = bytearray(COEF_COMMIT_BYTE)
        self.staged = {}
        self.values = dict(values)
        self.refused_orbits = 0
        self.status_flags = 0
        self.capture = None

    def write(self, shadow, address, value, problems):
        if address < COEF_BASE:
            shadow[address] = value
        elif address < LIVE_BASE:
            position = (address - COEF_BASE) % COEF_STRIDE
            if position < COEF_COMMIT_BYTE:
                self.coef_bytes[position] = value
            elif position == COEF_COMMIT_BYTE:
                base = address - position
                shadow[base:base + COEF_COMMIT_BYTE] = self.coef_bytes
                shadow[address] = value
        elif address in WRITABLE_GLOBALS:
            self.write_global(address, value, problems)

    def write_global(self, address, value, problems):
        base = max((start for start in STAGED_GLOBALS if start <= address), default=None)
        if base is None or address >= base + STAGED_GLOBALS[base]:
            self.values[address] = value
            return

        # Stage the lower bytes, and judge the whole value at the highest byte
        self.staged[address] = value
        if address != base + STAGED_GLOBALS[base] - 1:
            return
        whole = sum(self.staged.get(base + index, self.values.get(base + index, 0)) << (8 * index)
                    for index in range(STAGED_GLOBALS[base]))
        if base == ORBIT_LENGTH:
            length = whole & 0xFFF
            if length < MIN_ORBIT_LENGTH:
                self.refused_orbits += 1
                self.status_flags |= STATUS_ORBIT_REFUSED
                return
            if length != self.register(ORBIT_LENGTH, 2) & 0xFFF:
                problems.append(f"ORBIT_LENGTH written to {length}, which the model's timer "
                                "does not follow")
        for index in range(STAGED_GLOBALS[base]):
            self.values[base + index] = (whole >> (8 * index)) & 0xFF

    def register(self, address, size):
        return sum(self.values.get(address + index, 0) << (8 * index) for index in range(size))

    def read(self, address, banks, live, epoch, drain, settled):
        """Return (byte, note) of a register read, byte None when the model cannot tell.

        settled is False when the fetch may fall on either side of an epoch event.
        """
        key = None
        if address < 2 * LIVE_BASE:
            physical = live if address >= LIVE_BASE else 1 - live
            field = bank_field(self.build, address % LIVE_BASE)
            if field is None:
                return 0, "unused"
            base, size, top = field
            key = ("live" if address >= LIVE_BASE else "shadow", base)
            value = None
            if settled:
                data = banks[physical][base:base + size]
                data[-1] &= top
                value = int.from_bytes(bytes(data), "little")
            note = "bank" if settled else "bank, fetched near an epoch event"
            base += address - address % LIVE_BASE
        else:
            field = global_field(address)
            if field is None:
                return 0, "unused"
            base, size, kind = field
            key = ("global", base)
            note = "global"
            if kind == "id":
                value = ID_VALUE
            elif kind == "twelve":
                value = self.register(base, 2) & 0xFFF
            elif kind == "build":
                value = self.build.build_value
            elif kind == "byte":
                value = self.register(base, 1)
            elif kind == "scrub":
                value = self.register(base, 1) & 1
            elif kind == "status":
                value = None
                if settled:
                    value = live * STATUS_LIVE | drain * STATUS_DRAIN | self.status_flags
                else:
                    note = "status, fetched near an epoch event"
                self.status_flags = 0
            elif kind == "epoch":
                value = epoch & 0xFF if settled else None
                note = "epoch" if settled else "epoch, fetched near an epoch event"
            else:
                value = None
                note = "counter"

        # The lowest byte captures the whole register, the others return the capture
        if size == 1:
            return value, note
        if address == base:
            self.capture = (key, value, note)
            return (value & 0xFF if value is not None else None), note
        if self.capture is None or self.capture[0] != key:
            return None, "not captured"
        captured, note = self.capture[1], self.capture[2]
        if captured is None:
            return None, note
        return (captured >> (8 * (address - base))) & 0xFF, note


class Schedule:
    """Bank and epoch of every crossing of one reset, and the value of every register read.

    Applies are receipt crossings, updates are (crossing, bank, offset, byte)
    backdoor deposits into a physical bank, stores and reads are register bytes
    (crossing, phase, address, byte) with the bus speed in kHz on reads where known.
    """

    def __init__(self, build, config, applies=(), updates=(), resyncs=(), stores=(), reads=()):
        self.build = build
        self.accepted = []
        self.refused = []
        self.ignored = []
        self.problems = []
        self.copies = []
        self.read_results = []
        banks = [bytearray(config.banks[0]), bytearray(config.banks[1])]
        self.epochs = [Epoch(0, 0, 0, Bank(build, banks[0]))]

        # Order events by crossing, switches, resyncs and copies ahead of deposits, and
        # reads by the last cycle in which their byte can be fetched
        events = []
        for index, crossing in enumerate(applies):
            heapq.heappush(events, (crossing, 1, index, "apply", None))
        for index, update in enumerate(updates):
            heapq.heappush(events, (update[0], 2, index, "update", update[1:]))
        for index, crossing in enumerate(resyncs):
            heapq.heappush(events, (crossing, 0, -1 - index, "resync", None))
        for index, store in enumerate(stores):
            heapq.heappush(events, (store[0], 3, index, "store", store[1:]))
        for index, read in enumerate(reads):
            window = fetch_window(read)
            heapq.heappush(events, (window[1] // XING_CYCLES, 5, index, "read", (read, window)))
        self.registers = Registers(build, config.registers)
        self.posted = 0

        # Cycles in which the bank, epoch or status can change, as (first, last)
        boundaries = []

        live = 0
        drain_end = None
        switch_at = None
        copy_min_cycles = 1 << build.layers
        while events:
            crossing, _, index, kind, data = heapq.heappop(events)
            if kind == "update":
                bank, offset, value = data
                banks[bank][offset] = value
            elif kind == "store":
                phase, address, value = data
                if switch_at is not None and crossing < switch_at and \
                        XING_CYCLES * crossing + phase + STORE_DELAY_CYCLES >= XING_CYCLES * switch_at:
                    self.problems.append(f"register write at {address:04x} in crossing {crossing} "
                                         f"may commit on either side of crossing {switch_at}")
                if address < LIVE_BASE and switch_at is not None and switch_at <= crossing < drain_end:
                    # Held during the drain and committed after the copy
                    self.posted += 1
                    heapq.heappush(events, (drain_end, 3, index, "commit", data))
                else:
                    self.registers.write(banks[1 - live], address, value, self.problems)
            elif kind == "commit":
                _, address, value = data
                self.registers.write(banks[1 - live], address, value, self.problems)
            elif kind == "read":
                read, window = data
                settled = not any(first <= window[1] and window[0] <= last
                                  for first, last in boundaries)
                drain = switch_at is not None and switch_at <= crossing < drain_end
                expected, note = self.registers.read(read[2], banks, live,
                                                     len(self.epochs) - 1, drain, settled)
                self.read_results.append((index, read, expected, note))
            elif kind == "switch":
                live = 1 - live
                self.epochs.append(Epoch(crossing, live, len(self.epochs),
                                         Bank(build, banks[live])))
                boundaries.append((XING_CYCLES * crossing - 1, XING_CYCLES * crossing + 1))
            elif kind == "copy":
                if crossing == drain_end:
                    banks[1 - live][:] = banks[live]
                    self.copies.append(crossing)
                    boundaries.append((XING_CYCLES * crossing - 1,
                                       XING_CYCLES * crossing + COPY_LIMIT_CYCLES + 1))
            elif kind == "resync":
                # A resync ends a running drain at once and the copy follows
                if drain_end is None or crossing >= drain_end:
                    continue
                if crossing <= switch_at:
                    self.problems.append(f"resync in crossing {crossing} meets the switch "
                                         f"in crossing {switch_at}")
                    continue
                drain_end = crossing
                heapq.heappush(events, (crossing, 0, index, "copy", None))
            elif crossing < FIRST_LIVE:
                self.ignored.append(crossing)
            elif drain_end is not None and crossing < drain_end:
                self.refused.append(crossing)
                self.registers.status_flags |= STATUS_APPLY_REFUSED
                boundaries.append((XING_CYCLES * crossing, XING_CYCLES * crossing + XING_CYCLES))
            elif (drain_end is not None and crossing >= drain_end and
                  XING_CYCLES * (crossing - drain_end) + XING_CYCLES - 1 < copy_min_cycles):
                # Received before the shortest copy can end
                self.refused.append(crossing)
                self.registers.status_flags |= STATUS_APPLY_REFUSED
                boundaries.append((XING_CYCLES * crossing, XING_CYCLES * crossing + XING_CYCLES))
            elif (drain_end is not None
                  and XING_CYCLES * crossing <= XING_CYCLES * drain_end + COPY_LIMIT_CYCLES):
                self.problems.append(f"apply in crossing {crossing} may fall in the copy after "
                                     f"crossing {drain_end}")
                self.refused.append(crossing)
                self.registers.status_flags |= STATUS_APPLY_REFUSED
            else:
                self.accepted.append(crossing)
                first = crossing + APPLY_DELAY
                drain_end = first + DRAIN_XINGS
                switch_at = first
                heapq.heappush(events, (first, 0, index, "switch", None))
                heapq.heappush(events, (drain_end, 0, index, "copy", None))
        self.starts = [epoch.start for epoch in self.epochs]
        self.read_results = [result[1:] for result in sorted(self.read_results)]

        # Check that every deposit went to an idle shadow bank
        for crossing, bank, offset, _ in updates:
            busy = [number for number in range(crossing - LATENCY, crossing + APPLY_DELAY + 1)
                    if number >= 0 and self.epoch_of(number).physical == bank]
            copying = [start for start in self.copies
                       if start <= crossing <= start + COPY_LIMIT_CYCLES // XING_CYCLES + 1]
            if busy or copying:
                self.problems.append(f"deposit at bank {bank} offset {offset:x} in crossing "
                                     f"{crossing} touches a bank in use")

    def epoch_of(self, crossing):
        if len(self.starts) == 1:
            return self.epochs[0]
        return self.epochs[bisect.bisect_right(self.starts, crossing) - 1]

    def first_of_epoch(self, crossing):
        epoch = self.epoch_of(crossing)
        return epoch.number > 0 and epoch.start == crossing


def fetch_window(read):
    """Return the first and last cycle in which the byte of a read record can be fetched."""
    record = XING_CYCLES * read[0] + read[1]
    khz = read[4] if len(read) > 4 else None
    if not khz:
        return record - READ_UNKNOWN_SPEED_CYCLES, record
    period = CORE_KHZ // khz
    return record - READ_FETCH_PERIODS[0] * period, record - READ_FETCH_PERIODS[1] * period


class Segment:
    """One fitted segment and the hits it used."""

    __slots__ = ("slope_bin", "intercept_bin", "mask", "quality", "chi2", "slope",
                 "intercept", "hits")

    def __init__(self, slope_bin, intercept_bin, mask, quality, chi2, slope,
                 intercept, hits):
        self.slope_bin = slope_bin
        self.intercept_bin = intercept_bin
        self.mask = mask
        self.quality = quality
        self.chi2 = chi2
        self.slope = slope
        self.intercept = intercept
        self.hits = hits

    def fields(self):
        return {
            "slope_bin": self.slope_bin,
            "intercept_bin": self.intercept_bin,
            "mask": self.mask,
            "quality": self.quality,
            "chi2": self.chi2,
            "slope": self.slope,
            "intercept": self.intercept,
        }


class Intake:
    """Clusters of every crossing and the hit-intake counts of one reset."""

    def __init__(self):
        self.clusters = {}
        self.late_crossings = set()
        self.late_hits = 0
        self.out_of_window_hits = 0
        self.masked_hits = 0
        self.early_transfers = 0
        self.accepted_hits = 0
        self.pair_transfers = 0
        self.pairs_at_last_strip = 0

        # Drops of hits transferred in the crossing before a resync, which the
        # flush may remove before they are counted
        self.uncertain_late = 0
        self.uncertain_out_of_window = 0


class CrossingResult:
    """Predicted outcome of one crossing."""

    def __init__(self, crossing):
        self.crossing = crossing
        self.bcid = 0
        self.epoch = 0
        self.flags = 0
        self.status = 0
        self.clusters = 0
        self.segments = []
        self.candidates = []
        self.candidate_overflow = False
        self.hitbuf_overflows = 0
        self.hit_buffer = None
        self.predictable = True
        self.held = False
        self.unclosed_overflow = False
        self.words = None


# Frame packing

def pack_segment(build, fields):
    """Place each field in the low bits of its frame field, sign-extending the signed ones."""
    value = 0
    for name, width, _ in build.frame.segment_fields:
        value = (value << width) | (fields[name] & ((1 << width) - 1))
    return value


def unpack_segment(build, value):
    fields = {}
    shift = build.frame.segment_width
    for name, width, is_signed in build.frame.segment_fields:
        shift -= width
        raw = (value >> shift) & ((1 << width) - 1)
        fields[name] = signed(raw, width) if is_signed else raw
    return fields


def pack_block(build, segments):
    block = 0
    for index in range(build.frame.segments):
        value = pack_segment(build, segments[index]) if index < len(segments) else 0
        block = (block << build.frame.segment_width) | value
    return block


def frame_crc(build, words, status):
    """Return the CRC of words 0 to 7, followed by the status in the 32-bit frame."""
    if build.link_width == 32:
        data = b"".join(word.to_bytes(4, "big") for word in words[:8]) + status.to_bytes(2, "big")
        return crc16(data)
    return crc16_words(words[:8], build.link_width)


def pack_frame(build, bcid, epoch, flags, status, segments):
    """Return the nine link words of a frame."""
    count = len(segments)
    idle = 1 if count == 0 and flags == 0 else 0
    block = pack_block(build, segments)
    status = min(status, build.status_max)
    if build.link_width == 32:
        head = (1 << 31 | idle << 30 | (bcid & 0xFFF) << 18 | (epoch & 0xF) << 14
                | count << 11 | (flags & 0xFF) << 3)
        words = [head]
        words += [(block >> (32 * (7 - word))) & 0xFFFFFFFF for word in range(1, 8)]
        words.append(status << 16 | frame_crc(build, words, status))
    else:
        head = 1 << 15 | idle << 14 | (bcid & 0xFFF) << 2 | count
        words = [head, (epoch & 0xF) << 12 | (flags & 0xFF) << 4 | status]
        words += [(block >> (16 * (7 - word))) & 0xFFFF for word in range(2, 8)]
        words.append(frame_crc(build, words, status))
    return tuple(words)


def alignment_frame(build):
    if build.link_width == 32:
        return tuple(0x3CA50000 | word << 12 | 0x5C3 for word in range(FRAME_WORDS))
    return tuple(0x3000 | word << 8 | 0xA5 for word in range(FRAME_WORDS))


def decode_frame(build, words):
    """Split nine link words into their fields."""
    if tuple(words) == alignment_frame(build):
        return {"alignment": True}
    frame = {"alignment": False}
    if build.link_width == 32:
        head = words[0]
        frame["header"] = head >> 31 & 1
        frame["idle"] = head >> 30 & 1
        frame["bcid"] = head >> 18 & 0xFFF
        frame["epoch"] = head >> 14 & 0xF
        frame["count"] = head >> 11 & 0x7
        frame["flags"] = head >> 3 & 0xFF
        frame["reserved"] = head & 0x7
        block = 0
        for word in words[1:8]:
            block = block << 32 | word
        frame["status"] = words[8] >> 16 & 0xFFFF
        frame["crc"] = words[8] & 0xFFFF
    else:
        head = words[0]
        frame["header"] = head >> 15 & 1
        frame["idle"] = head >> 14 & 1
        frame["bcid"] = head >> 2 & 0xFFF
        frame["count"] = head & 0x3
        frame["epoch"] = words[1] >> 12 & 0xF
        frame["flags"] = words[1] >> 4 & 0xFF
        frame["status"] = words[1] & 0xF
        frame["reserved"] = 0
        block = 0
        for word in words[2:8]:
            block = block << 16 | word
        frame["crc"] = words[8] & 0xFFFF
    frame["crc_expected"] = frame_crc(build, words, frame["status"])
    frame["block"] = block
    frame["segments"] = []
    segment_width = build.frame.segment_width
    for index in range(build.frame.segments):
        shift = segment_width * (build.frame.segments - 1 - index)
        value = (block >> shift) & ((1 << segment_width) - 1)
        frame["segments"].append(unpack_segment(build, value))
    return frame


def field_overflows(build, fields):
    """Names of segment fields whose value needs more than the build's own width."""
    names = []
    for name, width, is_signed in build.segment_fields:
        value = fields[name]
        low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if is_signed else (0, (1 << width) - 1)
        if not low <= value <= high:
            names.append(name)
    return names


def format_flags(flags):
    names = [FLAG_NAMES[bit] for bit in range(8) if flags >> bit & 1]
    return "|".join(names) if names else "-"


def describe_frame(build, words):
    """Return a one-frame field decode as text lines."""
    frame = decode_frame(build, words)
    if frame["alignment"]:
        return ["alignment frame"]
    lines = [
        f"header={frame['header']} idle={frame['idle']} bcid={frame['bcid']} "
        f"epoch={frame['epoch']} count={frame['count']} flags={format_flags(frame['flags'])} "
        f"status={frame['status']} crc={frame['crc']:04x}"
        f"{'' if frame['crc'] == frame['crc_expected'] else ' (bad, expected %04x)' % frame['crc_expected']}"
    ]
    for index, fields in enumerate(frame["segments"]):
        if index >= frame["count"] and not any(fields.values()):
            continue
        lines.append(
            f"segment {index}: slope_bin={fields['slope_bin']} intercept_bin={fields['intercept_bin']} "
            f"mask={fields['mask']:x} quality={fields['quality']} chi2={fields['chi2']} "
            f"slope={fields['slope']} intercept={fields['intercept']}")
    return lines


class Model:
    """Reference model of one build with one configuration."""

    def __init__(self, build, config):
        self.build = build
        self.config = config
        self.timer = Timer(config.orbit_length())
        self.idle_cache = {}
        self.vote_cache = {}
        self.start_run()

    def start_run(self, applies=(), updates=(), transfers=(), withheld=(), stores=(), reads=(),
                  held=()):
        """Restart for a new reset with its applies, deposits, command transfers, the
        crossings whose fit result the testbench withheld, the register accesses and
        the crossings from which the testbench holds every close back."""
        config = self.config
        self.commands = Commands(transfers, config.cal_delay())
        self.timer = Timer(config.orbit_length(), config.bcr_value(), self.commands.bcr_acts)
        self.withheld = set(withheld)
        self.held_from = sorted(set(held))
        self.cal_flags = set(self.commands.cal_pulses)
        self.orbit_errors = [acting for acting in self.commands.orbit_acts
                             if self.timer.bcid(acting) != 0]
        self.place_resyncs(config.watchdog())
        # An apply logged both as an A record and as a command is one apply
        self.applies = sorted(set(applies) | set(self.commands.applies))
        self.schedule = Schedule(self.build, config, self.applies, updates, self.resyncs, stores,
                                 reads)
        self.schedule.problems[:0] = self.commands.problems
        self.bank = self.schedule.epochs[0].bank
        self.idle_cache = {}
        self.vote_cache = {}
        return self.schedule

    def place_resyncs(self, margin):
        """Merge command resyncs with the watchdog's, in crossing order."""
        self.command_resyncs = list(self.commands.resyncs)
        self.watchdog_resyncs = []
        self.resyncs = sorted(self.command_resyncs)
        if not margin:
            return

        # List the checks that can find a stall. A withheld fit leaves its frame
        # slot without a result, and the check of the next crossing sees it. A
        # held close leaves its crossing open for the close check, and its frame
        # slot without a result as well. Later held crossings are discarded by
        # the resync of the first one before their own checks come.
        checks = []
        for crossing in self.withheld:
            checks.append((crossing + WATCHDOG_SLOT_DELAY, crossing, True))
        for crossing in self.held_from:
            checks.append((crossing + WATCHDOG_CLOSE_DELAY + margin, crossing, False))
            checks.append((crossing + WATCHDOG_SLOT_DELAY, crossing, True))

        # Resync after each check whose crossing is still live then, in crossing
        # order, so that every resync placed so far judges the later checks
        for check, crossing, slot in sorted(checks):
            if crossing < self.first_live(check):
                continue
            if slot and self.alignment_slot(crossing + LATENCY):
                continue
            if check + 1 not in self.watchdog_resyncs:
                self.watchdog_resyncs.append(check + 1)
            self.resyncs = sorted(set(self.resyncs) | {check + 1})

    def held_close(self, crossing):
        """True when the crossing never closes, because its close or an earlier one
        is held back and no resync has acted since the hold began."""
        position = bisect.bisect_right(self.held_from, crossing)
        if not position:
            return False
        start = self.held_from[position - 1]
        return self.first_live(crossing) <= start

    def first_live(self, crossing):
        """First live crossing of the reset or resync most recent at crossing."""
        position = bisect.bisect_right(self.resyncs, crossing)
        return self.resyncs[position - 1] if position else FIRST_LIVE

    def alignment_slot(self, slot):
        """True when the frame slot sent in crossing slot carries an alignment frame."""
        if slot < FIRST_LIVE_SLOT:
            return True
        position = bisect.bisect_right(self.resyncs, slot)
        return bool(position) and slot < self.resyncs[position - 1] + LATENCY

    def discarded(self, crossing):
        return crossing >= FIRST_LIVE and self.alignment_slot(crossing + LATENCY)

    def bank_of(self, crossing):
        return self.schedule.epoch_of(crossing).bank

    # Hit intake

    def intake(self, hits):
        """Build the clusters of every crossing from transfers in transfer order.

        Each transfer is (crossing, layer, strip, bcid, bcr) or (crossing, layer,
        strip, bcid, bcr, pair), crossing being the one in which it was
        transferred and strip its first strip.
        """
        result = Intake()
        clusters = result.clusters
        single = self.bank if len(self.schedule.epochs) == 1 else None
        timer = self.timer
        last_strip = self.build.strips - 1
        open_clusters = [None] * self.build.layers
        before_resync = {resync - 1 for resync in self.resyncs}

        for crossing, layer, strip, bcid, bcr, *rest in hits:
            if crossing < FIRST_LIVE:
                result.early_transfers += 1

            # Take a pair at the last strip as a single hit
            pair = bool(rest and rest[0])
            if pair:
                result.pair_transfers += 1
                if strip == last_strip:
                    result.pairs_at_last_strip += 1
                    pair = False
            count = 2 if pair else 1

            # Match the crossing history, once for both hits of a pair
            lateness = timer.lateness(crossing, bcid, bcr)
            if lateness is None:
                result.out_of_window_hits += count
                if crossing in before_resync:
                    result.uncertain_out_of_window += count
                continue
            # Count a late hit of a crossing before the first live one as out of
            # window, because that crossing never had a window to be late for.
            owner = crossing - lateness
            if owner < (self.first_live(crossing) if self.resyncs else FIRST_LIVE):
                result.out_of_window_hits += count
                if crossing in before_resync:
                    result.uncertain_out_of_window += count
                continue
            if lateness >= LATE_LATENESS:
                result.late_hits += count
                result.late_crossings.add(owner)
                if crossing in before_resync:
                    result.uncertain_late += count
                continue

            # Mask and cluster each hit in strip order
            bank = single or self.bank_of(owner)
            for hit in range(strip, strip + count):
                if bank.strip_mask[layer][hit]:
                    result.masked_hits += 1
                    continue
                result.accepted_hits += 1

                # Extend or replace the open cluster
                current = open_clusters[layer]
                if (current is not None and current[0] == owner and hit == current[2] + 1
                        and current[2] - current[1] + 1 < bank.cluster_width):
                    current[2] = hit
                    continue
                if current is not None:
                    clusters.setdefault(current[0], []).append((layer, (current[1] + current[2]) * 4))
                open_clusters[layer] = [owner, hit, hit]

        # Close every window. Emitting at the end gives the same clusters as
        # closing crossing n at n + 7, because no hit of n is accepted later.
        for layer, current in enumerate(open_clusters):
            if current is not None:
                clusters.setdefault(current[0], []).append((layer, (current[1] + current[2]) * 4))
        return result

    # Segment finding

    def vote(self, batch, bank=None):
        """Return {crossing: [(slope, bin, mask, count), ...]} of the cells at threshold.

        The batch is a list of (crossing, clusters). Every crossing in it gets
        an entry, empty when no cell reaches the threshold.
        """
        bank = bank or self.bank
        bins = self.build.bins
        cells_per_crossing = self.build.slopes * bins
        result = {crossing: [] for crossing, _ in batch}
        if not batch:
            return result
        owners = np.concatenate([np.full(len(clusters), index, dtype=np.int64)
                                 for index, (_, clusters) in enumerate(batch)])
        layers = np.fromiter((cluster[0] for _, clusters in batch for cluster in clusters),
                             dtype=np.int64, count=len(owners))
        centroids = np.fromiter((cluster[1] for _, clusters in batch for cluster in clusters),
                                dtype=np.int64, count=len(owners))

        # Vote every cluster in every slope bin
        difference = centroids[:, None] - bank.offsets[layers]
        valid = (difference >= 0) & (difference < BIN_WIDTH * bins)
        rows, slopes = np.nonzero(valid)
        keys = (owners[rows] * cells_per_crossing + slopes * bins
                + difference[rows, slopes] // BIN_WIDTH)
        if not len(keys):
            return result

        # Merge the votes of each cell
        order = np.argsort(keys, kind="stable")
        keys = keys[order]
        bits = np.left_shift(1, layers[rows])[order]
        starts = np.flatnonzero(np.concatenate(([True], keys[1:] != keys[:-1])))
        masks = np.bitwise_or.reduceat(bits, starts)
        counts = np.minimum(np.diff(np.append(starts, len(keys))), COUNT_MAX)
        cells = keys[starts]

        # Keep the cells at threshold
        above = POPCOUNT[masks] >= bank.threshold
        crossings = (cells[above] // cells_per_crossing).tolist()
        local = cells[above] % cells_per_crossing
        for index, slope, intercept_bin, mask, count in zip(
                crossings, (local // bins).tolist(), (local % bins).tolist(),
                masks[above].tolist(), counts[above].tolist()):
            result[batch[index][0]].append((slope, intercept_bin, mask, count))
        return result

    def prepare(self, intake, crossings, chunk=4096):
        """Vote the given crossings in batches ahead of crossing()."""
        groups = {}
        for crossing in sorted(crossings):
            if intake.clusters.get(crossing):
                epoch = self.schedule.epoch_of(crossing)
                groups.setdefault(epoch.start, (epoch.bank, []))[1].append(
                    (crossing, intake.clusters[crossing]))
        for bank, batch in groups.values():
            for start in range(0, len(batch), chunk):
                self.vote_cache.update(self.vote(batch[start:start + chunk], bank))

    def select_candidates(self, cells, bank=None):
        """Return the surviving candidates in rank order and the overflow flag.

        Each cell is (slope, bin, mask, count).
        """
        threshold = (bank or self.bank).threshold
        ranked = []
        for slope, intercept_bin, mask, count in cells:
            layers = bin(mask).count("1")
            if layers >= threshold and count > 0:
                ranked.append((-layers, -count, slope, intercept_bin, mask))
        ranked.sort()

        # Keep two per slope bin
        kept = []
        per_slope = {}
        for entry in ranked:
            slope = entry[2]
            if per_slope.get(slope, 0) < 2:
                per_slope[slope] = per_slope.get(slope, 0) + 1
                kept.append(entry)

        # Remove ghosts of higher-ranked neighbours
        position = {(entry[2], entry[3]): index for index, entry in enumerate(kept)}
        survivors = []
        for index, entry in enumerate(kept):
            ghost = False
            for slope in (entry[2] - 1, entry[2], entry[2] + 1):
                for intercept_bin in (entry[3] - 1, entry[3], entry[3] + 1):
                    other = position.get((slope, intercept_bin))
                    if other is not None and other < index:
                        ghost = True
            if not ghost:
                survivors.append((entry[2], entry[3], entry[4], -entry[1]))
        overflow = len(survivors) > self.build.segments
        return survivors[:self.build.segments], overflow

    def choose_hits(self, slope, intercept_bin, hit_buffer, bank=None):
        """Return {layer: centroid} of the nearest hit per layer in the road."""
        bank = bank or self.bank
        centre = BIN_WIDTH * intercept_bin + BIN_WIDTH // 2
        road_width = bank.road_width
        chosen = {}
        for layer in range(self.build.layers):
            road = centre + bank.offset_list[layer][slope]
            best = None
            best_distance = None
            for centroid in hit_buffer[layer]:
                distance = abs(centroid - road)
                if distance > road_width:
                    continue
                if (best is None or distance < best_distance
                        or (distance == best_distance and centroid < best)):
                    best = centroid
                    best_distance = distance
            if best is not None:
                chosen[layer] = best
        return chosen

    def fit(self, slope_bin, intercept_bin, chosen, bank=None):
        """Return the segment of a candidate from its chosen hits, or None."""
        bank = bank or self.bank
        count = len(chosen)
        if count < bank.min_layers:
            return None
        centre = BIN_WIDTH * intercept_bin + BIN_WIDTH // 2
        mask = 0
        sum_v = 0
        sum_zv = 0
        residuals = []
        for layer, centroid in chosen.items():
            mask |= 1 << layer
            v = centroid - centre
            z = bank.z_pos[layer]
            sum_v += v
            sum_zv += z * v
            residuals.append((v, z))

        # Apply the mask coefficients
        coef_a, coef_b, coef_c = bank.coefficients[mask]
        slope_product = coef_a * sum_zv + coef_b * sum_v
        intercept_product = coef_b * sum_zv + coef_c * sum_v
        slope = saturate((slope_product + (1 << 21)) >> 22, SLOPE_WIDTH)
        offset = (intercept_product + (1 << 27)) >> 28
        intercept = saturate(offset + centre, self.build.intercept_width)

        # Sum squared residuals
        total = 0
        for v, z in residuals:
            error = 64 * v - (64 * offset + slope * z)
            total += error * error
        chi2 = min(self.build.chi2_max, total >> 14)

        quality = (2 if count >= bank.qual_layers else 0) | (1 if chi2 <= bank.qual_chi2 else 0)
        return Segment(slope_bin, intercept_bin, mask, quality, chi2, slope, intercept, chosen)

    # Frames

    def crossing(self, number, intake):
        """Predict the frame and counts of one live crossing."""
        build = self.build
        result = CrossingResult(number)
        result.bcid = self.timer.bcid(number)
        epoch = self.schedule.epoch_of(number)
        bank = epoch.bank
        result.epoch = epoch.number
        clusters = intake.clusters.get(number, ())
        flags = FLAG_LATE if number in intake.late_crossings else 0
        if self.schedule.first_of_epoch(number):
            flags |= FLAG_EPOCH
        if number in self.cal_flags:
            flags |= FLAG_CAL

        result.held = self.held_close(number)

        # Send an idle frame for an empty crossing
        if not clusters:
            key = (result.bcid, flags, result.epoch)
            words = self.idle_cache.get(key)
            if words is None:
                words = pack_frame(build, result.bcid, result.epoch, flags, 0, [])
                self.idle_cache[key] = words
            result.flags = flags
            result.words = words
            result.hit_buffer = [[] for _ in range(build.layers)]
            return result

        # Fill the hit buffer
        hit_buffer = [[] for _ in range(build.layers)]
        for layer, centroid in clusters:
            if len(hit_buffer[layer]) < build.hb_slots:
                hit_buffer[layer].append(centroid)
            else:
                result.hitbuf_overflows += 1
        if result.hitbuf_overflows:
            flags |= FLAG_HITBUF
            result.predictable = False
        result.hit_buffer = hit_buffer

        # Vote and collect
        cells = self.vote_cache.pop(number, None)
        if cells is None:
            cells = self.vote([(number, clusters)], bank)[number]

        # Collect at the close, which a held crossing never reaches, so its frame never
        # carries the CANDIDATES flag. Note whether a close would have set it.
        if not result.held:
            result.candidates, result.candidate_overflow = self.select_candidates(cells, bank)
        else:
            result.unclosed_overflow = self.select_candidates(cells, bank)[1]
        if result.candidate_overflow:
            flags |= FLAG_CANDIDATES

        # Fit in rank order, unless the fit result never reached the framer
        for slope_bin, intercept_bin, _, _ in result.candidates:
            if number in self.withheld:
                break
            chosen = self.choose_hits(slope_bin, intercept_bin, hit_buffer, bank)
            segment = self.fit(slope_bin, intercept_bin, chosen, bank)
            if segment is not None:
                result.segments.append(segment)

        result.flags = flags
        result.clusters = len(clusters)
        result.status = min(len(clusters), build.status_max)
        result.words = pack_frame(build, result.bcid, result.epoch, flags, result.status,
                                  [segment.fields() for segment in result.segments])
        return result
