"""Python models of the oscillator unit: descriptor packing, the RC oscillator,
the trim search and the trace filter, written from the unit contract."""

import random

# package constants
COARSE_W = 5
FINE_W = 7
TEMP_W = 4
COUNT_W = 20
WINDOW_W = 17
TRIM_TABLE_ENTRIES = 32

KIND_TRIM = 2
KIND_TRACE = 3

DONE_PASS = 0
DONE_FAIL = 1
DONE_ABORTED = 2
DONE_SKIPPED = 3

CAUSE_NONE = 0
CAUSE_LOCK_TIMEOUT = 4
CAUSE_TOLERANCE = 10
CAUSE_INVALID_WINDOW = 11
CAUSE_LIMIT = 12

# packed layouts, most significant field first
COMMON_FIELDS = [
    ("reserved_high", 24),
    ("watchdog", 16),
    ("weight", 8),
    ("reserved_low", 7),
    ("retry", 1),
    ("online", 1),
    ("offline", 1),
    ("target", 4),
    ("kind", 2),
]
TRIM_FIELDS = [
    ("reserved", 63),
    ("tolerance", 12),
    ("reciprocal", 16),
    ("window", WINDOW_W),
    ("target_count", COUNT_W),
]
TRACE_FIELDS = [
    ("reserved", 16),
    ("samples", 8),
    ("window", WINDOW_W),
    ("reserved_window", 7),
    ("pll_high", COUNT_W),
    ("pll_low", COUNT_W),
    ("osc_high", COUNT_W),
    ("osc_low", COUNT_W),
]
START_FIELDS = [("entry", 7), ("run", 1), ("online", 1), ("fields", 128), ("common", 64)]
DONE_FIELDS = [("detail", 96), ("new_repair", 1), ("cause", 4), ("status", 2)]
DETAIL_FIELDS = [
    ("reserved", 52),
    ("windows", 8),
    ("count", COUNT_W),
    ("temp", TEMP_W),
    ("fine", FINE_W),
    ("coarse", COARSE_W),
]
CODES_FIELDS = [("temp", TEMP_W), ("fine", FINE_W), ("coarse", COARSE_W)]

START_W = sum(width for _, width in START_FIELDS)
DONE_W = sum(width for _, width in DONE_FIELDS)


def pack(layout, values):
    word = 0
    for name, width in layout:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit in {width} bits"
        word = (word << width) | value
    return word


def unpack(layout, word):
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def trim_start(target_count, reciprocal, tolerance, window, entry=0):
    fields = pack(
        TRIM_FIELDS,
        {"tolerance": tolerance, "reciprocal": reciprocal, "window": window, "target_count": target_count},
    )
    common = pack(COMMON_FIELDS, {"watchdog": 0xFFFF, "weight": 1, "offline": 1, "kind": KIND_TRIM})
    return pack(START_FIELDS, {"entry": entry, "fields": fields, "common": common})


def trace_start(samples, window, osc_low, osc_high, pll_low, pll_high, entry=0):
    fields = pack(
        TRACE_FIELDS,
        {
            "samples": samples,
            "window": window,
            "pll_high": pll_high,
            "pll_low": pll_low,
            "osc_high": osc_high,
            "osc_low": osc_low,
        },
    )
    common = pack(COMMON_FIELDS, {"watchdog": 0xFFFF, "weight": 1, "offline": 1, "kind": KIND_TRACE})
    return pack(START_FIELDS, {"entry": entry, "fields": fields, "common": common})


def pack_table(entries):
    word = 0
    for index, temp in enumerate(entries):
        word |= (temp & 0xF) << (TEMP_W * index)
    return word


# the RC oscillator, run fast: about 400 MHz at mid codes
REF_PERIOD_PS = 10_000
OSC_BASE_MHZ = 400.0
COARSE_STEP = 0.03
FINE_STEP = 0.0012
TEMP_STEP = 0.01


def osc_mhz(coarse, fine, temp):
    return (
        OSC_BASE_MHZ
        * (1.0 + COARSE_STEP * (coarse - 16))
        * (1.0 + FINE_STEP * (fine - 64))
        * (1.0 + TEMP_STEP * (temp - 8))
    )


def window_count(mhz, window):
    """Ideal count of a clock of mhz over window reference cycles."""
    return mhz * window * REF_PERIOD_PS / 1e6


def period_ps(mhz):
    return max(2, round(1e6 / mhz))


def count_of_period(period, window):
    return window * REF_PERIOD_PS / period


def reciprocal_for(target_count):
    """Q4.12 reciprocal of the counts per fine step near the target."""
    return round(4096 / (target_count * FINE_STEP))


class WindowNoise:
    """Per-window frequency offset: uniform +-spread counts, and outliers."""

    def __init__(self, seed, spread=3, outlier_rate=0.02, outlier_low=40, outlier_high=200):
        self.rng = random.Random(seed)
        self.spread = spread
        self.outlier_rate = outlier_rate
        self.outlier_low = outlier_low
        self.outlier_high = outlier_high
        self.outliers = 0

    def offset(self):
        if self.rng.random() < self.outlier_rate:
            self.outliers += 1
            return self.rng.choice((-1, 1)) * self.rng.randint(self.outlier_low, self.outlier_high)
        return self.rng.randint(-self.spread, self.spread)


# trim search, as the contract gives it
class InvalidWindow(Exception):
    pass


def median(values):
    return sorted(values)[len(values) // 2]


def trim_search(measure, target, reciprocal, tolerance, fuse_temp, table):
    """Run the search. measure(codes) returns (count, ok) for one window at codes
    (a (coarse, fine, temp) tuple). Returns the expected completion."""
    state = {"windows": 0, "median": 0, "codes": (0, 0, 0)}

    def window(codes):
        state["codes"] = codes
        count, ok = measure(codes)
        state["windows"] += 1
        if not ok:
            raise InvalidWindow()
        return count

    def result(status, cause):
        coarse, fine, temp = state["codes"]
        return {
            "status": status,
            "cause": cause,
            "coarse": coarse,
            "fine": fine,
            "temp": temp,
            "count": state["median"],
            "windows": state["windows"],
        }

    try:
        coarse, fine, temp = 0, 64, fuse_temp
        for bit in range(COARSE_W - 1, -1, -1):
            trial = coarse | (1 << bit)
            state["median"] = median([window((trial, fine, temp)) for _ in range(3)])
            if state["median"] <= target:
                coarse = trial
        temp = table[coarse]
        fine = 64
        for _ in range(2):
            state["median"] = median([window((coarse, fine, temp)) for _ in range(5)])
            error = target - state["median"]
            step = (error * reciprocal + 2048) >> 12
            fine = min(max(fine + step, 0), (1 << FINE_W) - 1)
        state["median"] = median([window((coarse, fine, temp)) for _ in range(5)])
        if abs(state["median"] - target) <= tolerance:
            return result(DONE_PASS, CAUSE_NONE)
        return result(DONE_FAIL, CAUSE_TOLERANCE)
    except InvalidWindow:
        return result(DONE_FAIL, CAUSE_INVALID_WINDOW)


def trace_check(windows, samples, osc_limits, pll_limits):
    """Expected trace completion from the (source, count, ok) list of measured
    windows: samples windows of the oscillator, then of the pll, each filtered
    by a median of the last three."""
    samples = max(samples, 3)
    used = 0
    filtered = 0
    for source, limits in ((0, osc_limits), (1, pll_limits)):
        history = []
        for _ in range(samples):
            if used >= len(windows):
                return None
            got_source, count, ok = windows[used]
            used += 1
            assert got_source == source, f"window {used} measured source {got_source}, expected {source}"
            if not ok:
                return {"status": DONE_FAIL, "cause": CAUSE_INVALID_WINDOW, "count": filtered, "windows": used}
            history = (history + [count])[-3:]
            if len(history) == 3:
                filtered = median(history)
                if not limits[0] <= filtered <= limits[1]:
                    return {"status": DONE_FAIL, "cause": CAUSE_LIMIT, "count": filtered, "windows": used}
    return {"status": DONE_PASS, "cause": CAUSE_NONE, "count": filtered, "windows": used}
