from dataclasses import dataclass, field

from . import records as rec
from .trim import TRACE_MIN_SAMPLES, median

OSC = 0
PLL = 1
FILTER_WINDOWS = 3

# what count() returns for a PLL window that a lock event takes
LOCK_TIMEOUT = "lock timeout"
LOCK_LOSS = "lock loss"


@dataclass
class TraceResult:
    passed: bool
    cause: int
    codes: tuple
    count: int
    windows: int
    filtered: list = field(default_factory=list)
    skipped: bool = False

    def detail(self):
        return rec.pack_osc_detail(*self.codes, self.count & 0xFFFFF, self.windows)

    def status(self):
        """Status at the slot."""
        if self.skipped:
            return rec.DONE_SKIPPED
        return rec.DONE_PASS if self.passed else rec.DONE_FAIL

    def record_status(self):
        """Status in the record of a trace without a retry."""
        if self.skipped:
            return rec.STATUS_SKIPPED
        return rec.STATUS_PASS if self.passed else rec.STATUS_FAIL

    def record(self, entry, online=0):
        return rec.ResultRecord(entry, rec.KIND_TRACE, 0, self.record_status(), 1, self.cause, online, self.detail())


def run_trace(count, samples, osc_limits, pll_limits, codes=(0, 0, 0)):
    """Trace of samples oscillator windows, then samples PLL windows, at least three of each.

    count(source, index) returns the count of that source's window, None for an invalid
    window, or for a PLL window LOCK_TIMEOUT (lock never qualified) or LOCK_LOSS (lock lost
    while the window was in flight or before it started). Each source is filtered by the
    median of its own last three windows, and the first filtered count outside its limits
    ends the trace. The detail carries codes, the last filtered count of either source (0
    before the first) and the windows that returned a result, the invalid one included."""
    windows = 0
    last = 0
    filtered = []
    for source, (low, high) in ((OSC, osc_limits), (PLL, pll_limits)):
        history = []
        for index in range(max(samples, TRACE_MIN_SAMPLES)):
            value = count(source, index)
            if value in (LOCK_TIMEOUT, LOCK_LOSS):
                if source != PLL:
                    raise ValueError(f"{value} in oscillator window {index}")
                if value == LOCK_TIMEOUT:
                    if index:
                        raise ValueError(f"lock timeout after PLL window {index - 1}")
                    return TraceResult(False, rec.CAUSE_LOCK_TIMEOUT, codes, last, windows, filtered, skipped=True)
                return TraceResult(False, rec.CAUSE_LOCK_LOSS, codes, last, windows, filtered)
            windows += 1
            if value is None:
                return TraceResult(False, rec.CAUSE_INVALID_WINDOW, codes, last, windows, filtered)
            history.append(value)
            if len(history) < FILTER_WINDOWS:
                continue
            last = median(history[-FILTER_WINDOWS:])
            filtered.append((source, index, last))
            if not low <= last <= high:
                return TraceResult(False, rec.CAUSE_LIMIT, codes, last, windows, filtered)
    return TraceResult(True, rec.CAUSE_NONE, codes, last, windows, filtered)


def run_trace_desc(desc, count, codes):
    f = rec.unpack_desc(desc)
    return run_trace(count, f["samples"], (f["osc_low"], f["osc_high"]), (f["pll_low"], f["pll_high"]), codes)
