import logging
import random

import cocotb
from cocotb.triggers import FallingEdge

from env import offline
from env.bench import Bench
from env.corner_models import SignalLog
from env.corner_session import aborted_record, finish_offline, start
from env.scenario import LbistEntry, Scenario
from model import records as rec

CYCLE_NS = 2.5
PARTITION = 6
LENGTH = 8
PATTERNS = 16
# a test of one interval, which ends with the final unload
SHORT_PATTERNS = 4
INTERVAL_LOG = 2
FAIL_INTERVAL = 0
STROBE_SPACING = 4
SYNC_STAGES = 2
# offsets of the lock drop from the interval's last strobe, in cycles
OFFSETS = [-12, -8, -6, -4, -3, -2, -1, 0, 2, 8]
SHORT_OFFSETS = [-4, -3, -2, -1, 0, 2]
# strobe of the retry after which the lock drops in the retry case
RETRY_STROBE = 20
CLOCK_PORTS = ("o_pll_req", "o_clk_sel_req", "i_clk_sel_ack", "i_pll_lock", "o_cap_req", "o_scan_en")
LOCK_LOSS_FAULT = 1 << rec.FAULT_LOCK_LOSS
log = logging.getLogger("cocotb.lock_verdict")


def interval_end(patterns):
    """The strobe that absorbs the last word of the failing interval, counted from 1."""
    return (min((FAIL_INTERVAL + 1) << INTERVAL_LOG, patterns) + 1) * LENGTH


def failing_captures(patterns):
    """Capture requests of a run that fails FAIL_INTERVAL: those of the patterns up to the one
    whose shift absorbs the interval's last response."""
    return min(interval_end(patterns) // LENGTH, patterns)


def mismatch_scenario(patterns):
    """One retried at-speed LBIST with a stuck-at fault that the model finds first in
    FAIL_INTERVAL."""
    rng = random.Random("lock verdict" if patterns == PATTERNS else f"lock verdict {patterns}")
    for _ in range(200):
        fault = (rng.randrange(rec.NUM_CHAINS), rng.randrange(LENGTH), rng.randrange(2))
        entry = LbistEntry(
            PARTITION,
            seed=rng.getrandbits(64) | 1,
            patterns=patterns,
            length=LENGTH,
            interval_log=INTERVAL_LOG,
            sig_base=0,
            at_speed=True,
            capture_first=1,
            retry=True,
            watchdog=16,
            faults=(fault,),
        )
        scenario = Scenario()
        scenario.add(entry)
        done, _, detail = entry.outcome(scenario)
        if done == rec.DONE_FAIL and rec.LBIST_DETAIL.unpack(detail)["interval"] == FAIL_INTERVAL:
            return scenario, entry
    raise AssertionError(f"no stuck-at fault of partition {PARTITION} fails first in interval {FAIL_INTERVAL}")


async def drop_at_offset(bench, offset, patterns):
    """Drop the lock at the falling edge of the cycle `offset` cycles from the strobe that ends
    the failing interval of run 1, so that it is sampled low at the end of that cycle. The
    strobes of one pattern are evenly spaced, so that strobe is known from the first one of its
    pattern."""
    first = interval_end(patterns) - LENGTH + 1
    shifts = bench.scan.shift_cycles[PARTITION]
    await bench.until(lambda: len(shifts) >= first, 60_000, f"strobe {first} of run 1")
    planned = shifts[first - 1] + (LENGTH - 1) * STROBE_SPACING
    assert planned + offset > bench.cycle, f"offset {offset} is already past"
    await bench.cycles(planned + offset - bench.cycle)
    await FallingEdge(bench.dut.i_clk)
    bench.pll._set_lock(0)
    return planned, bench.cycle


async def drop_in_retry(bench, patterns):
    shifts = bench.scan.shift_cycles[PARTITION]
    strobe = interval_end(patterns) + RETRY_STROBE
    await bench.until(lambda: len(shifts) >= strobe, 60_000, f"strobe {RETRY_STROBE} of the retry")
    await bench.cycles(1)
    bench.pll._set_lock(0)
    return shifts[strobe - 1], bench.cycle


def abort_problems(bench, signals, effect, since):
    """The run ended by the loss: no strobe after the cycle in which the abort takes effect, no
    capture request after the next cycle, and scan enable low from that next cycle on."""
    problems = []
    late = [cycle for cycle in bench.scan.shift_cycles[PARTITION] if cycle > effect]
    if late:
        problems.append(f"{len(late)} strobes from cycle {late[0]} on, after the abort in effect at {effect}")
    requests = [cycle for cycle in signals.edges("o_cap_req", PARTITION, 1, since) if cycle > effect + 1]
    if requests:
        problems.append(f"capture requests at {requests[:3]}, after the abort in effect at {effect}")
    enabled = signals.value_at("o_scan_en", effect + 1) >> PARTITION & 1
    rises = signals.edges("o_scan_en", PARTITION, 1, effect + 1)
    if enabled or rises:
        problems.append(f"scan enable {enabled} in cycle {effect + 1} and rising at {rises[:3]}, after the abort in "
                        f"effect at {effect}")
    return problems


def run_problems(bench, signals, session_start, drop, runs, finished, end_strobe):
    """The strobes of each run, and the PLL request and clock select before a retry. A
    finished retry stops at the same mismatch as run 1, and an aborted run stops shifting."""
    problems = []
    shifts = bench.scan.shift_cycles[PARTITION]
    requests = signals.edges("o_pll_req", 0, 1, session_start)

    # restore handshake
    steps = [signals.edges(name, 0, 0, drop)[:1] for name in ("o_clk_sel_req", "i_clk_sel_ack", "o_pll_req")]
    if not all(steps) or not steps[0][0] <= steps[1][0] <= steps[2][0]:
        problems.append(f"after the loss at {drop}: clock select fell at {steps[0]}, acknowledge at {steps[1]}, "
                        f"PLL request at {steps[2]}")
    else:
        log.info("clock select fell %d cycles after the lock", steps[0][0] - drop)

    if not finished and [cycle for cycle in requests if cycle > drop]:
        problems.append(f"PLL requested at {requests}, again after the loss at {drop}")
    if runs == 1:
        return problems

    if finished and len(shifts) != 2 * end_strobe:
        problems.append(f"{len(shifts)} strobes, expected {end_strobe} in each run")
    if len(shifts) <= end_strobe:
        problems.append(f"{len(shifts)} strobes, the retry never shifted")
        return problems
    if not finished:
        return problems
    retry_start = shifts[end_strobe]
    if retry_start <= drop:
        problems.append(f"retry strobe at {retry_start}, before the lock fell at {drop}")
    if len(requests) != 2:
        problems.append(f"PLL requested at {requests}, expected again for the retry")
        return problems
    lock_rises = [cycle for cycle in signals.edges("i_pll_lock", 0, 1, session_start) if cycle > requests[1]]
    acknowledges = [cycle for cycle in signals.edges("i_clk_sel_ack", 0, 1, session_start) if cycle > requests[1]]
    captures = [cycle for cycle in signals.edges("o_cap_req", PARTITION, 1, session_start) if cycle > retry_start]
    falls = [cycle for cycle in signals.edges("o_pll_req", 0, 0, session_start) if cycle < requests[1]]
    if not [cycle for cycle in falls if cycle > drop]:
        problems.append(f"PLL request not dropped between the loss at {drop} and the retry's request at {requests[1]}")
    if not lock_rises or not acknowledges or not captures:
        problems.append(f"after the second PLL request: lock rises {lock_rises}, acknowledges {acknowledges}, "
                        f"retry captures {captures[:1]}")
    elif not lock_rises[0] + rec.LOCK_STABLE_CYCLES <= acknowledges[0] <= captures[0]:
        problems.append(f"retry capture at {captures[0]}, clock-select acknowledge at {acknowledges[0]}, lock "
                        f"rose at {lock_rises[0]}")
    return problems


async def lock_verdict_session(dut, seed, offset=None, patterns=PATTERNS):
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    scenario, entry = mismatch_scenario(patterns)
    end_strobe = interval_end(patterns)
    await start(bench, scenario)
    signals = SignalLog(bench, CLOCK_PORTS).start()
    session_start = bench.cycle
    if offset is None:
        dropped = cocotb.start_soon(drop_in_retry(bench, patterns))
    else:
        dropped = cocotb.start_soon(drop_at_offset(bench, offset, patterns))
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    end, drop = await dropped

    # s, the first cycle with the synchronized lock low, and the abort in effect two cycles later
    lock_low = signals.edges("i_pll_lock", 0, 0, drop)
    assert lock_low, f"no fall of i_pll_lock logged from cycle {drop}"
    synced = lock_low[0] + SYNC_STAGES
    effect = synced + 2

    kept = entry.expect(0, scenario)
    both_fail = (rec.STATUS_FAIL, 2, rec.CAUSE_MISMATCH)
    assert (kept.status, kept.runs, kept.cause) == both_fail, "the model does not fail both runs"
    aborted = aborted_record(0, entry, rec.CAUSE_LOCK_LOSS, runs=2 if offset is None else 1)
    # the final unload has no capture after it, so its verdict must come by the abort
    final_unload = end_strobe == (patterns + 1) * LENGTH
    keep = offset is not None and (end + 4 <= effect if final_unload else end <= synced)
    expected = kept if keep else aborted
    records, problems = await finish_offline(bench, scenario, {0: expected}, extra_sources=LOCK_LOSS_FAULT)

    record = records[0] if len(records) == 1 else None
    runs = record.runs if record is not None else expected.runs
    problems += run_problems(bench, signals, session_start, drop, runs, offset is not None and runs == 2, end_strobe)
    shifts = bench.scan.shift_cycles[PARTITION]
    if offset is not None and len(shifts) >= end_strobe and shifts[end_strobe - 1] != end:
        problems.append(f"interval {FAIL_INTERVAL} ended at {shifts[end_strobe - 1]}, planned at {end}")
    if keep:
        # run 1 stops at its mismatch whatever the loss did
        retry_start = shifts[end_strobe] if len(shifts) > end_strobe else bench.cycle
        made = len([cycle for cycle in bench.scan.captures[PARTITION] if cycle < retry_start])
        if made != failing_captures(patterns):
            problems.append(f"run 1 made {made} capture requests, expected {failing_captures(patterns)}")
        # the verdict of a final unload comes four cycles after its last strobe, ahead of the abort
        falls = signals.edges("o_scan_en", PARTITION, 0, end)
        if final_unload and falls[:1] != [end + 5]:
            problems.append(f"scan enable fell at {falls[:1]} after the final unload, expected at {end + 5}")
    else:
        problems += abort_problems(bench, signals, effect, session_start)
    log.info("lock low at the input in cycle %d, synchronized at %d, %s %d; record %s", lock_low[0], synced,
             "retry strobe" if offset is None else "interval end", end, record.describe() if record else None)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=120_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(offset=OFFSETS)
async def lock_loss_near_mismatch(dut, offset):
    """The PLL lock falls a number of cycles before or after the strobe that ends the failing
    interval of an at-speed LBIST's first run. A mismatch whose interval's last strobe comes no
    later than the first cycle with the synchronized lock low is kept, and the test is retried
    once the lock is qualified again. Otherwise the loss aborts the test with lock loss, without
    retry, and the run stops within the latency of an abort."""
    await lock_verdict_session(dut, 131 + OFFSETS.index(offset), offset)


@cocotb.test(timeout_time=120_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(offset=SHORT_OFFSETS)
async def lock_loss_near_final_mismatch(dut, offset):
    """As lock_loss_near_mismatch for a test of one interval, which ends with the final unload,
    so that its compare has no capture in flight to cover it. Its mismatch is kept only when
    the compare ends no later than the cycle in which the abort takes effect."""
    await lock_verdict_session(dut, 151 + SHORT_OFFSETS.index(offset), offset, SHORT_PATTERNS)


@cocotb.test(timeout_time=120_000 * CYCLE_NS, timeout_unit="ns")
async def lock_loss_in_retry(dut):
    """The PLL lock falls in mid retry of a test whose first run found its mismatch. The retry
    is aborted, and the record is fail with cause lock loss after two runs, with the detail of
    an aborted run."""
    await lock_verdict_session(dut, 130)
