import logging
import random
from dataclasses import replace

import cocotb

from env import builds, bootcheck, dump_check, offline
from env.bench import Bench
from env.corner_models import SignalLog
from env.corner_session import clear_faults, finish_offline, run_online, start
from env.dump_check import DumpEntry, DumpScenario
from env.scenario import MbistEntry, TraceEntry
from env.seeds import random_seeds
from env.scoreboard import compare
from model import dump, image, lbist
from model import records as rec

BUILD = builds.current()
CYCLE_NS = 2.5
BOOT_LIMIT = 30_000
SESSION_LIMIT = 80_000
BASE = 0x2000_0000
FILL = 0xA5
log = logging.getLogger("cocotb.dump_content")

TABLE = (
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0011),
    rec.CaptureProc(0b0001, True),
    rec.CaptureProc(0b0011, True),
    rec.CaptureProc(0b0101),
    rec.CaptureProc(0b0101, True),
    rec.CaptureProc(0b0011),
    rec.CaptureProc(0b0110, True),
)
# first entry and entries used minus one
LOC = (0, 1)
LOS = (2, 1)
MIXED = (0, 3)
LOS_ONLY = (2, 0)


def buffer(size=0x1_0000, limit=rec.MAX_DUMP_LIMIT, timeout=0x400, base=BASE):
    return {"base": base, "size": size, "limit": limit, "timeout": timeout}


def scenario_of(dump_buffer, seeds=(), **header):
    """Tests run one at a time (budget 1, weight 1), so every dump run starts after the dump
    before it has ended."""
    header.setdefault("budget", 1)
    scenario = DumpScenario(BUILD, dump_buffer=dump_buffer, seeds=seeds, **header)
    scenario.capture_table = TABLE
    return scenario


def add(scenario, entry):
    entry.sig_base = sum(other.intervals for other in scenario.entries)
    return scenario.add(entry)


def find_fault(entry, scenario, kind, interval=None, seed=0):
    """A stuck-at (chain, flop, value) or transition (chain, flop, rising) fault that fails the
    entry's first run in the model, first in the given interval (-1 for the last) when one is
    given. Faults are tried in a shuffled order, so the fault is not always on chain 0."""
    test = entry.test(scenario)
    signatures = entry.signatures(scenario)
    clean = entry.partition_model(faulty=False)
    wanted = None if interval is None else interval % test.intervals
    candidates = [(chain, flop, value) for chain in range(rec.NUM_CHAINS) for flop in range(entry.length)
                  for value in (0, 1)]
    random.Random(seed).shuffle(candidates)
    for chain, flop, value in candidates:
        model = clean.copy()
        if kind == "stuck":
            model.inject(chain, flop, value)
        else:
            model.inject_transition(chain, flop, bool(value))
        run = lbist.run_lbist(model, test, expected=signatures)
        if not run.passed and (wanted is None or run.interval == wanted):
            fault = (chain, flop, value) if kind == "stuck" else (chain, flop, bool(value))
            if kind == "stuck":
                entry.faults = (fault,)
            else:
                entry.transitions = (fault,)
            return fault
    raise AssertionError(f"the model finds no {kind} fault of partition {entry.partition} failing in interval {wanted}")


def predict_all(scenario, unit=None):
    """Expectations of every entry in schedule order, with one dump unit across them."""
    unit = unit or dump.DumpUnit(scenario.dump_config())
    expected = [dump_check.predict(index, entry, scenario, unit) for index, entry in enumerate(scenario.entries)]
    for item in expected:
        plan = item.plan
        log.info("entry %d: record %s; dump %s%s", item.index, item.record.describe(), dump.status_name(item.status),
                 f", seq {plan.seq} at {plan.address:#x} length {plan.region_length}, {len(item.words)} words of "
                 f"patterns {plan.first} to {plan.first + plan.count - 1}" if plan else "")
    return unit, expected


def model_cell_problems(item, chain, flop):
    """The model's own dump of a faulty partition shows the failing cell against the fault-free
    response: word L - 1 - flop of some covered pattern differs in the chain's bit."""
    length = item.plan.length
    position = length - 1 - flop
    hits = [index // length for index, chains in item.failing_words() if index % length == position
            and chains >> chain & 1]
    if not hits:
        return [f"entry {item.index}: the model's dump never shows chain {chain} flop {flop} against the fault-free "
                f"response"]
    return []


def cell_problems(bench, item, chain, flop):
    """The words in memory show the failing cell: word L - 1 - flop of a covered pattern differs
    from the fault-free response in the chain's bit."""
    plan = item.plan
    length = plan.length
    words = dump.read_words(bench.axi_write.read, plan.word_address(0), len(item.words))
    position = length - 1 - flop
    hits = [plan.first + index // length for index, (word, good) in enumerate(zip(words, item.good))
            if index % length == position and (word ^ good) >> chain & 1]
    log.info("entry %d: chain %d flop %d differs from the fault-free response in patterns %s", item.index, chain,
             flop, hits)
    if not hits:
        return [f"entry {item.index}: no dumped word shows chain {chain} flop {flop} differing from the fault-free "
                f"response"]
    return []


def fill_buffer(bench, config):
    """Stale bytes over the buffer and one slot past it, so that bytes a dump must not write
    can be told apart from zeros."""
    bench.axi_write.write(config["base"], bytes([FILL]) * (config["size"] + dump.HEADER_SLOT))


def untouched_problems(bench, config, expected):
    """The bytes of the buffer that no dump wrote still hold the fill: the 96 bytes after each
    header, the region's tail past the words written, and the rest of the buffer."""
    written = set()
    for item in expected:
        if item.plan is None or item.plan.full:
            continue
        for address in item.image():
            written.update(range(address, address + dump.BEAT_BYTES))
    data = bench.axi_write.read(config["base"], config["size"] + dump.HEADER_SLOT)
    wrong = [config["base"] + offset for offset, value in enumerate(data)
             if config["base"] + offset not in written and value != FILL]
    if wrong:
        return [f"{len(wrong)} bytes outside the dumped words and headers changed, first at {wrong[0]:#x}"]
    return []


def dump_problems(bench, unit, expected, config=None):
    """Every dump region and burst, the bursts of the session, the registers and the buffer
    walk against the model."""
    problems = []
    for item in expected:
        problems += dump_check.memory_problems(bench, item)
        problems += dump_check.burst_problems(bench, item)
    wanted = sum(len(item.plan.bursts()) for item in expected if item.plan is not None)
    if len(bench.axi_write.bursts) != wanted:
        problems.append(f"{len(bench.axi_write.bursts)} bursts in the session, the model gives {wanted}")
    problems += dump_check.walk_problems(bench, unit, expected)
    problems += dump_check.session_end_problems(bench)
    if config is not None:
        problems += untouched_problems(bench, config, expected)
    return problems


async def run_offline(bench, scenario, expected):
    """Boot, the off-line session and its checks; returns the problems."""
    assert scenario.boot().valid, f"the model rejects the image, boot status {scenario.boot().boot_status():#x}"
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, BOOT_LIMIT)
    records = {item.index: item.record for item in expected}
    _, problems = await finish_offline(bench, scenario, records, limit=SESSION_LIMIT)
    return problems


def run_starts(bench, partition):
    """Cycles in which the LBIST runs of a partition began, as the port monitors saw them."""
    return [run.start for run in bench.monitors.runs if run.kind == rec.KIND_LBIST and run.target == partition]


# failing cells


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def failing_cells(dut):
    """A stuck-at fault inside a chain and a slow-to-rise or slow-to-fall fault under an
    at-speed launch-on-capture pulse pair, each on a partition of its own. Both first runs
    fail, both retries dump their interval, and the words in memory show the failing chain and
    flop against the fault-free response. Regions follow each other in the buffer."""
    bench = Bench(dut, seed=81, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer()
    scenario = scenario_of(config)
    stuck = DumpEntry(3, seed=0x243F_6A88_85A3_08D3, patterns=12, length=6, interval_log=2, capture_first=0,
                      capture_count=0)
    slow = DumpEntry(9, seed=0x1319_8A2E_0370_7344, patterns=12, length=6, interval_log=2, at_speed=True,
                     capture_first=1, capture_count=0)
    add(scenario, stuck)
    add(scenario, slow)
    # a flop away from the scan-out end, so the cell's word is not the first of the response
    for attempt in range(16):
        cell = find_fault(stuck, scenario, "stuck", seed=attempt)
        if 0 < cell[1] < stuck.length - 1:
            break
    transition = find_fault(slow, scenario, "transition", seed=7)
    unit, expected = predict_all(scenario)
    log.info("stuck-at %s, transition %s", cell, transition)

    problems = []
    for item, (chain, flop, _) in zip(expected, (cell, transition)):
        assert item.status == dump.DUMP_COMPLETE, f"entry {item.index}: model dump {dump.status_name(item.status)}"
        problems += model_cell_problems(item, chain, flop)
    assert not problems, problems

    fill_buffer(bench, config)
    for entry in scenario.entries:
        bench.scan.record_words(entry.partition)
    problems = await run_offline(bench, scenario, expected)
    problems += dump_problems(bench, unit, expected, config)
    for item, (chain, flop, _) in zip(expected, (cell, transition)):
        problems += dump_check.port_word_problems(bench, item, scenario)
        problems += cell_problems(bench, item, chain, flop)
    problems += await dump_check.register_problems(bench, unit)
    offline.conclude(bench, problems)


# capture procedures and reseeding


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def capture_modes_reseeded(dut):
    """Three at-speed LBISTs whose N pseudo-random patterns are followed by top-up patterns from
    seed records: launch-on-capture only, launch-on-shift only, and a mix of both. Each fails in
    its one interval, which takes in the reseeded patterns, and each retry dumps it. The word
    of a launch shift ends the previous response."""
    bench = Bench(dut, seed=82, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer()
    seeds = random_seeds(random.Random("capture modes"), 8)
    scenario = scenario_of(config, seeds=seeds)
    modes = {"launch-on-capture": (4, LOC), "launch-on-shift": (10, LOS), "mixed": (13, MIXED)}
    entries = {}
    for number, (name, (partition, (first, count))) in enumerate(modes.items()):
        entry = DumpEntry(partition, seed=0xA409_3822_299F_31D0 ^ number << 44, patterns=4, length=4, interval_log=3,
                          at_speed=True, capture_first=first, capture_count=count, seed_base=2 * number,
                          seed_count=2, seed_period_log=1)
        add(scenario, entry)
        entries[name] = entry
        fault = find_fault(entry, scenario, "stuck", seed=number)
        log.info("%s: stuck-at %s, T %d, reloads at shifts %s", name, fault, entry.total_patterns,
                 sorted(entry.reloads(scenario)))
    unit, expected = predict_all(scenario)
    for item in expected:
        assert item.status == dump.DUMP_COMPLETE and item.plan.count == item.entry.total_patterns, \
            f"entry {item.index}: model dump {dump.status_name(item.status)} of {item.plan and item.plan.count}"
    los = entries["launch-on-shift"]
    assert all(proc.los for proc in los.procedures(scenario))

    fill_buffer(bench, config)
    for entry in scenario.entries:
        bench.scan.record_words(entry.partition)
    problems = await run_offline(bench, scenario, expected)
    problems += dump_problems(bench, unit, expected, config)
    for item in expected:
        problems += dump_check.port_word_problems(bench, item, scenario)
    problems += await dump_check.register_problems(bench, unit)
    seen = [proc for procs in bench.scan.capture_procs for proc in procs]
    if not any(los for _, los in seen) or all(los for _, los in seen):
        problems.append(f"capture requests {sorted(set(seen))} lack one of the two launch modes")
    offline.conclude(bench, problems)


# intervals and limits


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def partial_last_interval(dut):
    """T = 10 with intervals of 4 patterns, so the last interval holds patterns 8 and 9. A
    transition fault first seen there makes the retry dump two patterns, the second of them
    unloaded by the final unload."""
    bench = Bench(dut, seed=83, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer()
    scenario = scenario_of(config)
    entry = DumpEntry(7, seed=0x082E_FA98_EC4E_6C89, patterns=10, length=4, interval_log=2, at_speed=True,
                      capture_first=1, capture_count=0)
    add(scenario, entry)
    fault = find_fault(entry, scenario, "transition", interval=-1, seed=3)
    unit, expected = predict_all(scenario)
    item = expected[0]
    log.info("transition %s fails interval %d", fault, entry.runs(scenario)[0].interval)
    assert item.status == dump.DUMP_COMPLETE and (item.plan.first, item.plan.count) == (8, 2), item.plan
    assert model_cell_problems(item, fault[0], fault[1]) == []

    fill_buffer(bench, config)
    problems = await run_offline(bench, scenario, expected)
    problems += dump_problems(bench, unit, expected, config)
    problems += cell_problems(bench, item, fault[0], fault[1])
    problems += await dump_check.register_problems(bench, unit)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def pattern_limit(dut):
    """DUMP_LIMIT 3 from the dump buffer record. A failing interval of 8 patterns is cut to 3
    (truncated, 3 patterns and 12 words in the header, a short last burst). A failing last
    interval of 2 patterns stays below the limit and is complete."""
    bench = Bench(dut, seed=84, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer(limit=3)
    scenario = scenario_of(config)
    cut = DumpEntry(2, seed=0x4528_21E6_38D0_1377, patterns=8, length=4, interval_log=3)
    whole = DumpEntry(12, seed=0xBE54_66CF_34E9_0C6C, patterns=10, length=4, interval_log=3, at_speed=True,
                      capture_first=1, capture_count=0)
    add(scenario, cut)
    add(scenario, whole)
    find_fault(cut, scenario, "stuck", seed=1)
    find_fault(whole, scenario, "transition", interval=-1, seed=2)
    unit, expected = predict_all(scenario)
    first, second = expected
    assert first.status == dump.DUMP_TRUNCATED and first.plan.count == 3 and len(first.words) == 12, first.plan
    assert second.status == dump.DUMP_COMPLETE and second.plan.count == 2, second.plan

    fill_buffer(bench, config)
    problems = await run_offline(bench, scenario, expected)
    problems += dump_problems(bench, unit, expected, config)
    header = dump.read_header(bench.axi_write.read, first.plan.address)
    if (header["status"], header["patterns_written"], header["words_written"]) != (dump.DUMP_TRUNCATED, 3, 12):
        problems.append(f"header of the cut dump: status {header['status']}, {header['patterns_written']} patterns, "
                        f"{header['words_written']} words; truncated, 3 and 12 expected")
    problems += await dump_check.register_problems(bench, unit)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def full_buffer(dut):
    """A buffer of 768 bytes: a first region of 384 bytes, a second region clipped at the end of
    the buffer to 16 of its 32 words (truncated), and a third dump that finds no room (truncated,
    sequence number taken, nothing written, DUMP_PTR left at DUMP_SIZE)."""
    bench = Bench(dut, seed=85, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer(size=768)
    scenario = scenario_of(config)
    shapes = ((1, 2, 0x3C6E_F372_FE94_F82B), (5, 3, 0xA54F_F53A_5F1D_36F1), (14, 2, 0x510E_527F_ADE6_82D1))
    for number, (partition, interval_log, seed) in enumerate(shapes):
        entry = DumpEntry(partition, seed=seed, patterns=1 << interval_log, length=4, interval_log=interval_log)
        add(scenario, entry)
        find_fault(entry, scenario, "stuck", seed=10 + number)
    unit, expected = predict_all(scenario)
    first, clipped, full = expected
    assert first.status == dump.DUMP_COMPLETE and first.plan.region_length == 384
    assert clipped.status == dump.DUMP_TRUNCATED and clipped.plan.region_length == 384 and len(clipped.words) == 16
    assert full.status == dump.DUMP_TRUNCATED and full.plan.full and unit.ptr == 768 and unit.next_seq == 3

    fill_buffer(bench, config)
    problems = await run_offline(bench, scenario, expected)
    problems += dump_problems(bench, unit, expected, config)
    late = [burst.number for burst in bench.axi_write.bursts if burst.aw_cycle >= min(run_starts(bench, 14) or [0])]
    if late:
        problems.append(f"bursts {late} addressed after the dump into the full buffer started")
    problems += await dump_check.register_problems(bench, unit)
    offline.conclude(bench, problems)


# flow control


def bursty(rng, rate, longest):
    """Pauses in runs of 1 to longest cycles, starting with probability rate in each cycle."""
    while True:
        if rng.random() < rate:
            for _ in range(rng.randint(1, longest)):
                yield True
        yield False


def strobe_gaps(bench, partition, since):
    cycles = [cycle for cycle in bench.scan.shift_cycles[partition] if cycle >= since]
    return [later - earlier for earlier, later in zip(cycles, cycles[1:])]


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def random_backpressure(dut):
    """Pauses in random runs on the write address, write data and write response channels. Two
    dumps of 56 and 20 words, the second ending in a short burst, are still exact, and every
    burst keeps its address order and the four-burst limit."""
    bench = Bench(dut, seed=86, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer()
    scenario = scenario_of(config)
    long_run = DumpEntry(0, seed=0x9B05_688C_2B3E_6C1F, patterns=8, length=7, interval_log=3, at_speed=True,
                         capture_first=0, capture_count=3)
    short_run = DumpEntry(11, seed=0x1F83_D9AB_FB41_BD6B, patterns=8, length=5, interval_log=2)
    add(scenario, long_run)
    add(scenario, short_run)
    find_fault(long_run, scenario, "stuck", seed=4)
    find_fault(short_run, scenario, "stuck", seed=5)
    unit, expected = predict_all(scenario)
    assert [len(item.words) for item in expected] == [56, 20], [len(item.words) for item in expected]

    fill_buffer(bench, config)
    assert scenario.boot().valid
    await offline.start(bench, scenario)
    rng = random.Random("backpressure")
    channels = bench.axi_write.write_if
    channels.aw_channel.set_pause_generator(bursty(rng, 0.3, 20))
    channels.w_channel.set_pause_generator(bursty(rng, 0.5, 60))
    channels.b_channel.set_pause_generator(bursty(rng, 0.3, 40))
    await offline.wait_boot(bench, BOOT_LIMIT)
    _, problems = await finish_offline(bench, scenario, {item.index: item.record for item in expected},
                                       limit=SESSION_LIMIT)
    problems += dump_problems(bench, unit, expected, config)
    problems += await dump_check.register_problems(bench, unit)
    for item in expected:
        runs = [run for run in bench.monitors.runs if run.kind == rec.KIND_LBIST and run.target == item.entry.partition]
        gaps = strobe_gaps(bench, item.entry.partition, runs[-1].start) if runs else []
        log.info("entry %d: runs of %s cycles, longest strobe gap of the dumping run %s cycles", item.index,
                 [run.end - run.start for run in runs], max(gaps, default=None))
    offline.conclude(bench, problems)


HELD_PARTITION = 6
# the hold starts once fewer than two of the 32 FIFO words are free
HELD_WORDS = dump.FIFO_WORDS - 1


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def held_launch_on_shift(dut):
    """Chains of one flop with launch-on-shift patterns only, so every dumped word but the last
    is moved out by a launch shift. The slave takes no write address from the start of the
    dumping run, the FIFO fills with 31 words, and the sequencer is held at the next
    launch-on-shift request, which does not rise until the slave is released 400 cycles later.
    The dump then completes with every word and a full header, without a dump fault."""
    partition = HELD_PARTITION
    bench = Bench(dut, seed=87, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer(timeout=0x2000)
    scenario = scenario_of(config)
    entry = DumpEntry(partition, seed=0x6A09_E667_BB67_AE85, patterns=40, length=1, interval_log=6, at_speed=True,
                      capture_first=LOS_ONLY[0], capture_count=LOS_ONLY[1])
    add(scenario, entry)
    find_fault(entry, scenario, "stuck", seed=6)
    unit, expected = predict_all(scenario)
    item = expected[0]
    first_run, _ = entry.runs(scenario)
    assert first_run.interval == 0 and item.status == dump.DUMP_COMPLETE and len(item.words) == 40
    total = entry.total_patterns

    assert scenario.boot().valid
    bench.scan.record_words(partition)
    await offline.start(bench, scenario)
    signals = SignalLog(bench, ("o_cap_req",)).start()
    slave = bench.axi_write
    slave.hang(0, "aw")
    await offline.wait_boot(bench, BOOT_LIMIT)
    captures = bench.scan.captures[partition]

    # run 1 requests every capture; the launch of pattern j of run 2 moves out word j - 1
    await bench.until(lambda: len(captures) > total + 8, SESSION_LIMIT, "the dumping run's launches")
    quiet = 0
    seen = len(captures)
    while quiet < 200:
        await bench.cycles(10)
        quiet = quiet + 10 if len(captures) == seen else 0
        seen = len(captures)
    held_at = bench.cycle
    taken = len(captures) - total - 1
    await bench.cycles(400)
    release = bench.cycle
    requests_before = len(captures)
    slave.release()

    _, problems = await finish_offline(bench, scenario, {0: item.record}, limit=SESSION_LIMIT)
    log.info("words taken before the hold %d, held from about cycle %d, released at %d, next request at %s", taken,
             held_at, release, captures[requests_before] if len(captures) > requests_before else None)
    if taken != HELD_WORDS:
        problems.append(f"the sequencer stopped after {taken} dumped words, {HELD_WORDS} expected (31 of 32 FIFO "
                        f"words taken leave fewer than two free)")
    if len(captures) != 2 * total:
        problems.append(f"{len(captures)} capture requests in both runs, {2 * total} expected")
    last_before = captures[requests_before - 1]
    rises = signals.edges("o_cap_req", partition, 1, last_before + 1)
    early = [cycle for cycle in rises if cycle <= release]
    if early:
        problems.append(f"o_cap_req[{partition}] rose at {early} while the dump held the sequencer (released at "
                        f"{release})")
    strobes = [cycle for cycle in bench.scan.shift_cycles[partition] if last_before < cycle <= release]
    if strobes:
        problems.append(f"shift strobes at {strobes} while the dump held the sequencer")
    if len(captures) > requests_before and captures[requests_before] <= release:
        problems.append(f"the held launch-on-shift request rose at {captures[requests_before]}, before the release "
                        f"at {release}")
    problems += early_burst_problems(bench, item, captures[total:])
    problems += dump_check.port_word_problems(bench, item, scenario)
    problems += dump_problems(bench, unit, expected)
    problems += await dump_check.register_problems(bench, unit)
    offline.conclude(bench, problems)


def early_burst_problems(bench, item, requests):
    """With chains of one flop, word w of the dump is moved out by the launch of pattern w + 1,
    whose request is requests[w + 1], and the last word by the final unload. A data burst is
    addressed only once all its words are in the FIFO, so after the request that moves out
    its last word."""
    problems = []
    plan = item.plan
    data = [burst for burst in bench.axi_write.bursts if burst.address >= plan.address + dump.HEADER_SLOT
            and burst.address < plan.address + plan.region_length]
    for number, burst in enumerate(data):
        last = min(dump.WORDS_PER_BLOCK * (number + 1), len(item.words)) - 1
        if last + 1 >= len(requests):
            continue
        if burst.aw_cycle <= requests[last + 1]:
            problems.append(f"data burst {number} at {burst.address:#x} addressed at cycle {burst.aw_cycle}, before "
                            f"the launch request of cycle {requests[last + 1]} moved out its last word {last}")
    return problems


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def overhead_with_dump(dut):
    """A mixed at-speed test of 16 patterns of 8 flops fails in its last interval, and its
    retry dumps 64 words into a slave that takes a beat every cycle and answers at once. Every
    pattern of the dumping run keeps the overhead limit of four cycles, and the same test
    without the dump flag, run next on the same partition, gives the figures to compare."""
    partition = 8
    bench = Bench(dut, seed=88, build=BUILD)
    bench.unmeasured_counter_clocks()
    config = buffer()
    scenario = scenario_of(config)
    fields = dict(seed=0xCBBB_9D5D_C105_9ED8, patterns=16, length=8, interval_log=3, at_speed=True,
                  capture_first=MIXED[0], capture_count=MIXED[1])
    dumping = DumpEntry(partition, **fields)
    plain = DumpEntry(partition, dump=False, **fields)
    add(scenario, dumping)
    add(scenario, plain)
    plain.sig_base = dumping.sig_base
    fault = find_fault(dumping, scenario, "transition", interval=-1, seed=8)
    plain.transitions = dumping.transitions
    unit, expected = predict_all(scenario)
    assert expected[0].status == dump.DUMP_COMPLETE and len(expected[0].words) == 64
    assert expected[1].status == dump.DUMP_NONE and expected[1].record.runs == 2
    log.info("transition %s", fault)

    problems = await run_offline(bench, scenario, expected)
    problems += dump_problems(bench, unit, expected)
    total = dumping.total_patterns
    captures = bench.scan.captures[partition]
    if len(captures) != 4 * total:
        problems.append(f"{len(captures)} capture requests on partition {partition}, {4 * total} expected")
    else:
        test = dumping.test(scenario)
        figures = {}
        for name, run in (("dumping", 1), ("without dump", 3)):
            since = captures[run * total]
            problems += [f"{name} retry: {problem}" for problem in bench.scan.overhead_problems(test, since=since)]
            values = [value for value, _, _ in bench.scan.pattern_overheads(partition, since, total)]
            figures[name] = values
            log.info("%s retry: overhead per pattern min %d, max %d, mean %.2f over %d patterns", name, min(values),
                     max(values), sum(values) / len(values), len(values))
        # such a slave never makes the unit hold the sequencer, so no pattern may take longer than without the dump
        slower = [pattern for pattern, (held, plain_value) in
                  enumerate(zip(figures["dumping"], figures["without dump"]), start=1) if held > plain_value]
        if slower:
            problems.append(f"patterns {slower} of the dumping retry take more overhead than without the dump: "
                            f"{figures['dumping']} against {figures['without dump']}")
    problems += await dump_check.register_problems(bench, unit)
    offline.conclude(bench, problems)


# bad inputs


def boot_cases():
    """(name, image, failing record) around one valid image holding a dump buffer record: the
    dump flags that the descriptor rules refuse, each range rule of the dump buffer record, a
    second dump buffer record, and the edges of the rules that are still in range (failing
    record None)."""
    config = buffer(size=0x2000, limit=64, timeout=0x300)
    scenario = DumpScenario(BUILD, dump_buffer=config)
    scenario.add(DumpEntry(3, seed=0x5BE0_CD19_137E_2179, patterns=8, length=4, interval_log=2))
    scenario.add(MbistEntry(5, last_macro=0, address_bits=4, column_bits=1, retry=True))
    # a trace record needs OSC_EN
    if BUILD.osc_en:
        scenario.add(TraceEntry(samples=3, retry=True))
    tables = scenario.table_records()
    tests = [image.test_record(index, entry.desc()) for index, entry in enumerate(scenario.entries)]
    dump_at = len(tables) - 1
    first_test = len(tables)

    def with_buffer(**changes):
        units = tables + tests
        units[dump_at] = image.dump_buffer_record(**{**config, **changes})
        return scenario.image(units)

    def with_desc(number, **fields):
        units = tables + tests
        desc = rec.COMMON_LAYOUT.pack(scenario.entries[number].desc(), **fields)
        units[first_test + number] = image.test_record(number, desc)
        return scenario.image(units)

    def second_record(position):
        units = tables + tests
        units.insert(position, image.dump_buffer_record(base=0x4000, size=0x80))
        return scenario.image(units)

    cases = [
        ("valid image", scenario.image(tables + tests), None),
        ("dump flag without retry", with_desc(0, retry=0), first_test),
        ("dump flag on an MBIST record", with_desc(1, dump=1), first_test + 1),
    ]
    if BUILD.osc_en:
        cases.append(("dump flag on a trace record", with_desc(2, dump=1), first_test + 2))
    return scenario, cases + [
        ("base not a multiple of 128", with_buffer(base=BASE + 0x40), dump_at),
        ("base bit 0 set", with_buffer(base=BASE + 1), dump_at),
        ("size not a multiple of 128", with_buffer(size=0x2010), dump_at),
        ("base plus size above 2^32", with_buffer(base=0xFFFF_F000, size=0x1080), dump_at),
        ("largest size above 2^32 from base 256", with_buffer(base=0x100, size=0xFFFF_FF80), dump_at),
        ("limit 2^20 + 1", with_buffer(limit=rec.MAX_DUMP_LIMIT + 1), dump_at),
        ("limit with bit 31 set", with_buffer(limit=1 << 31), dump_at),
        ("payload bit 112 set", with_buffer(reserved=1), dump_at),
        ("payload bit 191 set", with_buffer(reserved=1 << 79), dump_at),
        ("second dump buffer record", second_record(first_test), first_test),
        ("second dump buffer record after the tests", second_record(first_test + len(tests)), first_test + len(tests)),
        ("base plus size exactly 2^32, limit 2^20",
         with_buffer(base=0xFFFF_E000, size=0x2000, limit=rec.MAX_DUMP_LIMIT), None),
        ("record index and count not checked", with_buffer(index=7, count=0), None),
    ]


async def register_values(bench, addresses=rec.DUMP_REGISTERS):
    return {address: await bench.apb.read(address) for address in addresses}


@cocotb.test(timeout_time=600_000 * CYCLE_NS, timeout_unit="ns")
async def bad_dump_records(dut):
    """Each dump rule of the descriptor and of the dump buffer record breaks an otherwise valid
    image: BOOT_STATUS gives the model's cause and failing record, the boot-fallback fault is
    raised, and the dump registers keep their reset values. The valid image and the in-range
    edges load the record into DUMP_BASE, DUMP_SIZE, DUMP_LIMIT and DUMP_TIMEOUT."""
    bench = Bench(dut, seed=89, build=BUILD)
    bench.unmeasured_counter_clocks()
    scenario, cases = boot_cases()
    scenario.configure(bench)
    bootcheck.configure_fallback_memories(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await offline.wait_boot(bench, BOOT_LIMIT)
    problems = []
    for name, data, failing in cases:
        boot = image.boot(data, BUILD)
        log.info("%s: model boot status %#x, dump registers %s", name, boot.boot_status(), boot.dump)
        wanted = (rec.BOOT_CAUSE_NONE, 0) if failing is None else (rec.BOOT_CAUSE_RANGE, failing)
        if (boot.cause, boot.failed_index) != wanted:
            problems.append(f"{name}: the model gives boot cause {boot.cause} at record {boot.failed_index}, the "
                            f"rules give {wanted}")
        problems += await bootcheck.boot_case(bench, name, data, boot)
        seen = await register_values(bench)
        wanted = {**boot.dump_registers(), rec.REG_DUMP_STATUS: 0}
        for address, value in wanted.items():
            if seen[address] != value:
                problems.append(f"{name}: register {address:#x} reads {seen[address]:#x}, model {value:#x}")
    offline.conclude(bench, problems)


# register writes

CONFIG_REGISTERS = (rec.REG_DUMP_BASE, rec.REG_DUMP_SIZE, rec.REG_DUMP_LIMIT, rec.REG_DUMP_TIMEOUT)


async def write_case(bench, problems, name, address, value, refused, watched=rec.DUMP_REGISTERS):
    """One write with the PSLVERR the rules give. A refused write changes none of the watched
    registers, and a taken one reads back."""
    before = await register_values(bench, watched)
    transfer = await bench.apb.write(address, value, error=refused)
    after = await register_values(bench, watched)
    if transfer is not None and transfer.error != int(refused):
        problems.append(f"{name}: write of {value:#x} to {address:#x} returned PSLVERR {transfer.error}")
    if refused and after != before:
        problems.append(f"{name}: refused write changed {[hex(a) for a in after if after[a] != before[a]]}")
    if not refused and after.get(address, value) != value:
        problems.append(f"{name}: {address:#x} reads {after[address]:#x} after writing {value:#x}")


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def dump_register_writes(dut):
    """The write rules of the dump registers over APB: alignment of DUMP_BASE and DUMP_SIZE,
    their sum up to 2^32, DUMP_LIMIT up to 2^20, DUMP_TIMEOUT in 16 bits, DUMP_PTR only 0, the
    lock, a partial strobe and a running session, each refused with PSLVERR and no change. An
    on-line dump whose slave takes the open header's address but none of its beats is left
    hung, and DUMP_PTR cannot be reset while DUMP_STATUS shows busy; once the slave has answered
    it can. DUMP_SIZE lowered below DUMP_PTR then leaves no room for the next dump, and a
    pattern limit of 0 gives a region of the header slot alone."""
    partition = 10
    bench = Bench(dut, seed=90, build=BUILD)
    bench.unmeasured_counter_clocks()
    scenario = scenario_of(None, quiesce_debounce=8, quiesce_timeout=4)
    entry = DumpEntry(partition, seed=0x7137_4491_B5C0_FBCF, patterns=8, length=4, interval_log=2, offline=False,
                      online=True)
    add(scenario, entry)
    find_fault(entry, scenario, "stuck", seed=9)
    await start(bench, scenario)
    await offline.wait_boot(bench, BOOT_LIMIT)
    await offline.wait_idle(bench, 20_000)
    apb = bench.apb
    problems = []
    seen = await register_values(bench)
    if seen != {address: rec.REGISTER_RESET[address] for address in rec.DUMP_REGISTERS}:
        problems.append(f"dump registers after boot {seen}, reset values expected")

    await apb.lock()
    await write_case(bench, problems, "locked", rec.REG_DUMP_SIZE, 0x1000, True)
    await apb.unlock()
    count = len(apb.transfers)
    await apb.raw_write(rec.REG_DUMP_BASE, 0x1000, strobe=0x3)
    await bench.until(lambda: len(apb.transfers) > count, 8, "partial strobe write")
    if not apb.transfers[count].error or await apb.read(rec.REG_DUMP_BASE):
        problems.append("a DUMP_BASE write with a partial strobe was taken")

    steps = [
        ("base", rec.REG_DUMP_BASE, 0xFFFF_0000, False),
        ("base bit 0", rec.REG_DUMP_BASE, 0x1001, True),
        ("base bit 6", rec.REG_DUMP_BASE, 0x1040, True),
        ("size bit 0", rec.REG_DUMP_SIZE, 0x801, True),
        ("size bit 6", rec.REG_DUMP_SIZE, 0x840, True),
        ("size to 2^32 exactly", rec.REG_DUMP_SIZE, 0x1_0000, False),
        ("size past 2^32", rec.REG_DUMP_SIZE, 0x1_0080, True),
        ("base past 2^32 with the size", rec.REG_DUMP_BASE, 0xFFFF_0080, True),
        ("base lowered", rec.REG_DUMP_BASE, 0x8000_0000, False),
        ("size past 2^32 from a lower base", rec.REG_DUMP_SIZE, 0x8000_0080, True),
        ("size up to 2^32", rec.REG_DUMP_SIZE, 0x8000_0000, False),
        ("limit 2^20 + 1", rec.REG_DUMP_LIMIT, rec.MAX_DUMP_LIMIT + 1, True),
        ("limit bit 31", rec.REG_DUMP_LIMIT, 1 << 31, True),
        ("limit 2^20", rec.REG_DUMP_LIMIT, rec.MAX_DUMP_LIMIT, False),
        ("timeout bit 16", rec.REG_DUMP_TIMEOUT, 0x1_0000, True),
        ("timeout bit 31", rec.REG_DUMP_TIMEOUT, 0x8000_0040, True),
        ("timeout 0xFFFF", rec.REG_DUMP_TIMEOUT, 0xFFFF, False),
        ("timeout 0", rec.REG_DUMP_TIMEOUT, 0, False),
        ("pointer 128", rec.REG_DUMP_PTR, 0x80, True),
        ("pointer 1", rec.REG_DUMP_PTR, 1, True),
        ("pointer 0", rec.REG_DUMP_PTR, 0, False),
    ]
    for name, address, value, refused in steps:
        await write_case(bench, problems, name, address, value, refused)

    # an on-line dump that the slave leaves hung
    config = buffer(size=0x1000, limit=8, timeout=40)
    for name in ("size", "base", "limit", "timeout"):
        address = {"base": rec.REG_DUMP_BASE, "size": rec.REG_DUMP_SIZE, "limit": rec.REG_DUMP_LIMIT,
                   "timeout": rec.REG_DUMP_TIMEOUT}[name]
        await write_case(bench, problems, f"dump {name}", address, config[name], False)
    unit = dump.DumpUnit(config)
    item = dump_check.predict(0, entry, scenario, unit, slave_timeout=True, words_sent=0)
    assert item.status == dump.DUMP_INCOMPLETE and unit.hung
    bench.axi_write.hang(0, "w")
    bench.online_mask = 1 << partition
    await apb.write(rec.REG_SESSION_CTRL, rec.SESSION_CTRL_LAYOUT.pack(target=partition, start=1))
    await bench.until(lambda: bench.scan.shifts[partition] > 4, 20_000, "the on-line LBIST")
    # DUMP_PTR moves when the retry starts, so only the configuration is compared here
    await write_case(bench, problems, "pointer while a session runs", rec.REG_DUMP_PTR, 0, True, CONFIG_REGISTERS)
    await write_case(bench, problems, "size while a session runs", rec.REG_DUMP_SIZE, 0x2000, True, CONFIG_REGISTERS)
    await offline.wait_idle(bench, SESSION_LIMIT)
    bench.online_mask = 0
    records = await apb.drain()
    problems += compare(records, {0: replace(item.record, online=1)})
    faults = await apb.fault_status()
    wanted = offline.record_sources(records) | dump_check.DUMP_FAULT
    if faults != wanted:
        problems.append(f"FAULT_STATUS {faults:#x}, expected {wanted:#x}")
    problems += await dump_check.register_problems(bench, unit)
    await write_case(bench, problems, "pointer while busy and hung", rec.REG_DUMP_PTR, 0, True)

    bench.axi_write.release()
    await bench.until(lambda: bench.axi_write.bursts and bench.axi_write.bursts[0].answered, 2_000,
                      "the response of the hung burst")
    await bench.cycles(8)
    unit.answered()
    problems += await dump_check.register_problems(bench, unit)
    problems += dump_check.memory_problems(bench, item, open_header=True)
    problems += dump_check.burst_problems(bench, item, final=False)
    if len(bench.axi_write.bursts) != 1:
        problems.append(f"{len(bench.axi_write.bursts)} bursts, only the open header expected")

    # DUMP_SIZE below DUMP_PTR: the next dump finds the buffer full
    await write_case(bench, problems, "size below the pointer", rec.REG_DUMP_SIZE, 0x100, False)
    unit.config["size"] = 0x100
    full = dump_check.predict(0, entry, scenario, unit)
    assert full.status == dump.DUMP_TRUNCATED and full.plan.full and unit.ptr == item.plan.next_ptr
    await clear_faults(bench)
    await run_online(bench, partition, SESSION_LIMIT)
    records = await apb.drain()
    problems += compare(records, {0: replace(full.record, online=1)})
    problems += await dump_check.register_problems(bench, unit)
    if len(bench.axi_write.bursts) != 1:
        problems.append(f"{len(bench.axi_write.bursts) - 1} bursts into a full buffer")
    await write_case(bench, problems, "pointer after the last response", rec.REG_DUMP_PTR, 0, False)
    unit.write_ptr(0)

    # a pattern limit of 0: the header slot alone
    await write_case(bench, problems, "size restored", rec.REG_DUMP_SIZE, config["size"], False)
    await write_case(bench, problems, "limit 0", rec.REG_DUMP_LIMIT, 0, False)
    unit.config.update(size=config["size"], limit=0)
    empty = dump_check.predict(0, entry, scenario, unit)
    assert empty.status == dump.DUMP_TRUNCATED and empty.plan.region_length == dump.HEADER_SLOT and not empty.words
    await clear_faults(bench)
    since = bench.cycle
    await run_online(bench, partition, SESSION_LIMIT)
    records = await apb.drain()
    problems += compare(records, {0: replace(empty.record, online=1)})
    problems += dump_check.memory_problems(bench, empty)
    problems += dump_check.burst_problems(bench, empty, bench.axi_write.since(since))
    problems += await dump_check.register_problems(bench, unit)
    offline.conclude(bench, problems)
