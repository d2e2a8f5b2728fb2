import logging

import cocotb
from cocotb.triggers import FallingEdge

from env import offline
from env.corner_models import SignalLog
from env.corner_session import (WINDOW_PORTS, aborted_record, corner_bench, empty_offline, fault_sources,
                                finish_offline, online_close_problems, run_online, skipped_record, start, with_online)
from env.scan import SHIFT_SPACING
from env.scenario import LbistEntry, Scenario
from env.scoreboard import compare
from model import records as rec

CYCLE_NS = 2.5
SYNC_STAGES = 2
log = logging.getLogger("cocotb.abort_timing")

# the table record holds all eight entries
TABLE = (rec.CaptureProc(0b0001), rec.CaptureProc(0b0011, True)) + (rec.CaptureProc(0b0001),) * 6
PROCEDURES = {"loc": 0, "los": 1}

# lock loss against a capture handshake
LOCK_PARTITION = 5
LENGTH = 8
PATTERNS = 8
# the pattern whose capture the abort meets, after a pattern that shows the request's place
ABORT_PATTERN = 3
# capture-done rises and falls 21 to 25 cycles after the last pulse and after the request falls
SLOW_DONE = (20, 24)
# where the abort takes effect: request up, request down with capture-done still high, and
# request due in A, A + 1 or A + 2
LOCK_CASES = {
    "los_up": ("los", "up"),
    "los_tail": ("los", "tail"),
    "los_at": ("los", "at"),
    "los_next": ("los", "next"),
    "los_late": ("los", "late"),
    "loc_up": ("loc", "up"),
    "loc_next": ("loc", "next"),
}
# request due in cycle A plus this
DUE = {"at": 0, "next": 1, "late": 2}
# forms the specification allows for each placement, because a request due in A + 1 may or
# may not rise
FORMS = {"up": {"up"}, "tail": {"tail"}, "at": {"up"}, "next": {"next", "none"}, "late": {"none"}}

# quiesce loss in a shift
QUIESCE_PARTITION = 10
QUIESCE_PATTERN = 5
# strobe of the pattern that places the loss, and the strobe planned in cycle A or A + 1
PLACING_STROBE = 3
QUIESCE_CASES = {"in_a": 4, "after_a": 3}


def effect_cycle(signals, name, bit, since):
    """Cycle A from the first low sample of an asynchronous input at or after `since`: the
    synchronizer makes it low two cycles later, and the abort takes effect two cycles after
    that."""
    falls = signals.edges(name, bit, 0, since)
    assert falls, f"no fall of {name}[{bit}] logged from cycle {since}"
    return falls[0], falls[0] + SYNC_STAGES + 2


def bit_at(signals, name, bit, cycle):
    return signals.value_at(name, cycle) >> bit & 1


def strobes_per_pattern(procedure):
    return LENGTH - 1 if procedure == "los" else LENGTH


def handshake(signals, partition, request):
    """Capture-done rise, request fall and capture-done fall of the handshake of a request,
    None where not logged."""
    def first(cycles):
        return cycles[0] if cycles else None

    done_rise = first(signals.edges("i_cap_done", partition, 1, request))
    request_fall = first(signals.edges("o_cap_req", partition, 0, request))
    done_fall = first(signals.edges("i_cap_done", partition, 0, request))
    return done_rise, request_fall, done_fall


def abort_problems(bench, signals, partition, effect, since):
    """The partition ports after an abort in effect in cycle A: no strobe after A, no capture
    request rising after A + 1, a handshake in progress in A completed, and scan enable low
    from A + 1, or with a handshake in progress from the second cycle after capture-done is
    seen low. A handshake lasts from its request to the cycle in which capture-done is seen
    low. Returns the problems, the form of the abort found and the cycle from which scan enable
    must be low."""
    problems = []
    late = [cycle for cycle in bench.scan.shift_cycles[partition] if cycle > effect]
    if late:
        problems.append(f"strobes at {late[:3]} after cycle A = {effect}")
    requests = signals.edges("o_cap_req", partition, 1, since)
    after = [cycle for cycle in requests if cycle > effect + 1]
    if after:
        problems.append(f"capture requests at {after[:3]} after cycle A + 1 = {effect + 1}")
    if bench.scan.abandoned[partition]:
        problems.append("a capture request fell without capture-done")

    form = "none"
    low_from = effect + 1
    earlier = [cycle for cycle in requests if cycle <= effect + 1]
    if earlier:
        request = earlier[-1]
        done_rise, request_fall, done_fall = handshake(signals, partition, request)
        if done_rise is None or request_fall is None or done_fall is None:
            problems.append(f"handshake of the request at {request} not completed: capture-done rose at {done_rise}, "
                            f"request fell at {request_fall}, capture-done fell at {done_fall}")
            return problems, "incomplete", None
        if not request < done_rise < request_fall <= done_fall:
            problems.append(f"handshake out of order: request {request}, capture-done high {done_rise}, request low "
                            f"{request_fall}, capture-done low {done_fall}")
        seen_low = done_fall + SYNC_STAGES
        if seen_low >= effect:
            if request == effect + 1:
                form = "next"
            elif request_fall > effect:
                form = "up"
            else:
                form = "tail"
            low_from = seen_low + 2

    # exact fall when scan enable was still high in A, and no rise once it is low
    rises = signals.edges("o_scan_en", partition, 1, effect + 1)
    if rises:
        problems.append(f"scan enable rose at {rises[:3]} after the abort in effect at {effect}")
    if bit_at(signals, "o_scan_en", partition, effect):
        falls = signals.edges("o_scan_en", partition, 0, effect + 1)
        if falls[:1] != [low_from]:
            problems.append(f"scan enable fell at {falls[:1]}, expected at {low_from} ({form} form, A = {effect})")
    elif bit_at(signals, "o_scan_en", partition, low_from):
        problems.append(f"scan enable high in cycle {low_from} ({form} form, A = {effect})")
    return problems, form, low_from


async def fall_at(bench, cycle, action):
    """Call action at the falling edge of a cycle, which may be the current one."""
    if cycle > bench.cycle:
        await bench.cycles(cycle - bench.cycle)
        await FallingEdge(bench.dut.i_clk)
    assert cycle == bench.cycle, f"cycle {cycle} already past at {bench.cycle}"
    action()


async def drop_lock(bench, partition, procedure, timing):
    """Drop the PLL lock so that cycle A meets the capture of ABORT_PATTERN as `timing` asks.
    The request's place in its pattern is taken from the pattern before, whose request rose
    the same number of cycles after its last strobe."""
    shifts = bench.scan.shift_cycles[partition]
    captures = bench.scan.captures[partition]
    strobes = strobes_per_pattern(procedure)
    if timing == "up":
        await bench.until(lambda: len(captures) > ABORT_PATTERN, 60_000, "abort pattern's request")
        await fall_at(bench, bench.cycle, lambda: bench.pll._set_lock(0))
        return bench.cycle, None
    if timing == "tail":
        await bench.until(lambda: len(captures) > ABORT_PATTERN and not bench.sample.cap_req >> partition & 1,
                          60_000, "abort pattern's request fall")
        await fall_at(bench, bench.cycle, lambda: bench.pll._set_lock(0))
        return bench.cycle, None

    await bench.until(lambda: len(captures) >= ABORT_PATTERN, 60_000, "request before the abort pattern")
    lead = captures[ABORT_PATTERN - 1] - shifts[ABORT_PATTERN * strobes - 1]
    placing = (ABORT_PATTERN + 1) * strobes - 2
    await bench.until(lambda: len(shifts) >= placing, 1_000, "third-last strobe of the abort pattern")
    last = shifts[placing - 1] + 2 * SHIFT_SPACING
    drop = last + lead - SYNC_STAGES - 2 - DUE[timing]
    await fall_at(bench, drop, lambda: bench.pll._set_lock(0))
    log.info("last strobe planned at %d, request %d cycles later, lock dropped at %d", last, lead, drop)
    return drop, last


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(case=list(LOCK_CASES))
async def lock_loss_at_capture(dut, case):
    """An at-speed LBIST loses PLL lock next to the capture handshake of one of its patterns,
    on a partition whose capture-done is slow. A handshake in progress in cycle A is completed
    and scan enable then falls in the second cycle after capture-done is seen low. The test
    fails with lock loss after one run although its record asks for a retry."""
    procedure, timing = LOCK_CASES[case]
    partition = LOCK_PARTITION
    bench = corner_bench(dut, seed=211 + list(LOCK_CASES).index(case))
    bench.unmeasured_counter_clocks()
    bench.scan.cap_delay[partition] = SLOW_DONE
    scenario = Scenario()
    scenario.capture_table = TABLE
    entry = LbistEntry(partition, seed=0x3243_F6A8_885A_308D, patterns=PATTERNS, length=LENGTH, interval_log=3,
                       sig_base=0, at_speed=True, retry=True, watchdog=16, capture_first=PROCEDURES[procedure])
    scenario.add(entry)
    assert scenario.boot().valid, "the model rejects the image"
    assert entry.outcome(scenario)[0] == rec.DONE_PASS, "the model fails the fault-free partition"

    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS + ("i_pll_lock", "o_pll_req", "o_clk_sel_req")).start()
    session_start = bench.cycle
    dropper = cocotb.start_soon(drop_lock(bench, partition, procedure, timing))
    await offline.wait_boot(bench, 20_000)
    expected = {0: aborted_record(0, entry, rec.CAUSE_LOCK_LOSS)}
    _, problems = await finish_offline(bench, scenario, expected, extra_sources=1 << rec.FAULT_LOCK_LOSS)
    drop, last = await dropper

    sampled, effect = effect_cycle(signals, "i_pll_lock", 0, drop)
    found, form, low_from = abort_problems(bench, signals, partition, effect, session_start)
    problems += found
    if form not in FORMS[timing]:
        problems.append(f"the abort met the capture in the {form} form, placed for {sorted(FORMS[timing])}")
    # scan enable stays high through a launch-on-shift pattern, so its only fall is the abort's
    falls = signals.edges("o_scan_en", partition, 0, drop)
    if procedure == "los" and low_from is not None and falls != [low_from]:
        problems.append(f"scan enable fell at {falls} after the lock was dropped, expected once at {low_from}")
    # the pattern's shift ends by cycle A, so its last strobe must come as planned
    if last is not None and last not in bench.scan.shift_cycles[partition]:
        problems.append(f"no strobe at {last}, the last of the pattern, with the abort in effect at {effect}")
    if len(bench.scan.captures[partition]) < ABORT_PATTERN:
        problems.append(f"{len(bench.scan.captures[partition])} capture requests before the abort")
    log.info("%s: lock sampled low in cycle %d, A = %d, form %s, requests %s, scan enable falls %s", case, sampled,
             effect, form, signals.edges("o_cap_req", partition, 1, effect - 60),
             signals.edges("o_scan_en", partition, 0, effect - 60))
    bench.monitors.finish()
    offline.conclude(bench, problems)


async def drop_acknowledge(bench, partition, offset):
    """Drop the quiesce acknowledge `offset` cycles after a strobe in the shift of
    QUIESCE_PATTERN, so that cycle A comes 4 + offset cycles after it."""
    shifts = bench.scan.shift_cycles[partition]
    placing = QUIESCE_PATTERN * LENGTH + PLACING_STROBE
    await bench.until(lambda: len(shifts) >= placing, 60_000, "on-line LBIST shift")
    strobe = shifts[placing - 1]
    drop = strobe + offset
    assert drop > bench.cycle, f"strobe at {strobe} seen too late, at {bench.cycle}"
    bench.scan.drop_ack(partition, after=drop - bench.cycle)
    return strobe, drop


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(case=list(QUIESCE_CASES))
async def quiesce_loss_in_shift(dut, case):
    """The quiesce acknowledge falls during the shift of an on-line LBIST, placed so that a
    strobe is due in cycle A or in A + 1. The strobes stop after A, scan enable falls in A + 1,
    the test fails with quiesce loss without a retry and detail 0, the next entry on the
    partition is skipped, and the window closes in order without opening again."""
    offset = QUIESCE_CASES[case]
    partition = QUIESCE_PARTITION
    bench = corner_bench(dut, seed=231 + offset)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(quiesce_debounce=8, quiesce_timeout=4)
    first = LbistEntry(partition, seed=0x1319_8A2E_0370_7344, patterns=12, length=LENGTH, interval_log=2, sig_base=0,
                       retry=True, watchdog=16, offline=False, online=True)
    second = LbistEntry(partition, seed=0xA409_3822_299F_31D1, patterns=4, length=LENGTH, interval_log=2, sig_base=3,
                        offline=False, online=True)
    scenario.add(first)
    scenario.add(second)
    assert first.outcome(scenario)[0] == rec.DONE_PASS, "the model fails the fault-free partition"

    await start(bench, scenario)
    await empty_offline(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    dropper = cocotb.start_soon(drop_acknowledge(bench, partition, offset))
    started = await run_online(bench, partition, 100_000)
    strobe, drop = await dropper
    records = await bench.apb.drain()

    expected = with_online({0: aborted_record(0, first, rec.CAUSE_QUIESCE_LOSS),
                            1: skipped_record(1, second, rec.CAUSE_QUIESCE_LOSS)})
    problems = compare(records, expected)
    sources = offline.record_sources(records) | 1 << rec.FAULT_QUIESCE_LOSS
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")

    sampled, effect = effect_cycle(signals, "i_quiesce_ack", partition, drop)
    if sampled != drop:
        problems.append(f"acknowledge sampled low in cycle {sampled}, placed in {drop}")
    found, form, _ = abort_problems(bench, signals, partition, effect, started)
    problems += found
    if form != "none":
        problems.append(f"a capture handshake was in progress in cycle A = {effect}")
    falls = signals.edges("o_scan_en", partition, 0, drop)
    if falls != [effect + 1]:
        problems.append(f"scan enable fell at {falls} in the shift, expected once at A + 1 = {effect + 1}")
    shifts = bench.scan.shift_cycles[partition]
    last = max((cycle for cycle in shifts if cycle <= effect), default=None)
    if last is None or not last <= effect < last + SHIFT_SPACING:
        problems.append(f"last strobe at {last}, the shift gives one every {SHIFT_SPACING} cycles up to A = {effect}")
    if signals.edges("o_cap_req", partition, 1, drop):
        problems.append("capture requested after the acknowledge fell")

    # window after the loss
    close, first_step = online_close_problems(signals, partition, drop)
    problems += close
    if first_step is not None and first_step <= effect:
        problems.append(f"window closing from cycle {first_step}, not after cycle A = {effect}")
    for name in ("o_quiesce_req", "o_clamp"):
        rises = signals.edges(name, partition, 1, started)
        if len(rises) != 1:
            problems.append(f"{name} rose at {rises} in the session, expected once")
    for name in ("o_quiesce_req", "o_clamp", "o_part_rst_req"):
        if getattr(dut, name).value.to_unsigned() >> partition & 1:
            problems.append(f"{name} high after the session")
    log.info("%s: strobe %d, acknowledge low in cycle %d, A = %d, last strobe %s, window closing from %s", case,
             strobe, sampled, effect, last, first_step)
    bench.monitors.finish()
    offline.conclude(bench, problems)
