import cocotb

from env import bootcheck, offline
from env.bench import Bench
from env.corner_session import aborted_record, empty_offline, run_online, skipped_record
from env.scenario import LbistEntry, MbistEntry, Scenario, TraceEntry, TrimEntry
from env.scoreboard import compare
from model import bira, image, march
from model import records as rec

CYCLE_NS = 2.5
FUSE_CODES = (9, 50, 12)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def trim_and_trace_records_out_of_range(dut):
    """A wrong CRC on a trim record and each out-of-range trim or trace field select the
    built-in schedule with the boot-fallback fault, and the stored trim never runs."""
    bench = Bench(dut, seed=91)
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_codes = FUSE_CODES
    scenario.trim_table = [7] * rec.TRIM_TABLE_ENTRIES
    scenario.add(TrimEntry(target_count=1000))
    scenario.add(TraceEntry(samples=3))
    good = scenario.image()
    trim_index = len(scenario.table_records())
    trace_index = trim_index + 1
    cases = [
        ("trim record crc", image.corrupt_crc(good, trim_index)),
        ("trim target zero", image.set_payload_field(good, trim_index, "target_count", 0)),
        ("trim window 255", image.set_payload_field(good, trim_index, "window", rec.MIN_WINDOW - 1)),
        ("trim window 65,537", image.set_payload_field(good, trim_index, "window", rec.MAX_WINDOW + 1)),
        ("trace two samples", image.set_payload_field(good, trace_index, "samples", 2)),
        ("trace window 255", image.set_payload_field(good, trace_index, "window", rec.MIN_WINDOW - 1)),
        ("trace oscillator low above high", image.set_payload_field(image.set_payload_field(good, trace_index, "osc_low", 900), trace_index, "osc_high", 899)),
        ("trace pll low above high", image.set_payload_field(image.set_payload_field(good, trace_index, "pll_low", 700), trace_index, "pll_high", 699)),
    ]

    scenario.configure(bench)
    bootcheck.configure_fallback_memories(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    status = await offline.wait_boot(bench, 20_000)
    problems = []
    if not status["valid"]:
        problems.append(f"good image not accepted: {status}")
    await bench.core_reset()
    for name, data in cases:
        boot = image.boot(data)
        if not boot.fallback:
            problems.append(f"{name}: the model accepts this image")
            continue
        trials = len(bench.osc.history)
        problems += await bootcheck.boot_case(bench, name, data, boot)

        # the built-in schedule runs and the stored trim does not
        await bench.until(lambda: bench.memory.first_access[0] is not None, 4_000, f"{name}: fallback march")
        trials = [codes for _, codes in bench.osc.history[trials:] if codes != FUSE_CODES]
        if trials:
            problems.append(f"{name}: trim outputs left the fuse codes: {trials}")
        for group in range(rec.NUM_GROUPS):
            bench.memory.first_access[group] = None
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def chattering_pll_lock(dut):
    """A PLL lock that never stays high for 1,024 cycles: the at-speed LBIST ends as skipped
    with the lock-timeout fault, the clock select is never requested and the march that
    follows passes."""
    partition = 6
    bench = Bench(dut, seed=92)
    bench.unmeasured_counter_clocks()
    bench.pll.mode = "chatter"
    bench.pll.chatter_pulses = 200
    scenario = Scenario(rec.DEFAULT_BUILD, lock_timeout=3)
    lbist = LbistEntry(partition, patterns=8, length=4, interval_log=2, at_speed=True, retry=True)
    mbist = MbistEntry(2, last_macro=1, address_bits=4, column_bits=1)
    scenario.add(lbist)
    scenario.add(mbist)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 60_000)

    expected = {
        0: aborted_record(0, lbist, rec.CAUSE_LOCK_TIMEOUT),
        1: mbist.expect(1, scenario),
    }
    records, problems = await offline.finish_session(
        bench, scenario, expected, extra_sources=1 << rec.FAULT_LOCK_TIMEOUT
    )
    selects = [cycle for cycle, value in bench.pll.select_requests if value]
    if selects:
        problems.append(f"clock select requested without a qualified lock at cycles {selects}")
    if bench.scan.captures[partition]:
        problems.append(f"partition {partition} captured {len(bench.scan.captures[partition])} times")
    if int(dut.o_pll_req.value):
        problems.append("PLL request still up after the lock timeout")
    if not any(value == 0 for _, value in bench.pll.lock_changes):
        problems.append("the lock never chattered")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def chattering_quiesce_acknowledge(dut):
    """An acknowledge that chatters faster than the debounce count until the quiesce timeout:
    the on-line entries of the partition are skipped with the quiesce-timeout fault, and the
    partition is never clamped or tested."""
    partition = 5
    bench = Bench(dut, seed=93)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD, quiesce_debounce=16, quiesce_timeout=2)
    lbist = LbistEntry(partition, patterns=8, length=4, interval_log=2, offline=False, online=True)
    mbist = MbistEntry(partition, last_macro=0, address_bits=4, column_bits=1, offline=False, online=True)
    scenario.add(lbist)
    scenario.add(mbist)
    await offline.start(bench, scenario)
    await empty_offline(bench, scenario)
    clamps = []

    async def chatter():
        scan = bench.scan
        await bench.until(lambda: scan.quiesce_rises[partition], 5_000, "quiesce request")
        scan._cancel("ack", partition)
        cycle = bench.cycle + 4
        while cycle < bench.cycle + 3 * rec.WDOG_UNIT_CYCLES:
            scan._schedule(cycle, "ack", partition, 1)
            cycle += bench.rng.randint(3, 12)
            scan._schedule(cycle, "ack", partition, 0)
            cycle += bench.rng.randint(1, 3)

    async def watch_clamp():
        while True:
            await bench.until(lambda: bench.sample.clamp >> partition & 1, 1 << 30, "clamp")
            clamps.append(bench.cycle)

    bench.start_task(chatter())
    bench.start_task(watch_clamp())
    await run_online(bench, partition, 40_000)
    records = await bench.apb.drain()
    expected = {
        0: skipped_record(0, lbist, rec.CAUSE_QUIESCE_TIMEOUT, online=1),
        1: skipped_record(1, mbist, rec.CAUSE_QUIESCE_TIMEOUT, online=1),
    }
    problems = compare(records, expected)
    sources = await bench.apb.fault_status()
    if sources != 1 << rec.FAULT_QUIESCE_TIMEOUT:
        problems.append(f"FAULT_STATUS {sources:#x}, expected the quiesce-timeout source only")
    if bench.lines.level("o_fault_rec") != 1:
        problems.append("o_fault_rec low with the quiesce-timeout source set")
    if clamps:
        problems.append(f"partition {partition} clamped at cycles {clamps[:4]} without a debounced acknowledge")
    if bench.scan.shifts[partition] or bench.memory.reads[partition]:
        problems.append(f"partition {partition} tested without a window")
    if dut.o_quiesce_req.value.to_unsigned() >> partition & 1:
        problems.append("quiesce request still up after the timeout")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def corrupt_fuse_word(dut):
    """A fuse word with a bad CRC is dropped with the corrupt-fuse fault: its macro gets no
    repair and fails on the cell that the word would have replaced, while the macro with a
    good word passes."""
    group = 3
    bench = Bench(dut, seed=94)
    bench.unmeasured_counter_clocks()
    good_row, bad_row = 3, 5
    column_bits = 2
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_words = [
        image.fuse_word(group * rec.GROUP_MACROS + 1, rows=[good_row]),
        image.corrupt_fuse_crc(image.fuse_word(group * rec.GROUP_MACROS + 2, rows=[bad_row])),
    ]
    faults = {
        1: [march.stuck_at(good_row << column_bits | 1, 9, 1)],
        2: [march.stuck_at(bad_row << column_bits | 2, 40, 0)],
    }
    entry = MbistEntry(group, first_macro=0, last_macro=3, address_bits=5, column_bits=column_bits, faults=faults)
    scenario.add(entry)
    fuses = bira.load_fuses(scenario.fuse_words)
    repairs, corrupt = fuses.repairs, fuses.corrupt
    assert corrupt == 1 and group * rec.GROUP_MACROS + 2 not in repairs
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await bench.until(lambda: bench.memory.updates[group], 8_000, "repair chain update")

    problems = []
    fuse = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
    if fuse != {"done": 1, "corrupt": 1}:
        problems.append(f"FUSE_STATUS {fuse}")
    for number in range(rec.GROUP_MACROS):
        macro = group * rec.GROUP_MACROS + number
        want = repairs.get(macro, rec.Repair.empty(macro))
        seen = bench.memory.active[group][number]
        if (seen.rows, seen.columns) != (want.rows, want.columns):
            problems.append(f"collar {macro} holds {seen}, expected {want}")

    await offline.wait_idle(bench, 60_000)
    expected = {0: entry.expect(0, scenario)}
    if expected[0].status != rec.STATUS_FAIL:
        problems.append(f"the model passes the unrepaired macro: {expected[0].describe()}")
    records, session_problems = await offline.finish_session(
        bench, scenario, expected, extra_sources=1 << rec.FAULT_FUSE_CRC
    )
    problems += session_problems
    offline.conclude(bench, problems)
