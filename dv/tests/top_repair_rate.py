import logging

import cocotb
from cocotb.triggers import First, RisingEdge, Timer

from env import offline
from env.bench import Bench
from env.scenario import MbistEntry, Scenario
from model import bira, march
from model import records as rec

CYCLE_NS = 2.5
GROUP = 9
BIT = 77
WORDS = 4096
COLUMN_BITS = 2
LATENCY = 1
WRITE_ALLOWANCE = 16
# the two runs of a repaired test are separated by the chain shift
RUN_GAP = 256
log = logging.getLogger("cocotb.top")


async def session_done(bench, limit):
    """Waits for the session-done interrupt, which offline.start enables, then reads the session
    state once; returns the cycle it was seen idle."""
    if not bench.lines.level("o_irq"):
        await First(RisingEdge(bench.dut.o_irq), Timer(limit * CYCLE_NS, "ns"))
    return await offline.wait_idle(bench, limit)


def split_runs(cycles):
    runs = [[cycles[0]]]
    for cycle in cycles[1:]:
        if cycle - runs[-1][-1] > RUN_GAP:
            runs.append([])
        runs[-1].append(cycle)
    return runs


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def stuck_column_at_line_rate(dut):
    """March C- with repair on a 4,096-word macro with a stuck-at-0 column."""
    bench = Bench(dut, seed=61)
    bench.unmeasured_counter_clocks()
    entry = MbistEntry(
        GROUP,
        first_macro=0,
        last_macro=0,
        address_bits=12,
        column_bits=COLUMN_BITS,
        latency=LATENCY,
        repair=True,
        watchdog=512,
        faults={0: [march.stuck_at(address, BIT, 0) for address in range(WORDS)]},
    )
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.add(entry)

    # accesses of the group, cycle by cycle
    accesses = []
    memory_sample = bench.memory.sample

    def sample(s):
        if s.mem_en >> GROUP & 1:
            accesses.append(s.cycle)
        memory_sample(s)

    bench.memory.sample = sample

    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await session_done(bench, 300_000)
    records, problems = await offline.finish_session(bench, scenario, scenario.expected(bench))

    outcome = entry.outcome(scenario, rec.DEFAULT_BUILD)
    first_run = outcome["run_results"][0]
    writes = len(bira.cam_writes(rec.Repair.empty(), first_run.run.failures_of(0), COLUMN_BITS))
    target = march.march_c_minus_budget(WORDS)
    runs = split_runs(accesses) if accesses else []
    if len(runs) != 2:
        problems.append(f"{len(runs)} runs seen at the memory ports, the model has 2")
    for number, run in enumerate(runs):
        allowance = WRITE_ALLOWANCE * writes if number == 0 else 0
        cycles = run[-1] + LATENCY + 1 - run[0]
        log.info(
            "run %d: %d accesses, %d cycles from the first access to the last read data, "
            "%d CAM writes, target %d (10N + %d)",
            number + 1, len(run), cycles, writes if number == 0 else 0, target + allowance, 32 + allowance,
        )
        if len(run) != 10 * WORDS:
            problems.append(f"run {number + 1}: {len(run)} accesses, March C- has {10 * WORDS}")
        if cycles > target + allowance:
            problems.append(f"run {number + 1}: {cycles} cycles, target {target + allowance}")

    # the repair the model allocates is in the collar
    want = first_run.repairs.get(0)
    repaired = bench.memory.active[GROUP][0]
    if want is None or want.used_columns() != [BIT]:
        problems.append(f"the model does not repair column {BIT}: {want}")
    elif (repaired.rows, repaired.columns) != (want.rows, want.columns):
        problems.append(f"collar holds {repaired}, model repair {want}")
    if outcome["status"] != rec.STATUS_RETRIED:
        problems.append(f"model status {outcome['status']}, a verified repair retries")
    offline.conclude(bench, problems)
