import logging

import cocotb

from env import offline
from env.corner_models import SignalLog
from env.corner_session import aborted_record, corner_bench, start
from env.scenario import LbistEntry, Scenario
from env.scoreboard import compare
from model import records as rec

CYCLE_NS = 2.5
CLOCK_PORTS = ("o_pll_req", "o_clk_sel_req", "i_clk_sel_ack", "i_pll_lock")
# one cycle more than the two-flop synchronizer and the registered event
EVENT_MARGIN = 8
log = logging.getLogger("cocotb.hang")


def hold_select_acknowledge(bench):
    """The partitions' clock-select acknowledge goes high and stays high whatever the request
    does, as a clock controller stuck on the PLL clock."""

    async def stuck(value):
        bench.dut.i_clk_sel_ack.value = 1

    bench.pll._acknowledge = stuck
    bench.dut.i_clk_sel_ack.value = 1


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def select_acknowledge_stuck_high(dut):
    """The clock-select acknowledge is high before an at-speed LBIST needs the switch and never
    falls. The wait for it has the clock-select timeout as its bound: within that timeout of
    the lock qualifying, the request rises or the clock-select timeout is raised, and the test
    does not run into its watchdog."""
    partition = 5
    select_timeout = 64
    bench = corner_bench(dut, seed=41)
    entry = LbistEntry(partition, patterns=4, length=8, interval_log=0, at_speed=True, retry=True, watchdog=8)
    scenario = Scenario(clksel_timeout=select_timeout)
    scenario.add(entry)
    done, _, _ = entry.outcome(scenario)
    assert done == rec.DONE_PASS, "the model fails the LBIST"

    await start(bench, scenario)
    hold_select_acknowledge(bench)
    signals = SignalLog(bench, CLOCK_PORTS).start()
    session_start = bench.cycle

    # a record the specification allows: the switch completes on the high acknowledge and the
    # test passes, or the clock-select timeout fails it without a retry
    passed = entry.expect(0, scenario)
    timed_out = aborted_record(0, entry, rec.CAUSE_CLKSEL_TIMEOUT)

    await offline.wait_idle(bench, 150_000)
    records = await bench.apb.drain()
    sources = await bench.apb.fault_status()
    problems = []
    if len(records) != 1:
        problems.append(f"{len(records)} records, expected one")
    elif compare(records, {0: passed}) and compare(records, {0: timed_out}):
        problems.append(f"record {records[0]}, expected {passed} or {timed_out}")

    lock_rises = signals.edges("i_pll_lock", 0, 1, session_start)
    select_rises = signals.edges("o_clk_sel_req", 0, 1, session_start)
    if not lock_rises:
        problems.append("the PLL never locked")
    else:
        bound = lock_rises[0] + rec.LOCK_STABLE_CYCLES + select_timeout + EVENT_MARGIN
        select_in_time = [cycle for cycle in select_rises if cycle <= bound]
        if not select_in_time and not sources >> rec.FAULT_CLKSEL_TIMEOUT & 1:
            problems.append(f"lock at {lock_rises[0]}: no clock-select request by cycle {bound} (rises {select_rises}) "
                            f"and no clock-select timeout (FAULT_STATUS {sources:#x})")
    if sources >> rec.FAULT_LBIST_TIMEOUT & 1:
        problems.append("the LBIST ended by its watchdog")
    log.info("lock %s, clock select %s, PLL request %s, FAULT_STATUS %#x, records %s", lock_rises, select_rises,
             signals.changes["o_pll_req"], sources, records)
    assert not problems, "\n  ".join(problems)
