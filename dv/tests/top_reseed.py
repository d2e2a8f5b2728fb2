import logging
import random
from bisect import bisect_left
from dataclasses import replace

import cocotb
import galois

from env import offline
from env.corner_models import SignalLog
from env.corner_session import (WINDOW_PORTS, aborted_record, corner_bench, finish_offline, offline_window_problems,
                                skipped_record, start)
from env.scan import SHIFT_SPACING
from env.scenario import LbistEntry
from env.seeds import MAX_SEED_PERIOD_LOG, SEED_DEPTH, SeededLbistEntry, SeedScenario, random_seeds, seeded_copy
from model import lbist
from model import records as rec
from model import sched

CYCLE_NS = 2.5
BOOT_LIMIT = 60_000
SEED = 0x6A09_E667_F3BC_C908
log = logging.getLogger("cocotb.reseed")

MISR_POLY = galois.Poly.Degrees(list(lbist.MISR_DEGREES))
CHAIN_MASK = (1 << rec.NUM_CHAINS) - 1


# independent reference: PRPG segments as powers of x in GF(2^64), MISR as a remainder
def galois_scan_in(entry, scenario, count):
    """Scan-in words of the first count shifts, with the record seed at shift 0 and seed b + i
    at shift (N + iP) L."""
    starts = {0: entry.seed}
    for number in range(entry.seed_count):
        starts[(entry.patterns + number * entry.period) * entry.length] = scenario.seed_table[entry.seed_base + number]
    return lbist.scan_in_galois(starts, count)


def compacted(word):
    return sum((((word >> (2 * i)) ^ (word >> (2 * i + 1))) & 1) << i for i in range(rec.NUM_CHAINS // 2))


def masked_chains(entry, scenario, pattern):
    mask = scenario.xmasks.get(entry.partition, 0)
    for word in scenario.ranges.values():
        fields = rec.unpack_range(word)
        if fields["valid"] and fields["partition"] == entry.partition and fields["first"] <= pattern <= fields["last"]:
            mask |= 1 << fields["chain"]
    return mask


def interval_ends(entry):
    total = entry.total_patterns
    return {min((number + 1) << entry.interval_log, total) - 1 for number in range(entry.intervals)}


def port_problems(entry, scenario, words, signatures, complete):
    """The port words of one run against galois: the scan-in stream with its reloads, the kind
    of every shift, and the signatures that the sampled responses give. A complete run has T
    patterns and the final unload. An aborted run may end before its first compare."""
    name = f"partition {entry.partition}"
    length, total = entry.length, entry.total_patterns
    problems = []
    if complete and len(words) != (total + 1) * length:
        problems.append(f"{name}: {len(words)} shifts and launches, {(total + 1) * length} expected")
    stream = galois_scan_in(entry, scenario, len(words))
    for shift, ((kind, scan_in, _), want) in enumerate(zip(words, stream)):
        if scan_in != want:
            problems.append(f"{name}: {kind} {shift} (pattern {shift // length}) presents {scan_in:#x}, "
                            f"galois gives {want:#x}")
            break
    for pattern, procedure in enumerate(entry.procedures(scenario)):
        kinds = [kind for kind, _, _ in words[pattern * length : (pattern + 1) * length]]
        want = ["shift"] * (length - 1) + ["launch" if procedure.los else "shift"]
        if kinds and kinds != want[: len(kinds)]:
            problems.append(f"{name}: pattern {pattern} ({procedure}) shifts {kinds}")
            break

    ends = interval_ends(entry)
    total_poly = 0
    seen = []
    for pattern in range(total):
        response = [out for _, _, out in words[(pattern + 1) * length : (pattern + 2) * length]]
        if len(response) < length:
            break
        keep = ~masked_chains(entry, scenario, pattern) & CHAIN_MASK
        for word in response:
            total_poly = total_poly << 1 ^ compacted(word & keep)
        if pattern in ends:
            total_poly = int(galois.Poly.Int(total_poly) % MISR_POLY) if total_poly else 0
            seen.append(total_poly)
    if seen != list(signatures[: len(seen)]) or (complete and not seen):
        problems.append(f"{name}: galois signatures {[hex(value) for value in seen[:6]]}..., model "
                        f"{[hex(value) for value in signatures[:6]]}... ({len(seen)} and {len(signatures)})")
    return problems


def overhead_summary(bench, entries, what):
    reloads = []
    others = []
    for entry in entries:
        for pattern, (overhead, _, _) in enumerate(bench.scan.pattern_overheads(entry.partition), start=1):
            reload = pattern >= entry.patterns and (pattern - entry.patterns) % entry.period == 0
            (reloads if reload else others).append(overhead)
    for name, values in (("reload patterns", reloads), ("other patterns", others)):
        if values:
            log.info("%s, %s: overhead min %d, max %d, mean %.2f over %d patterns", what, name, min(values),
                     max(values), sum(values) / len(values), len(values))


async def booted(bench, scenario):
    """Wait for the boot and stop at once when it did not load the flash schedule."""
    await offline.wait_boot(bench, BOOT_LIMIT)
    status = await bench.apb.read(rec.REG_BOOT_STATUS)
    want = scenario.boot().boot_status()
    assert status == want, f"BOOT_STATUS {status:#x}, the model gives {want:#x}"


def pass_record(index, entry, scenario, status=rec.STATUS_PASS, runs=1):
    done, cause, detail = entry.outcome(scenario)
    assert done == rec.DONE_PASS, f"the model fails entry {index}"
    return rec.ResultRecord(index, rec.KIND_LBIST, entry.partition, status, runs, cause, 0, detail)


def model_checks(scenario):
    """The model's own view of the image: it boots, and its seed RAM holds the table."""
    boot = scenario.boot()
    assert boot.valid, f"the model rejects the image, boot status {boot.boot_status():#x}"
    table = list(boot.seeds[: len(scenario.seed_table)])
    assert table == scenario.seed_table, "the model's seed RAM differs from the seed table"
    for entry in scenario.entries:
        if isinstance(entry, SeededLbistEntry):
            test = entry.test(scenario)
            assert test.total_patterns == entry.total_patterns, \
                f"model runs {test.total_patterns} patterns, T is {entry.total_patterns}"
            assert list(test.seeds) == list(entry.used_seeds(scenario)), "model seeds differ from the table"


# a stuck-at fault that only a top-up pattern finds

DETECT_SHAPE = {"patterns": 2, "length": 4, "interval_log": 1, "seed_count": 3, "seed_period_log": 1}
DETECT_PARTITIONS = (3, 12)


def seeded_only_fault(entry, scenario):
    """The first stuck-at fault that the N pseudo-random patterns miss and a top-up pattern
    finds in the model, with the failing run."""
    prefix = replace(entry, seed_count=0, faults=())
    prefix_test = prefix.test(scenario)
    prefix_signatures = prefix.signatures(scenario)
    test = entry.test(scenario)
    signatures = entry.signatures(scenario)
    clean = entry.partition_model(faulty=False)
    first_seeded = entry.patterns >> entry.interval_log
    for chain in range(rec.NUM_CHAINS):
        for flop in range(entry.length):
            for value in (0, 1):
                model = clean.copy()
                model.inject(chain, flop, value)
                if lbist.lbist_outcome(model, prefix_test, prefix_signatures)[0] != rec.DONE_PASS:
                    continue
                run = lbist.run_lbist(model, test, expected=signatures)
                if not run.passed and run.interval >= first_seeded:
                    return (chain, flop, value), run
    return None, None


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def seeded_detection(dut):
    """A stuck-at fault that the pseudo-random patterns of a test miss is found by a top-up
    pattern. The faulty partition fails in the interval and with the MISR the model gives, and
    its twin, the same test on a fault-free partition, passes."""
    bench = corner_bench(dut, seed=71)
    bench.unmeasured_counter_clocks()
    scenario = SeedScenario(seeds=random_seeds(random.Random("seeded detection"), 9))
    entries = []
    for number, partition in enumerate(DETECT_PARTITIONS):
        entries.append(SeededLbistEntry(partition, seed=SEED, sig_base=8 * number, seed_base=4, capture_seed=4,
                                        **DETECT_SHAPE))
    faulty, twin = entries
    fault, run = None, None
    for attempt in range(8):
        for entry in entries:
            entry.seed = SEED ^ attempt << 52
        fault, run = seeded_only_fault(faulty, scenario)
        if fault is not None:
            break
    assert fault is not None, "the model finds no fault that only a top-up pattern detects"
    faulty.faults = (fault,)
    for entry in entries:
        scenario.add(entry)
    model_checks(scenario)
    expected = {index: entry.expect(index, scenario) for index, entry in enumerate(entries)}
    assert expected[0].status == rec.STATUS_FAIL and expected[1].status == rec.STATUS_PASS, \
        f"model records {expected[0].describe()}, {expected[1].describe()}"
    assert expected[0].detail == rec.pack_lbist_detail(run.misr, run.interval), "model outcome and run differ"
    log.info("stuck-at %s on partition %d, seed %#x: the model fails interval %d of %d with MISR %#x", fault,
             faulty.partition, faulty.seed, run.interval, faulty.intervals, run.misr)

    for entry in entries:
        bench.scan.record_words(entry.partition)
    await start(bench, scenario)
    await booted(bench, scenario)
    _, problems = await finish_offline(bench, scenario, expected, limit=100_000)
    seen = faulty.faulty_run(scenario).signatures
    problems += port_problems(faulty, scenario, bench.scan.words[faulty.partition], seen, False)
    problems += port_problems(twin, scenario, bench.scan.words[twin.partition], twin.signatures(scenario), True)
    problems += bench.scan.overhead_problems(twin.test(scenario))
    offline.conclude(bench, problems)


# fields at their limits

S_ZERO_SHAPE = {"patterns": 9, "length": 3, "interval_log": 2}


def release_pair(period_log):
    """A test with S = 0, seed base 511 and the given patterns-per-seed field on partition 0,
    and the same test of release 1.0 on partition 1, on equal partition models."""
    unused = SeededLbistEntry(0, seed=SEED, sig_base=0, seed_base=SEED_DEPTH - 1, seed_count=0,
                              seed_period_log=period_log, capture_seed=1, **S_ZERO_SHAPE)
    release = LbistEntry(1, seed=SEED, sig_base=3, capture_seed=1, **S_ZERO_SHAPE)
    return unused, release


async def limits_session(bench, scenario):
    """Run the scenario, whose first two entries are a release_pair, and check every record,
    the port words and the overheads. The pair must present the same scan-in words."""
    unused, release = scenario.entries[:2]
    model_checks(scenario)
    assert unused.desc() ^ replace(release, partition=0, sig_base=0).desc() == \
        unused.seed_base << 40 | unused.seed_period_log << 59, "the pair differs outside the seed fields"
    assert unused.signatures(scenario) == release.signatures(scenario), "the model reseeds a test with S = 0"
    expected = {index: pass_record(index, entry, scenario) for index, entry in enumerate(scenario.entries)}

    for entry in scenario.entries:
        bench.scan.record_words(entry.partition)
    await start(bench, scenario)
    await booted(bench, scenario)
    _, problems = await finish_offline(bench, scenario, expected, limit=300_000)
    entries = [entry if isinstance(entry, SeededLbistEntry) else seeded_copy(entry) for entry in scenario.entries]
    for entry in entries:
        problems += port_problems(entry, scenario, bench.scan.words[entry.partition], entry.signatures(scenario), True)
        problems += bench.scan.overhead_problems(entry.test(scenario))
    words = bench.scan.words
    if [scan_in for _, scan_in, _ in words[0]] != [scan_in for _, scan_in, _ in words[1]]:
        problems.append("the test with S = 0 presents other scan-in words than its release 1.0 twin")
    overhead_summary(bench, entries[2:], "field limits")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def field_limits(dut):
    """Seed fields at their limits in one image of 512 seeds: S = 0 with seed base 511 and
    P = 256, which must behave as the same test of release 1.0 beside it; S = 512 with P = 1;
    and S = 1 with P = 256 at seed base 511. Range mask entries cover top-up patterns."""
    bench = corner_bench(dut, seed=72)
    bench.unmeasured_counter_clocks()
    # capture-done at once, to shorten the 513 patterns of the full table
    bench.scan.cap_delay = [(0, 0)] * rec.NUM_PARTITIONS
    scenario = SeedScenario(seeds=random_seeds(random.Random("field limits"), SEED_DEPTH))
    widest = SeededLbistEntry(2, seed=SEED ^ 2, patterns=1, length=8, interval_log=4, sig_base=6, seed_base=0,
                              seed_count=SEED_DEPTH, seed_period_log=0)
    longest = SeededLbistEntry(3, seed=SEED ^ 3, patterns=8, length=1, interval_log=5, sig_base=39,
                               seed_base=SEED_DEPTH - 1, seed_count=1, seed_period_log=MAX_SEED_PERIOD_LOG)
    for entry in release_pair(MAX_SEED_PERIOD_LOG) + (widest, longest):
        scenario.add(entry)
    scenario.ranges[0] = rec.pack_range(first=300, last=302, chain=9, partition=widest.partition)
    scenario.ranges[1] = rec.pack_range(first=200, last=263, chain=40, partition=longest.partition)
    assert widest.total_patterns == 513 and longest.total_patterns == 264
    assert longest.sig_base + longest.intervals <= rec.SIG_DEPTH
    await limits_session(bench, scenario)


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def ignored_seed_fields(dut):
    """With S = 0 the seed base and patterns-per-seed fields are neither used nor checked, so a
    test with both fields at all ones passes the boot and runs as its release 1.0 twin."""
    bench = corner_bench(dut, seed=76)
    bench.unmeasured_counter_clocks()
    scenario = SeedScenario()
    for entry in release_pair((1 << 4) - 1):
        scenario.add(entry)
    await limits_session(bench, scenario)


# sixteen partitions at the shortest legal reload spacing

TIGHT_SHAPE = {"patterns": 8, "length": 1, "interval_log": 3, "seed_count": 4, "seed_period_log": 3}


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def sixteen_partitions_tight(dut):
    """LR-4: every partition runs N L = 8, L = 1 and P L = 8 at speed, and the clock-select
    acknowledge starts their first captures together, so that all sixteen ask for seeds in the
    same cycles. No pattern, reloads included, has more than four cycles of overhead beyond its
    strobes and capture handshake."""
    bench = corner_bench(dut, seed=73)
    bench.unmeasured_counter_clocks()
    # capture-done in the cycle after each request edge, the shortest pattern the bench allows
    bench.scan.cap_delay = [(0, 0)] * rec.NUM_PARTITIONS
    count = TIGHT_SHAPE["seed_count"]
    scenario = SeedScenario(seeds=random_seeds(random.Random("sixteen partitions"), count * rec.NUM_PARTITIONS))
    for partition in range(rec.NUM_PARTITIONS):
        entry = SeededLbistEntry(partition, seed=SEED ^ partition << 40, sig_base=0, seed_base=count * partition,
                                 at_speed=True, **TIGHT_SHAPE)
        entry.sig_base = partition * entry.intervals
        scenario.add(entry)
    entry = scenario.entries[0]
    assert entry.patterns * entry.length == 8 and entry.period * entry.length == 8 and entry.length == 1
    model_checks(scenario)
    expected = {index: pass_record(index, entry, scenario) for index, entry in enumerate(scenario.entries)}
    for entry in scenario.entries:
        bench.scan.record_words(entry.partition)

    await start(bench, scenario)
    signals = SignalLog(bench, ("i_clk_sel_ack",)).start()
    await booted(bench, scenario)
    _, problems = await finish_offline(bench, scenario, expected)
    rises = signals.edges("i_clk_sel_ack", 0, 1)
    if len(rises) != 1:
        problems.append(f"clock-select acknowledge rose at {rises}, expected once")
    firsts = sorted(bench.scan.captures[partition][0] for partition in range(rec.NUM_PARTITIONS)
                    if bench.scan.captures[partition])
    if len(firsts) != rec.NUM_PARTITIONS or firsts[-1] - firsts[0] > 1:
        problems.append(f"first captures at {firsts}, not started together by the acknowledge")
    elif rises and firsts[0] < rises[0]:
        problems.append(f"first capture at {firsts[0]} before the acknowledge at {rises[0]}")
    for entry in scenario.entries:
        problems += port_problems(entry, scenario, bench.scan.words[entry.partition], entry.signatures(scenario), True)
        problems += bench.scan.overhead_problems(entry.test(scenario))
    overhead_summary(bench, scenario.entries, "sixteen partitions")
    offline.conclude(bench, problems)


# retry and aborts in the top-up patterns

ABORT_PARTITION = 5
ABORT_SHAPE = {"patterns": 2, "length": 4, "interval_log": 1, "seed_count": 3, "seed_period_log": 1}
# pattern 4 is the first of seed b + 1
HELD_CAPTURE = 4


def abort_scenario(name, **fields):
    scenario = SeedScenario(seeds=random_seeds(random.Random(name), 6))
    fields.setdefault("seed", SEED ^ 0x5A)
    entry = SeededLbistEntry(ABORT_PARTITION, sig_base=0, seed_base=2, **ABORT_SHAPE, **fields)
    scenario.add(entry)
    return scenario, entry


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def retried_reseeded(dut):
    """The watchdog of the first run expires while capture-done of the first pattern of seed
    b + 1 is held back. The retry starts again from the record seed and seed b, and passes."""
    partition = ABORT_PARTITION
    bench = corner_bench(dut, seed=74)
    bench.unmeasured_counter_clocks()
    scenario, entry = abort_scenario("retried", retry=True, watchdog=1)
    bench.scan.hold(partition, HELD_CAPTURE)
    bench.scan.record_words(partition)
    model_checks(scenario)
    expected = {0: pass_record(0, entry, scenario, rec.STATUS_RETRIED, 2)}

    await start(bench, scenario)
    await booted(bench, scenario)
    await bench.until(lambda: partition in bench.scan.held, 30_000, "held capture")
    release = bench.scan.shift_cycles[partition][0] + entry.watchdog * rec.WDOG_UNIT_CYCLES + 200
    bench.scan.release(partition, release)
    _, problems = await finish_offline(bench, scenario, expected)

    words = bench.scan.words[partition]
    first_run = (HELD_CAPTURE + 1) * entry.length
    problems += port_problems(entry, scenario, words[:first_run], entry.signatures(scenario), False)
    problems += port_problems(entry, scenario, words[first_run:], entry.signatures(scenario), True)
    problems += bench.scan.overhead_problems(entry.test(scenario), since=release)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(cause=["watchdog", "lock_loss"])
async def aborted_reseeded(dut, cause):
    """A reseeded test is ended during its top-up patterns, by its watchdog while a capture of
    seed b + 1 is held back, or by a loss of PLL lock. Neither is retried here: the watchdog
    test has no retry flag, and a lock loss is never retried."""
    partition = ABORT_PARTITION
    bench = corner_bench(dut, seed=75)
    bench.unmeasured_counter_clocks()
    at_speed = cause == "lock_loss"
    scenario, entry = abort_scenario(f"aborted {cause}", retry=at_speed, watchdog=8 if at_speed else 1,
                                     at_speed=at_speed)
    bench.scan.record_words(partition)
    model_checks(scenario)
    want = rec.CAUSE_LOCK_LOSS if at_speed else rec.CAUSE_WATCHDOG
    expected = {0: aborted_record(0, entry, want)}
    extra = 1 << rec.FAULT_LOCK_LOSS if at_speed else 0
    # the second shift of the first pattern of seed b + 1, or its capture
    event_shift = (HELD_CAPTURE * entry.length + 2) if at_speed else (HELD_CAPTURE + 1) * entry.length
    if not at_speed:
        bench.scan.hold(partition, HELD_CAPTURE)

    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS + ("o_clk_sel_req", "o_pll_req")).start()
    await booted(bench, scenario)
    if at_speed:
        await bench.until(lambda: len(bench.scan.shift_cycles[partition]) >= event_shift, 30_000, "top-up pattern")
        bench.pll._set_lock(0)
        event = bench.cycle
    else:
        await bench.until(lambda: partition in bench.scan.held, 30_000, "held capture")
        event = bench.scan.shift_cycles[partition][0] + entry.watchdog * rec.WDOG_UNIT_CYCLES
        bench.scan.release(partition, event + 200)
    _, problems = await finish_offline(bench, scenario, expected, extra_sources=extra)

    words = bench.scan.words[partition]
    if len(words) < event_shift:
        problems.append(f"{len(words)} shifts before the abort, {event_shift} expected at least")
    problems += port_problems(entry, scenario, words, entry.signatures(scenario), False)
    late = [cycle for cycle in bench.scan.shift_cycles[partition] if cycle > event + 40]
    if at_speed and late:
        problems.append(f"strobes at {late[:3]} after the lock loss at {event}")
    if at_speed:
        selects = signals.edges("o_clk_sel_req", 0, 0, event)
        pll = signals.edges("o_pll_req", 0, 0, event)
        if not selects or not pll or pll[0] < selects[0]:
            problems.append(f"after the lock loss clock select fell at {selects[:1]} and the PLL request at {pll[:1]}")
    log.info("%s at cycle %d after %d shifts", cause, event, len(words))
    offline.conclude(bench, problems)


# aborts in the shift of a top-up pattern

SHIFT_PARTITION = 9
SHIFT_LENGTH = 16
SHIFT_SHAPE = {"patterns": 2, "length": SHIFT_LENGTH, "interval_log": 1, "seed_count": 4, "seed_period_log": 1}
# pattern N + P loads seed b + 1, and seeds b + 2 and b + 3 are still to come
RELOAD_PATTERN = 4
# strobes of the reload pattern before a watchdog expiry
ABORT_STROBE = 3
# cycles from a capture-done release to the first strobe after it, about
RELEASE_LEAD = 16
SYNC_STAGES = 2


def shift_abort_scenario(name, at_speed=False, watchdog=64, retry=False, reseeded_next=False):
    """A reseeded test to be aborted in the shift of pattern N + P, then a test without seeds
    and a reseeded one with other seeds on the same partition, in either order."""
    scenario = SeedScenario(seeds=random_seeds(random.Random(name), 6))
    aborted = SeededLbistEntry(SHIFT_PARTITION, seed=SEED ^ 0xA5, sig_base=0, seed_base=2, watchdog=watchdog,
                               retry=retry, at_speed=at_speed, **SHIFT_SHAPE)
    plain = LbistEntry(SHIFT_PARTITION, seed=SEED ^ 0x3C, patterns=4, length=SHIFT_LENGTH, interval_log=1,
                       sig_base=aborted.intervals, at_speed=at_speed)
    reseeded = SeededLbistEntry(SHIFT_PARTITION, seed=SEED ^ 0xC3, patterns=2, length=SHIFT_LENGTH, interval_log=1,
                                sig_base=aborted.intervals + 2, seed_base=0, seed_count=2, seed_period_log=0,
                                at_speed=at_speed)
    followers = (reseeded, plain) if reseeded_next else (plain, reseeded)
    for entry in (aborted,) + followers:
        scenario.add(entry)
    assert aborted.total_patterns > RELOAD_PATTERN + 1 and seeded_copy(plain).intervals == 2
    assert aborted.reloads(scenario)[RELOAD_PATTERN * SHIFT_LENGTH] == scenario.seed_table[aborted.seed_base + 1]
    assert set(aborted.used_seeds(scenario)).isdisjoint(reseeded.used_seeds(scenario))
    return scenario


def shift_abort_problems(bench, scenario, signals, completed, effect):
    """Port words of the partition: a partial run of the first entry that ended in the shift of
    its reload pattern, then the complete runs of the entries in completed. The abort takes
    effect in cycle `effect` (the first cycle of a core reset): the last strobe is the one the
    shift gives in that cycle or the three before it, no capture is requested after it, and
    scan enable is low from the next cycle."""
    partition = SHIFT_PARTITION
    aborted = scenario.entries[0]
    words = bench.scan.words[partition]
    shifts = bench.scan.shift_cycles[partition]
    completed = [entry if isinstance(entry, SeededLbistEntry) else seeded_copy(entry) for entry in completed]
    lengths = [(entry.total_patterns + 1) * entry.length for entry in completed]
    partial = len(words) - sum(lengths)
    low = RELOAD_PATTERN * SHIFT_LENGTH + 1
    if not low <= partial < low + SHIFT_LENGTH - 1:
        return [f"the aborted run gave {partial} strobes, the shift of pattern {RELOAD_PATTERN} is strobes "
                f"{low} to {low + SHIFT_LENGTH - 2}"]
    log.info("the aborted run ended after strobe %d of pattern %d", partial - low + 1, RELOAD_PATTERN)

    problems = port_problems(aborted, scenario, words[:partial], aborted.signatures(scenario), False)
    position = partial
    for entry, count in zip(completed, lengths):
        problems += port_problems(entry, scenario, words[position : position + count], entry.signatures(scenario), True)
        problems += bench.scan.overhead_problems(entry.test(scenario), since=shifts[position])
        position += count

    last = shifts[partial - 1]
    following = shifts[partial] if completed else bench.cycle
    falls = signals.edges("o_scan_en", partition, 0, last)
    log.info("abort in effect at cycle %d, last strobe of the aborted run at %d, scan enable fell at %s", effect,
             last, falls[:1])
    if not last <= effect < last + SHIFT_SPACING:
        problems.append(f"last strobe of the aborted run at {last}, expected within {SHIFT_SPACING} cycles up to "
                        f"{effect}")
    requests = bench.scan.captures[partition]
    made = bisect_left(requests, following) - bisect_left(requests, last)
    if made:
        problems.append(f"{made} capture requests between the aborted run's last strobe at {last} and {following}")
    if falls[:1] != [effect + 1]:
        problems.append(f"scan enable fell at {falls[:1]}, expected at {effect + 1}")
    return problems


def shift_abort_records(scenario, cause):
    """Records the model gives when the first entry's first run is aborted by cause, and the
    entries whose runs must then complete."""
    entries = scenario.entries
    aborted = entries[0]
    expected = {index: pass_record(index, entry, scenario) for index, entry in enumerate(entries)}
    if cause == "core_reset":
        return expected, entries
    if cause == "watchdog" and aborted.retry:
        expected[0] = pass_record(0, aborted, scenario, rec.STATUS_RETRIED, 2)
        return expected, entries
    expected[0] = aborted_record(0, aborted, rec.CAUSE_WATCHDOG if cause == "watchdog" else rec.CAUSE_LOCK_LOSS)
    if expected[0].status != rec.STATUS_TIMEOUT:
        return expected, entries[1:]
    # a timeout on the last run skips the rest of the partition's session
    skip = sched.skip_reason(target_timed_out=True)
    expected.update({index: skipped_record(index, entry, skip) for index, entry in enumerate(entries) if index})
    return expected, []


async def abort_in_shift(bench, scenario, cause, strobe=ABORT_STROBE):
    """Run the scenario and end the first run of its first entry in the shift of pattern N + P,
    after the given strobe of that pattern, by a watchdog expiry, a loss of lock or a core
    reset, and check the records, the port words of every run and the partition's window. The
    watchdog expiry is placed only to within a few cycles."""
    partition = SHIFT_PARTITION
    aborted = scenario.entries[0]
    model_checks(scenario)
    expected, completed = shift_abort_records(scenario, cause)
    extra = 1 << rec.FAULT_LOCK_LOSS if cause == "lock_loss" else 0
    bench.scan.record_words(partition)
    if cause == "watchdog":
        bench.scan.hold(partition, RELOAD_PATTERN - 1)

    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS + ("o_clk_sel_req", "o_pll_req", "i_pll_lock", "i_rst_n")).start()
    await booted(bench, scenario)
    session_start = bench.cycle
    if cause == "watchdog":
        # the release places the expiry a few strobes into the reload pattern
        await bench.until(lambda: partition in bench.scan.held, 30_000, "held capture")
        event = bench.scan.shift_cycles[partition][0] + aborted.watchdog * rec.WDOG_UNIT_CYCLES
        bench.scan.release(partition, event - RELEASE_LEAD - SHIFT_SPACING * strobe)
    else:
        strobes = RELOAD_PATTERN * SHIFT_LENGTH + strobe
        await bench.until(lambda: len(bench.scan.shift_cycles[partition]) >= strobes, 30_000, "top-up pattern")
        event = bench.cycle
    if cause == "lock_loss":
        bench.pll._set_lock(0)
    problems = []
    if cause == "core_reset":
        await bench.core_reset(6)
        queue = await bench.apb.read(rec.REG_RQ_STATUS)
        if queue != rec.REGISTER_RESET[rec.REG_RQ_STATUS]:
            problems.append(f"RQ_STATUS {queue:#x} right after the core reset")
        await bench.apb.unlock()
        await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
        await booted(bench, scenario)
        session_start = event + 8
    _, found = await finish_offline(bench, scenario, expected, extra_sources=extra)
    problems += found

    # cycle in which the abort takes effect, from the LBIST section
    if cause == "watchdog":
        run_start = signals.edges("o_scan_en", partition, 1)[0]
        effect = run_start + aborted.watchdog * rec.WDOG_UNIT_CYCLES
    elif cause == "lock_loss":
        effect = signals.edges("i_pll_lock", 0, 0, event)[0] + SYNC_STAGES + 2
    else:
        effect = signals.edges("i_rst_n", 0, 0, event)[0]
    problems += shift_abort_problems(bench, scenario, signals, completed, effect)
    problems += offline_window_problems(signals, partition, session_start)
    if cause == "lock_loss":
        selects = signals.edges("o_clk_sel_req", 0, 0, event)
        falls = signals.edges("o_pll_req", 0, 0, event)
        rises = signals.edges("o_pll_req", 0, 1, event)
        if not selects or not falls or falls[0] < selects[0]:
            problems.append(f"after the lock loss clock select fell at {selects[:1]} and the PLL request at {falls[:1]}")
        elif not rises or rises[0] <= falls[0]:
            problems.append(f"the PLL request did not rise again for the next at-speed test (rises {rises[:2]})")
    log.info("%s at cycle %d", cause, event)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def watchdog_in_top_up_shift(dut):
    """The watchdog of a reseeded test expires a few strobes after seed b + 1 was loaded. The
    test ends with status timeout and detail 0, and the later tests of its partition are
    skipped because it timed out on its last run."""
    bench = corner_bench(dut, seed=77)
    bench.unmeasured_counter_clocks()
    scenario = shift_abort_scenario("watchdog in shift", watchdog=1)
    await abort_in_shift(bench, scenario, "watchdog")


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def watchdog_retry_in_top_up_shift(dut):
    """As watchdog_in_top_up_shift with the retry flag: the retry starts again from the record
    seed and seed b and passes, and a test without seeds and a reseeded test with other seeds
    then pass on the same partition."""
    bench = corner_bench(dut, seed=80)
    bench.unmeasured_counter_clocks()
    # two units, so that the retry of T = 10 patterns ends within its own watchdog
    scenario = shift_abort_scenario("watchdog retry in shift", watchdog=2, retry=True)
    await abort_in_shift(bench, scenario, "watchdog")


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(strobe=[1, ABORT_STROBE])
async def lock_loss_in_top_up_shift(dut, strobe):
    """An at-speed reseeded test with the retry flag loses PLL lock at the reload strobe of seed
    b + 1 or a few strobes later. It is not retried, and the next at-speed tests on the
    partition, reseeded first, pass once the PLL is locked again."""
    bench = corner_bench(dut, seed=78 + 16 * strobe)
    bench.unmeasured_counter_clocks()
    scenario = shift_abort_scenario(f"lock loss in shift {strobe}", at_speed=True, retry=True, reseeded_next=True)
    await abort_in_shift(bench, scenario, "lock_loss", strobe)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(strobe=[1, ABORT_STROBE])
async def core_reset_in_top_up_shift(dut, strobe):
    """A core reset at the reload strobe of seed b + 1 or a few strobes later ends the session
    without a record. The boot loads the seeds again, and the rerun session passes every test
    from its record seed and seed b."""
    bench = corner_bench(dut, seed=79 + 16 * strobe)
    bench.unmeasured_counter_clocks()
    scenario = shift_abort_scenario(f"core reset in shift {strobe}")
    await abort_in_shift(bench, scenario, "core_reset", strobe)
