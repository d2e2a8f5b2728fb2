import functools
import logging

import cocotb

from env import offline
from env.bench import PLL_OBS_PERIOD_PS
from env.corner_models import GatedPll, LateFaultMacro, SignalLog, SpareDefectMacro, model_outcome
from env.corner_session import (
    WINDOW_PORTS,
    aborted_record,
    clear_faults,
    corner_bench,
    empty_offline,
    fault_sources,
    finish_offline,
    offline_window_problems,
    online_close_problems,
    run_online,
    start,
    with_online,
)
from env.scenario import LbistEntry, MbistEntry, Scenario, TraceEntry, TrimEntry
from env.scoreboard import FIELDS, compare
from model import bira, image, march
from model import records as rec

CYCLE_NS = 2.5
CLOCK_PORTS = ("o_pll_req", "o_clk_sel_req", "i_clk_sel_ack", "i_pll_lock")
log = logging.getLogger("cocotb.review")


def lbist_pass_record(index, entry, scenario, status=rec.STATUS_PASS, runs=1):
    done, cause, detail = entry.outcome(scenario)
    assert done == rec.DONE_PASS, f"the model fails entry {index}"
    return rec.ResultRecord(index, rec.KIND_LBIST, entry.partition, status, runs, cause, 0, detail)


def mbist_record(index, entry, outcome, online=0):
    return rec.ResultRecord(
        index, rec.KIND_MBIST, entry.group, outcome["status"], outcome["runs"], outcome["cause"], online, outcome["detail"]
    )


# SR-1


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def quiesce_loss_during_repair_shift(dut):
    """SR-1: the quiesce acknowledge falls while the new repair of an on-line MBIST is shifted
    into the chain. The shift and update complete before the window closes."""
    group, number = 12, 1
    bench = corner_bench(dut, seed=31)
    bench.unmeasured_counter_clocks()
    entry = MbistEntry(
        group,
        first_macro=0,
        last_macro=2,
        address_bits=6,
        column_bits=2,
        repair=True,
        offline=False,
        online=True,
        faults={number: [march.stuck_at(0x13, 40, 0)]},
    )
    scenario = Scenario()
    scenario.add(entry)
    scenario.fuse_program = True
    outcome = entry.outcome(scenario, rec.DEFAULT_BUILD)
    first = outcome["run_results"][0]
    assert first.new_repair and first.run.first is not None, "the model allocates no repair in the first run"

    await start(bench, scenario, fuse_program=True)
    await empty_offline(bench, scenario)
    updates_before = len(bench.memory.updates[group])
    assert bench.memory.chain_shifts[group] == 0, "chain shifts left over from the fuse load"

    ports = WINDOW_PORTS + ("o_rep_update", "o_rep_shift")
    signals = SignalLog(bench, ports).start()
    dropped = []

    async def drop():
        await bench.until(lambda: bench.memory.chain_shifts[group] >= 200, 100_000, "repair chain shift")
        bench.scan.drop_ack(group)
        dropped.append(bench.cycle)

    dropper = cocotb.start_soon(drop())
    await run_online(bench, group, 200_000)
    await dropper
    records = await bench.apb.drain()

    read = first.run.first

    def check(record):
        problems = []
        detail = record.detail_fields()
        seen = (detail["macro"], detail["address"], detail["low_bit"], detail["fail_bits"])
        want = (read.macro, read.address, read.low_bit, read.count)
        if seen != want:
            problems.append(f"first failing read {seen}, model {want}")
        if record.detail != first.detail:
            problems.append(f"detail {record.detail:#x}, model's first run {first.detail:#x}")
        return problems

    expected = with_online({0: aborted_record(0, entry, rec.CAUSE_QUIESCE_LOSS)})
    problems = compare(records, expected, {0: (("detail",), check)})
    sources = offline.record_sources(records) | 1 << rec.FAULT_QUIESCE_LOSS
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")

    updates = bench.memory.updates[group][updates_before:]
    if len(updates) != 1:
        problems.append(f"chain updates {updates} in the session, expected one")
    elif dropped[0] >= updates[0]:
        problems.append(f"acknowledge dropped at {dropped[0]}, after the chain update at {updates[0]}")
    close, first_step = online_close_problems(signals, group, dropped[0])
    problems += close
    if updates and first_step is not None and first_step <= updates[-1]:
        problems.append(f"window closing began at {first_step}, before the chain update at {updates[-1]}")
    shifts = signals.edges("o_rep_shift", group, 1, dropped[0])
    if shifts and first_step is not None and max(shifts) >= first_step:
        problems.append(f"repair chain shifted at {max(shifts)} after the window began closing at {first_step}")
    want = first.repairs[number]
    held = bench.memory.active[group][number]
    if (held.rows, held.columns) != (want.rows, want.columns):
        problems.append(f"collar of macro {number} holds {held}, the shifted repair is {want}")
    await bench.cycles(300)
    if bench.fuses.programs:
        problems.append(f"fuse program requests {bench.fuses.programs} for an aborted test")
    assert not problems, "\n  ".join(problems)
    bench.check()


# SR-2

SR2_GROUP = 13
SR2_MACRO = 2
SR2_CASES = {
    "verified": None,
    "spare_defect": functools.partial(SpareDefectMacro, column_defects={0: 1}),
    "unrepairable_in_second": functools.partial(
        LateFaultMacro, late=[march.stuck_at(row << 2, bit, 1) for row in (1, 2, 3) for bit in (10, 11, 12, 13)]
    ),
    "repair_in_second": functools.partial(LateFaultMacro, late=[march.stuck_at(0x30, 5, 1)]),
}


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(case=list(SR2_CASES))
async def fuse_program_after_verified_repair(dut, case):
    """SR-2: a new repair is sent to the fuses only after the second run passes."""
    bench = corner_bench(dut, seed=32)
    bench.unmeasured_counter_clocks()
    factory = SR2_CASES[case]
    factories = {(SR2_GROUP, SR2_MACRO): factory} if factory else {}
    bench.memory.factories.update(factories)
    entry = MbistEntry(
        SR2_GROUP,
        first_macro=0,
        last_macro=3,
        address_bits=6,
        column_bits=2,
        latency=2,
        repair=True,
        faults={SR2_MACRO: [march.stuck_at(0x26, 70, 1)]},
    )
    scenario = Scenario()
    scenario.add(entry)
    scenario.fuse_program = True
    outcome = model_outcome(entry, scenario, factories)
    runs = outcome["run_results"]
    assert len(runs) == 2 and runs[0].new_repair, "the model does not verify a new repair"
    if case == "verified":
        assert outcome["status"] == rec.STATUS_RETRIED and outcome["fuse_programs"], f"model outcome {outcome['status']}"
    else:
        assert outcome["status"] == rec.STATUS_FAIL and not outcome["fuse_programs"], f"model outcome {outcome['status']}"
    if case == "repair_in_second":
        assert runs[1].new_repair, "the model allocates no repair in the second run"

    await start(bench, scenario, fuse_program=True)
    _, problems = await finish_offline(bench, scenario, {0: mbist_record(0, entry, outcome)})
    await bench.cycles(500)

    programmed = [data for _, data in bench.fuses.programs]
    if programmed != outcome["fuse_programs"]:
        want = [hex(data) for data in outcome["fuse_programs"]]
        problems.append(f"fuse program requests {[hex(data) for data in programmed]}, model {want}")
    last_access = bench.memory.last_access[SR2_GROUP]
    early = [cycle for cycle, _ in bench.fuses.programs if cycle <= last_access]
    if early:
        problems.append(f"fuse program request at {early[0]}, before the second run's last access at {last_access}")
    assert not problems, "\n  ".join(problems)
    bench.check()


# SR-3

BLANK_FLASH = bytes([0xFF]) * 256
TRACE_ENTRY = rec.NUM_GROUPS


@cocotb.test(timeout_time=1_500_000 * CYCLE_NS, timeout_unit="ns")
async def fallback_trace_requests_pll(dut):
    """SR-3, long form: blank flash, so the built-in schedule runs, with a PLL whose observation clock
    runs only while it is requested and locked. The built-in trace passes."""
    bench = corner_bench(dut, seed=33)
    scenario = Scenario()
    boot = image.boot(BLANK_FLASH, rec.DEFAULT_BUILD)
    assert boot.cause == rec.BOOT_CAUSE_HEADER_CRC and len(boot.schedule) == TRACE_ENTRY + 1, "model boot result"
    trace = TraceEntry(window=1024, samples=3, watchdog=0xFFFF)
    assert trace.desc() == boot.schedule[TRACE_ENTRY], "the built-in trace differs from the trace entry"
    codes = scenario.fuse_codes
    for group in range(rec.NUM_GROUPS):
        bench.memory.configure(group, rec.MEM_ADDR_WIDTH, 2, 1)
    pll = GatedPll(bench)
    await start(bench, scenario, BLANK_FLASH)
    await pll.stop_now()
    signals = SignalLog(bench, CLOCK_PORTS).start()
    status = await offline.wait_boot(bench, 20_000)
    assert rec.BOOT_STATUS_LAYOUT.pack(**status) == boot.boot_status(), f"BOOT_STATUS {status}"

    records = []
    for poll in range(200):
        await bench.cycles(5_000)
        if poll % 10 == 0:
            log.info("cycle %d, %d records so far", bench.cycle, len(records))
        while True:
            record = await bench.apb.pop()
            if record is None:
                break
            log.info("record %s", record.describe())
            records.append(record)
        if any(record.entry == TRACE_ENTRY for record in records):
            break
    traces = [record for record in records if record.entry == TRACE_ENTRY]
    problems = compare(traces, {TRACE_ENTRY: trace.expect(TRACE_ENTRY, codes, PLL_OBS_PERIOD_PS)},
                       {TRACE_ENTRY: trace.check(codes, PLL_OBS_PERIOD_PS)})
    for record in records:
        if record.kind == rec.KIND_MBIST and (record.status, record.cause) != (rec.STATUS_PASS, rec.CAUSE_NONE):
            problems.append(f"built-in MBIST on a fault-free chip: {record.describe()}")
    await bench.cycles(200)
    requests = signals.bit_changes("o_pll_req")
    rises = signals.edges("o_pll_req", 0, 1)
    falls = signals.edges("o_pll_req", 0, 0)
    if len(rises) != 1 or len(falls) != 1:
        problems.append(f"PLL request changes {requests}, expected one request for the trace")
    if len(pll.starts) != 1:
        problems.append(f"PLL clock started at {pll.starts}")
    lock_rises = signals.edges("i_pll_lock", 0, 1)
    if rises and lock_rises and lock_rises[0] < rises[0]:
        problems.append("lock before the PLL request")
    assert not problems, "\n  ".join(problems)
    bench.check()


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def stored_trace_requests_pll(dut):
    """SR-3, short form: the built-in trace entry stored as the only test of a flash schedule,
    with the same gated PLL. Nothing else requests the PLL, and the trace passes."""
    bench = corner_bench(dut, seed=37)
    boot = image.boot(BLANK_FLASH, rec.DEFAULT_BUILD)
    trace = TraceEntry(window=1024, samples=3, watchdog=0xFFFF)
    assert trace.desc() == boot.schedule[TRACE_ENTRY], "the trace entry differs from the built-in trace"
    scenario = Scenario()
    scenario.add(trace)
    codes = scenario.fuse_codes
    pll = GatedPll(bench)
    await start(bench, scenario)
    await pll.stop_now()
    signals = SignalLog(bench, CLOCK_PORTS).start()
    expected = {0: trace.expect(0, codes, PLL_OBS_PERIOD_PS)}
    _, problems = await finish_offline(bench, scenario, expected, {0: trace.check(codes, PLL_OBS_PERIOD_PS)})

    rises = signals.edges("o_pll_req", 0, 1)
    falls = signals.edges("o_pll_req", 0, 0)
    if len(rises) != 1 or len(falls) != 1:
        problems.append(f"PLL request changes {signals.bit_changes('o_pll_req')}, expected one request for the trace")
    if len(pll.starts) != 1:
        problems.append(f"PLL clock started at {pll.starts}")
    lock_rises = signals.edges("i_pll_lock", 0, 1)
    if rises and lock_rises and lock_rises[0] < rises[0]:
        problems.append("lock before the PLL request")
    assert not problems, "\n  ".join(problems)
    bench.check()


# SR-4

SR4_PARTITION = 5


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def abort_in_late_capture_delays_retry(dut):
    """SR-4: the watchdog expires while the first run's last capture waits for a late
    capture-done. The retry starts only after the handshake has ended."""
    partition = SR4_PARTITION
    bench = corner_bench(dut, seed=34)
    bench.unmeasured_counter_clocks()
    entry = LbistEntry(partition, patterns=8, length=8, interval_log=3, sig_base=0, retry=True, watchdog=1)
    scenario = Scenario()
    scenario.add(entry)
    length, patterns = entry.length, entry.patterns
    bench.scan.hold(partition, patterns - 1)
    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    session_start = bench.cycle
    await bench.until(lambda: partition in bench.scan.held, 30_000, "last capture of the first run")
    held_at = bench.scan.held[partition]
    release_at = bench.scan.shift_cycles[partition][0] + entry.watchdog * rec.WDOG_UNIT_CYCLES + 200
    bench.scan.release(partition, release_at)

    expected = {0: lbist_pass_record(0, entry, scenario, rec.STATUS_RETRIED, 2)}
    _, problems = await finish_offline(bench, scenario, expected)

    request_falls = signals.edges("o_cap_req", partition, 0, held_at)
    done_falls = signals.edges("i_cap_done", partition, 0, held_at)
    shifts = bench.scan.shift_cycles[partition]
    after = [cycle for cycle in shifts if cycle > held_at]
    if not request_falls or request_falls[0] <= release_at:
        problems.append(f"capture request fell at {request_falls[:1]}, capture-done rose at {release_at}")
    if not done_falls:
        problems.append("capture-done never fell")
    elif after and after[0] < done_falls[0] + 2:
        problems.append(f"retry shifted at {after[0]} before the synchronized capture-done fell ({done_falls[0]})")
    if len(after) != (patterns + 1) * length:
        problems.append(f"{len(after)} shift strobes after the held capture, expected {(patterns + 1) * length}")
    if len(shifts) - len(after) != patterns * length:
        problems.append(f"{len(shifts) - len(after)} strobes before the held capture, expected {patterns * length}")
    if bench.scan.abandoned[partition]:
        problems.append("a capture request fell without capture-done")
    problems += offline_window_problems(signals, partition, session_start)
    assert not problems, "\n  ".join(problems)
    bench.check()


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(abort=[False, True])
async def capture_done_never_comes(dut, abort):
    """SR-4: capture-done never rises. After 4,096 cycles the channel is stuck: capture-timeout
    fault, the test fails with capture timeout, and the partition stays in reset with its clamps
    on until the next cold reset. With abort the watchdog expires first."""
    partition = SR4_PARTITION
    bench = corner_bench(dut, seed=35)
    bench.unmeasured_counter_clocks()
    entry = LbistEntry(partition, patterns=8, length=8, interval_log=3, sig_base=0, watchdog=1 if abort else 16)
    other = LbistEntry(2, patterns=8, length=8, interval_log=3, sig_base=1)
    scenario = Scenario()
    scenario.add(entry)
    scenario.add(other)
    bench.scan.hold(partition, 3)
    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    session_start = bench.cycle
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 60_000)
    await bench.cycles(rec.GLOBAL_RESET_CYCLES + 16)

    problems = []
    records = await bench.apb.drain()
    expected = {
        0: rec.ResultRecord(0, rec.KIND_LBIST, partition, rec.STATUS_FAIL, 1, rec.CAUSE_CAPTURE_TIMEOUT, 0, 0),
        1: lbist_pass_record(1, other, scenario),
    }
    problems += compare(records, expected)
    sources = offline.record_sources(records) | 1 << rec.FAULT_CAPTURE_TIMEOUT
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
    rises = signals.edges("o_cap_req", partition, 1, session_start)
    falls = signals.edges("o_cap_req", partition, 0, session_start)
    held_at = bench.scan.held.get(partition)
    stuck_falls = [cycle for cycle in falls if held_at is not None and cycle > held_at]
    if held_at is None or not stuck_falls:
        problems.append(f"held capture request at {held_at} never dropped")
    elif not rec.CAPTURE_TIMEOUT_CYCLES <= stuck_falls[0] - held_at <= rec.CAPTURE_TIMEOUT_CYCLES + 16:
        problems.append(f"capture request held {stuck_falls[0] - held_at} cycles before the channel was marked stuck")
    if len(rises) != 4:
        problems.append(f"{len(rises)} capture requests on the stuck partition, expected 4")
    if bench.scan.abandoned[partition] != 1:
        problems.append(f"{bench.scan.abandoned[partition]} abandoned capture requests, expected 1")
    resets = bench.dut.o_part_rst_req.value.to_unsigned()
    clamps = bench.dut.o_clamp.value.to_unsigned()
    if resets != 1 << partition or clamps != 1 << partition:
        problems.append(f"after the session o_part_rst_req {resets:#06x}, o_clamp {clamps:#06x}, "
                        f"expected only partition {partition}")
    if bench.lines.pulses("o_global_rst_req"):
        problems.append("global reset request without a reset policy")
    if bench.dut.o_scan_en.value.to_unsigned() >> partition & 1:
        problems.append("scan enable high on the stuck partition after the session")
    assert not problems, "before the cold reset:\n  " + "\n  ".join(problems)

    # a cold reset frees the partition
    bench.scan.cap_mode[partition] = "normal"
    await clear_faults(bench)
    await bench.core_reset()
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    expected = {0: lbist_pass_record(0, entry, scenario), 1: lbist_pass_record(1, other, scenario)}
    _, problems = await finish_offline(bench, scenario, expected)
    assert not problems, "after the cold reset:\n  " + "\n  ".join(problems)
    bench.check()


# SR-5

SR5_FUSE_CODES = (6, 50, 9)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(mode=["watchdog", "ref_stopped", "invalid_window"])
async def aborted_trim_returns_fuse_codes(dut, mode):
    """SR-5: a trim that ends without passing, by its watchdog (with the reference clock running
    or stopped) or by an invalid window, returns the trim outputs to the fuse codes."""
    bench = corner_bench(dut, seed=36)
    bench.unmeasured_counter_clocks(oscillator=False)
    scenario = Scenario()
    scenario.fuse_codes = SR5_FUSE_CODES
    scenario.trim_table = [8 + (coarse % 3) - 1 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
    watchdog = 64 if mode == "invalid_window" else 8
    entry = TrimEntry(target_count=1010, window=256, reciprocal=683, tolerance=6, watchdog=watchdog)
    scenario.add(entry)
    fuse = tuple(SR5_FUSE_CODES)

    async def disturb():
        await bench.until(lambda: any(codes != fuse for _, codes in bench.osc.history), 40_000, "first trial code")
        if mode == "ref_stopped":
            await bench.cycles(300)
            bench.clocks["ref"].stop()
        elif mode == "invalid_window":
            await bench.cycles(300)
            await bench.domain_reset("osc", cycles=4)

    await start(bench, scenario)
    disturber = cocotb.start_soon(disturb())
    if mode == "invalid_window":
        status, cause = rec.STATUS_FAIL, rec.CAUSE_INVALID_WINDOW
    else:
        status, cause = rec.STATUS_TIMEOUT, rec.CAUSE_WATCHDOG
    expected = {0: rec.ResultRecord(0, rec.KIND_TRIM, 0, status, 1, cause, 0, 0)}
    await offline.wait_idle(bench, 200_000)
    await disturber
    pins = (bench.dut.o_trim_coarse.value.to_unsigned(), bench.dut.o_trim_fine.value.to_unsigned(),
            bench.dut.o_trim_temp.value.to_unsigned())
    trim_status = rec.TRIM_CODES_LAYOUT.unpack(await bench.apb.read(rec.REG_TRIM_STATUS))
    # the detail of a trim that did not pass is not specified
    _, problems = await offline.finish_session(bench, scenario, expected, {0: (("detail",), lambda record: [])})

    if pins != fuse:
        problems.append(f"trim outputs {pins} after the trim ended, fuse codes {fuse}")
    if (trim_status["coarse"], trim_status["fine"], trim_status["temp"]) != fuse:
        problems.append(f"TRIM_STATUS {trim_status}, fuse codes {fuse}")
    trials = [codes for _, codes in bench.osc.history if codes != fuse]
    if not trials:
        problems.append("no trial code was applied")
    if bench.osc.history and bench.osc.history[-1][1] != fuse:
        problems.append(f"last trim output change {bench.osc.history[-1]}")
    log.info("%d trial codes before the trim ended", len(trials))
    assert not problems, "\n  ".join(problems)
    bench.check()


# DR-2

DR2_LENGTH = 8
DR2_PATTERNS = 16
DR2_WATCHDOG = 1
# The first strobes of the partitions are an even number of cycles apart, so an odd step
# alternates the parity of the distances and the offsets together meet every distance near
# the bound.
DR2_OFFSETS = list(range(24, -33, -7))
dr2_results = []
dr2_latency = [4 * DR2_LENGTH + 12]


def dr2_scenario():
    scenario = Scenario()
    for index in range(rec.NUM_PARTITIONS):
        scenario.add(
            LbistEntry(
                rec.NUM_PARTITIONS - 1 - index,
                seed=0x5DEE_CE66_D000_0000 + index,
                patterns=DR2_PATTERNS,
                length=DR2_LENGTH,
                interval_log=2,
                sig_base=4 * index,
                watchdog=DR2_WATCHDOG,
            )
        )
    return scenario


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(offset=DR2_OFFSETS)
async def completions_meet_watchdog(dut, offset):
    """DR-2: all sixteen LBIST slots complete in the same cycle, placed so that the watchdogs of
    the earliest runs end a few cycles before or after it. Every entry has exactly one record,
    and a run is timed out only when its completion came after its watchdog."""
    bench = corner_bench(dut, seed=40)
    bench.unmeasured_counter_clocks()
    scenario = dr2_scenario()
    bench.scan.cap_delay = [(2, 2)] * rec.NUM_PARTITIONS
    for partition in range(rec.NUM_PARTITIONS):
        bench.scan.hold(partition, DR2_PATTERNS - 1)
    await start(bench, scenario)
    await bench.until(lambda: len(bench.scan.held) == rec.NUM_PARTITIONS, 30_000, "last captures of all partitions")
    first_shift = {p: bench.scan.shift_cycles[p][0] for p in range(rec.NUM_PARTITIONS)}
    target = min(first_shift.values()) + DR2_WATCHDOG * rec.WDOG_UNIT_CYCLES + offset - dr2_latency[0]
    release_at = max(target, bench.cycle + 2)
    for partition in range(rec.NUM_PARTITIONS):
        bench.scan.release(partition, release_at)

    statuses = {}

    def check_for(index, entry):
        passing = lbist_pass_record(index, entry, scenario)
        timed_out = aborted_record(index, entry, rec.CAUSE_WATCHDOG)

        def check(record):
            statuses[index] = record.status
            if record not in (passing, timed_out):
                return [f"record {record.describe()}, expected {passing.describe()} or {timed_out.describe()}"]
            return []

        return tuple(FIELDS), check

    checks = {index: check_for(index, entry) for index, entry in enumerate(scenario.entries)}
    expected = {index: lbist_pass_record(index, entry, scenario) for index, entry in enumerate(scenario.entries)}
    _, problems = await finish_offline(bench, scenario, expected, checks)

    # runs aborted at their held capture never reach the final unload
    full = (DR2_PATTERNS + 1) * DR2_LENGTH
    finished = [p for p in range(rec.NUM_PARTITIONS) if len(bench.scan.shift_cycles[p]) == full]
    last_shifts = {bench.scan.shift_cycles[p][-1] for p in finished}
    for index, entry in enumerate(scenario.entries):
        strobes = len(bench.scan.shift_cycles[entry.partition])
        if strobes != full and statuses.get(index) != rec.STATUS_TIMEOUT:
            problems.append(f"entry {index}: {strobes} strobes and status {statuses.get(index)}")
    if len(last_shifts) > 1:
        problems.append(f"the finished runs ended their final unload in different cycles {sorted(last_shifts)}")
    starts = sorted(first_shift.values())
    log.info("offset %d: release %d, last strobes %s, first strobes %s", offset, release_at, sorted(last_shifts),
             [cycle - starts[0] for cycle in starts])
    if len(last_shifts) == 1 and not problems:
        last = last_shifts.pop()
        dr2_latency[0] = last - release_at
        for index, entry in enumerate(scenario.entries):
            distance = last - first_shift[entry.partition]
            dr2_results.append((offset, index, distance, statuses[index]))
            log.info("entry %d partition %d: %d cycles from its first strobe to the common last strobe, %s", index,
                     entry.partition, distance, rec.STATUS_NAMES[statuses[index]])
    assert not problems, "\n  ".join(problems)
    bench.check()


@cocotb.test()
async def completions_meet_watchdog_summary(dut):
    """DR-2: over every offset, a single distance from the first strobe to the last one
    separates the passing runs from the timed-out ones."""
    assert dr2_results, "no DR-2 offset has run"
    passes = sorted(distance for _, _, distance, status in dr2_results if status == rec.STATUS_PASS)
    timeouts = sorted(distance for _, _, distance, status in dr2_results if status == rec.STATUS_TIMEOUT)
    bound = DR2_WATCHDOG * rec.WDOG_UNIT_CYCLES
    log.info("passing distances up to %s, timed-out distances from %s", passes[-1:], timeouts[:1])
    assert passes and timeouts, f"the offsets did not cross the bound: {len(passes)} passes, {len(timeouts)} timeouts"
    problems = []
    if passes[-1] >= timeouts[0]:
        crossing = [item for item in dr2_results if timeouts[0] <= item[2] <= passes[-1]]
        problems.append(f"timed-out runs at distances down to {timeouts[0]} and passing runs up to {passes[-1]}: "
                        f"{sorted(crossing, key=lambda item: item[2])}")
    if passes[-1] >= bound:
        problems.append(f"a run passed with its last strobe {passes[-1]} cycles after its first, watchdog {bound}")
    if timeouts[0] < bound - 24:
        problems.append(f"a run timed out with its last strobe {timeouts[0]} cycles after its first, watchdog {bound}")
    assert not problems, "\n  ".join(problems)


# DR-9

DR9_SHAPES = {"length8": (8, 0, 16), "length1": (1, 3, 128)}


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(shape=list(DR9_SHAPES))
async def all_partitions_shortest_interval(dut, shape):
    """DR-9: LBIST on all sixteen partitions at once with 2^k times L = 8. Every signature
    compares correctly and the overhead per pattern stays within four cycles."""
    length, interval_log, patterns = DR9_SHAPES[shape]
    assert length << interval_log == 8
    bench = corner_bench(dut, seed=41)
    bench.unmeasured_counter_clocks()
    scenario = Scenario()
    intervals = patterns >> interval_log
    for partition in range(rec.NUM_PARTITIONS):
        scenario.add(
            LbistEntry(
                partition,
                seed=0x0123_4567_89AB_CDEF ^ (partition << 40),
                patterns=patterns,
                length=length,
                interval_log=interval_log,
                sig_base=partition * intervals,
            )
        )
    await start(bench, scenario)
    signals = SignalLog(bench, ("i_cap_done",)).start()
    expected = {index: lbist_pass_record(index, entry, scenario) for index, entry in enumerate(scenario.entries)}
    _, problems = await finish_offline(bench, scenario, expected)

    overheads = []
    for partition in range(rec.NUM_PARTITIONS):
        shifts = bench.scan.shift_cycles[partition]
        captures = bench.scan.captures[partition]
        done_falls = signals.edges("i_cap_done", partition, 0)
        if len(shifts) != (patterns + 1) * length or len(captures) != patterns or len(done_falls) != patterns:
            problems.append(f"partition {partition}: {len(shifts)} strobes, {len(captures)} captures, "
                            f"{len(done_falls)} capture-done falls")
            continue
        for pattern in range(patterns):
            period = shifts[(pattern + 1) * length] - shifts[pattern * length]
            handshake = done_falls[pattern] + 2 - captures[pattern]
            overheads.append((period - 4 * length - handshake, partition, pattern))
    if overheads:
        values = sorted(value for value, _, _ in overheads)
        log.info("DR-9 %s: overhead per pattern beyond 4L and the capture handshake: min %d, max %d, mean %.2f "
                 "(target at most 4), over %d patterns", shape, values[0], values[-1], sum(values) / len(values),
                 len(values))
        worst = max(overheads)
        if worst[0] > 4:
            problems.append(f"overhead of {worst[0]} cycles at partition {worst[1]} pattern {worst[2]}, target 4")
    assert not problems, "\n  ".join(problems)
    bench.check()


# DR-10

DR10_GROUP = 7


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def fuse_repair_survives_resets(dut):
    """DR-10: LBIST and then MBIST of one partition, whose macros need their fuse repair, pass
    off-line. After the partition resets of the session and the global reset the collars keep
    the repair, and an on-line MBIST still passes."""
    group = DR10_GROUP
    bench = corner_bench(dut, seed=42)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(reset_policy=rec.POLICY_ALWAYS << (2 * group))
    scenario.fuse_words = [
        image.fuse_word(group * 16 + 1, rows=[9], columns=[33]),
        image.fuse_word(group * 16 + 4, columns=[5, 140]),
    ]
    faults = {
        1: [march.stuck_at((9 << 2) | 1, 60, 1), march.stuck_at(20, 33, 0)],
        4: [march.stuck_at(3, 5, 1), march.stuck_at(50, 140, 0)],
    }
    lbist = LbistEntry(group, patterns=16, length=8, interval_log=2, sig_base=0)
    mbist = MbistEntry(
        group, first_macro=0, last_macro=4, address_bits=6, column_bits=2, latency=3, repair=True, online=True, faults=faults
    )
    scenario.add(lbist)
    scenario.add(mbist)
    outcome = mbist.outcome(scenario, rec.DEFAULT_BUILD)
    assert outcome["status"] == rec.STATUS_PASS, "the model does not pass the repaired macros"
    unrepaired = Scenario()
    unrepaired.add(mbist)
    assert mbist.outcome(unrepaired, rec.DEFAULT_BUILD)["status"] != rec.STATUS_PASS, "the faults pass without repair"

    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    session_start = bench.cycle
    expected = {0: lbist_pass_record(0, lbist, scenario), 1: mbist_record(1, mbist, outcome)}
    _, problems = await finish_offline(bench, scenario, expected)

    problems += offline_window_problems(signals, group, session_start)
    lbist_end = max(bench.scan.shift_cycles[group])
    if bench.memory.first_access[group] is None or bench.memory.first_access[group] <= lbist_end:
        problems.append(f"MBIST accesses from {bench.memory.first_access[group]} overlap the LBIST ending at {lbist_end}")
    pulses = bench.lines.pulses("o_global_rst_req")
    if len(pulses) != 1:
        problems.append(f"global reset pulses {pulses}")

    # the collars after the session and the global reset
    await bench.cycles(100)
    repairs = bira.load_fuses(scenario.fuse_words).repairs
    for number in range(rec.GROUP_MACROS):
        want = repairs.get(group * 16 + number, rec.Repair.empty(group * 16 + number))
        seen = bench.memory.active[group][number]
        if (seen.rows, seen.columns) != (want.rows, want.columns):
            problems.append(f"collar {number} holds {seen} after the session, fuse {want}")
    updates = bench.memory.update_words[group]
    if len(updates) != 1:
        problems.append(f"group {group} chain updated at {[cycle for cycle, _ in updates]}, expected once at boot")

    await run_online(bench, group, 100_000)
    online_records = await bench.apb.drain()
    problems += compare(online_records, with_online({1: mbist_record(1, mbist, outcome)}))
    if bench.memory.update_words[group][1:]:
        problems.append("the chain was shifted again in the on-line session")
    assert not problems, "\n  ".join(problems)
    bench.check()
