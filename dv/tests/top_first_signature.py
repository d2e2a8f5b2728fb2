import logging

import cocotb

from env.corner_models import SignalLog
from env.corner_session import corner_bench, finish_offline, start
from env.scenario import LbistEntry, Scenario
from model import records as rec

CYCLE_NS = 2.5
LENGTH = 1
INTERVAL_LOG = 3
FAULTY_PARTITION = 11
# the synchronizer of the asynchronous handshake inputs
SYNC_CYCLES = 2
log = logging.getLogger("cocotb.first_signature")


def detected_fault(entry, scenario):
    """The first stuck-at fault of the partition's single flop column that the model fails."""
    for chain in range(rec.NUM_CHAINS):
        for value in (0, 1):
            entry.faults = ((chain, 0, value),)
            done, _, _ = entry.outcome(scenario)
            if done == rec.DONE_FAIL:
                return entry.faults
    raise AssertionError(f"no single stuck-at fault of partition {entry.partition} fails in the model")


def pattern_overheads(bench, signals, partition, patterns, select_seen, complete=True):
    """Overhead of every pattern beyond 4L and the capture handshake, split into the patterns
    whose capture had to wait for the clock select and the others. A run that ends at an early
    mismatch (complete=False) is measured over the patterns followed by a strobe."""
    shifts = bench.scan.shift_cycles[partition]
    captures = bench.scan.captures[partition]
    done_falls = signals.edges("i_cap_done", partition, 0)
    run = len(captures) if not complete and len(captures) <= patterns else patterns
    strobes = {(run + 1) * LENGTH} if complete else {run * LENGTH, (run + 1) * LENGTH}
    if len(shifts) not in strobes or len(captures) != run or len(done_falls) != run:
        return None, f"partition {partition}: {len(shifts)} strobes, {len(captures)} captures, " \
                     f"{len(done_falls)} capture-done falls"
    free = []
    waited = []
    for pattern in range(len(shifts) // LENGTH - 1):
        period = shifts[(pattern + 1) * LENGTH] - shifts[pattern * LENGTH]
        handshake = done_falls[pattern] + SYNC_CYCLES - captures[pattern]
        ready = shifts[(pattern + 1) * LENGTH - 1] + 4
        if select_seen is not None and select_seen + SYNC_CYCLES > ready:
            wait = select_seen + SYNC_CYCLES - ready
            waited.append(period - 4 * LENGTH - handshake - wait)
        else:
            free.append(period - 4 * LENGTH - handshake)
    return (free, waited), None


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(at_speed=[True, False], patterns=[1, 9])
async def first_signature_all_partitions(dut, at_speed, patterns):
    """LBIST on all sixteen partitions with chain length 1 and 2^k = 8, so that the first
    interval compare comes about 12 cycles after a start. At speed, the clock-select
    acknowledge releases every first capture in the same cycle. With 1 pattern the only interval
    is the partial first one, with 9 a single response follows a full interval. Every record
    matches the model, one partition with a detected stuck-at fault included, and the overhead
    per pattern stays within four cycles."""
    assert LENGTH << INTERVAL_LOG == 8 and patterns % (1 << INTERVAL_LOG) == 1
    bench = corner_bench(dut, seed=47 + patterns + 2 * at_speed)
    bench.unmeasured_counter_clocks()
    # capture-done in the cycle after each request edge, for the earliest compare the controller allows
    bench.scan.cap_delay = [(0, 0)] * rec.NUM_PARTITIONS
    scenario = Scenario()
    intervals = -(-patterns >> INTERVAL_LOG)
    for partition in range(rec.NUM_PARTITIONS):
        scenario.add(
            LbistEntry(
                partition,
                seed=0x2545_F491_4F6C_DD1D ^ (partition << 44),
                patterns=patterns,
                length=LENGTH,
                interval_log=INTERVAL_LOG,
                sig_base=partition * intervals,
                at_speed=at_speed,
            )
        )
    faults = detected_fault(scenario.entries[FAULTY_PARTITION], scenario)
    expected = {index: entry.expect(index, scenario) for index, entry in enumerate(scenario.entries)}
    failing = [index for index, record in expected.items() if record.status != rec.STATUS_PASS]
    assert failing == [FAULTY_PARTITION], f"the model fails entries {failing}"
    log.info("partition %d stuck-at %s, expected %s", FAULTY_PARTITION, faults, expected[FAULTY_PARTITION])

    await start(bench, scenario)
    signals = SignalLog(bench, ("i_cap_done", "o_scan_en", "i_clk_sel_ack", "o_clk_sel_req")).start()
    _, problems = await finish_offline(bench, scenario, expected)

    select_rises = signals.edges("i_clk_sel_ack", 0, 1)
    if at_speed and len(select_rises) != 1:
        problems.append(f"clock-select acknowledge rose at {select_rises}, expected once")
    if not at_speed and (select_rises or signals.edges("o_clk_sel_req", 0, 1)):
        problems.append("clock select requested without an at-speed test")
    select_seen = select_rises[0] if at_speed and select_rises else None

    free = []
    waited = []
    ends = []
    for partition in range(rec.NUM_PARTITIONS):
        complete = expected[partition].status == rec.STATUS_PASS
        overheads, problem = pattern_overheads(bench, signals, partition, patterns, select_seen, complete)
        if problem:
            problems.append(problem)
            continue
        free += [(value, partition) for value in overheads[0]]
        waited += [(value, partition) for value in overheads[1]]

        # the test ends at the fall of scan enable after the final unload
        last_shift = bench.scan.shift_cycles[partition][-1]
        falls = signals.edges("o_scan_en", partition, 0, last_shift)
        if not falls:
            problems.append(f"partition {partition}: scan enable still high after the final unload")
        elif complete:
            ends.append((falls[0] - last_shift, partition))
        if at_speed:
            early = [cycle for cycle in bench.scan.captures[partition] if cycle < select_rises[0]]
            if early:
                problems.append(f"partition {partition}: captures at {early} before the acknowledge")

    if at_speed and select_seen is not None:
        firsts = sorted(bench.scan.captures[partition][0] for partition in range(rec.NUM_PARTITIONS)
                        if bench.scan.captures[partition])
        log.info("acknowledge seen at %d, first captures from %d to %d", select_seen, firsts[0], firsts[-1])
        if firsts[-1] - firsts[0] > 1:
            problems.append(f"first captures spread over cycles {firsts[0]} to {firsts[-1]}, not started together")
    # a compare that waited for its signature ends its test later than the others
    if ends:
        log.info("final unload to end of test: %s cycles by partition", sorted(ends))
        if min(ends)[0] != max(ends)[0]:
            problems.append(f"tests end from {min(ends)[0]} to {max(ends)[0]} cycles after their final unload: "
                            f"{sorted(ends)}")
    if waited:
        log.info("patterns that waited for the clock select, overhead counted from the acknowledge: %s",
                 sorted(set(value for value, _ in waited)))
    if free:
        values = sorted(value for value, _ in free)
        log.info("overhead per pattern beyond 4L and the capture handshake: min %d, max %d, mean %.2f over %d "
                 "patterns", values[0], values[-1], sum(values) / len(values), len(values))
        worst = max(free)
        if worst[0] > 4:
            problems.append(f"overhead of {worst[0]} cycles at partition {worst[1]}, target 4")
    elif not at_speed:
        problems.append("no pattern overhead measured")
    assert not problems, "\n  ".join(problems)
    bench.check()
