import logging
import random
from dataclasses import replace

import cocotb

from env import builds, offline
from env.axi_write import RESP_OKAY, RESP_SLVERR
from env.bench import Bench
from env.corner_session import fault_sources, run_online, start, with_online
from env.dump_check import (
    DUMP_FAULT,
    DumpEntry,
    DumpScenario,
    burst_problems,
    memory_problems,
    port_word_problems,
    predict,
    register_problems,
    walk_problems,
)
from env.scoreboard import compare
from model import dump
from model import records as rec

BUILD = builds.current()
CYCLE_NS = 2.5
BASE = 0x0001_0000
SIZE = 0x8000
TIMEOUT = 0x400
BUFFER = {"base": BASE, "size": SIZE, "limit": rec.MAX_DUMP_LIMIT, "timeout": TIMEOUT}
LOCK_LOSS_FAULT = 1 << rec.FAULT_LOCK_LOSS
FILL = 0xA5
log = logging.getLogger("cocotb.dump_faults")


# stimulus


def dump_entry(scenario, partition, name, interval=0, length=8, patterns=16, interval_log=2, **fields):
    """A retried LBIST with the dump flag and a stuck-at fault that the model finds first in the
    given interval. Entries of one partition share its model in the bench, so a later entry of
    a partition keeps the fault of the first and only its seed is drawn."""
    rng = random.Random(f"{name} {partition}")
    fields.setdefault("sig_base", sum(entry.intervals for entry in scenario.entries))
    entry = DumpEntry(partition, patterns=patterns, length=length, interval_log=interval_log, **fields)
    shared = next((other for other in scenario.entries if other.partition == partition), None)
    if shared is not None:
        assert shared.length == length, "entries of one partition need one chain length"
    for _ in range(200):
        entry.seed = rng.getrandbits(64) | 1
        if shared is not None:
            entry.faults = shared.faults
        else:
            entry.faults = ((rng.randrange(rec.NUM_CHAINS), rng.randrange(length), rng.randrange(2)),)
        first, second = entry.runs(scenario)
        if not first.passed and not second.passed and first.interval == interval == second.interval:
            scenario.add(entry)
            return entry
    raise AssertionError(f"no stuck-at fault of partition {partition} fails first in interval {interval}")


def run_strobes(entry, interval=0):
    """Strobes of a launch-on-capture run that stops at its mismatch in an interval."""
    end = min((interval + 1) << entry.interval_log, entry.total_patterns)
    return (end + 1) * entry.length


def aborted(expectation, cause):
    """The record of a dumping test whose run 2 was aborted: its dump fields and nothing else
    in the detail, because an aborted run leaves the LBIST detail at zero."""
    fields = rec.LBIST_DUMP_DETAIL.unpack(expectation.record.detail)
    detail = rec.LBIST_DUMP_DETAIL.pack(dump_status=fields["dump_status"], dump_seq=fields["dump_seq"])
    return replace(expectation.record, status=rec.STATUS_FAIL, cause=cause, detail=detail)


async def dump_session(dut, seed, scenario):
    """Power on with the scenario's image and a buffer filled with a marker byte."""
    bench = Bench(dut, seed=seed, build=scenario.build)
    bench.unmeasured_counter_clocks()
    await start(bench, scenario)
    bench.axi_write.write(BASE, bytes([FILL]) * SIZE)
    return bench


# checks beyond the model's


def region(bench, expectation, since=0):
    plan = expectation.plan
    span = range(plan.address, plan.address + max(plan.region_length, 1))
    return [burst for burst in bench.axi_write.bursts if burst.address in span and burst.aw_cycle >= since]


def data_bursts(bursts, start=BASE):
    """The bursts of a region other than its two header bursts."""
    return [burst for burst in bursts if burst.address != start]


def words_sent(bursts, start=BASE):
    """Words sent in the data bursts of the region at start, as the write data channel carried
    them."""
    return sum(len(burst.beats) for burst in data_bursts(bursts, start)) // 2


def untouched_problems(bench, expectation, written):
    """The 96 bytes after the header and the region past the words written keep the marker."""
    plan = expectation.plan
    problems = []
    header = dump.HEADER_BEATS * dump.BEAT_BYTES
    spans = ((plan.address + header, plan.address + dump.HEADER_SLOT),
             (plan.word_address(written), plan.address + plan.region_length))
    for begin, end in spans:
        data = bench.axi_write.read(begin, end - begin) if end > begin else b""
        if data != bytes([FILL]) * len(data):
            offset = next(index for index, value in enumerate(data) if value != FILL)
            problems.append(f"dump {plan.seq}: byte at {begin + offset:#x} written outside the header and words")
    return problems


def sent_problems(bench, expectation, bursts=None, final=True, open_header=False):
    bursts = region(bench, expectation) if bursts is None else bursts
    problems = burst_problems(bench, expectation, bursts, final)
    problems += memory_problems(bench, expectation, open_header)
    problems += untouched_problems(bench, expectation, 0 if open_header else len(expectation.words))
    return problems


def answered_words_problems(bench, expectation, bursts):
    """Checks of a region whose data bursts may have been answered with SLVERR: the bursts and
    the header as usual, and in memory the words of the bursts answered OKAY, because the
    slave stores no beat of a burst it answers with an error."""
    problems = burst_problems(bench, expectation, bursts)
    problems += memory_problems(bench, expectation, words=False)
    problems += untouched_problems(bench, expectation, len(expectation.words))
    plan = expectation.plan
    for burst in data_bursts(bursts, plan.address):
        if burst.resp != RESP_OKAY:
            continue
        first = (burst.address - plan.word_address(0)) // dump.WORD_BYTES
        count = len(burst.beats) // 2
        stored = dump.read_words(bench.axi_write.read, burst.address, count)
        if stored != expectation.words[first : first + count]:
            problems.append(f"dump {plan.seq}: words {first} to {first + count - 1} in memory differ from the model")
    return problems


def held_gaps(cycles, length):
    """Gaps between the strobes of one pattern longer than the four cycles of an unheld
    sequencer, from the strobe cycles of one launch-on-capture run."""
    gaps = []
    for first in range(0, len(cycles), length):
        pattern = cycles[first : first + length]
        gaps += [later - earlier for earlier, later in zip(pattern, pattern[1:]) if later - earlier != 4]
    return gaps


def session_release(bench):
    """Cycle of the release of every partition at the end of the last session."""
    cycle, value = bench.part_rst_history[-1]
    return cycle if value == 0 else None


# AXI errors


def final_header_number(entry, scenario):
    """Number of the final header burst of an entry's dump when it is the first dump."""
    return len(predict(0, entry, scenario, dump.DumpUnit(scenario.dump_config())).plan.bursts()) - 1


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(burst=["data", "open_header", "final_header"])
async def bus_error(dut, burst):
    """SLVERR on the second data burst, on the open header or on the final header. The bursts
    already addressed are sent in full, no burst follows except the final header with status
    bus error, and the scan dump fault is raised. An error on the open header leaves the
    region without data. An error on the final header, written with status complete, gives
    the record status bus error and no second final header."""
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    entry = dump_entry(scenario, 5, "bus error")
    number = {"data": 2, "open_header": 0, "final_header": final_header_number(entry, scenario)}[burst]
    bench = await dump_session(dut, 101 + number, scenario)
    bench.axi_write.error_bursts = {number}
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)

    bursts = bench.axi_write.bursts
    sent = words_sent(bursts)
    unit = dump.DumpUnit(scenario.dump_config())
    if burst == "final_header":
        expected = predict(0, entry, scenario, unit)
        record = dump.with_dump(expected.record, dump.DUMP_BUS_ERROR, expected.plan.seq)
        problems = burst_problems(bench, expected, bursts)
        # the slave stores nothing of a burst it answers with an error
        problems += memory_problems(bench, expected, header=dump.HEADER_OPEN, words=True)
        if sent != expected.plan.words_taken:
            problems.append(f"{sent} of {expected.plan.words_taken} words sent before the final header")
    else:
        expected = predict(0, entry, scenario, unit, bus_error=True, words_sent=sent)
        record = expected.record
        problems = answered_words_problems(bench, expected, bursts)
        # the first data burst and the failing one, eight words each
        least = dump.BURST_BEATS if burst == "data" else 0
        if sent < least or (burst == "open_header" and sent):
            problems.append(f"{sent} words sent, error on burst {number}")
    errors = [item for item in bursts if item.resp == RESP_SLVERR]
    if [item.number for item in errors] != [number]:
        problems.append(f"SLVERR on bursts {[item.number for item in errors]}, only burst {number} asked for it")
    else:
        late = [item.number for item in bursts[:-1] if item.aw_cycle > errors[0].b_cycle]
        if late or (burst == "final_header" and bursts[-1].number != number):
            problems.append(f"bursts {late or [bursts[-1].number]} addressed after the error response at cycle "
                            f"{errors[0].b_cycle}")
    _, found = await offline.finish_session(bench, scenario, {0: record}, extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    log.info("error on burst %d: %d of %d words sent", number, sent, expected.plan.words_taken)
    offline.conclude(bench, problems)


# slave that never answers

HANGS = {"aw": "aw", "w": "w", "b": "b", "final_b": "b"}


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(hang=list(HANGS))
async def slave_never_answers(dut, hang):
    """From the open header on the slave never takes the address, never takes a beat or never
    answers, or it withholds only the response to the final header. The dump times out with
    status incomplete and the scan dump fault, the header is not rewritten, the valid signals
    stay up and the unit stays busy and hung. The next test of the partition fails its first
    run, and its retry gets status hung, takes no region and is not held. The session end
    waits DUMP_TIMEOUT cycles for the unanswered burst, and a DUMP_PTR write is refused while
    the unit is busy. A slave that takes the address or the beats at last ends the hung state,
    and DUMP_PTR can be reset again."""
    timeout = 200
    partition = 9
    scenario = DumpScenario(BUILD, dump_buffer=dict(BUFFER, timeout=timeout))
    first = dump_entry(scenario, partition, "hung first")
    second = dump_entry(scenario, partition, "hung second")
    number = final_header_number(first, scenario) if hang == "final_b" else 0
    bench = await dump_session(dut, 103 + list(HANGS).index(hang), scenario)
    bench.axi_write.hang(number, HANGS[hang])
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)

    unit = dump.DumpUnit(scenario.dump_config())
    sent = None if hang == "final_b" else 0
    expected = [predict(0, first, scenario, unit, slave_timeout=True, words_sent=sent),
                predict(1, second, scenario, unit)]
    bursts = bench.axi_write.bursts
    problems = []
    plan = expected[0].plan
    if hang == "aw":
        if bursts:
            problems.append(f"{len(bursts)} bursts taken by a slave that never takes an address")
        if not int(dut.o_awvalid.value) or dut.o_awaddr.value.to_unsigned() != plan.address:
            problems.append("AWVALID of the open header dropped")
    elif hang == "final_b":
        # the final header went out with status complete before the wait expired
        written = replace(expected[0], status=dump.DUMP_COMPLETE)
        problems += burst_problems(bench, written, bursts[:-1], final=False)
        problems += memory_problems(bench, written)
        if bursts[-1].data != plan.header(dump.DUMP_COMPLETE, len(written.words)) or bursts[-1].b_cycle is not None:
            problems.append(f"last burst {bursts[-1].number} is not the unanswered final header")
    else:
        shape = [(item.address, item.length, len(item.beats)) for item in bursts]
        beats = 0 if hang == "w" else dump.HEADER_BEATS
        if shape != [(plan.address, dump.HEADER_BEATS, beats)]:
            problems.append(f"bursts {shape}, only the open header expected")
        if hang == "w" and not int(dut.o_wvalid.value):
            problems.append("WVALID of the open header dropped")
        if hang == "b":
            problems += memory_problems(bench, expected[0], open_header=True)
            if bursts and bursts[0].data != plan.header():
                problems.append("open header beats differ from the model")
    problems += untouched_problems(bench, expected[0], len(expected[0].words))
    if hang in ("aw", "w") and bench.axi_write.read(plan.address, 32) != bytes([FILL]) * 32:
        problems.append("header slot written although no beat was taken")

    # the second test's retry is not held
    cycles = bench.scan.shift_cycles[partition]
    strobes = run_strobes(second)
    if len(cycles) != 4 * strobes:
        problems.append(f"{len(cycles)} strobes on partition {partition}, four runs to the mismatch give {4 * strobes}")
    else:
        held = held_gaps(cycles[3 * strobes :], second.length)
        if held:
            problems.append(f"strobes of the second test's retry {held} cycles apart within a pattern, it was held")

    # the session end waits the dump timeout
    release = session_release(bench)
    wait = None if release is None else release - cycles[-1]
    if wait is None or not timeout <= wait <= timeout + 64:
        problems.append(f"partitions released {wait} cycles after the last strobe, DUMP_TIMEOUT is {timeout}")

    await bench.apb.write(rec.REG_DUMP_PTR, 0, error=True)
    records = {index: item.record for index, item in enumerate(expected)}
    _, found = await offline.finish_session(bench, scenario, records, extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)

    # a slave that takes the open header at last ends the hung state
    if hang in ("aw", "w"):
        slave = bench.axi_write
        slave.release()
        await bench.until(lambda: slave.bursts and slave.bursts[0].b_cycle is not None, 1_000, "the late response")
        unit.answered()
        problems += await register_problems(bench, unit)
        problems += memory_problems(bench, expected[0], open_header=True)
        await bench.apb.write(rec.REG_DUMP_PTR, 0)
        assert unit.write_ptr(0)
        problems += await register_problems(bench, unit)
    log.info("hang %s from burst %d: session end %s cycles after the last strobe", hang, number, wait)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def late_response_ends_session_wait(dut):
    """The slave answers the final header only after DUMP_TIMEOUT has expired on that wait, so
    the dump ends incomplete with the scan dump fault and the unit is hung when the session
    ends. The response then arrives while the session end waits, and the partitions are
    released right after it, before the end wait's own DUMP_TIMEOUT cycles have passed."""
    timeout = 200
    late = timeout + 100
    partition = 9
    scenario = DumpScenario(BUILD, dump_buffer=dict(BUFFER, timeout=timeout))
    entry = dump_entry(scenario, partition, "late final response")
    final = final_header_number(entry, scenario)
    bench = await dump_session(dut, 131, scenario)
    slave = bench.axi_write
    await offline.wait_boot(bench, 20_000)

    # every burst before the final header answered at once, the final header late
    await bench.until(lambda: sum(burst.answered for burst in slave.bursts) == final, 60_000,
                      "the data responses")
    slave.response_delay = late
    await offline.wait_idle(bench, 100_000)

    unit = dump.DumpUnit(scenario.dump_config())
    expected = predict(0, entry, scenario, unit, slave_timeout=True)
    unit.answered()
    problems = []
    bursts = slave.bursts
    header = bursts[-1] if bursts else None
    if header is None or header.number != final or not header.answered:
        problems.append("the final header was not answered at last")
    else:
        written = replace(expected, status=dump.DUMP_COMPLETE)
        problems += burst_problems(bench, written, bursts[:-1], final=False)
        problems += memory_problems(bench, written)
        if header.b_cycle - header.last_cycle < late:
            problems.append(f"final header answered {header.b_cycle - header.last_cycle} cycles after its "
                            f"last beat, {late} set")
        release = session_release(bench)
        if release is None or not header.b_cycle < release <= header.b_cycle + 16:
            problems.append(f"partitions released at cycle {release}, the late response came at {header.b_cycle}")
        elif release - header.last_cycle >= 2 * timeout:
            problems.append(f"partitions released {release - header.last_cycle} cycles after the final "
                            "header, so the end wait expired instead of seeing the response")
        log.info("final header at %d, answered at %d, partitions released at %s", header.last_cycle,
                 header.b_cycle, release)
    _, found = await offline.finish_session(bench, scenario, {0: expected.record}, extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# SD-1


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def slow_slave_held_cycles(dut):
    """SD-1: a slave that takes one beat every eight cycles holds the dumping run so long that
    it lasts past its watchdog count, which held cycles do not reach. The record is the
    signature failure with its detail and a complete dump, not a timeout. DUMP_PTR and
    DUMP_STATUS are read throughout the session."""
    watchdog = 1
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    entry = dump_entry(scenario, 7, "slow slave", length=8, patterns=32, interval_log=4, watchdog=watchdog)
    bench = await dump_session(dut, 105, scenario)
    bench.scan.cap_delay = [(1, 2)] * rec.NUM_PARTITIONS
    bench.scan.record_words(entry.partition)
    bench.axi_write.slow(8)
    await offline.wait_boot(bench, 20_000)
    samples = await poll_until_idle(bench, 100_000)

    unit = dump.DumpUnit(scenario.dump_config())
    expected = predict(0, entry, scenario, unit)
    problems = sent_problems(bench, expected)
    problems += port_word_problems(bench, expected, scenario)
    problems += busy_problems(bench, expected, samples, bench.scan.shift_cycles[entry.partition][run_strobes(entry)])
    strobes = run_strobes(entry)
    cycles = bench.scan.shift_cycles[entry.partition]
    if len(cycles) != 2 * strobes:
        problems.append(f"{len(cycles)} strobes, two runs to the mismatch give {2 * strobes}")
    else:
        bound = watchdog * rec.WDOG_UNIT_CYCLES
        first, second = cycles[strobes - 1] - cycles[0], cycles[-1] - cycles[strobes]
        log.info("run 1 %d cycles, dumping run 2 %d cycles, watchdog %d", first, second, bound)
        assert first + 100 < bound < second - 100, f"runs of {first} and {second} cycles do not bracket {bound}"
    _, found = await offline.finish_session(bench, scenario, {0: expected.record})
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


async def poll_until_idle(bench, limit, interval=40):
    """DUMP_PTR and DUMP_STATUS read every few cycles until the session is idle, as
    (cycle of the read, DUMP_PTR, DUMP_STATUS)."""
    samples = []
    for _ in range(0, limit, interval):
        pointer = await bench.apb.read(rec.REG_DUMP_PTR)
        status = await bench.apb.read(rec.REG_DUMP_STATUS)
        samples.append((bench.cycle, pointer, status))
        if await bench.apb.session_state() == rec.SESSION_IDLE:
            return samples
        await bench.cycles(interval)
    raise AssertionError(f"session not idle within {limit} cycles")


def busy_problems(bench, expectation, samples, retry):
    """DUMP_PTR and DUMP_STATUS of a single dump during the session: 0 before the retry, the
    region reserved and busy with the next sequence number from the open header to the final
    response, idle after it. Reads within four cycles of an edge are not judged."""
    plan = expectation.plan
    bursts = region(bench, expectation)
    if not bursts or bursts[-1].b_cycle is None:
        return ["no answered final header to time the dump by"]
    opened, ended = bursts[0].aw_cycle, bursts[-1].b_cycle
    problems = []
    inside = 0
    for cycle, pointer, status in samples:
        if cycle < retry - 16:
            want = (plan.ptr, rec.DUMP_STATUS_LAYOUT.pack(next_seq=plan.seq))
        elif opened + 4 < cycle < ended - 4:
            want = (plan.next_ptr, rec.DUMP_STATUS_LAYOUT.pack(busy=1, next_seq=plan.seq + 1))
            inside += 1
        elif cycle > ended + 4:
            want = (plan.next_ptr, rec.DUMP_STATUS_LAYOUT.pack(next_seq=plan.seq + 1))
        else:
            continue
        if (pointer, status) != want:
            problems.append(f"cycle {cycle}: DUMP_PTR {pointer:#x}, DUMP_STATUS {status:#x}, expected {want[0]:#x}, "
                            f"{want[1]:#x}")
    if not inside:
        problems.append(f"no register read during the dump from cycle {opened} to {ended}")
    return problems[:8]


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def hold_expiry(dut):
    """A slave that takes one beat every 40 cycles answers often enough for the wait on the
    slave, but a hold of the sequencer for the two beats of a word lasts longer than
    DUMP_TIMEOUT (64) held cycles. The
    hold expires after at most 65 held cycles, the dump takes no further word, ends with status
    incomplete and the scan dump fault, and the run goes on unheld to its mismatch."""
    timeout = 64
    scenario = DumpScenario(BUILD, dump_buffer=dict(BUFFER, timeout=timeout))
    entry = dump_entry(scenario, 10, "hold expiry", interval_log=3)
    bench = await dump_session(dut, 121, scenario)
    bench.scan.record_words(entry.partition)
    bench.axi_write.slow(40)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)

    unit = dump.DumpUnit(scenario.dump_config())
    sent = words_sent(bench.axi_write.bursts)
    expected = predict(0, entry, scenario, unit, incomplete=True, words_sent=sent)
    problems = sent_problems(bench, expected)
    problems += port_word_problems(bench, expected, scenario)
    if not 0 < sent < expected.plan.words_taken:
        problems.append(f"{sent} of {expected.plan.words_taken} words sent by a dump whose hold expired")
    strobes = run_strobes(entry)
    cycles = bench.scan.shift_cycles[entry.partition]
    if len(cycles) != 2 * strobes:
        problems.append(f"{len(cycles)} strobes, two runs to the mismatch give {2 * strobes}")
    else:
        gaps = held_gaps(cycles[strobes:], entry.length)
        # a held strobe comes four cycles plus its held cycles after the one before
        if not gaps or max(gaps) > 4 + timeout + 1:
            problems.append(f"held strobe gaps {gaps} in run 2, a hold lasts at most {timeout + 1} held cycles")
        elif gaps.index(max(gaps)) != len(gaps) - 1:
            problems.append(f"run 2 held again after the expiry: gaps {gaps}")
        log.info("held strobe gaps of run 2: %s, %d of %d words sent", gaps, sent, expected.plan.words_taken)
    _, found = await offline.finish_session(bench, scenario, {0: expected.record}, extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# lock loss


async def lock_loss_at(bench, partition, strobes, delay):
    """Drop the PLL lock `delay` cycles after a partition's strobe number `strobes`."""
    await bench.until(lambda: bench.scan.shifts[partition] >= strobes, 60_000, f"strobe {strobes}")
    strobe = bench.scan.shift_cycles[partition][strobes - 1]
    await bench.cycles(max(1, strobe + delay - bench.cycle))
    bench.pll._set_lock(0)
    log.info("lock dropped at cycle %d, strobe %d at %d", bench.cycle, strobes, strobe)
    return bench.cycle


async def lock_loss_at_run_end(bench, partition, strobes):
    """Drop the PLL lock in the cycle after capture-done falls for the capture that was in
    flight at a run's last strobe, which is about when the run ends and its retry is decided."""
    await bench.until(lambda: bench.scan.shifts[partition] >= strobes, 60_000, f"strobe {strobes}")
    strobe = bench.scan.shift_cycles[partition][strobes - 1]
    falls = bench.scan.done_falls[partition]
    await bench.until(lambda: falls and falls[-1] > strobe, 10_000, "capture-done fall after the last strobe")
    await bench.cycles(1)
    bench.pll._set_lock(0)
    log.info("lock dropped at cycle %d, capture-done fell at %d, strobe %d at %d", bench.cycle, falls[-1], strobes,
             strobe)
    return bench.cycle


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(when=["after_mismatch", "at_run_end"])
async def lock_loss_after_first_mismatch(dut, when):
    """SD-5: the PLL lock falls right after the mismatch of run 1 of an at-speed test, while
    the capture of the next pattern is in flight, or as run 1 ends after that capture. Run 1
    keeps its mismatch, so the retry starts once the lock is qualified again and dumps the
    failing interval."""
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    entry = dump_entry(scenario, 4, "lock after mismatch", at_speed=True, capture_first=1)
    strobes = run_strobes(entry)
    bench = await dump_session(dut, 107 + (when == "at_run_end"), scenario)
    bench.scan.record_words(entry.partition)
    if when == "after_mismatch":
        # the compare has the last word two cycles after its strobe, and the lock input takes
        # two more cycles through the synchronizer
        dropped = cocotb.start_soon(lock_loss_at(bench, entry.partition, strobes, 1))
    else:
        dropped = cocotb.start_soon(lock_loss_at_run_end(bench, entry.partition, strobes))
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    drop = await dropped

    unit = dump.DumpUnit(scenario.dump_config())
    expected = predict(0, entry, scenario, unit)
    problems = sent_problems(bench, expected)
    problems += port_word_problems(bench, expected, scenario)
    cycles = bench.scan.shift_cycles[entry.partition]
    if len(cycles) > strobes and cycles[strobes] <= drop:
        problems.append(f"the retry's first strobe at {cycles[strobes]} came before the lock fell at {drop}")
    _, found = await offline.finish_session(bench, scenario, {0: expected.record}, extra_sources=LOCK_LOSS_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(when=["during_dump", "before_words"])
async def lock_loss_in_dumping_run(dut, when):
    """The PLL lock falls while the dump of run 2 drains after the run's mismatch, which keeps
    the verdict and a complete dump, or in mid run 2, which aborts the run before the dump has
    its words: the dump sends what it took, writes its final header with status incomplete, and
    the record carries the lock loss."""
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    entry = dump_entry(scenario, 11, f"lock {when}", at_speed=True, capture_first=1)
    strobes = run_strobes(entry)
    bench = await dump_session(dut, 109 + (when == "during_dump"), scenario)
    bench.scan.record_words(entry.partition)
    bench.axi_write.slow(6)
    if when == "during_dump":
        dropped = cocotb.start_soon(lock_loss_at(bench, entry.partition, 2 * strobes, 24))
    else:
        dropped = cocotb.start_soon(lock_loss_at(bench, entry.partition, strobes + 2 * entry.length + 3, 1))
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    drop = await dropped

    unit = dump.DumpUnit(scenario.dump_config())
    problems = []
    if when == "during_dump":
        expected = predict(0, entry, scenario, unit)
        record = expected.record
        bursts = region(bench, expected)
        if not bursts or bursts[-1].aw_cycle <= drop:
            problems.append(f"final header addressed at {bursts[-1].aw_cycle if bursts else None}, before the lock "
                            f"fell at {drop}")
    else:
        sent = words_sent(bench.axi_write.bursts)
        expected = predict(0, entry, scenario, unit, incomplete=True, words_sent=sent)
        record = aborted(expected, rec.CAUSE_LOCK_LOSS)
        if not 0 < sent < expected.plan.words_taken:
            problems.append(f"{sent} of {expected.plan.words_taken} words sent by a run aborted in mid dump")
    problems += sent_problems(bench, expected)
    problems += port_word_problems(bench, expected, scenario)
    _, found = await offline.finish_session(bench, scenario, {0: record}, extra_sources=LOCK_LOSS_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# one dump at a time


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def second_failing_test_busy(dut):
    """A second test's retry starts while the first test's dump runs: its dump status is busy,
    it takes no region and no sequence number."""
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    first = dump_entry(scenario, 1, "busy first", interval_log=2)
    second = dump_entry(scenario, 2, "busy second", interval_log=3)
    bench = await dump_session(dut, 111, scenario)
    bench.axi_write.slow(8)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)

    unit = dump.DumpUnit(scenario.dump_config())
    expected = predict(0, first, scenario, unit)
    unit.busy = True
    other = predict(1, second, scenario, unit)
    unit.busy = False
    problems = sent_problems(bench, expected)
    bursts = region(bench, expected)
    if len(bursts) != len(bench.axi_write.bursts):
        problems.append(f"{len(bench.axi_write.bursts)} bursts, the one region has {len(bursts)}")
    retry = bench.scan.shift_cycles[second.partition][run_strobes(second)]
    if bursts and not bursts[0].aw_cycle < retry < (bursts[-1].b_cycle or 0):
        problems.append(f"the second retry started at {retry}, outside the dump ({bursts[0].aw_cycle} to "
                        f"{bursts[-1].b_cycle})")
    _, found = await offline.finish_session(bench, scenario, {0: expected.record, 1: other.record})
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def sixteen_partitions_failing(dut):
    """Every partition fails with the dump flag, with failing intervals of 4, 8, 16 and 32
    patterns so that the retries start apart. One dump runs at a time, each other retry is busy
    or dumps later, and the buffer walked from header to header holds the dumps in sequence
    order, each with the words of its own partition."""
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    for partition in range(rec.NUM_PARTITIONS):
        log2 = 2 + partition % 4
        dump_entry(scenario, partition, "sixteen", length=2, patterns=2 << log2, interval_log=log2)
    bench = await dump_session(dut, 113, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 200_000)
    await bench.cycles(rec.GLOBAL_RESET_CYCLES + 16)
    records = await bench.apb.drain()

    # the dumps in the order of their sequence bits
    dumped = {}
    for record in records:
        fields = rec.LBIST_DUMP_DETAIL.unpack(record.detail)
        if fields["dump_status"] != dump.DUMP_BUSY:
            dumped[fields["dump_seq"]] = record.entry
    order = [dumped[seq] for seq in sorted(dumped)]
    problems = []
    if not dumped or sorted(dumped) != list(range(len(dumped))):
        problems.append(f"dump sequence bits {sorted(dumped)}")
    unit = dump.DumpUnit(scenario.dump_config())
    expectations = {}
    for index in order:
        expectations[index] = predict(index, scenario.entries[index], scenario, unit)
        problems += sent_problems(bench, expectations[index])
    unit.busy = True
    for index, entry in enumerate(scenario.entries):
        if index not in expectations:
            expectations[index] = predict(index, entry, scenario, unit)
    unit.busy = False
    problems += compare(records, {index: item.record for index, item in expectations.items()})
    problems += walk_problems(bench, unit, [expectations[index] for index in order])

    # one at a time, and each busy retry started while a dump ran
    spans = [(region(bench, expectations[index])[0].aw_cycle, region(bench, expectations[index])[-1].b_cycle)
             for index in order if region(bench, expectations[index])]
    for (_, end), (begin, _) in zip(spans, spans[1:]):
        if end is None or begin <= end:
            problems.append(f"dumps overlap: one ends at {end}, the next starts at {begin}")
    for index, entry in enumerate(scenario.entries):
        if index in order:
            continue
        retry = bench.scan.shift_cycles[entry.partition][run_strobes(entry)]
        if not any(begin - 16 <= retry <= (end or retry) + 16 for begin, end in spans):
            problems.append(f"entry {index}: busy, but its retry started at {retry} with no dump running")
    log.info("dumps in order of entries %s, busy %s", order, sorted(set(range(len(scenario.entries))) - set(order)))

    sources = offline.record_sources(records)
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# core reset


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_during_dump(dut):
    """A core reset while data bursts are in flight resets the block and the slave together.
    DUMP_PTR and the sequence number return to 0, and the rerun session dumps again into the
    same region with sequence number 0."""
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    entry = dump_entry(scenario, 3, "core reset")
    bench = await dump_session(dut, 115, scenario)
    bench.axi_write.slow(6)
    await bench.until(lambda: len(data_bursts(bench.axi_write.bursts)) >= 2,
                      60_000, "two data bursts")
    await bench.core_reset(6)
    since = bench.cycle
    unit = dump.DumpUnit(scenario.dump_config())
    problems = await register_problems(bench, dump.DumpUnit())
    if not any(item.abandoned for item in bench.axi_write.bursts):
        problems.append("no burst was in flight at the core reset")
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)

    expected = predict(0, entry, scenario, unit)
    problems += sent_problems(bench, expected, region(bench, expected, since))
    _, found = await offline.finish_session(bench, scenario, {0: expected.record})
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# SD-2


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def buffer_reused_after_error(dut):
    """SD-2: the off-line dump ends with a bus error, firmware resets DUMP_PTR to 0, and two
    on-line dumps overwrite the start of the old region. The buffer walked from header to
    header up to DUMP_PTR shows only the two new regions, in sequence."""
    partition = 6
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER, quiesce_debounce=8, quiesce_timeout=4)
    first = dump_entry(scenario, 2, "reuse off-line", interval_log=3)
    online = [dump_entry(scenario, partition, f"reuse on-line {number}", interval_log=1, offline=False, online=True)
              for number in range(2)]
    bench = await dump_session(dut, 117, scenario)
    bench.axi_write.error_bursts = {2}
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)

    unit = dump.DumpUnit(scenario.dump_config())
    old = predict(0, first, scenario, unit, bus_error=True, words_sent=words_sent(bench.axi_write.bursts))
    problems = answered_words_problems(bench, old, bench.axi_write.bursts)
    _, found = await offline.finish_session(bench, scenario, {0: old.record}, extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)

    # register rules between the sessions
    refused = ((rec.REG_DUMP_PTR, 0x80), (rec.REG_DUMP_BASE, BASE | 0x40), (rec.REG_DUMP_SIZE, 0x10),
               (rec.REG_DUMP_SIZE, (1 << 32) - BASE + 0x80), (rec.REG_DUMP_LIMIT, rec.MAX_DUMP_LIMIT + 1),
               (rec.REG_DUMP_TIMEOUT, 1 << 16))
    for address, value in refused:
        await bench.apb.write(address, value, error=True)
    problems += await register_problems(bench, unit)
    await bench.apb.write(rec.REG_DUMP_PTR, 0)
    assert unit.write_ptr(0)
    problems += await register_problems(bench, unit)

    since = bench.cycle
    await run_online(bench, partition, 100_000)
    expected = [predict(index, entry, scenario, unit) for index, entry in enumerate(online, start=1)]
    for item in expected:
        problems += burst_problems(bench, item, region(bench, item, since))
        problems += memory_problems(bench, item)
    problems += walk_problems(bench, unit, expected)
    records = await bench.apb.drain()
    problems += compare(records, with_online({item.index: item.record for item in expected}))
    sources = await fault_sources(bench)
    if sources != 1 << rec.FAULT_LBIST_FAIL:
        problems.append(f"FAULT_STATUS sources {sources:#x} after the on-line session, expected the LBIST fail only")
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# SD-4


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def session_end_after_last_response(dut):
    """SD-4: a lock loss aborts the dumping retry of an off-line test while data bursts wait
    for their responses. Session-done and the global reset request come only after the last
    write response in the slave's log."""
    partition = 13
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER, reset_policy=rec.POLICY_ALWAYS << (2 * partition))
    entry = dump_entry(scenario, partition, "session end", at_speed=True, capture_first=1)
    bench = await dump_session(dut, 119, scenario)
    bench.axi_write.response_delay = 120
    await offline.wait_boot(bench, 20_000)

    def waiting():
        return any(item.b_cycle is None and len(item.beats) == item.length
                   for item in data_bursts(bench.axi_write.bursts))

    await bench.until(waiting, 60_000, "a data burst waiting for its response")
    drop = bench.cycle
    bench.pll._set_lock(0)
    await offline.wait_idle(bench, 100_000)

    unit = dump.DumpUnit(scenario.dump_config())
    expected = predict(0, entry, scenario, unit, incomplete=True, words_sent=words_sent(bench.axi_write.bursts))
    problems = sent_problems(bench, expected)
    last = bench.axi_write.last_response()
    if last is None or last <= drop:
        problems.append(f"last response at {last}, the lock fell at {drop}")
    done = [cycle for cycle, value in bench.lines.changes["o_irq"] if value]
    resets = bench.lines.pulses("o_global_rst_req")
    ends = {"session-done": done[0] if done else None, "global reset": resets[0][0] if resets else None}
    for name, cycle in ends.items():
        if cycle is None or last is None or not last < cycle <= last + 100:
            problems.append(f"{name} at {cycle}, last write response at {last}")
    log.info("lock fell at %d, last response %s, session-done %s, global reset %s", drop, last, done[:1], resets[:1])
    _, found = await offline.finish_session(bench, scenario, {0: aborted(expected, rec.CAUSE_LOCK_LOSS)},
                                            extra_sources=LOCK_LOSS_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)
