import logging

import cocotb

from env import offline
from env.bench import Bench
from env.scenario import LbistEntry, MbistEntry, Scenario
from model import march
from model import records as rec

CYCLE_NS = 2.5
SYNC_CYCLES = 2
OVERHEAD_TARGET = 4
LBIST_PARTITION = 0
LENGTH = 16
PATTERNS = 40
LATENCY_GROUPS = {1: 1, 2: 2, 3: 3}
# The cycles beyond 10N do not depend on the macro size, which the unit test of the engine
# measures at 4,096 words, so the figure at the top level is taken on 1,024 words.
ADDRESS_BITS = 10
WORDS = 1 << ADDRESS_BITS
# the built-in programs of a register file and a TCAM, one macro per read latency
CLASS_GROUPS = {
    4: (rec.MACRO_REGFILE, 10, 1), 5: (rec.MACRO_REGFILE, 10, 2), 6: (rec.MACRO_REGFILE, 10, 3),
    7: (rec.MACRO_TCAM, 8, 1), 8: (rec.MACRO_TCAM, 8, 2), 9: (rec.MACRO_TCAM, 8, 3),
}
CLASS_NAMES = {rec.MACRO_REGFILE: "register file", rec.MACRO_TCAM: "TCAM"}
log = logging.getLogger("cocotb.top")


def figures_scenario():
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=PATTERNS, length=LENGTH, interval_log=3, sig_base=0))
    for group, latency in LATENCY_GROUPS.items():
        scenario.add(MbistEntry(group, first_macro=0, last_macro=0, address_bits=ADDRESS_BITS, column_bits=2, latency=latency, watchdog=128))
    for group, (macro_class, address_bits, latency) in CLASS_GROUPS.items():
        macro = rec.DEFAULT_GROUP_CLASSES.index(macro_class)
        scenario.add(MbistEntry(group, first_macro=macro, last_macro=macro, address_bits=address_bits, column_bits=2,
                                latency=latency, watchdog=128))
    return scenario


def lbist_overhead(bench):
    """Per pattern: cycles from the first strobe of a pattern to the first of the next, less 4L
    shift cycles and the capture handshake (request to capture-done low, plus the synchronizer)."""
    shifts = bench.scan.shift_cycles[LBIST_PARTITION]
    requests = bench.scan.captures[LBIST_PARTITION]
    falls = bench.scan.done_falls[LBIST_PARTITION]
    result = []
    for pattern in range(PATTERNS - 1):
        period = shifts[(pattern + 1) * LENGTH] - shifts[pattern * LENGTH]
        handshake = falls[pattern] - requests[pattern] + SYNC_CYCLES
        result.append((period, handshake, period - 4 * LENGTH - handshake))
    return result


@cocotb.test(timeout_time=120_000 * CYCLE_NS, timeout_unit="ns")
async def measured_figures(dut):
    bench = Bench(dut, seed=51)
    bench.unmeasured_counter_clocks()
    bench.scan.cap_delay = [(2, 2)] * rec.NUM_PARTITIONS
    scenario = figures_scenario()
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    records, problems = await offline.finish_session(bench, scenario, scenario.expected(bench))

    # LBIST overhead beyond shift and capture handshake
    overheads = lbist_overhead(bench)
    worst = max(overhead for _, _, overhead in overheads)
    period, handshake, _ = overheads[len(overheads) // 2]
    log.info(
        "LBIST L=%d: %d cycles per pattern, %d shift, %d handshake, overhead %d (worst %d), target <= %d",
        LENGTH, period, 4 * LENGTH, handshake, period - 4 * LENGTH - handshake, worst, OVERHEAD_TARGET,
    )
    if worst > OVERHEAD_TARGET:
        problems.append(f"LBIST per-pattern overhead {worst} cycles, target {OVERHEAD_TARGET}")

    # March C- on one macro per read latency
    target = march.march_c_minus_budget(WORDS)
    for group, latency in LATENCY_GROUPS.items():
        memory = bench.memory
        cycles = memory.last_access[group] + latency + 1 - memory.first_access[group]
        operations = memory.reads[group] + memory.writes[group]
        log.info(
            "March C- N=%d latency %d: %d cycles from the first access to the last read data, %d operations, target <= %d",
            WORDS, latency, cycles, operations, target,
        )
        if operations != 10 * WORDS:
            problems.append(f"latency {latency}: {operations} operations, March C- has {10 * WORDS}")
        if cycles > target:
            problems.append(f"latency {latency}: March C- took {cycles} cycles, target {target}")

    # built-in register file and TCAM programs, from the first strobe to the last result
    memory = bench.memory
    for entry in scenario.entries[1 + len(LATENCY_GROUPS):]:
        macro_class, address_bits, latency = CLASS_GROUPS[entry.group]
        key = (entry.group, entry.first_macro)
        test = entry.march_test()
        operations = march.macro_cycles(test, macro_class)
        target = march.cycle_bound(test, macro_class)
        cycles = memory.macro_last_result[key] + 1 - memory.macro_first[key]
        log.info(
            "%s N=%d W=%d latency %d: %d cycles from the first strobe to the last result, %d operation cycles, "
            "target <= %d",
            CLASS_NAMES[macro_class], 1 << address_bits, entry.data_width, latency, cycles, operations, target,
        )
        if cycles > target:
            problems.append(f"{CLASS_NAMES[macro_class]} at latency {latency}: {cycles} cycles, target {target}")
    offline.conclude(bench, problems)
