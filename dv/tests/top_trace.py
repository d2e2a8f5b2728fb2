import logging

import cocotb
from cocotb.triggers import First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from env import offline
from env.bench import REF_PERIOD_PS, Bench
from env.clocks import small_counts
from env.corner_session import aborted_record, empty_offline, fault_sources, skipped_record, start, with_online
from env.scenario import Scenario, TraceEntry, TrimEntry
from env.scoreboard import compare
from model import records as rec
from model import trace, trim

CYCLE_NS = 2.5
CORE_PS = 2_500
REF_CYCLES = REF_PERIOD_PS // CORE_PS
WINDOW = 256
WINDOW_CYCLES = WINDOW * REF_CYCLES
FUSE_CODES = (6, 58, 10)
log = logging.getLogger("cocotb.trace")

# Window placement after the session start or lock qualification, in reference cycles, as
# measured by top_trim. Resets and lock events aim at the middle of a window, so an error of
# a few cycles per window does not matter.
HEAD = 10
STRIDE = WINDOW + 4

# a lock loss must reach the PLL request and the result queue within these, far below a watchdog
PLL_RELEASE_CYCLES = 64
RECORD_CYCLES = 256
# the clock unit sees a lock change two or three cycles late; the rest is allowance
LEARN_CYCLES = 16
LOCK_DELAY = 150
LOSS_PARTS = ["in_window", "between"]


def nominal_counts(bench, codes):
    return {trace.OSC: bench.osc.expected_count(*codes), trace.PLL: WINDOW * REF_PERIOD_PS / bench.pll_obs_period_ps}


def predict(entry, codes, counts, event=None):
    """Model trace over the nominal counts, with event = (source, index, value) taking the
    place of one window: None for an invalid window, or a lock event."""

    def count(source, index):
        if event is not None and (source, index) == event[:2]:
            return event[2]
        return round(counts[source])

    return trace.run_trace_desc(entry.desc(), count, codes)


def detail_check(result, counts):
    """Codes and windows exact, the filtered count within one and a half of the clock ratio of
    its source (0 when the model has no filtered count)."""

    def check(record):
        seen = record.detail_fields()
        wanted = rec.OSC_DETAIL.unpack(result.detail())
        problems = []
        for name in ("coarse", "fine", "temp", "windows"):
            if seen[name] != wanted[name]:
                problems.append(f"{name} {seen[name]}, model {wanted[name]}")
        if result.filtered:
            source = result.filtered[-1][0]
            if abs(seen["count"] - counts[source]) > 1.5:
                problems.append(f"count {seen['count']}, model {wanted['count']} ({counts[source]:.1f} by the clocks)")
        elif seen["count"]:
            problems.append(f"count {seen['count']}, model 0 (no filtered count yet)")
        if record.detail >> 44:
            problems.append("detail bits above the window count are set")
        return problems

    return ("detail",), check


def robust_trim(bench, scenario, entry):
    """Moves the target until a count error of up to two leaves the model trim unchanged, and
    returns the codes of the passing trim."""
    entry.find_robust_target(bench.osc, scenario.trim_table, scenario.fuse_codes[2])
    result = entry.prediction(bench.osc, scenario.trim_table, scenario.fuse_codes[2])
    assert result.passed, "the model trim does not pass"
    codes = (result.coarse, result.fine, result.temp)
    assert codes != scenario.fuse_codes, "the trim would not move the codes"
    return codes


def trim_outputs(dut):
    return tuple(getattr(dut, name).value.to_unsigned() for name in ("o_trim_coarse", "o_trim_fine", "o_trim_temp"))


async def trim_output_problems(bench, codes, when):
    problems = []
    if trim_outputs(bench.dut) != codes:
        problems.append(f"{when}: trim outputs {trim_outputs(bench.dut)}, expected {codes}")
    status = rec.TRIM_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_TRIM_STATUS))
    if (status["coarse"], status["fine"], status["temp"]) != codes:
        problems.append(f"{when}: TRIM_STATUS {status}, expected {codes}")
    return problems


async def wait_request(bench, level, limit):
    """Cycle at which o_pll_req reaches level, or None when the session goes idle or the limit
    passes first."""
    request = bench.dut.o_pll_req
    started = bench.cycle
    while bench.lines.level("o_pll_req") != level:
        waited = bench.cycle - started
        if waited >= limit:
            return None
        await First(ValueChange(request), Timer(min(200, limit - waited) * CORE_PS, "ps"))
        if bench.lines.level("o_pll_req") == level:
            return bench.cycle
        if level and await bench.apb.session_state() == rec.SESSION_IDLE:
            return None
    # reached before the call or while the session state was read
    changes = [cycle for cycle, value in bench.lines.changes["o_pll_req"] if value == level]
    return changes[-1] if changes else bench.cycle


async def pop_within(bench, limit, poll=16):
    """The next record, polling the queue for up to limit cycles."""
    started = bench.cycle
    while bench.cycle - started < limit:
        status = rec.RQ_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_RQ_STATUS))
        if not status["empty"]:
            return await bench.apb.pop()
        await bench.cycles(poll)
    return None


class LossSearch:
    """Loss offsets after the lock rise, in core cycles. The first probe loses lock in the
    middle of PLL window 1. The next ones bisect for the earliest offset at which the result
    of PLL window LOSS_AFTER is taken before the loss, so the last probes lose lock just after
    that result, while the trace waits for its next PLL window. The search starts from the
    nominal window placement and its final upper end is itself a probe at that earliest
    offset, so the last probes lie one to eight cycles beyond it."""

    LOSS_AFTER = 2
    SPAN = 128
    BISECTIONS = 7
    BETWEEN = (1, 2, 4, 8)

    def __init__(self):
        nominal = rec.LOCK_STABLE_CYCLES + (HEAD + (self.LOSS_AFTER + 1) * STRIDE) * REF_CYCLES
        self.low = nominal - self.SPAN // 2
        self.high = self.low + self.SPAN
        self.probes = 1 + self.BISECTIONS + len(self.BETWEEN)
        self.sides = set()

    def offset(self, probe):
        if probe == 0:
            return rec.LOCK_STABLE_CYCLES + 3 * WINDOW_CYCLES // 2 + 32
        if probe <= self.BISECTIONS:
            return (self.low + self.high) // 2
        return self.high + self.BETWEEN[probe - 1 - self.BISECTIONS]

    def taken(self, probe, offset, record, samples):
        if not 1 <= probe <= self.BISECTIONS:
            return
        # A design that reports the window in flight as invalid counts it. It is left out here,
        # so that the search still finds the end of the window.
        results = record.detail_fields()["windows"] - samples - (record.cause == rec.CAUSE_INVALID_WINDOW)
        if results > self.LOSS_AFTER:
            self.high = offset
            self.sides.add("after")
        else:
            self.low = offset
            self.sides.add("before")

    def problems(self):
        """The search must end on two probed offsets one cycle apart, one on each side."""
        if self.sides != {"before", "after"} or self.high - self.low != 1:
            return [f"the search for the end of PLL window {self.LOSS_AFTER} ended between offsets {self.low} and "
                    f"{self.high} with probes {sorted(self.sides)} of it, not on two probed offsets one cycle "
                    f"apart"]
        return []


def pll_windows_bound(offset):
    """Most PLL windows that can have ended before a loss at offset cycles after the lock rise is
    seen: the windows start after qualification and each is WINDOW reference cycles long."""
    return max(0, (offset + LEARN_CYCLES - rec.LOCK_STABLE_CYCLES) // WINDOW_CYCLES)


@cocotb.test(timeout_time=600_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(part=LOSS_PARTS)
async def trace_lock_loss(dut, part):
    """Off-line traces after a passing trim, each losing lock in its PLL phase. The first
    trace of both parts loses lock while a PLL window is in flight. In part in_window a trace
    that keeps its lock and passes follows. In part between the next traces lose lock just
    after a PLL window's result, while the trace waits for the next window. Each loss ends the
    trace at once as fail with cause lock loss: the PLL request falls, the record is in the
    queue long before a watchdog, and the next trace runs and gets the PLL afresh. The trim
    outputs keep the trimmed codes throughout.

    The PLL windows that end before the loss depend on handshake gaps the specification leaves
    open, so each record's window count is taken as the number of PLL windows, checked to be
    no more than the window length allows and to grow with the loss offset, and the model
    gives the rest of the record from it."""
    bench = Bench(dut, seed=91)
    small_counts(bench)
    bench.pll.mode = "never"
    search = LossSearch()
    probes = [0] if part == "in_window" else list(range(search.probes))
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = FUSE_CODES
    scenario.trim_table = [7 + coarse % 4 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
    trim_entry = TrimEntry(target_count=400, window=WINDOW, reciprocal=683, tolerance=6)
    scenario.add(trim_entry)
    trimmed = robust_trim(bench, scenario, trim_entry)
    samples = search.LOSS_AFTER + 2
    for _ in probes:
        scenario.add(TraceEntry(window=WINDOW, samples=samples, watchdog=16))
    last = scenario.add(TraceEntry(window=WINDOW, samples=3, watchdog=16)) if part == "in_window" else None
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    counts = nominal_counts(bench, trimmed)

    problems = []
    expected = {0: trim_entry.expect(0, scenario, bench.osc, FUSE_CODES)}
    checks = {0: trim_entry.check(bench.osc, scenario.trim_table, scenario.fuse_codes[2])}
    record = await pop_within(bench, trim_entry.watchdog * rec.WDOG_UNIT_CYCLES, poll=500)
    records = [record] if record is not None else []
    seen = []
    first_rise = None
    for index, entry in enumerate(scenario.entries[1:], 1):
        name = f"entry {index}"
        rise = await wait_request(bench, 1, 60_000)
        if rise is None:
            problems.append(f"{name}: no PLL request")
            break
        if first_rise is None:
            first_rise = rise
        await bench.cycles(LOCK_DELAY)
        await RisingEdge(dut.i_ref_clk)
        bench.pll._set_lock(1)
        if index == last:
            fall = await wait_request(bench, 0, 20_000)
            if fall is None:
                problems.append(f"{name}: PLL request still up")
            result = predict(entry, trimmed, counts)
            expected[index] = result.record(index)
            checks[index] = detail_check(result, counts)
            continue

        # lose lock
        probe = probes[index - 1]
        offset = search.offset(probe)
        await bench.cycles(offset)
        bench.pll._set_lock(0)
        lost = bench.cycle
        fall = await wait_request(bench, 0, entry.watchdog * rec.WDOG_UNIT_CYCLES + 2_000)
        if fall is None or fall - lost > PLL_RELEASE_CYCLES:
            problems.append(f"{name}: lock lost at cycle {lost}, PLL request fell at {fall}")
        record = await pop_within(bench, entry.watchdog * rec.WDOG_UNIT_CYCLES)
        if record is None:
            problems.append(f"{name}: no record after the lock loss")
            continue
        records.append(record)
        if bench.cycle - lost > RECORD_CYCLES:
            problems.append(f"{name}: record read {bench.cycle - lost} cycles after the lock loss")
        pll_windows = record.detail_fields()["windows"] - samples
        search.taken(probe, offset, record, samples)
        seen.append((offset, pll_windows, index))
        log.info("%s: lock lost %d cycles after it rose, %d PLL windows, %s", name, offset, pll_windows,
                 record.describe())
        if not 0 <= pll_windows <= min(samples - 1, pll_windows_bound(offset)):
            problems.append(f"{name}: {pll_windows} PLL windows before a loss {offset} cycles after the lock rose")
            pll_windows = max(0, min(samples - 1, pll_windows))
        result = predict(entry, trimmed, counts, (trace.PLL, pll_windows, trace.LOCK_LOSS))
        expected[index] = result.record(index)
        checks[index] = detail_check(result, counts)

    if part == "between":
        problems += search.problems()

    # the window count grows with the loss offset
    ordered = sorted(seen)
    for (offset, windows, index), (later, fewer, other) in zip(ordered, ordered[1:]):
        if fewer < windows:
            problems.append(f"entry {other}: {fewer} PLL windows at loss offset {later}, entry {index}: {windows} "
                            f"at {offset}")

    await offline.wait_idle(bench, 40_000)
    records += await bench.apb.drain()
    problems += compare(records, expected, checks)
    sources = await fault_sources(bench)
    wanted = offline.record_sources(records) | 1 << rec.FAULT_LOCK_LOSS
    if sources != wanted:
        problems.append(f"FAULT_STATUS sources {sources:#x}, expected {wanted:#x}")
    outputs = trim.outputs_after(rec.KIND_TRACE, trimmed, FUSE_CODES)
    problems += await trim_output_problems(bench, outputs, "after the session")
    moves = [(cycle, codes) for cycle, codes in bench.osc.history if first_rise is not None and cycle >= first_rise]
    if moves:
        problems.append(f"trim outputs changed during the traces: {moves}")
    selects = [cycle for cycle, value in bench.lines.changes["o_clk_sel_req"] if value]
    if selects:
        problems.append(f"clock select requested at cycles {selects} with only traces running")
    if bench.lines.level("o_pll_req"):
        problems.append("PLL request up after the session")
    offline.conclude(bench, problems)


async def reset_in_window(bench, domain, origin, index):
    """Reset a counter domain in the middle of a window counted from origin (ps)."""
    middle = origin + (HEAD + index * STRIDE + WINDOW // 2) * REF_PERIOD_PS
    now = int(get_sim_time("ps"))
    if middle > now:
        await Timer(middle - now, "ps")
    log.info("%s reset at cycle %d", domain, bench.cycle)
    await bench.domain_reset(domain, 4)


async def pll_origin(bench, since):
    """Time (ps) at which lock qualifies, from the first lock rise after a cycle."""
    while True:
        rises = [cycle for cycle, value in bench.pll.lock_changes if value and cycle >= since]
        if rises:
            return int(get_sim_time("ps")) + (rises[0] + rec.LOCK_STABLE_CYCLES + 4 - bench.cycle) * CORE_PS
        await bench.cycles(20)


async def reset_in_pll_window(bench, domain, since, index):
    origin = await pll_origin(bench, since)
    await reset_in_window(bench, domain, origin, index)


# counter domain reset, source and index of the window it makes invalid
INVALID_CASES = {
    "osc_first": ("osc", trace.OSC, 0),
    "osc_later": ("osc", trace.OSC, 3),
    "pll_second": ("pll", trace.PLL, 1),
    "pll_later": ("pll", trace.PLL, 4),
}


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(case=list(INVALID_CASES))
async def trace_invalid_window(dut, case):
    """On-line trace in which a reset of the oscillator or PLL observation domain makes one
    window invalid: the first oscillator window, a later one, the second PLL window (the count
    is still the oscillator's) or a later PLL window. It ends as fail with cause invalid
    window, the count is the last filtered count before the invalid window and the windows
    include it. The trim outputs stay at the fuse codes."""
    bench = Bench(dut, seed=92)
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = FUSE_CODES
    entry = TraceEntry(window=WINDOW, samples=5, watchdog=32, offline=False, online=True)
    scenario.add(entry)
    await start(bench, scenario)
    await empty_offline(bench, scenario)
    counts = nominal_counts(bench, FUSE_CODES)

    domain, source, index = INVALID_CASES[case]
    name = f"{domain} reset in {('oscillator', 'PLL')[source]} window {index}"
    problems = []
    since = bench.cycle
    await bench.apb.write(rec.REG_SESSION_CTRL, rec.SESSION_CTRL_LAYOUT.pack(target=rec.ONLINE_TARGET_CLOCK, start=1))
    origin = int(get_sim_time("ps"))
    if source == trace.OSC:
        resetter = cocotb.start_soon(reset_in_window(bench, domain, origin, index))
    else:
        resetter = cocotb.start_soon(reset_in_pll_window(bench, domain, since, index))
    await offline.wait_idle(bench, 40_000)
    if not resetter.done():
        resetter.cancel()
        problems.append(f"{name}: the trace ended before the reset")
    result = predict(entry, FUSE_CODES, counts, (source, index, None))
    records = await bench.apb.drain()
    problems += [f"{name}: {problem}" for problem in compare(records, with_online({0: result.record(0)}),
                                                             {0: detail_check(result, counts)})]
    sources = await fault_sources(bench)
    if sources != 1 << rec.FAULT_OSC_FAIL:
        problems.append(f"{name}: FAULT_STATUS sources {sources:#x}, expected the oscillator test fail")
    await bench.apb.write(rec.REG_FAULT_STATUS, sources)
    problems += await trim_output_problems(bench, FUSE_CODES, name)
    if bench.lines.level("o_pll_req"):
        problems.append(f"{name}: PLL request up after the trace")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def trim_skipped(dut):
    """Off-line trims that are skipped: one whose weight exceeds the budget while nothing runs,
    and one after a trace timed out for want of a lock (its watchdog is shorter than the lock
    timeout). A later trace is skipped too, and the trim outputs keep the fuse codes."""
    bench = Bench(dut, seed=93)
    bench.unmeasured_counter_clocks(oscillator=False)
    bench.pll.mode = "never"
    budget = 8
    scenario = Scenario(rec.DEFAULT_BUILD, budget=budget, lock_timeout=0xFFFF)
    scenario.fuse_codes = FUSE_CODES
    heavy = TrimEntry(target_count=1000, window=WINDOW, weight=budget + 1)
    waiting = TraceEntry(window=WINDOW, samples=3, watchdog=6)
    after = TrimEntry(target_count=1000, window=WINDOW)
    later = TraceEntry(window=WINDOW, samples=3)
    for entry in (heavy, waiting, after, later):
        scenario.add(entry)

    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    expected = {
        0: skipped_record(0, heavy, rec.CAUSE_OVER_BUDGET),
        1: aborted_record(1, waiting, rec.CAUSE_WATCHDOG),
        2: skipped_record(2, after, rec.CAUSE_TARGET_TIMED_OUT),
        3: skipped_record(3, later, rec.CAUSE_TARGET_TIMED_OUT),
    }

    # the detail of a run ended by its watchdog is not specified
    checks = {1: (("detail",), lambda record: [])}
    problems = []
    await offline.wait_idle(bench, 40_000)
    problems += await trim_output_problems(bench, FUSE_CODES, "after the session")
    if bench.lines.level("o_pll_req"):
        problems.append("PLL request up after the trace timed out")
    _, session_problems = await offline.finish_session(bench, scenario, expected, checks)
    problems += session_problems
    offline.conclude(bench, problems)
