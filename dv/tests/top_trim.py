import json
import logging
import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from env import offline
from env.bench import Bench
from env.clocks import NoisyOscillator
from env.scenario import Scenario, TraceEntry, TrimEntry
from env.scoreboard import compare
from model import trace, trim
from model import records as rec

CYCLE_NS = 2.5
CORE_PS = 2_500
REF_PS = 10_000
PLL_PS = 4_000
WINDOW = 256
FUSE_CODES = (9, 50, 12)
TABLE = [5 + coarse % 3 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
FINE_STEP = 1.45
RECIPROCAL = round(4096 / FINE_STEP)
SETTLE_REF = 64 * CORE_PS // REF_PS
GROUPS = [trim.COARSE_WINDOWS] * trim.COARSE_BITS + [trim.FINE_WINDOWS] * 3

# Window placement inside a group of constant codes, in reference cycles. The first window
# opens HEAD cycles after the codes change and the next ones every STRIDE cycles. The
# handshake gaps are not specified, so every pair in these ranges is tried.
HEAD = range(SETTLE_REF, SETTLE_REF + 25)
STRIDE = range(WINDOW, WINDOW + 11)
NOMINAL = (SETTLE_REF + 6, WINDOW + 4)

RESULTS = Path(os.environ.get("TRIM_RESULTS", "trim_figure.json"))
log = logging.getLogger("cocotb.trim")


def run_oscillator(seed):
    """Oscillator curve of one chip, drawn from the seed. It runs near 400 MHz, so that the
    shortest window carries about 1,024 counts."""
    rng = random.Random(seed)
    return trim.Oscillator(
        base=rng.uniform(280, 360),
        coarse_step=rng.uniform(24, 30),
        fine_step=FINE_STEP * rng.uniform(0.9, 1.1),
        temp_step=rng.uniform(3, 5),
        temp_offset=rng.uniform(-10, 10),
    )


def scenario_for(targets, watchdog=64):
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = FUSE_CODES
    scenario.trim_table = list(TABLE)
    for target in targets:
        tolerance = round(0.005 * target)
        scenario.add(TrimEntry(target_count=target, window=WINDOW, reciprocal=RECIPROCAL, tolerance=tolerance, watchdog=watchdog))
    return scenario


async def ref_phase(dut):
    await RisingEdge(dut.i_ref_clk)
    return int(get_sim_time("ps")) % REF_PS


def first_edge(time, phase):
    """First reference rising edge at or after time."""
    return time + (phase - time) % REF_PS


def split_runs(changes, first_codes):
    """Port code changes cut into runs, each starting with the first trial codes."""
    runs = []
    for time, codes in changes:
        if codes == first_codes:
            runs.append([])
        if runs:
            runs[-1].append((time, codes))
    return runs


class RunReplay:
    """The trim search of one run, from the codes seen at the ports and the counts the
    oscillator gave in every window placement that fits the group timing."""

    def __init__(self, oscillator, changes, after, phase, entry):
        self.oscillator = oscillator
        self.changes = changes
        self.after = after
        self.phase = phase
        self.entry = entry
        self.problems = []
        self.groups = []
        self._build()

    def _build(self):
        # codes of each group: a group after which the codes did not change keeps them
        times = [time for time, _ in self.changes]
        position = 0
        start, codes = self.changes[0]
        first_window = None
        for index, windows in enumerate(GROUPS):
            anchor = start if first_window is None else None
            length = windows * NOMINAL[1] * REF_PS
            begin = first_window if first_window is not None else start + NOMINAL[0] * REF_PS
            end = begin + length
            next_change = times[position + 1] if position + 1 < len(times) else self.after
            changed = next_change is not None and next_change <= end + 60 * REF_PS
            self.groups.append({"codes": codes, "anchor": anchor, "windows": windows, "chained": first_window is not None})
            if changed and index + 1 < len(GROUPS):
                position += 1
                start, codes = self.changes[position]
                first_window = None
            else:
                first_window = end
        self.used_changes = position + 1

        # placements: every group chained to the last anchored one shares its head and stride
        for group_index, group in enumerate(self.groups):
            lows, highs, nominal = self._ranges(group_index)
            group.update(low=lows, high=highs, nominal=nominal)

    def _window_counts(self, group_index, head, stride):
        anchor_index = group_index
        while self.groups[anchor_index]["anchor"] is None:
            anchor_index -= 1
        offset = sum(self.groups[i]["windows"] for i in range(anchor_index, group_index))
        origin = first_edge(self.groups[anchor_index]["anchor"], self.phase)
        counts = []
        for window in range(self.groups[group_index]["windows"]):
            begin = origin + (head + (offset + window) * stride) * REF_PS
            counts.append(self.oscillator.count(begin, begin + WINDOW * REF_PS))
        return counts

    def _ranges(self, group_index):
        medians = [trim.median(self._window_counts(group_index, head, stride)) for head in HEAD for stride in STRIDE]
        return min(medians), max(medians), trim.median(self._window_counts(group_index, *NOMINAL))

    def choose(self, group_index, record_count):
        """The median within the group's range that leads to the codes seen next, nearest the
        nominal placement; the nominal median when none does."""
        group = self.groups[group_index]
        low, high, nominal = group["low"], group["high"], group["nominal"]
        candidates = sorted(range(low, high + 1), key=lambda value: abs(value - nominal))
        target = self.entry.target_count
        coarse, fine, temp = group["codes"]
        if group_index == len(GROUPS) - 1:
            wanted = lambda value: value == record_count
        elif group_index < trim.COARSE_BITS:
            bit = 1 << (trim.COARSE_BITS - 1 - group_index)
            kept = bool(self.groups[group_index + 1]["codes"][0] & bit)
            wanted = lambda value: (value <= target) == kept
        else:
            following = self.groups[group_index + 1]["codes"][1]
            wanted = lambda value: min(trim.FINE_MAX, max(0, fine + trim.fine_move(target, value, self.entry.reciprocal))) == following
        for value in candidates:
            if wanted(value):
                return value
        return nominal

    def model(self, record_count, table, fuse_temp):
        medians = [self.choose(index, record_count) for index in range(len(GROUPS))]
        seen = {"windows": 0}

        def count(coarse, fine, temp):
            window = seen["windows"]
            seen["windows"] += 1
            group_index = 0
            while window >= GROUPS[group_index]:
                window -= GROUPS[group_index]
                group_index += 1
            applied = self.groups[group_index]["codes"]
            if window == 0 and (coarse, fine, temp) != applied:
                self.problems.append(f"group {group_index}: model codes {(coarse, fine, temp)}, trim outputs {applied}")
            return medians[group_index]

        return trim.run_trim(count, self.entry.target_count, self.entry.reciprocal, self.entry.tolerance, table, fuse_temp)

    def outlier_windows(self):
        """Windows of the nominal placement that contain a phase step."""
        hits = 0
        for group_index, group in enumerate(self.groups):
            anchor_index = group_index
            while self.groups[anchor_index]["anchor"] is None:
                anchor_index -= 1
            offset = sum(self.groups[i]["windows"] for i in range(anchor_index, group_index))
            origin = first_edge(self.groups[anchor_index]["anchor"], self.phase)
            for window in range(group["windows"]):
                begin = origin + (NOMINAL[0] + (offset + window) * NOMINAL[1]) * REF_PS
                end = begin + WINDOW * REF_PS
                hits += any(begin < time + duration and time < end for time, duration, _ in self.oscillator.bursts)
        return hits


async def trim_runs(dut, seed, count, first_run=0):
    """count trims of an off-line session, each on an oscillator of its own, with +-3 counts
    of noise and 2% outlier windows. Returns the per-run lines, the number of runs within
    +-0.5% of target, and the problems found."""
    rng = random.Random(seed)
    targets = [rng.randint(990, 1060) for _ in range(count)]
    models = [run_oscillator(seed * 1000 + run) for run in range(count)]
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks(oscillator=False)
    bench.osc = NoisyOscillator(bench, models[0], WINDOW, noise=3, outlier_rate=0.02, seed=seed + 5)
    first_codes = (1 << (trim.COARSE_BITS - 1), trim.FINE_START, FUSE_CODES[2])
    started = []

    # a new chip for every run, swapped in when its first trial codes appear
    def on_codes(time, codes):
        if codes == first_codes:
            started.append(time)
            bench.osc.model = models[min(len(started), count) - 1]

    bench.osc.on_codes = on_codes
    scenario = scenario_for(targets)
    await offline.start(bench, scenario)
    phase = await ref_phase(dut)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 45_000 * count)
    records = await bench.apb.drain()
    by_entry = {record.entry: record for record in records}
    problems = []

    runs = split_runs(bench.osc.changes, first_codes)
    if len(runs) != count:
        problems.append(f"{len(runs)} trims seen at the trim outputs, {count} scheduled")
    expected = {}
    lines = []
    good = 0
    for run, changes in enumerate(runs[:count]):
        entry = scenario.entries[run]
        name = f"run {first_run + run}"
        after = runs[run + 1][0][0] if run + 1 < len(runs) else None
        replay = RunReplay(bench.osc, changes, after, phase, entry)
        record = by_entry.get(run)
        seen = record.detail_fields() if record else {"count": -1}
        result = replay.model(seen["count"], TABLE, FUSE_CODES[2])
        status = rec.STATUS_PASS if result.passed else rec.STATUS_FAIL
        expected[run] = rec.ResultRecord(run, rec.KIND_TRIM, 0, status, 1, result.cause, 0, result.detail())
        problems += [f"{name}: {problem}" for problem in replay.problems]
        if record is None:
            continue

        # true error at the codes the run leaves on the outputs
        final = (seen["coarse"], seen["fine"], seen["temp"]) if record.status == rec.STATUS_PASS else FUSE_CODES
        error = (models[run].ideal(*final) - entry.target_count) / entry.target_count
        within = record.status == rec.STATUS_PASS and abs(error) <= 0.005 and seen["windows"] <= 32
        good += within
        lines.append(
            f"{name:6s} target {entry.target_count} {rec.STATUS_NAMES[record.status]:4s} codes "
            f"{seen['coarse']}/{seen['fine']}/{seen['temp']} median {seen['count']} error {100 * error:+.3f}% "
            f"windows {seen['windows']} outlier windows {replay.outlier_windows()}"
        )

        # outputs after the run: its own codes on a pass, the fuse codes otherwise
        left = [codes for _, codes in changes[replay.used_changes:]]
        if record.status == rec.STATUS_PASS and (left or changes[replay.used_changes - 1][1] != final):
            problems.append(f"{name}: trim outputs {changes[replay.used_changes - 1:]} after passing with {final}")
        if record.status != rec.STATUS_PASS and left != [FUSE_CODES]:
            problems.append(f"{name}: trim outputs {left} after a failing trim, fuse codes {FUSE_CODES}")

    problems += compare(records, expected)

    # outputs, TRIM_STATUS and fault sources after the session
    last = by_entry.get(count - 1)
    want = FUSE_CODES
    if last is not None and last.status == rec.STATUS_PASS:
        detail = last.detail_fields()
        want = (detail["coarse"], detail["fine"], detail["temp"])
    codes = rec.TRIM_CODES_LAYOUT.unpack(await bench.apb.read(rec.REG_TRIM_STATUS))
    pins = trim_outputs(dut)
    if pins != want or (codes["coarse"], codes["fine"], codes["temp"]) != want:
        problems.append(f"after the session: trim outputs {pins}, TRIM_STATUS {codes}, expected {want}")
    sources = await bench.apb.fault_status()
    wanted = offline.record_sources(records)
    if sources != wanted:
        problems.append(f"FAULT_STATUS {sources:#x}, expected {wanted:#x} from the records")
    await bench.cycles(4)
    if bench.lines.level("o_fault_rec") != int(bool(wanted)):
        problems.append(f"o_fault_rec {bench.lines.level('o_fault_rec')} with sources {wanted:#x}")
    bursts = len([burst for burst in bench.osc.bursts if burst[0] >= started[0]]) if started else 0
    log.info("%d phase steps in %d trims", bursts, count)
    return good, lines, problems, bench


def trim_outputs(dut):
    return tuple(getattr(dut, name).value.to_unsigned() for name in ("o_trim_coarse", "o_trim_fine", "o_trim_temp"))


@cocotb.test(timeout_time=2_200_000 * CYCLE_NS, timeout_unit="ns")
async def trim_target_runs(dut):
    """Seeded trims through mbst_top at about 1,024 counts per window."""
    runs = int(os.environ.get("TRIM_RUNS", "40"))
    first = int(os.environ.get("TRIM_FIRST_RUN", "0"))
    good, lines, problems, bench = await trim_runs(dut, seed=101 + first, count=runs, first_run=first)
    for line in lines:
        log.info(line)
    RESULTS.write_text(json.dumps({"good": good, "runs": runs, "lines": lines}) + "\n")
    log.info("%d of %d trims within +-0.5%% of target in at most 32 windows", good, runs)
    offline.conclude(bench, problems)


TRACE_OSCILLATOR = dict(base=700.0, coarse_step=26.0, fine_step=1.4, temp_step=4.0)
TRACE_SAMPLES = 5
TRACE_MARGIN = 25
TRACE_HEAD = 10
TRACE_STRIDE = WINDOW + 4
LOCK_QUALIFY_PS = (rec.LOCK_STABLE_CYCLES + 4) * CORE_PS


# name, oscillator steps and PLL steps, with steps as {window: cycles}. A step of the whole
# window from some index on is a frequency change, not an outlier.
SHIFT = 2 * TRACE_MARGIN
TRACE_CASES = {
    "clean": ("clean", {}, {}),
    "one_each": ("one outlier in each source", {1: 80}, {2: -80}),
    "osc_pair": ("two oscillator outliers in a row", {1: 80, 2: 90}, {}),
    "pll_pair": ("two PLL outliers in a row", {}, {2: -70, 3: -90}),
    "osc_high": ("oscillator above its limit from window 2", {index: SHIFT for index in range(2, TRACE_SAMPLES)}, {}),
    "pll_low": ("PLL below its limit", {}, {index: -SHIFT for index in range(TRACE_SAMPLES)}),
}


def window_middle(origin, index):
    return origin + (TRACE_HEAD + index * TRACE_STRIDE + WINDOW // 2) * REF_PS


def nominal_count(clock, origin, index, phase):
    begin = first_edge(origin, phase) + (TRACE_HEAD + index * TRACE_STRIDE) * REF_PS
    return clock.count(begin, begin + WINDOW * REF_PS)


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(case=list(TRACE_CASES))
async def trace_outliers_and_limits(dut, case):
    """On-line trace of the clock unit with outlier windows or out-of-limit windows, against
    the trace model: status, cause, codes, windows and the last filtered count."""
    bench = Bench(dut, seed=81)
    model = trim.Oscillator(**TRACE_OSCILLATOR)
    bench.osc = NoisyOscillator(bench, model, WINDOW, noise=2, seed=82)
    osc_count = round(model.ideal(*FUSE_CODES))
    pll_count = WINDOW * REF_PS // PLL_PS
    entry = TraceEntry(
        window=WINDOW,
        samples=TRACE_SAMPLES,
        osc_low=osc_count - TRACE_MARGIN,
        osc_high=osc_count + TRACE_MARGIN,
        pll_low=pll_count - TRACE_MARGIN,
        pll_high=pll_count + TRACE_MARGIN,
        watchdog=64,
        offline=False,
        online=True,
    )
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = FUSE_CODES
    scenario.add(entry)
    await offline.start(bench, scenario)
    phase = await ref_phase(dut)

    # PLL observation clock with steps of its own
    bench.clocks["pll"].stop()
    pll_model = trim.Oscillator(base=pll_count, coarse_step=0, fine_step=0, temp_step=0)
    pll = NoisyOscillator(bench, pll_model, WINDOW, noise=0, seed=83, signal="i_pll_obs_clk")
    pll.start()

    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 20_000)
    problems = []
    name, osc_steps, pll_steps = TRACE_CASES[case]
    locks = len(bench.pll.lock_changes)
    await bench.apb.write(rec.REG_SESSION_CTRL, rec.SESSION_CTRL_LAYOUT.pack(target=rec.ONLINE_TARGET_CLOCK, start=1))
    origin = int(get_sim_time("ps"))
    for index, step in osc_steps.items():
        bench.osc.step_at(window_middle(origin, index), step)

    # PLL windows open once lock is qualified
    pll_origin = None
    for _ in range(200):
        await bench.cycles(100)
        rises = [cycle for cycle, value in bench.pll.lock_changes[locks:] if value]
        if rises and pll_origin is None:
            pll_origin = int(get_sim_time("ps")) - (bench.cycle - rises[0]) * CORE_PS + LOCK_QUALIFY_PS
            for index, step in pll_steps.items():
                pll.step_at(window_middle(pll_origin, index), step)
        if await bench.apb.session_state() == rec.SESSION_IDLE:
            break
    record = await bench.apb.pop()

    def count(source, index):
        if source == trace.OSC:
            return nominal_count(bench.osc, origin, index, phase)
        if pll_origin is None:
            return None
        return nominal_count(pll, pll_origin, index, phase)

    result = trace.run_trace_desc(entry.desc(), count, FUSE_CODES)
    status = rec.STATUS_PASS if result.passed else rec.STATUS_FAIL
    want = rec.ResultRecord(0, rec.KIND_TRACE, 0, status, 1, result.cause, 1, result.detail())
    log.info("%s: record %s, model %s", name, record.describe() if record else None, want.describe())
    if record is None:
        problems.append(f"{name}: no record")
        offline.conclude(bench, problems)
        return
    seen = record.detail_fields()
    wanted = want.detail_fields()
    for field in ("status", "runs", "cause", "online", "kind", "entry"):
        if getattr(record, field) != getattr(want, field):
            problems.append(f"{name}: {field} {getattr(record, field)}, model {getattr(want, field)}")
    for field in ("coarse", "fine", "temp", "windows"):
        if seen[field] != wanted[field]:
            problems.append(f"{name}: {field} {seen[field]}, model {wanted[field]}")
    if abs(seen["count"] - wanted["count"]) > 3:
        problems.append(f"{name}: filtered count {seen['count']}, model {wanted['count']}")

    # a failing trace raises the oscillator test source and leaves the trim outputs alone
    sources = await bench.apb.fault_status()
    source = 1 << rec.FAULT_OSC_FAIL if status == rec.STATUS_FAIL else 0
    if sources != source:
        problems.append(f"{name}: FAULT_STATUS {sources:#x}, expected {source:#x}")
    if sources:
        await bench.apb.write(rec.REG_FAULT_STATUS, sources)
    if trim_outputs(dut) != FUSE_CODES:
        problems.append(f"{name}: trim outputs {trim_outputs(dut)} after a trace")
    if int(dut.o_pll_req.value):
        problems.append(f"{name}: PLL request still up after the trace")
    offline.conclude(bench, problems)
