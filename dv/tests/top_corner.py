import logging

import cocotb

from env import offline
from env.bootcheck import builtin_operations
from env.corner_models import SignalLog
from env.corner_session import (
    WINDOW_PORTS,
    aborted_record,
    corner_bench,
    empty_offline,
    fault_sources,
    finish_offline,
    offline_window_problems,
    online_close_problems,
    queue_poller,
    run_online,
    skipped_record,
    start,
    with_online,
)
from env.scenario import LbistEntry, MbistEntry, Scenario
from env.scoreboard import compare
from model import image, march
from model import lbist as lbist_model
from model import records as rec

CYCLE_NS = 2.5
CLOCK_PORTS = ("o_pll_req", "o_clk_sel_req", "i_clk_sel_ack", "i_pll_lock")
log = logging.getLogger("cocotb.corner")


def first_run_fails(entry, scenario):
    status, _, _ = lbist_model.lbist_outcome(entry.partition_model(), entry.test(scenario), entry.signatures(scenario))
    return status == rec.DONE_FAIL


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def watchdog_in_last_capture_of_retry(dut):
    """The first run fails on a stuck flop; in the retry the watchdog expires while the last
    capture waits for capture-done."""
    partition = 4
    bench = corner_bench(dut, seed=21)
    bench.unmeasured_counter_clocks()
    entry = LbistEntry(
        partition, patterns=8, length=8, interval_log=3, sig_base=0, retry=True, watchdog=1, faults=((10, 2, 1),)
    )
    scenario = Scenario()
    scenario.add(entry)
    assert first_run_fails(entry, scenario), "the stuck flop does not fail the first run in the model"
    length, patterns = entry.length, entry.patterns

    # last capture of the second run
    bench.scan.hold(partition, 2 * patterns - 1)
    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    session_start = bench.cycle
    await bench.until(lambda: partition in bench.scan.held, 30_000, "last capture of the second run")
    held_at = bench.scan.held[partition]
    second_start = bench.scan.shift_cycles[partition][(patterns + 1) * length]
    expiry = second_start + entry.watchdog * rec.WDOG_UNIT_CYCLES
    release_at = expiry + 150
    assert release_at - held_at < rec.CAPTURE_TIMEOUT_CYCLES - 500, "the held capture would reach the capture timeout"

    polls = []
    poller = cocotb.start_soon(queue_poller(bench, lambda: bench.cycle > release_at + 300, polls))
    bench.scan.release(partition, release_at)
    await poller

    expected = {0: aborted_record(0, entry, rec.CAUSE_WATCHDOG, runs=2)}
    _, problems = await finish_offline(bench, scenario, expected)

    request_falls = signals.edges("o_cap_req", partition, 0, held_at)
    done_falls = signals.edges("i_cap_done", partition, 0, held_at)
    if not request_falls or request_falls[0] <= release_at:
        problems.append(f"capture request fell at {request_falls[:1]}, before capture-done rose at {release_at}")
    if bench.scan.abandoned[partition]:
        problems.append("a capture request fell without capture-done")
    late_shifts = [cycle for cycle in bench.scan.shift_cycles[partition] if cycle > held_at]
    if late_shifts:
        problems.append(f"{len(late_shifts)} shift strobes after the aborted last capture, first at {late_shifts[0]}")
    if len(bench.scan.shift_cycles[partition]) != (2 * patterns + 1) * length:
        strobes = len(bench.scan.shift_cycles[partition])
        problems.append(f"{strobes} shift strobes, expected {(2 * patterns + 1) * length}")
    held_polls = [level for cycle, level in polls if expiry + 8 < cycle < release_at]
    if len(held_polls) < 5:
        problems.append(f"only {len(held_polls)} queue polls between the expiry and capture-done")
    early = [(cycle, level) for cycle, level in polls if level and request_falls and cycle <= request_falls[0]]
    if early:
        problems.append(f"record pushed at {early[0]} before the capture handshake ended")
    if done_falls and request_falls and done_falls[0] < request_falls[0]:
        problems.append(f"capture-done fell at {done_falls[0]} before the request fell at {request_falls[0]}")
    problems += offline_window_problems(signals, partition, session_start)
    log.info("second run from %d, expiry near %d, capture held %d to %d, request fell %s, %d queue polls",
             second_start, expiry, held_at, release_at, request_falls[:1], len(polls))
    assert not problems, "\n  ".join(problems)
    bench.check()


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def quiesce_loss_mid_online_lbist(dut):
    """The quiesce acknowledge falls during an on-line LBIST: the test fails with quiesce loss,
    the later entries on the partition are skipped and the window closes in order."""
    partition = 9
    bench = corner_bench(dut, seed=22)
    bench.unmeasured_counter_clocks()
    scenario = Scenario()
    lbist = LbistEntry(
        partition, patterns=12, length=8, interval_log=2, sig_base=0, retry=True, watchdog=16, offline=False, online=True
    )
    mbist = MbistEntry(partition, address_bits=4, column_bits=1, offline=False, online=True)
    second = LbistEntry(
        partition, seed=0x1234_5678_9ABC_DEF1, patterns=4, length=8, interval_log=2, sig_base=3, offline=False, online=True
    )
    for entry in (lbist, mbist, second):
        scenario.add(entry)

    await start(bench, scenario)
    await empty_offline(bench, scenario)

    signals = SignalLog(bench, WINDOW_PORTS).start()
    dropped = []

    async def drop():
        await bench.until(lambda: bench.scan.shifts[partition] >= 3 * lbist.length + 3, 20_000, "on-line LBIST shifts")
        bench.scan.drop_ack(partition)
        dropped.append(bench.cycle)

    dropper = cocotb.start_soon(drop())
    await run_online(bench, partition, 100_000)
    await dropper
    records = await bench.apb.drain()

    expected = with_online(
        {
            0: aborted_record(0, lbist, rec.CAUSE_QUIESCE_LOSS),
            1: skipped_record(1, mbist, rec.CAUSE_QUIESCE_LOSS),
            2: skipped_record(2, second, rec.CAUSE_QUIESCE_LOSS),
        }
    )
    problems = compare(records, expected)
    sources = offline.record_sources(records) | 1 << rec.FAULT_QUIESCE_LOSS
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")

    full = (lbist.patterns + 1) * lbist.length
    if bench.scan.shifts[partition] >= full:
        problems.append(f"{bench.scan.shifts[partition]} shift strobes, the LBIST was not aborted")
    close, first_step = online_close_problems(signals, partition, dropped[0])
    problems += close
    log.info("acknowledge dropped at %d after %d strobes, window closing from %s", dropped[0],
             len([c for c in bench.scan.shift_cycles[partition] if c <= dropped[0]]), first_step)
    if first_step is not None:
        busy = signals.edges("o_cap_req", partition, 0) + signals.edges("i_cap_done", partition, 0)
        if busy and max(busy) >= first_step:
            problems.append(f"window closed at {first_step} while the capture handshake ran until {max(busy)}")
        shifts_after = [cycle for cycle in bench.scan.shift_cycles[partition] if cycle >= first_step]
        if shifts_after:
            problems.append(f"shift strobes at {shifts_after[:3]} after the window closed")
    if bench.memory.first_access[partition] is not None:
        problems.append("the skipped MBIST accessed its group")
    assert not problems, "\n  ".join(problems)
    bench.check()


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def lock_loss_after_clock_select(dut):
    """Lock falls in the cycle after the clock-select acknowledge: the at-speed LBIST fails with
    lock loss, without retry, and the clock select and PLL request are restored in order."""
    partition = 11
    bench = corner_bench(dut, seed=23)
    bench.unmeasured_counter_clocks()
    bench.pll.mode = "lose_after_select"
    entry = LbistEntry(
        partition, patterns=8, length=8, interval_log=3, sig_base=0, at_speed=True, retry=True, watchdog=16
    )
    scenario = Scenario()
    scenario.add(entry)
    await start(bench, scenario)
    signals = SignalLog(bench, CLOCK_PORTS + WINDOW_PORTS).start()
    session_start = bench.cycle

    expected = {0: aborted_record(0, entry, rec.CAUSE_LOCK_LOSS)}
    _, problems = await finish_offline(bench, scenario, expected, extra_sources=1 << rec.FAULT_LOCK_LOSS)

    pll_rises = signals.edges("o_pll_req", 0, 1, session_start)
    pll_falls = signals.edges("o_pll_req", 0, 0, session_start)
    select_rises = signals.edges("o_clk_sel_req", 0, 1, session_start)
    select_falls = signals.edges("o_clk_sel_req", 0, 0, session_start)
    ack_rises = signals.edges("i_clk_sel_ack", 0, 1, session_start)
    ack_falls = signals.edges("i_clk_sel_ack", 0, 0, session_start)
    lock_rises = signals.edges("i_pll_lock", 0, 1, session_start)
    lock_falls = signals.edges("i_pll_lock", 0, 0, session_start)
    edges = (pll_rises, pll_falls, select_rises, select_falls, ack_rises, ack_falls, lock_rises)
    counts = [len(cycles) for cycles in edges]
    if counts != [1] * 7 or not lock_falls:
        problems.append(
            f"PLL request {pll_rises}/{pll_falls}, clock select {select_rises}/{select_falls}, "
            f"acknowledge {ack_rises}/{ack_falls}, lock {lock_rises}/{lock_falls}: expected one of each"
        )
    else:
        if lock_falls[0] != ack_rises[0] + 1:
            problems.append(f"the PLL model dropped lock at {lock_falls[0]}, acknowledge rose at {ack_rises[0]}")
        if select_rises[0] < lock_rises[0] + rec.LOCK_STABLE_CYCLES:
            problems.append(f"clock select at {select_rises[0]} before lock qualified (lock at {lock_rises[0]})")
        if not lock_falls[0] < select_falls[0] < ack_falls[0]:
            problems.append(f"clock select fell at {select_falls[0]}, lock fell at {lock_falls[0]}, "
                            f"acknowledge fell at {ack_falls[0]}")
        if pll_falls[0] < ack_falls[0] + 2:
            problems.append(f"PLL request fell at {pll_falls[0]}, before the synchronized acknowledge fell "
                            f"(acknowledge {ack_falls[0]})")
    log.info("PLL request %s/%s, lock %s/%s, clock select %s/%s, acknowledge %s/%s", pll_rises, pll_falls, lock_rises,
             lock_falls, select_rises, select_falls, ack_rises, ack_falls)
    if bench.scan.shifts[partition] >= (entry.patterns + 1) * entry.length:
        problems.append(f"{bench.scan.shifts[partition]} shift strobes, the LBIST was not aborted")
    problems += offline_window_problems(signals, partition, session_start)
    assert not problems, "\n  ".join(problems)
    bench.check()


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def cam_overflow_on_fuse_repaired_macro(dut):
    """Nine failing cells on a macro with a fuse repair overflow the CAM: the record is
    unrepairable with CAM overflow, and neither the fuses nor the collar change."""
    group, number = 6, 2
    bench = corner_bench(dut, seed=24)
    bench.unmeasured_counter_clocks()
    fuse = image.fuse_word(group * 16 + number, rows=[5], columns=[17])
    cells = {1: (1, 2, 3), 2: (4, 5, 6), 3: (7, 8, 9)}
    faults = [march.stuck_at(row << 2, bit, 1) for row, bits in cells.items() for bit in bits]
    # covered by the fuse's spare row and spare column
    faults += [march.stuck_at((5 << 2) | 1, 30, 1), march.stuck_at(30, 17, 1)]
    entry = MbistEntry(
        group, first_macro=0, last_macro=3, address_bits=6, column_bits=2, latency=2, repair=True, faults={number: faults}
    )
    scenario = Scenario()
    scenario.add(entry)
    scenario.fuse_words = [fuse]
    scenario.fuse_program = True
    outcome = entry.outcome(scenario, rec.DEFAULT_BUILD)
    analysis = outcome["run_results"][0].outcomes[number]
    assert analysis.overflow and analysis.outcome == rec.REPAIR_UNREPAIRABLE, "the model does not overflow the CAM"

    await start(bench, scenario, fuse_program=True)
    _, problems = await finish_offline(bench, scenario, {0: entry.expect(0, scenario)})
    await bench.cycles(500)

    if bench.fuses.programs:
        problems.append(f"fuse program requests {bench.fuses.programs}")
    if outcome["fuse_programs"]:
        problems.append(f"the model programs {outcome['fuse_programs']}")
    want = rec.Repair.unpack(fuse)
    seen = bench.memory.active[group][number]
    if (seen.rows, seen.columns) != (want.rows, want.columns):
        problems.append(f"collar of macro {number} holds {seen}, fuse {want}")
    fuse_bits = fuse & ((1 << 62) - 1)
    for cycle, words in bench.memory.update_words[group]:
        if words[number] != fuse_bits:
            problems.append(f"chain update at {cycle} loads {words[number]:#x} into macro {number}, fuse {fuse_bits:#x}")
    if not bench.memory.update_words[group]:
        problems.append(f"group {group} chain never updated")
    assert not problems, "\n  ".join(problems)
    bench.check()


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(position=["tables", "last"])
async def xmask_record_for_missing_partition(dut, position):
    """An X-mask record for partition 20 with a good CRC, in an otherwise good image: fallback
    with cause range and the record's index, and the built-in schedule runs."""
    bench = corner_bench(dut, seed=25)
    bench.unmeasured_counter_clocks()
    scenario = Scenario()
    for partition in range(rec.NUM_PARTITIONS + 4):
        scenario.add(LbistEntry(partition % rec.NUM_PARTITIONS, patterns=4, length=8, interval_log=2, sig_base=partition))
    scenario.xmasks[3] = 1 << 7
    tables = scenario.table_records()
    tests = [image.test_record(i, entry.desc()) for i, entry in enumerate(scenario.entries)]
    bad = image.xmask_record(20, 1 << 9)
    if position == "tables":
        records = tables[:5] + [bad] + tables[5:] + tests
    else:
        records = tables + tests + [bad]
    data = image.build_image(scenario.header, records)
    boot = image.boot(data, rec.DEFAULT_BUILD)
    assert boot.cause == rec.BOOT_CAUSE_RANGE and boot.failed_record == records.index(bad), "model boot result"

    for group in range(rec.NUM_GROUPS):
        bench.memory.configure(group, rec.MEM_ADDR_WIDTH, 2, 1)
    operations = 2 * (1 << rec.MEM_ADDR_WIDTH) + 64
    bench.memory.op_limit = operations
    await start(bench, scenario, data)
    status = await offline.wait_boot(bench, 20_000)

    problems = []
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"BOOT_STATUS {status}, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")
    engines = range(rec.NUM_ENGINES)
    await bench.until(lambda: all(len(bench.memory.ops[g]) >= operations for g in engines), 40_000, "built-in marches")
    for group in engines:
        want = builtin_operations(group, operations)
        seen = [op[1:] for op in bench.memory.ops[group]]
        mismatch = next((i for i, (a, b) in enumerate(zip(seen, want)) if a != b), None)
        if mismatch is not None:
            problems.append(f"group {group} operation {mismatch} is {seen[mismatch]}, built-in March C- {want[mismatch]}")
    late = [group for group in range(rec.NUM_ENGINES, rec.NUM_GROUPS) if bench.memory.first_access[group] is not None]
    if late:
        problems.append(f"groups {late} accessed while the first eight built-in entries run")
    if any(bench.scan.shifts) or any(bench.scan.captures):
        problems.append(f"LBIST activity from flash entries, shifts {bench.scan.shifts}")
    sources = await fault_sources(bench)
    if sources != boot.fault_sources():
        problems.append(f"FAULT_STATUS sources {sources:#x}, expected {boot.fault_sources():#x}")
    if bench.lines.level("o_fault_rec") != 1:
        problems.append("o_fault_rec low after the boot fallback")
    assert not problems, "\n  ".join(problems)
    bench.check()
