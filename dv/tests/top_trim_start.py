import logging

import cocotb
from cocotb.triggers import FallingEdge

from env import offline
from env.bench import Bench
from env.ports import reader
from env.scenario import Scenario, TrimEntry
from model import records as rec
from model import trim

CYCLE_NS = 2.5
FUSE_CODES = (19, 107, 14)
FIRST_TRIAL = (1 << (trim.COARSE_BITS - 1), trim.FINE_START, FUSE_CODES[2])
# table entry 0 is 0, so a search that ends at the bottom leaves codes 0, 0, 0
TABLE = [0] + [4 + coarse % 5 for coarse in range(1, rec.TRIM_TABLE_ENTRIES)]
OSCILLATOR = dict(base=500.0, coarse_step=12.0, fine_step=6.0, temp_step=3.0)
RECIPROCAL = round(4096 / OSCILLATOR["fine_step"])
WINDOW = 256
# the outputs follow i_fuse_trim one cycle late, so the first cycles after the release are skipped
RELEASE_CYCLES = 2
# the unit waits 64 cycles after a code change before its next window starts
SETTLE_CYCLES = 64
# targets out of reach at the top and at the bottom of the search
OUT_OF_REACH = {"top": 3000, "bottom": 50}

log = logging.getLogger("cocotb.trim_start")


def collapse(values):
    runs = []
    for value in values:
        if not runs or runs[-1] != value:
            runs.append(value)
    return runs


def trial_codes(entry, oscillator):
    """The codes of the model's search in the order it applies them. A count error of up to
    two in every window must leave them unchanged, or the test has picked a bad target."""
    codes = None
    for offset in (0, -2, -1, 1, 2):
        result = entry.prediction(oscillator, TABLE, FUSE_CODES[2], offset)
        seen = collapse([(coarse, fine, temp) for coarse, fine, temp, _ in result.trace])
        if codes is None:
            codes, base = seen, result
        elif seen != codes:
            return None, base
    return codes, base


def robust_target(entry, oscillator):
    for _ in range(40):
        codes, result = trial_codes(entry, oscillator)
        if codes is not None:
            return codes, result
        entry.target_count += 1
    raise AssertionError("no trim target found whose trial codes stand a count error of two")


class TrimOutputs:
    """The trim outputs in every core cycle, sampled at the falling edge."""

    def __init__(self, bench):
        self.bench = bench
        self.ports = [reader(getattr(bench.dut, name)) for name in ("o_trim_coarse", "o_trim_fine", "o_trim_temp")]
        self.released = None
        self.cycles = []

    async def watch(self):
        falling = FallingEdge(self.bench.dut.i_clk)
        while True:
            await falling
            if self.bench.core_in_reset:
                self.released = None
                continue
            cycle = self.bench.cycle
            if self.released is None:
                self.released = cycle
            if cycle - self.released >= RELEASE_CYCLES:
                self.cycles.append((cycle, tuple(port() for port in self.ports)))

    def segments(self):
        """(first cycle, last cycle, codes) of every stretch of constant codes."""
        result = []
        for cycle, codes in self.cycles:
            if result and result[-1][2] == codes and result[-1][1] == cycle - 1:
                result[-1][1] = cycle
            else:
                result.append([cycle, cycle, codes])
        return result

    def around(self, cycle, before=2, after=3):
        return [(seen, codes) for seen, codes in self.cycles if cycle - before <= seen <= cycle + after]


def check_outputs(outputs, trials, passed, runs):
    """Every cycle against the model. The outputs carry the fuse codes, then for each run the
    trial codes of its search in the model's order, starting with the first trial code in the
    cycle after the last fuse-code cycle, and after the run the fuse codes again, or the
    final codes of a passing run."""
    problems = []
    segments = outputs.segments()
    if not segments:
        return ["no cycle of the trim outputs was sampled"]
    for (_, last, _), (first, _, _) in zip(segments, segments[1:]):
        if first != last + 1:
            problems.append(f"cycles {last + 1} to {first - 1} not sampled")

    # every value a fuse code or a trial code of the run in progress, a passed run's codes included
    run = 0
    outside = []
    for index, (first, last, codes) in enumerate(segments):
        if codes != FUSE_CODES and index and segments[index - 1][2] == FUSE_CODES:
            run += 1
        legal = {FUSE_CODES} | set(trials) if 1 <= run <= runs else {FUSE_CODES}
        if codes not in legal:
            outside.append(f"{codes} in cycles {first} to {last} (run {run})")
    if outside:
        problems.append("trim outputs neither fuse codes, trial codes of the run nor passed codes: " + "; ".join(outside[:6]))

    # each start goes straight from the fuse codes to the first trial code, which holds
    # at least through the settle time
    starts = [index for index, (_, _, codes) in enumerate(segments)
              if index and codes != FUSE_CODES and segments[index - 1][2] == FUSE_CODES]
    for number, index in enumerate(starts, 1):
        first, last, codes = segments[index]
        log.info("run %d start, trim outputs by cycle: %s", number, outputs.around(first))
        if codes != FIRST_TRIAL:
            problems.append(
                f"run {number}: the fuse codes {FUSE_CODES} up to cycle {first - 1}, then {codes} in cycles "
                f"{first} to {last} before the first trial code {FIRST_TRIAL}; by cycle {outputs.around(first, 1, 4)}"
            )
        elif last - first + 1 < SETTLE_CYCLES:
            problems.append(f"run {number}: the first trial code {FIRST_TRIAL} held for {last - first + 1} cycles only")
    if len(starts) != runs:
        problems.append(f"{len(starts)} trim starts seen at the outputs, {runs} expected")

    # the whole sequence in the model's order
    wanted = [FUSE_CODES]
    for number in range(runs):
        wanted += trials
        if not passed or number + 1 < runs:
            wanted.append(FUSE_CODES)
    seen = [codes for _, _, codes in segments]
    if seen != wanted:
        position = next((i for i, (a, b) in enumerate(zip(seen, wanted)) if a != b), min(len(seen), len(wanted)))
        if position < len(seen):
            first, last, codes = segments[position]
            problems.append(
                f"trim output sequence departs from the model at cycle {first}: {codes} in cycles {first} to {last}, "
                f"model {wanted[position] if position < len(wanted) else 'no further change'}"
            )
        else:
            problems.append(f"trim outputs stopped at {seen[-1]}, model goes on with {wanted[position:position + 3]}")
    return problems


async def trim_session(dut, seed, entry, runs):
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks(oscillator=False)
    bench.osc.model = trim.Oscillator(**OSCILLATOR)
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = FUSE_CODES
    scenario.trim_table = list(TABLE)
    scenario.add(entry)
    if runs == 1:
        trials, result = robust_target(entry, bench.osc)
    else:
        trials, result = trial_codes(entry, bench.osc)
        assert trials is not None and not result.passed, "the out-of-reach target gives no robust failing search"
    assert trials[0] == FIRST_TRIAL and FUSE_CODES not in trials, f"trial codes {trials}"
    log.info("target %d, model %s after %d windows, trial codes %s", entry.target_count,
             "pass" if result.passed else "fail", result.windows, trials)

    outputs = TrimOutputs(bench)
    await offline.start(bench, scenario)
    cocotb.start_soon(outputs.watch())
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 45_000 * runs)

    problems = check_outputs(outputs, trials, result.passed, runs)
    expected = scenario.expected(bench)
    checks = {0: entry.check(bench.osc, TABLE, FUSE_CODES[2])}
    records, found = await offline.finish_session(bench, scenario, expected, checks)
    problems += found

    final = trials[-1] if result.passed else FUSE_CODES
    status = rec.TRIM_CODES_LAYOUT.unpack(await bench.apb.read(rec.REG_TRIM_STATUS))
    if (status["coarse"], status["fine"], status["temp"]) != final:
        problems.append(f"TRIM_STATUS {status} after the session, expected {final}")
    offline.conclude(bench, problems)
    bench.check()


@cocotb.test(timeout_time=150_000 * CYCLE_NS, timeout_unit="ns")
async def first_run_start(dut):
    """An off-line trim with fuse codes 19, 107, 14: the outputs go from the fuse codes to the
    first trial code 16, 64, 14 in one step and then follow the model's search."""
    entry = TrimEntry(target_count=650, window=WINDOW, reciprocal=RECIPROCAL, tolerance=6, watchdog=64)
    await trim_session(dut, seed=61, entry=entry, runs=1)


@cocotb.test(timeout_time=250_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(end=list(OUT_OF_REACH))
async def retry_start(dut, end):
    """A trim with the retry flag whose target is out of reach: both runs fail. After the
    first the outputs return to the fuse codes, and the retry goes from them to the first trial
    code in one step, without the last trial codes of the failed run."""
    entry = TrimEntry(target_count=OUT_OF_REACH[end], window=WINDOW, reciprocal=RECIPROCAL, tolerance=6,
                      watchdog=64, retry=True)
    await trim_session(dut, seed=62, entry=entry, runs=2)
