import logging

import cocotb

from env import offline
from env.bench import Bench
from env.corner_models import SignalLog
from env.corner_session import aborted_record
from env.scenario import LbistEntry, MbistEntry, Scenario
from model import records as rec

CYCLE_NS = 2.5
CLOCK_PORTS = ("o_pll_req", "o_clk_sel_req", "i_clk_sel_ack", "i_pll_lock")
CLKSEL_TIMEOUT = 300
LOCK_TIMEOUT_UNITS = 4
# cycles the controller may take beyond the timeout to drop the select, and to drop the PLL request after it
SELECT_SLACK = 16
NEVER = 10_000_000
log = logging.getLogger("cocotb.clksel")


async def withhold_first_acknowledge(bench, signals):
    """No acknowledge for the first clock-select request; the acknowledge returns to its usual
    delay once that request has fallen."""
    usual = bench.pll.select_delay
    bench.pll.select_delay = (NEVER, NEVER)
    await bench.until(lambda: signals.edges("o_clk_sel_req", 0, 1), 200_000, "first clock-select request")
    await bench.until(lambda: signals.edges("o_clk_sel_req", 0, 0), 200_000, "clock-select request falling")
    bench.pll.select_delay = usual


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def clock_select_never_acknowledged(dut):
    """The first clock-select request is never acknowledged. Both at-speed LBISTs that wait for
    it end as fail with cause clock-select timeout and no retry, the clock-select timeout fault
    is raised, and the select and PLL requests fall. The entries that follow run normally,
    among them an at-speed LBIST of the same partition, which requests the PLL afresh and
    passes once its select is acknowledged."""
    bench = Bench(dut, seed=131)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD, lock_timeout=LOCK_TIMEOUT_UNITS, clksel_timeout=CLKSEL_TIMEOUT)
    first = LbistEntry(3, seed=0x5A17_0C3E_9B21_4471, patterns=8, length=8, interval_log=2, sig_base=0,
                       at_speed=True, retry=True, watchdog=32)
    second = LbistEntry(7, seed=0x1F2E_3D4C_5B6A_7989, patterns=6, length=6, interval_log=1, sig_base=8,
                        at_speed=True, capture_first=1, watchdog=32)
    mbist = MbistEntry(2, last_macro=1, address_bits=5, column_bits=1, latency=2)
    plain = LbistEntry(9, seed=0x0DD5_EED5_1234_5679, patterns=10, length=5, interval_log=2, sig_base=16)
    later = LbistEntry(3, seed=0x7777_1111_2222_3333, patterns=5, length=8, interval_log=1, sig_base=24,
                       at_speed=True, watchdog=32)
    for entry in (first, second, mbist, plain, later):
        scenario.add(entry)

    await offline.start(bench, scenario)
    signals = SignalLog(bench, CLOCK_PORTS).start()
    withhold = cocotb.start_soon(withhold_first_acknowledge(bench, signals))
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 150_000)
    await withhold

    expected = {
        0: aborted_record(0, first, rec.CAUSE_CLKSEL_TIMEOUT),
        1: aborted_record(1, second, rec.CAUSE_CLKSEL_TIMEOUT),
        2: mbist.expect(2, scenario),
        3: plain.expect(3, scenario),
        4: later.expect(4, scenario),
    }
    assert expected[0].status == rec.STATUS_FAIL and expected[0].runs == 1, "the model retries a clock-select abort"
    assert expected[4].status == rec.STATUS_PASS, "the model does not pass the later at-speed LBIST"
    records, problems = await offline.finish_session(bench, scenario, expected,
                                                     extra_sources=1 << rec.FAULT_CLKSEL_TIMEOUT)

    select_rises = signals.edges("o_clk_sel_req", 0, 1)
    select_falls = signals.edges("o_clk_sel_req", 0, 0)
    pll_rises = signals.edges("o_pll_req", 0, 1)
    pll_falls = signals.edges("o_pll_req", 0, 0)
    ack_rises = signals.edges("i_clk_sel_ack", 0, 1)
    lock_rises = signals.edges("i_pll_lock", 0, 1)
    log.info("PLL request %s/%s, lock rises %s, clock select %s/%s, acknowledge rises %s", pll_rises, pll_falls,
             lock_rises, select_rises, select_falls, ack_rises)
    counts = [len(edges) for edges in (pll_rises, pll_falls, select_rises, select_falls, ack_rises, lock_rises)]
    if counts != [2, 2, 2, 2, 1, 2]:
        problems.append(f"PLL request {pll_rises}/{pll_falls}, clock select {select_rises}/{select_falls}, "
                        f"acknowledge rises {ack_rises}, lock rises {lock_rises}: expected two of each but one "
                        f"acknowledge")
    else:
        waited = select_falls[0] - select_rises[0]
        if not CLKSEL_TIMEOUT <= waited <= CLKSEL_TIMEOUT + SELECT_SLACK:
            problems.append(f"first clock select up for {waited} cycles, the clock-select timeout is {CLKSEL_TIMEOUT}")
        if ack_rises[0] < select_rises[1]:
            problems.append(f"the acknowledge rose at {ack_rises[0]}, before the second select at {select_rises[1]}")
        if not select_falls[0] < pll_falls[0] <= select_falls[0] + SELECT_SLACK:
            problems.append(f"PLL request fell at {pll_falls[0]}, first select fell at {select_falls[0]}")
        for epoch in range(2):
            if select_rises[epoch] < lock_rises[epoch] + rec.LOCK_STABLE_CYCLES:
                problems.append(f"clock select at {select_rises[epoch]} before the lock of {lock_rises[epoch]} "
                                "qualified")
        if pll_rises[1] <= pll_falls[0]:
            problems.append(f"PLL request rose again at {pll_rises[1]} before it fell at {pll_falls[0]}")
        if not ack_rises[0] < select_falls[1] < pll_falls[1]:
            problems.append(f"second request: acknowledge {ack_rises[0]}, select fall {select_falls[1]}, "
                            f"PLL request fall {pll_falls[1]}")

        # no at-speed capture without the acknowledge
        early = [cycle for partition in (3, 7) for cycle in bench.scan.captures[partition] if cycle < ack_rises[-1]]
        if early:
            problems.append(f"captures at {early} on the at-speed partitions before the only acknowledge")
        if bench.scan.captures[7]:
            problems.append(f"partition 7 captured at {bench.scan.captures[7]} in a run that never had the clock")
        if len(bench.scan.captures[3]) != later.patterns:
            problems.append(f"partition 3 captured {len(bench.scan.captures[3])} times, the later LBIST has "
                            f"{later.patterns} patterns")
    if bench.memory.first_access[2] is None:
        problems.append("the march of group 2 never ran")
    if bench.lines.level("o_pll_req") or bench.lines.level("o_clk_sel_req"):
        problems.append("PLL or clock-select request still up after the session")
    offline.conclude(bench, problems)
