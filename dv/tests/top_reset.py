import logging

import cocotb

from env import offline
from env.bench import ALL_PARTITIONS, PLL_OBS_PERIOD_PS, Bench
from env.scenario import LbistEntry, MbistEntry, Scenario, TraceEntry, TrimEntry
from model import image
from model import records as rec

CYCLE_NS = 2.5
LBIST_PARTITION = 3
MBIST_GROUP = 5
log = logging.getLogger("cocotb.top")


def session_scenario(patterns=40):
    scenario = Scenario(rec.DEFAULT_BUILD, reset_policy=rec.POLICY_ALWAYS << (2 * LBIST_PARTITION))
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=patterns, length=8, interval_log=3, sig_base=0))
    scenario.add(MbistEntry(MBIST_GROUP, last_macro=3, address_bits=6, column_bits=2, latency=2))
    return scenario


def window_problems(bench, since, boot_started, session_end, tested):
    """o_part_rst_req after a core reset: every partition held from the reset until the session
    ends, except a tested partition while its window is open, which it can be only once the
    boot has finished."""
    problems = []
    for cycle, value in bench.part_rst_history:
        if cycle <= since + 1 or cycle >= session_end:
            continue
        released = ~value & ALL_PARTITIONS
        if released & ~tested:
            problems.append(f"cycle {cycle}: partitions {released & ~tested:#06x} released before the session ended")
        if released and cycle < boot_started:
            problems.append(f"cycle {cycle}: partitions {released:#06x} released during the boot")
    return problems


async def boot_and_session(bench, boot_limit=20_000, session_limit=200_000):
    """Poll until boot done and then session idle; returns the last cycle seen before boot done."""
    before_done = bench.cycle
    for _ in range(0, boot_limit, offline.POLL_CYCLES):
        status = await bench.apb.boot_status()
        if status["done"]:
            break
        before_done = bench.cycle
        await bench.cycles(offline.POLL_CYCLES)
    else:
        raise AssertionError("boot not done after the core reset")
    end = await offline.wait_idle(bench, session_limit)
    return before_done, end


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_mid_session(dut):
    """A core reset in mid off-line session ends both tests without a record, holds every
    partition in reset from the reset until the rerun session ends (DR-4) and reruns the
    session from the boot."""
    bench = Bench(dut, seed=31)
    bench.unmeasured_counter_clocks()
    scenario = session_scenario()
    await offline.start(bench, scenario)
    await bench.until(
        lambda: bench.scan.shifts[LBIST_PARTITION] >= 100 and bench.memory.reads[MBIST_GROUP] >= 50,
        60_000,
        "both tests running",
    )
    reset_at = bench.cycle
    await bench.core_reset(6)
    problems = []
    queue = await bench.apb.read(rec.REG_RQ_STATUS)
    if queue != 0x100:
        problems.append(f"RQ_STATUS {queue:#x} right after the core reset")
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    boot_started, _ = await boot_and_session(bench)
    session_end = next((cycle for cycle, value in reversed(bench.part_rst_history) if value == 0), bench.cycle)
    tested = 1 << LBIST_PARTITION | 1 << MBIST_GROUP
    problems += window_problems(bench, reset_at, boot_started, session_end, tested)

    expected = scenario.expected(bench)
    records, found = await offline.finish_session(bench, scenario, expected)
    problems += found
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_mid_boot(dut):
    """A core reset while the flash bursts and the fuse words are in flight: the boot restarts
    from the header and the fuse load from its first word."""
    bench = Bench(dut, seed=36)
    bench.unmeasured_counter_clocks()
    scenario = session_scenario(patterns=8)
    scenario.fuse_words = [image.fuse_word(MBIST_GROUP * 16 + m, rows=[m]) for m in range(6)]
    bench.fuses.gap = (2, 6)
    await offline.start(bench, scenario)
    await bench.until(lambda: bench.fuses.accepted and int(dut.o_rready.value), 2_000, "boot traffic")
    await bench.core_reset(5)
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    problems = []
    if bench.fuses.accepted != scenario.fuse_words:
        problems.append("fuse words after the reset differ from the stream")
    records, found = await offline.finish_session(bench, scenario, scenario.expected(bench))
    offline.conclude(bench, problems + found)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_idle_first_access(dut):
    """A core reset after the session: no APB transfer completes during the reset, a read in
    the first cycle after it completes with one wait state, the queue is empty, and the
    partitions are held again until the rerun session ends."""
    bench = Bench(dut, seed=32)
    bench.unmeasured_counter_clocks()
    scenario = session_scenario(patterns=8)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    await bench.cycles(rec.GLOBAL_RESET_CYCLES + 16)
    problems = []
    if dut.o_part_rst_req.value.to_unsigned() != 0:
        problems.append("partitions not released after the first session")

    await bench.assert_core_reset()
    reset_at = bench.cycle
    if await bench.apb.hold_in_reset(rec.REG_ID, 6):
        problems.append("o_pready rose during the core reset")
    await bench.cycles(2)
    data, error, waits = await bench.apb.read_at_release(rec.REG_ID)
    if (data, error, waits) != (rec.ID_VALUE, 0, 1):
        problems.append(f"first-cycle read of ID gave {data:#x}, PSLVERR {error}, {waits} wait states")
    queue = await bench.apb.read(rec.REG_RQ_STATUS)
    if queue != 0x100:
        problems.append(f"RQ_STATUS {queue:#x} after the core reset, records left from before")
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    bench.lines.clear()
    boot_started, _ = await boot_and_session(bench)
    session_end = next((cycle for cycle, value in reversed(bench.part_rst_history) if value == 0), bench.cycle)
    problems += window_problems(bench, reset_at, boot_started, session_end, 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    records, found = await offline.finish_session(bench, scenario, scenario.expected(bench))
    problems += found
    offline.conclude(bench, problems)


def trim_scenario(retry=True):
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = (6, 50, 9)
    scenario.trim_table = [8 + (coarse % 3) - 1 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
    scenario.add(TrimEntry(target_count=1013, window=256, reciprocal=683, tolerance=6, retry=retry))
    return scenario


async def trial_started(bench, after, codes, limit=60_000):
    """Cycle at which the trim outputs change to codes after a given cycle."""
    await bench.until(lambda: any(c > after and v == codes for c, v in bench.osc.history), limit, f"trim codes {codes}")
    return next(c for c, v in bench.osc.history if c > after and v == codes)


async def trim_with_domain_reset(dut, domain, seed, cycles):
    """A reset of one counter domain in mid-window invalidates that window, so the first trim run
    fails and the retry runs. A second reset in the retry ends just before its first window
    request, and that measurement must be taken normally, so the retry passes."""
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks(oscillator=False)
    scenario = trim_scenario()
    entry = scenario.entries[0]
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    fuse = scenario.fuse_codes
    first = (16, 64, fuse[2])

    start = await trial_started(bench, 0, first)
    await bench.until(lambda: bench.cycle >= start + 64 + 500, 2_000, "mid-window")
    await bench.domain_reset(domain, cycles)
    reset_at = bench.cycle

    retry = await trial_started(bench, reset_at, first)
    await bench.until(lambda: bench.cycle >= retry + 30, 200, "settle of the retry")
    await bench.domain_reset(domain, cycles)
    log.info("%s reset at cycle %d in mid-window and at %d before the retry's first window", domain, reset_at, bench.cycle)

    await offline.wait_idle(bench, 120_000)
    prediction = entry.prediction(bench.osc, scenario.trim_table, fuse[2])
    want = rec.ResultRecord(0, rec.KIND_TRIM, 0, rec.STATUS_RETRIED, 2, rec.CAUSE_NONE, 0, prediction.detail())
    records, problems = await offline.finish_session(bench, scenario, {0: want})
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def ref_reset_in_window(dut):
    await trim_with_domain_reset(dut, "ref", seed=33, cycles=2)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def osc_reset_in_window(dut):
    await trim_with_domain_reset(dut, "osc", seed=34, cycles=4)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def pll_reset_in_window(dut):
    """A PLL observation reset in mid PLL window fails the first trace run with an invalid
    window; a second reset while the retry measures the oscillator leaves its PLL windows valid."""
    bench = Bench(dut, seed=35)
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = (12, 70, 7)
    entry = TraceEntry(window=256, samples=3, retry=True)
    scenario.add(entry)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)

    await bench.until(lambda: bench.pll.lock, 40_000, "PLL lock")
    lock_at = bench.pll.lock_changes[-1][0]
    await bench.until(lambda: bench.cycle >= lock_at + 1_030 + 500, 3_000, "first PLL window")
    await bench.domain_reset("pll", 4)
    first_reset = bench.cycle
    # the retry measures the oscillator first, so its PLL windows start well after this
    await bench.until(lambda: bench.cycle >= first_reset + 2_000, 3_000, "retry's oscillator windows")
    await bench.domain_reset("pll", 4)
    log.info("pll reset at cycle %d in mid-window and at %d before the retry's windows", first_reset, bench.cycle)

    await offline.wait_idle(bench, 60_000)
    codes = scenario.fuse_codes
    want = entry.expect(0, codes, PLL_OBS_PERIOD_PS, runs=2)
    records, problems = await offline.finish_session(bench, scenario, {0: want}, {0: entry.check(codes, PLL_OBS_PERIOD_PS)})
    offline.conclude(bench, problems)
