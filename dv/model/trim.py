import random
from dataclasses import dataclass, field

from . import records as rec

COARSE_BITS = 5
FINE_START = 64
FINE_MAX = 127
COARSE_WINDOWS = 3
FINE_WINDOWS = 5
TRIM_WINDOWS = COARSE_BITS * COARSE_WINDOWS + 3 * FINE_WINDOWS
TRACE_MIN_SAMPLES = 3


class InvalidWindow(Exception):
    pass


def median(values):
    return sorted(values)[len(values) // 2]


def fine_move(target, measured, reciprocal):
    return ((target - measured) * reciprocal + 2048) >> 12


@dataclass
class TrimResult:
    passed: bool
    cause: int
    coarse: int
    fine: int
    temp: int
    median: int
    windows: int
    trace: list = field(default_factory=list)

    def detail(self):
        return rec.pack_osc_detail(self.coarse, self.fine, self.temp, self.median & 0xFFFFF, self.windows)

    def status(self):
        return rec.DONE_PASS if self.passed else rec.DONE_FAIL


def run_trim(count, target, reciprocal, tolerance, table, fuse_temp):
    """Trim search. count(coarse, fine, temp) returns the window count, or None for an invalid
    window. The result carries the codes of the last measurement."""
    state = {"windows": 0, "trace": []}

    def measure(coarse, fine, temp, times):
        values = []
        for _ in range(times):
            value = count(coarse, fine, temp)
            state["windows"] += 1
            state["trace"].append((coarse, fine, temp, value))
            if value is None:
                raise InvalidWindow((coarse, fine, temp))
            values.append(value)
        return median(values)

    coarse = 0
    fine = FINE_START
    temp = fuse_temp
    last = 0
    try:
        for bit in range(COARSE_BITS - 1, -1, -1):
            trial = coarse | (1 << bit)
            last = measure(trial, fine, temp, COARSE_WINDOWS)
            if last <= target:
                coarse = trial
        temp = table[coarse]
        for _ in range(2):
            last = measure(coarse, fine, temp, FINE_WINDOWS)
            fine = min(FINE_MAX, max(0, fine + fine_move(target, last, reciprocal)))
        last = measure(coarse, fine, temp, FINE_WINDOWS)
    except InvalidWindow as error:
        trial_coarse, trial_fine, trial_temp = error.args[0]
        return TrimResult(
            False, rec.CAUSE_INVALID_WINDOW, trial_coarse, trial_fine, trial_temp, last, state["windows"], state["trace"]
        )
    passed = abs(last - target) <= tolerance
    cause = rec.CAUSE_NONE if passed else rec.CAUSE_TOLERANCE
    return TrimResult(passed, cause, coarse, fine, temp, last, state["windows"], state["trace"])


def run_trim_desc(desc, count, table, fuse_temp):
    f = rec.unpack_desc(desc)
    return run_trim(count, f["target_count"], f["reciprocal"], f["tolerance"], table, fuse_temp)


class Oscillator:
    """RC oscillator counted against the reference: counts per window rise with the coarse,
    fine and temperature codes. Noise and outliers are seeded."""

    def __init__(
        self,
        base=600.0,
        coarse_step=40.0,
        fine_step=1.0,
        temp_step=6.0,
        temp_offset=0.0,
        noise=0,
        outlier_rate=0.0,
        outlier_span=200,
        seed=1,
    ):
        self.base = base
        self.coarse_step = coarse_step
        self.fine_step = fine_step
        self.temp_step = temp_step
        self.temp_offset = temp_offset
        self.noise = noise
        self.outlier_rate = outlier_rate
        self.outlier_span = outlier_span
        self.rng = random.Random(seed)

    def ideal(self, coarse, fine, temp):
        return (
            self.base
            + self.coarse_step * coarse
            + self.fine_step * (fine - FINE_START)
            + self.temp_step * (temp - 8)
            + self.temp_offset
        )

    def __call__(self, coarse, fine, temp):
        value = self.ideal(coarse, fine, temp)
        if self.noise:
            value += self.rng.randint(-self.noise, self.noise)
        if self.outlier_rate and self.rng.random() < self.outlier_rate:
            value += self.rng.choice((-1, 1)) * self.rng.randint(self.outlier_span // 2, self.outlier_span)
        return max(0, int(round(value)))

    def reciprocal(self):
        """Reciprocal of counts per fine step, 12 fraction bits."""
        return int(round(4096 / self.fine_step))

    def table(self):
        """Temperature code per coarse code that cancels temp_offset."""
        code = int(round(8 - self.temp_offset / self.temp_step))
        return [min(15, max(0, code))] * rec.TRIM_TABLE_ENTRIES


def outputs_after(kind, codes, fuse_codes, result=None):
    """Trim outputs after a run ends. A passing trim leaves its own codes, a trim that fails or
    is aborted (result None) the fuse codes, and a trace leaves the outputs as they were."""
    if kind == rec.KIND_TRACE:
        return codes
    if result is not None and result.passed:
        return (result.coarse, result.fine, result.temp)
    return fuse_codes


# oscillator frequency for clocked benches, about 400 MHz at mid codes
REF_PERIOD_PS = 10_000
OSC_BASE_MHZ = 400.0
COARSE_STEP = 0.03
FINE_STEP = 0.0012
TEMP_STEP = 0.01


def osc_mhz(coarse, fine, temp):
    return (
        OSC_BASE_MHZ
        * (1.0 + COARSE_STEP * (coarse - 16))
        * (1.0 + FINE_STEP * (fine - FINE_START))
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
    """Reciprocal of the counts per fine step near the target, 12 fraction bits."""
    return round(4096 / (target_count * FINE_STEP))


class WindowNoise:
    """Frequency offset of each window in counts: uniform within the spread, with seeded outliers."""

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
