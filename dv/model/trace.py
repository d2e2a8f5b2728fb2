from dataclasses import dataclass, field

from . import records as rec
from .trim import median

OSC = 0
PLL = 1
FILTER_WINDOWS = 3


@dataclass
class TraceResult:
    passed: bool
    cause: int
    codes: tuple
    count: int
    windows: int
    filtered: list = field(default_factory=list)

    def detail(self):
        return rec.pack_osc_detail(*self.codes, self.count & 0xFFFFF, self.windows)

    def status(self):
        return rec.DONE_PASS if self.passed else rec.DONE_FAIL


def run_trace(count, samples, osc_limits, pll_limits, codes):
    """Trace of samples oscillator windows, then samples PLL windows. count(source, index)
    returns the count of that source's window, or None for an invalid window. Each source
    is filtered by the median of its own last three windows, and the first filtered count
    outside its limits ends the trace."""
    windows = 0
    last = 0
    filtered = []
    for source, (low, high) in ((OSC, osc_limits), (PLL, pll_limits)):
        history = []
        for index in range(samples):
            value = count(source, index)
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
