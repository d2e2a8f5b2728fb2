import logging
import random

import cocotb

from env import builds, dump_check, offline
from env.bench import Bench
from env.corner_session import finish_offline
from env.scan import OVERHEAD_TARGET
from model import dump, lbist
from model import records as rec

BUILD = builds.current()
CYCLE_NS = 2.5
BOOT_LIMIT = 20_000
log = logging.getLogger("cocotb.dump")


def affected_chains(entry, scenario):
    """Chains whose raw words differ from the fault-free partition in any response."""
    faulty = lbist.raw_responses(entry.partition_model(), entry.test(scenario))
    good = entry.good_responses(scenario)
    differ = 0
    for pattern, words in faulty.items():
        for word, want in zip(words, good[pattern]):
            differ |= word ^ want
    return [chain for chain in range(rec.NUM_CHAINS) if differ >> chain & 1]


def stuck_cell_problems(expected, chain, value):
    """A stuck-at on the last flop of a chain forces every word that chain shifts out, so each
    dumped word must show the stuck value in the chain's bit."""
    problems = []
    seen = [(word >> chain) & 1 for word in expected.words]
    if set(seen) != {value}:
        problems.append(f"chain {chain} bits of the model's dump words {seen}, stuck value {value}")
    if not any(chains >> chain & 1 for _, chains in expected.failing_words()):
        problems.append(f"chain {chain} never differs from the fault-free response in the dump")
    return problems


def memory_cell_problems(bench, expected, chain, value):
    plan = expected.plan
    words = dump.read_words(bench.axi_write.read, plan.word_address(0), len(expected.words))
    wrong = [index for index, word in enumerate(words) if (word >> chain) & 1 != value]
    if wrong:
        return [f"words {wrong[:8]} in memory do not show chain {chain} stuck at {value}"]
    return []


@cocotb.test(timeout_time=150_000 * CYCLE_NS, timeout_unit="ns")
async def stuck_at_complete(dut):
    """A stuck-at on the scan-out flop of one chain, with range masks over the chains it reaches
    in the first two intervals, so that run 1 fails in interval 2 and the retry dumps patterns
    8 to 11. One chain it reaches is also X-masked, which the raw words must still show. The
    record, the dump region (every header field and every word bit for bit), the bursts, the
    registers, the buffer walk and the timing of the session end are compared with the model,
    and the words in memory with the scan-out words the partition's ports carried. With a
    slave that never waits, the dumping run keeps the per-pattern overhead limit."""
    bench = Bench(dut, seed=71, build=BUILD)
    bench.unmeasured_counter_clocks()
    rng = random.Random("stuck at complete")
    partition = 5
    length = 16
    chain = rng.randrange(rec.NUM_CHAINS)
    value = rng.randrange(2)
    config = {"base": 0x4000_0000, "size": 0x1_0000, "limit": rec.MAX_DUMP_LIMIT, "timeout": 0x400}
    scenario = dump_check.DumpScenario(BUILD, dump_buffer=config, reset_policy=rec.POLICY_ALWAYS << (2 * partition))
    entry = dump_check.DumpEntry(partition, seed=0x5DEE_CE66_D1CE_4E5B, patterns=22, length=length, interval_log=2,
                                 faults=((chain, length - 1, value),))
    scenario.add(entry)

    reached = affected_chains(entry, scenario)
    assert chain in reached and len(reached) <= rec.RANGE_ENTRIES, f"stuck-at reaches chains {reached}"
    for index, other in enumerate(reached):
        scenario.ranges[index] = rec.pack_range(first=0, last=7, chain=other, partition=partition)
    others = [other for other in reached if other != chain]
    if others:
        scenario.xmasks[partition] = 1 << others[0]

    unit = dump.DumpUnit(scenario.dump_config())
    expected = dump_check.predict(0, entry, scenario, unit)
    first, _ = entry.runs(scenario)
    log.info("stuck-at chain %d value %d reaches %s; run 1 fails in interval %d; dump %s, %d words, plan %s", chain,
             value, reached, first.interval, dump.status_name(expected.status), len(expected.words), expected.plan)
    assert first.interval == 2 and expected.status == dump.DUMP_COMPLETE, "the model does not fail in interval 2"
    assert expected.plan.words_taken == 4 * length
    problems = stuck_cell_problems(expected, chain, value)
    if others:
        if not any(chains >> others[0] & 1 for _, chains in expected.failing_words()):
            problems.append(f"X-masked chain {others[0]} does not differ in the model's dump words")
    assert not problems, problems
    assert scenario.boot().valid, "the model rejects the image"

    bench.scan.record_words(partition)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, BOOT_LIMIT)
    _, problems = await finish_offline(bench, scenario, {0: expected.record}, limit=60_000)
    problems += dump_check.memory_problems(bench, expected)
    problems += dump_check.port_word_problems(bench, expected, scenario)
    overheads = dump_check.held_overheads(bench, entry, scenario)
    log.info("dumping run: overhead per pattern %s", [value for value, _, _ in overheads])
    # the run may capture pattern 12 before its verdict stops it, so 11 or 12 overheads are measured
    if len(overheads) < 11 or any(value > OVERHEAD_TARGET for value, _, _ in overheads):
        problems.append(f"dumping run with a slave that never waits: overheads {overheads}, at most "
                        f"{OVERHEAD_TARGET} expected over at least 11 patterns")
    problems += memory_cell_problems(bench, expected, chain, value)
    problems += dump_check.burst_problems(bench, expected)
    problems += await dump_check.register_problems(bench, unit)
    problems += dump_check.walk_problems(bench, unit, [expected])
    problems += dump_check.session_end_problems(bench)
    if len(bench.axi_write.bursts) != len(expected.plan.bursts()):
        problems.append(f"{len(bench.axi_write.bursts)} bursts in the session, {len(expected.plan.bursts())} "
                        f"expected")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=150_000 * CYCLE_NS, timeout_unit="ns")
async def no_dump_taken(dut):
    """Dump runs that write nothing: a failing test with the dump flag while DUMP_SIZE keeps its
    reset value 0 (status none), a passing test with the flag, and a failing test with retry
    and without the flag. No burst is addressed and the dump registers keep their reset
    values."""
    bench = Bench(dut, seed=72, build=BUILD)
    bench.unmeasured_counter_clocks()
    scenario = dump_check.DumpScenario(BUILD)
    faulty = dump_check.DumpEntry(2, seed=0x1F83_D9AB_FB41_BD6B, patterns=9, length=4, interval_log=1,
                                  faults=((33, 3, 1),))
    passing = dump_check.DumpEntry(7, seed=0x5BE0_CD19_137E_2179, patterns=9, length=4, interval_log=1,
                                   sig_base=faulty.intervals)
    plain = dump_check.DumpEntry(11, seed=0x428A_2F98_7137_4491, patterns=9, length=4, interval_log=1, dump=False,
                                 sig_base=2 * faulty.intervals, faults=((90, 1, 0),))
    for entry in (faulty, passing, plain):
        scenario.add(entry)
    assert scenario.boot().valid and scenario.dump_config() == rec.DUMP_CONFIG_RESET

    unit = dump.DumpUnit(scenario.dump_config())
    expected = {index: dump_check.predict(index, entry, scenario, unit) for index, entry in enumerate(scenario.entries)}
    statuses = [(item.record.status, item.status) for item in expected.values()]
    assert statuses == [(rec.STATUS_FAIL, dump.DUMP_NONE), (rec.STATUS_PASS, dump.DUMP_NONE),
                        (rec.STATUS_FAIL, dump.DUMP_NONE)], statuses

    await offline.start(bench, scenario)
    await offline.wait_boot(bench, BOOT_LIMIT)
    _, problems = await finish_offline(bench, scenario, {index: item.record for index, item in expected.items()},
                                       limit=60_000)
    problems += await dump_check.register_problems(bench, unit)
    if bench.axi_write.bursts:
        problems.append(f"{len(bench.axi_write.bursts)} bursts without a dump, first at "
                        f"{bench.axi_write.bursts[0].address:#x}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def buffer_end(dut):
    """Three failing dump tests on one partition fill a 1 KB buffer under random backpressure on
    all three write channels: a complete dump, one clipped at the end of the buffer
    (truncated, 16 of its 32 words), and one that finds the buffer full (truncated, sequence
    number 2, nothing written). The walk from DUMP_BASE finds the two regions, and DUMP_PTR
    ends at DUMP_SIZE."""
    bench = Bench(dut, seed=73, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = {"base": 0x0012_3400, "size": 0x400, "limit": 100, "timeout": 0x400}
    scenario = dump_check.DumpScenario(BUILD, dump_buffer=config)
    seeds = (0x9B05_688C_2B3E_6C1F, 0x1F83_D9AB_5BE0_CD19, 0xCBBB_9D5D_C105_9ED8)
    for number, seed in enumerate(seeds):
        scenario.add(dump_check.DumpEntry(9, seed=seed, patterns=16, length=8, interval_log=2, sig_base=4 * number,
                                          faults=((100, 6, 0),)))

    unit = dump.DumpUnit(scenario.dump_config())
    expected = [dump_check.predict(index, entry, scenario, unit) for index, entry in enumerate(scenario.entries)]
    shapes = [(item.status, item.plan.seq, item.plan.region_length, len(item.words)) for item in expected]
    log.info("dumps (status, sequence, region length, words): %s", shapes)
    assert shapes == [(dump.DUMP_COMPLETE, 0, 640, 32), (dump.DUMP_TRUNCATED, 1, 384, 16),
                      (dump.DUMP_TRUNCATED, 2, 0, 0)], shapes
    assert unit.ptr == config["size"] and unit.next_seq == 3

    bench.axi_write.backpressure(aw=0.3, w=0.3, b=0.3)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, BOOT_LIMIT)
    _, problems = await finish_offline(bench, scenario, {item.index: item.record for item in expected},
                                       limit=80_000)
    for item in expected:
        problems += dump_check.memory_problems(bench, item)
        problems += dump_check.burst_problems(bench, item)
    problems += await dump_check.register_problems(bench, unit)
    problems += dump_check.walk_problems(bench, unit, expected)
    problems += dump_check.session_end_problems(bench)
    planned = sum(len(item.plan.bursts()) for item in expected)
    if len(bench.axi_write.bursts) != planned:
        problems.append(f"{len(bench.axi_write.bursts)} bursts in the session, {planned} expected")
    offline.conclude(bench, problems)
