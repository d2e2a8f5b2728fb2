import logging
import random

import cocotb
import galois

from env import offline
from env.bench import Bench
from env.corner_models import SignalLog
from env.corner_session import (
    WINDOW_PORTS,
    aborted_record,
    corner_bench,
    empty_offline,
    fault_sources,
    finish_offline,
    online_close_problems,
    run_online,
    start,
    with_online,
)
from env.scan import OVERHEAD_TARGET
from env.scenario import LbistEntry, Scenario
from env.scoreboard import compare
from model import lbist
from model import records as rec

CYCLE_NS = 2.5
SEED = 0x0123_4567_89AB_CDEF
log = logging.getLogger("cocotb.los")

TABLE = (
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0011),
    rec.CaptureProc(0b0001, True),
    rec.CaptureProc(0b0101),
    rec.CaptureProc(0b0101, True),
    rec.CaptureProc(0b0011),
    rec.CaptureProc(0b0001, True),
    # the first pulse two cycles after the launch
    rec.CaptureProc(0b0110, True),
)
# first entry and entries used minus one
PROCEDURES = {
    "loc": (0, 0),
    "loc_0011": (1, 0),
    "los": (2, 0),
    "loc_0101": (3, 0),
    "los_0101": (4, 0),
    "mixed": (4, 3),
}
# chain length, patterns, interval log; the pattern count is never a multiple of 2^k
SHAPES = {1: (11, 3), 2: (7, 2), 512: (3, 1)}
LAUNCH_MODES = {"zero": ((0, 0), (0, 0)), "delayed": ((1, 3), (0, 2))}

MISR_POLY = galois.Poly.Degrees(list(lbist.MISR_DEGREES))


def los_scenario(**header):
    scenario = Scenario(**header)
    scenario.capture_table = TABLE
    return scenario


def set_launch_mode(bench, mode):
    launch, pulses = LAUNCH_MODES[mode]
    bench.scan.launch_delay = [launch] * rec.NUM_PARTITIONS
    bench.scan.pulse_delay = [pulses] * rec.NUM_PARTITIONS


def lbist_entry(partition, procedure, length, sig_base, **fields):
    patterns, interval_log = SHAPES[length]
    first, count = PROCEDURES[procedure]
    fields.setdefault("seed", SEED ^ (partition << 40) ^ (length << 20))
    fields.setdefault("at_speed", True)
    return LbistEntry(partition, patterns=patterns, length=length, interval_log=interval_log, sig_base=sig_base,
                      capture_first=first, capture_count=count, **fields)


def intervals(entry):
    return -(-entry.patterns >> entry.interval_log)


def pass_record(index, entry, scenario, status=rec.STATUS_PASS, runs=1):
    done, cause, detail = entry.outcome(scenario)
    assert done == rec.DONE_PASS, f"the model fails entry {index}"
    return rec.ResultRecord(index, rec.KIND_LBIST, entry.partition, status, runs, cause, 0, detail)


def detected_transition(entry, scenario, rng, tries=24):
    """A transition fault that fails the entry in the model, or the last one tried."""
    fault = None
    for _ in range(tries):
        fault = (rng.randrange(rec.NUM_CHAINS), rng.randrange(entry.length), rng.random() < 0.5)
        entry.transitions = (fault,)
        if entry.outcome(scenario)[0] != rec.DONE_PASS:
            return fault
    return fault


# independent signatures: the PRPG as a power of x in GF(2^64) and the MISR as a remainder, with galois
def galois_scan_in(seed, count):
    return lbist.scan_in_galois({0: seed}, count)


def compacted(word):
    return sum((((word >> (2 * i)) ^ (word >> (2 * i + 1))) & 1) << i for i in range(rec.NUM_CHAINS // 2))


def galois_misr(values):
    total = 0
    for value in values:
        total = total << 1 ^ value
    return int(galois.Poly.Int(total) % MISR_POLY) if total else 0


def masked_chains(entry, scenario, pattern):
    mask = scenario.xmasks.get(entry.partition, 0)
    for word in scenario.ranges.values():
        fields = rec.unpack_range(word)
        if fields["valid"] and fields["partition"] == entry.partition and fields["first"] <= pattern <= fields["last"]:
            mask |= 1 << fields["chain"]
    return mask


def port_problems(bench, entry, scenario, signatures, complete):
    """The port words of a run against galois: the scan-in stream, launch words included, is the
    phase-shifted PRPG sequence, a launch takes the place of its pattern's last shift, and the
    responses the strobes and launches sampled give the signatures. A complete run ends with
    the final unload of L strobes."""
    words = bench.scan.words[entry.partition]
    name = f"partition {entry.partition}"
    length, patterns = entry.length, entry.patterns
    procedures = entry.procedures(scenario)
    problems = []
    if complete and len(words) != (patterns + 1) * length:
        problems.append(f"{name}: {len(words)} shifts and launches, {(patterns + 1) * length} expected")
    stream = galois_scan_in(entry.seed, len(words))
    for shift, ((kind, scan_in, _), want) in enumerate(zip(words, stream)):
        if scan_in != want:
            problems.append(f"{name}: {kind} {shift} presents {scan_in:#x}, galois gives {want:#x}")
            break
    for pattern, procedure in enumerate(procedures):
        kinds = [kind for kind, _, _ in words[pattern * length : (pattern + 1) * length]]
        want = ["shift"] * (length - 1) + ["launch" if procedure.los else "shift"]
        if kinds and kinds != want[: len(kinds)]:
            problems.append(f"{name}: pattern {pattern} ({procedure}) shifts {kinds}")
            break
    responses = [[out for _, _, out in words[(pattern + 1) * length : (pattern + 2) * length]]
                 for pattern in range(patterns)]
    values = []
    seen = []
    ends = lbist.LbistTest.from_desc(entry.desc()).interval_ends()
    for pattern, response in enumerate(responses):
        if len(response) < length:
            break
        keep = ~masked_chains(entry, scenario, pattern) & ((1 << rec.NUM_CHAINS) - 1)
        values += [compacted(word & keep) for word in response]
        if pattern in ends:
            seen.append(galois_misr(values))
    if seen != list(signatures[: len(seen)]) or not seen:
        problems.append(f"{name}: galois signatures {[hex(s) for s in seen]}, model {[hex(s) for s in signatures]}")
    return problems


def log_overheads(bench, entries, what):
    overheads = [item for entry in entries for item in bench.scan.pattern_overheads(entry.partition)]
    values = [value for value, _, _ in overheads]
    if values:
        worst = {}
        for value, _, (mask, los) in overheads:
            name = f"{'launch-on-shift' if los else 'launch-on-capture'} {mask:04b}"
            worst[name] = max(worst.get(name, 0), value)
        log.info("%s: overhead per pattern beyond 4 cycles per strobe and the capture handshake: min %d, max %d, "
                 "mean %.2f over %d patterns (target at most %d), worst by procedure %s", what, min(values),
                 max(values), sum(values) / len(values), len(values), OVERHEAD_TARGET, worst)


# procedures


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(launch=list(LAUNCH_MODES), faults=[False, True])
async def procedures(dut, launch, faults):
    """Every procedure at chain lengths 1 and 2, each on a partition of its own, with the
    pattern count not a multiple of the interval. Without faults the records pass and galois
    gives the same signatures from the port words, with X-mask and range mask on launch-on-shift
    partitions. With faults each partition has a transition fault that the model finds where it
    can, and the records follow the model."""
    bench = Bench(dut, seed=61 + 2 * faults + (launch == "zero"))
    bench.unmeasured_counter_clocks()
    set_launch_mode(bench, launch)
    scenario = los_scenario()
    rng = random.Random(f"procedures {launch} {faults}")
    base = 0
    for length in (1, 2):
        for procedure in PROCEDURES:
            partition = len(scenario.entries)
            entry = lbist_entry(partition, procedure, length, base)
            base += intervals(entry)
            scenario.add(entry)
    if faults:
        for entry in scenario.entries:
            detected_transition(entry, scenario, rng)
        # slow paths never show without the PLL clock
        slow = lbist_entry(len(scenario.entries), "loc_0011", 2, base, at_speed=False)
        fault = next((entry.transitions[0] for entry in scenario.entries if entry.length == 2
                      and entry.capture_first == 1 and entry.outcome(scenario)[0] != rec.DONE_PASS), None)
        assert fault is not None, "the model finds no transition fault with launch-on-capture 0011 at speed"
        slow.transitions = (fault,)
        scenario.add(slow)
    else:
        scenario.xmasks[2] = rng.getrandbits(rec.NUM_CHAINS)
        scenario.xmasks[10] = 1 << 7 | 1 << 100
        scenario.ranges[0] = rec.pack_range(first=1, last=3, chain=5, partition=10)
        scenario.ranges[1] = rec.pack_range(first=2, last=2, chain=64, partition=11)
    for entry in scenario.entries:
        bench.scan.record_words(entry.partition)

    expected = {index: entry.expect(index, scenario) for index, entry in enumerate(scenario.entries)}
    failing = [index for index, record in expected.items() if record.status != rec.STATUS_PASS]
    log.info("model verdicts: %s", {index: (entry.transitions, expected[index].status)
                                    for index, entry in enumerate(scenario.entries)})
    if faults:
        assert len(failing) >= 4, f"the model finds only {len(failing)} of the transition faults"
        assert expected[len(scenario.entries) - 1].status == rec.STATUS_PASS, "a slow path fails without the PLL"
    else:
        assert not failing, f"the model fails entries {failing} without faults"

    assert scenario.boot().valid, "the model rejects the image"
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    _, problems = await finish_offline(bench, scenario, expected, limit=100_000)
    for index, entry in enumerate(scenario.entries):
        if faults:
            signatures = lbist.run_lbist(entry.partition_model(), entry.test(scenario)).signatures
        else:
            signatures = entry.signatures(scenario)
        problems += port_problems(bench, entry, scenario, signatures, index not in failing)
        if index not in failing:
            problems += bench.scan.overhead_problems(entry.test(scenario))
    log_overheads(bench, scenario.entries, f"{launch} launch")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def long_chains(dut):
    """Every procedure at chain length 512 with three patterns and the zero-latency launch,
    galois signatures from the port words, and a transition fault on launch-on-shift."""
    bench = Bench(dut, seed=65)
    bench.unmeasured_counter_clocks()
    set_launch_mode(bench, "zero")
    scenario = los_scenario()
    base = 0
    for partition, procedure in enumerate(PROCEDURES):
        entry = lbist_entry(partition, procedure, 512, base)
        base += intervals(entry)
        scenario.add(entry)
    faulty = lbist_entry(len(scenario.entries), "los", 512, base)
    detected_transition(faulty, scenario, random.Random("long chains"))
    scenario.add(faulty)
    for entry in scenario.entries:
        bench.scan.record_words(entry.partition)
    expected = {index: entry.expect(index, scenario) for index, entry in enumerate(scenario.entries)}
    log.info("transition fault %s: model record %s", faulty.transitions, expected[len(expected) - 1].describe())

    assert scenario.boot().valid, "the model rejects the image"
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    _, problems = await finish_offline(bench, scenario, expected, limit=100_000)
    for index, entry in enumerate(scenario.entries):
        signatures = lbist.run_lbist(entry.partition_model(), entry.test(scenario)).signatures
        problems += port_problems(bench, entry, scenario, signatures, expected[index].status == rec.STATUS_PASS)
        if not entry.transitions:
            problems += bench.scan.overhead_problems(entry.test(scenario))
    log_overheads(bench, scenario.entries, "length 512")
    offline.conclude(bench, problems)


# all partitions at once

MIXES = [(4, 3), (2, 2), (0, 3), (1, 3), (3, 3), (2, 3), (4, 2), (5, 2), (6, 1), (3, 1), (1, 2), (0, 2), (4, 1), (2, 1),
         (5, 0), (7, 0)]
ALL_SHAPES = {"length8": (8, 0, 16), "length1": (1, 3, 64)}


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(shape=list(ALL_SHAPES))
async def all_partitions_mixed(dut, shape):
    """LBIST on all sixteen partitions at once at the shortest legal interval (2^k times L is
    8), each with its own mix of procedures. Every record passes and every pattern's overhead
    beyond 4 cycles per strobe and the capture handshake is at most four cycles. The port
    words give the same signatures with galois."""
    length, interval_log, patterns = ALL_SHAPES[shape]
    assert length << interval_log == rec.MIN_INTERVAL_SHIFTS
    bench = Bench(dut, seed=66)
    bench.unmeasured_counter_clocks()
    scenario = los_scenario()
    intervals = -(-patterns >> interval_log)
    for partition, (first, count) in enumerate(MIXES):
        scenario.add(LbistEntry(partition, seed=SEED ^ (partition << 36), patterns=patterns, length=length,
                                interval_log=interval_log, sig_base=partition * intervals, at_speed=True,
                                capture_first=first, capture_count=count))
    expected = {index: pass_record(index, entry, scenario) for index, entry in enumerate(scenario.entries)}
    for entry in scenario.entries:
        bench.scan.record_words(entry.partition)
    assert scenario.boot().valid, "the model rejects the image"
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    _, problems = await finish_offline(bench, scenario, expected)
    for entry in scenario.entries:
        problems += port_problems(bench, entry, scenario, entry.signatures(scenario), True)
        problems += bench.scan.overhead_problems(entry.test(scenario))
    log_overheads(bench, scenario.entries, f"16 partitions, {shape}")
    offline.conclude(bench, problems)


# aborts during a launch-on-shift request

ABORT_PARTITION = 6
# pattern 2 of the mixed procedure is launch-on-shift 0001 and absorbs a response
HELD_CAPTURE = 2


def abort_entry(**fields):
    fields.setdefault("seed", 0x5EED_0F10_5A1B_2C3D)
    return LbistEntry(ABORT_PARTITION, patterns=6, length=4, interval_log=1, sig_base=0, at_speed=True,
                      capture_first=4, capture_count=3, **fields)


async def held_request(bench, partition):
    await bench.until(lambda: partition in bench.scan.held, 30_000, "held launch-on-shift capture")
    held = bench.scan.held[partition]
    procs = bench.scan.capture_procs[partition]
    assert procs[HELD_CAPTURE] == (0b0001, True), f"held capture is {procs[HELD_CAPTURE]}, not launch-on-shift 0001"
    return held


def handshake_problems(signals, bench, partition, held, release, shifts_after=0):
    """The held launch-on-shift request ends with capture-done: the request falls after the
    release, capture-done falls after it, and no strobe comes before capture-done is seen low."""
    problems = []
    request_falls = signals.edges("o_cap_req", partition, 0, held)
    done_falls = signals.edges("i_cap_done", partition, 0, held)
    shifts = [cycle for cycle in bench.scan.shift_cycles[partition] if cycle > held]
    if not request_falls or request_falls[0] <= release:
        problems.append(f"capture request fell at {request_falls[:1]}, capture-done rose at {release}")
    if not done_falls:
        problems.append("capture-done never fell")
    elif shifts and shifts[0] < done_falls[0] + 2:
        problems.append(f"strobe at {shifts[0]} before the synchronized capture-done fell ({done_falls[0]})")
    if len(shifts) != shifts_after:
        problems.append(f"{len(shifts)} strobes after the held capture, {shifts_after} expected")
    if bench.scan.abandoned[partition]:
        problems.append("a capture request fell without capture-done")
    return problems


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(cause=["watchdog", "lock_loss", "quiesce_loss", "capture_timeout"])
async def abort_during_launch_on_shift(dut, cause):
    """An abort reaches an at-speed LBIST while capture-done of a launch-on-shift request is
    held back: the watchdog, a lock loss, a quiesce loss in an on-line session, or no
    capture-done at all. The handshake ends before the test does, scan enable and the launch
    word stay put through it, and the record carries the cause without a retry."""
    partition = ABORT_PARTITION
    bench = corner_bench(dut, seed=67)
    bench.unmeasured_counter_clocks()
    online = cause == "quiesce_loss"
    entry = abort_entry(retry=cause in ("lock_loss", "quiesce_loss"), watchdog=2, offline=not online, online=online)
    scenario = los_scenario(quiesce_debounce=8, quiesce_timeout=4)
    scenario.add(entry)
    bench.scan.hold(partition, HELD_CAPTURE)
    assert scenario.boot().valid, "the model rejects the image"
    await start(bench, scenario)
    if online:
        await empty_offline(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS + ("o_clk_sel_req", "o_pll_req")).start()
    session_start = bench.cycle
    events = {}

    async def abort():
        held = await held_request(bench, partition)
        events["held"] = held
        if cause == "watchdog":
            release = bench.scan.shift_cycles[partition][0] + entry.watchdog * rec.WDOG_UNIT_CYCLES + 200
        elif cause == "capture_timeout":
            return
        else:
            await bench.cycles(20)
            if cause == "lock_loss":
                bench.pll._set_lock(0)
            else:
                bench.scan.drop_ack(partition)
            events["event"] = bench.cycle
            release = bench.cycle + 40
        events["release"] = release
        bench.scan.release(partition, release)

    aborter = cocotb.start_soon(abort())
    if online:
        await run_online(bench, partition, 100_000)
        await aborter
        records = await bench.apb.drain()
        problems = compare(records, with_online({0: aborted_record(0, entry, rec.CAUSE_QUIESCE_LOSS)}))
        sources = offline.record_sources(records) | 1 << rec.FAULT_QUIESCE_LOSS
        seen = await fault_sources(bench)
        if seen != sources:
            problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
        close, first_step = online_close_problems(signals, partition, events["event"])
        problems += close
        done_falls = signals.edges("i_cap_done", partition, 0, events["held"])
        if first_step is not None and (not done_falls or done_falls[0] >= first_step):
            problems.append(f"window closed at {first_step}, capture-done fell at {done_falls[:1]}")
    elif cause == "capture_timeout":
        await offline.wait_boot(bench, 20_000)
        await offline.wait_idle(bench, 60_000)
        await aborter
        await bench.cycles(rec.GLOBAL_RESET_CYCLES + 16)
        records = await bench.apb.drain()
        expected = {0: rec.ResultRecord(0, rec.KIND_LBIST, partition, rec.STATUS_FAIL, 1, rec.CAUSE_CAPTURE_TIMEOUT, 0, 0)}
        problems = compare(records, expected)
        sources = offline.record_sources(records) | 1 << rec.FAULT_CAPTURE_TIMEOUT
        seen = await fault_sources(bench)
        if seen != sources:
            problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
        held = events["held"]
        falls = signals.edges("o_cap_req", partition, 0, held)
        if not falls or not rec.CAPTURE_TIMEOUT_CYCLES <= falls[0] - held <= rec.CAPTURE_TIMEOUT_CYCLES + 16:
            problems.append(f"held launch-on-shift request at {held} dropped at {falls[:1]}, timeout "
                            f"{rec.CAPTURE_TIMEOUT_CYCLES}")
        if bench.scan.abandoned[partition] != 1:
            problems.append(f"{bench.scan.abandoned[partition]} abandoned capture requests, expected 1")
        if [cycle for cycle in bench.scan.shift_cycles[partition] if cycle > held]:
            problems.append("strobes after the stuck request")
        resets = bench.dut.o_part_rst_req.value.to_unsigned()
        clamps = bench.dut.o_clamp.value.to_unsigned()
        if resets != 1 << partition or clamps != 1 << partition:
            problems.append(f"after the session o_part_rst_req {resets:#06x}, o_clamp {clamps:#06x}, expected only "
                            f"partition {partition}")
        if bench.dut.o_scan_en.value.to_unsigned() >> partition & 1:
            problems.append("scan enable high on the stuck partition after the session")
        offline.conclude(bench, problems)
        return
    else:
        await offline.wait_boot(bench, 20_000)
        extra = 1 << rec.FAULT_LOCK_LOSS if cause == "lock_loss" else 0
        want = rec.CAUSE_LOCK_LOSS if cause == "lock_loss" else rec.CAUSE_WATCHDOG
        _, problems = await finish_offline(bench, scenario, {0: aborted_record(0, entry, want)}, extra_sources=extra)
        await aborter
    problems += handshake_problems(signals, bench, partition, events["held"], events["release"])
    if cause == "lock_loss":
        selects = signals.edges("o_clk_sel_req", 0, 0, events["event"])
        pll = signals.edges("o_pll_req", 0, 0, events["event"])
        if not selects or not pll or pll[0] < selects[0]:
            problems.append(f"after the lock loss clock select fell at {selects[:1]} and the PLL request at {pll[:1]}")
    log.info("%s: request held at %d, event at %s, released at %d", cause, events["held"], events.get("event"),
             events["release"])
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def retried_launch_on_shift(dut):
    """The watchdog expires while a launch-on-shift request of the first run waits for
    capture-done. The retry starts only after the handshake, runs the mixed procedures again
    from the seed and passes."""
    partition = ABORT_PARTITION
    bench = corner_bench(dut, seed=68)
    bench.unmeasured_counter_clocks()
    entry = abort_entry(retry=True, watchdog=2)
    scenario = los_scenario()
    scenario.add(entry)
    bench.scan.hold(partition, HELD_CAPTURE)
    assert scenario.boot().valid, "the model rejects the image"
    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    held = await held_request(bench, partition)
    release = bench.scan.shift_cycles[partition][0] + entry.watchdog * rec.WDOG_UNIT_CYCLES + 200
    bench.scan.release(partition, release)
    strobes = len(bench.scan.shift_cycles[partition])

    expected = {0: pass_record(0, entry, scenario, rec.STATUS_RETRIED, 2)}
    _, problems = await finish_offline(bench, scenario, expected)
    launches = sum(1 for procedure in entry.procedures(scenario) if procedure.los)
    problems += handshake_problems(signals, bench, partition, held, release,
                                   (entry.patterns + 1) * entry.length - launches)
    held_strobes = sum(entry.length - proc.los for proc in entry.procedures(scenario)[:HELD_CAPTURE + 1])
    if strobes != held_strobes:
        problems.append(f"{strobes} strobes before the held request, {held_strobes} expected")
    procs = bench.scan.capture_procs[partition][HELD_CAPTURE + 1 :]
    want = [(proc.mask, proc.los) for proc in entry.procedures(scenario)]
    if procs != want:
        problems.append(f"retry requests {procs}, table gives {want}")
    problems += bench.scan.overhead_problems(entry.test(scenario), since=release)
    offline.conclude(bench, problems)


# on-line


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def online_launch_on_shift(dut):
    """An on-line session of a partition with a transition fault and two at-speed LBISTs,
    one launch-on-shift and one mixed. Both records follow the model and the window opens and
    closes as in any on-line session."""
    partition = 9
    bench = corner_bench(dut, seed=69)
    bench.unmeasured_counter_clocks()
    scenario = los_scenario(quiesce_debounce=8, quiesce_timeout=4)
    first = LbistEntry(partition, seed=0x7A11_0E5D_33C4_9B01, patterns=9, length=3, interval_log=2, sig_base=0,
                       at_speed=True, capture_first=2, capture_count=0, offline=False, online=True)
    # the second test starts with launch-on-capture, because its partition holds what the first one left
    second = LbistEntry(partition, seed=0x1B2C_3D4E_5F60_7182, patterns=10, length=3, interval_log=2, sig_base=4,
                        at_speed=True, capture_first=5, capture_count=2, offline=False, online=True)
    scenario.add(first)
    scenario.add(second)
    # a fault that the mixed test finds and the launch-on-shift test does not, where one exists
    rng = random.Random("online")
    for _ in range(40):
        first.transitions = second.transitions = ((rng.randrange(rec.NUM_CHAINS), rng.randrange(3), rng.random() < 0.5),)
        if first.outcome(scenario)[0] == rec.DONE_PASS and second.outcome(scenario)[0] != rec.DONE_PASS:
            break
    expected = with_online({0: first.expect(0, scenario), 1: second.expect(1, scenario)})
    log.info("transition fault %s: model records %s, %s", second.transitions, expected[0].describe(),
             expected[1].describe())

    assert scenario.boot().valid, "the model rejects the image"
    await start(bench, scenario)
    await empty_offline(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    started = await run_online(bench, partition, 100_000)
    records = await bench.apb.drain()
    problems = compare(records, expected)
    sources = offline.record_sources(records)
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
    launches = [proc for proc in bench.scan.capture_procs[partition] if proc[1]]
    if not launches:
        problems.append("no launch-on-shift request in the on-line session")
    close, _ = online_close_problems(signals, partition, started)
    problems += close
    if expected[0].status == rec.STATUS_PASS:
        problems += bench.scan.overhead_problems(first.test(scenario), since=started)
    offline.conclude(bench, problems)
