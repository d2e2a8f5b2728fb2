import logging
from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from env import builds, offline
from env.bench import (
    ALL_PARTITIONS,
    CORE_PERIOD_PS,
    JTAG_RESET,
    PLL_OBS_PERIOD_PS,
    RESETS,
    Bench,
)
from env.bootcheck import configure_fallback_memories
from env.corner_models import HeldScanBank
from env.corner_session import run_online
from env.dump_check import DumpScenario, register_problems
from env.scenario import LbistEntry, MbistEntry, Scenario, TraceEntry
from env.seeds import SeededLbistEntry, SeedScenario
from model import bira, debug, dump, image, march
from model import records as rec
from model import tap as tapmodel
from model.trim import REF_PERIOD_PS
from top_debug_mix import (
    HALF_TCK_CYCLES,
    IDLE_EDGES,
    RESULT_TAKEN_CYCLES,
    TCK_NS,
    Debugger,
    after_boot,
    allowed_statuses,
    answer_after_reset,
    expect_answer,
    first_key_outcome,
    status_name,
)
from top_dump_faults import BUFFER, data_bursts, dump_entry, dump_session, predict, region, sent_problems
from top_reset import boot_and_session, trial_started, trim_scenario, window_problems
from top_stuck_channel import expected_records

BUILD = builds.current()
CYCLE_NS = 2.5
LBIST_PARTITION = 6
MBIST_GROUP = 5
REPAIR_GROUP = 2
ONLINE_PARTITION = 9
RESET_START = 10
# trial code change to window request of the trim
SETTLE_CYCLES = 64
# the oscillator runs near 400 MHz at the trim target, so two of its periods are below a core cycle
OSC_PERIOD_BOUND_PS = 2_500
# every entry differs from the reset table, and all launch on capture so no test needs the PLL
TABLE = (
    rec.CaptureProc(0b0110),
    rec.CaptureProc(0b1001),
    rec.CaptureProc(0b0111),
    rec.CaptureProc(0b1100),
    rec.CaptureProc(0b0101),
    rec.CaptureProc(0b1010),
    rec.CaptureProc(0b1110),
    rec.CaptureProc(0b0010),
)
CAPTURE_REGISTERS = (rec.REG_CAPTURE_TABLE0, rec.REG_CAPTURE_TABLE1)
EMPTY_QUEUE = rec.REGISTER_RESET[rec.REG_RQ_STATUS]
# outputs that are low, or all set for o_part_rst_req, once one edge has sampled i_rst_n low
QUIET_OUTPUTS = ("o_shift", "o_scan_en", "o_cap_req", "o_clamp", "o_quiesce_req", "o_mem_en", "o_mem_rd",
                 "o_mem_search", "o_rep_shift", "o_rep_update", "o_fuse_prog_valid")
log = logging.getLogger("cocotb.top")


class Problems(list):
    def expect(self, condition, message):
        if not condition:
            self.append(message)


# one-cycle core reset


async def short_reset(bench, problems, address=rec.REG_RQ_STATUS, want=None, what="one-cycle reset"):
    """i_rst_n low for exactly one cycle from the next edge, with a read of address in its setup
    phase in the cycle the reset ends. The read must complete with one wait state and return
    want (the register's reset value unless given), and the outputs of the first cycle after
    the reset must be at their reset levels. want can be a set of allowed values. Returns the
    cycle in which i_rst_n was low."""
    dut = bench.dut
    await bench.assert_core_reset()
    low = bench.cycle
    edge_ps = get_sim_time("ps") + CORE_PERIOD_PS
    log.info("%s: i_rst_n low in cycle %d, sampled by the edge at %d ps", what, low, edge_ps)
    read = cocotb.start_soon(bench.apb.read_at_release(address))
    await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    for name in QUIET_OUTPUTS:
        value = getattr(dut, name).value
        value = value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
        problems.expect(value == 0, f"{what}: {name} = {value:#x} in the first cycle after the reset")
    resets = dut.o_part_rst_req.value.to_unsigned()
    problems.expect(resets == ALL_PARTITIONS, f"{what}: o_part_rst_req = {resets:#06x} in the first cycle after the reset")
    data, error, waits = await read
    want = {rec.REGISTER_RESET[address]} if want is None else want if isinstance(want, set) else {want}
    problems.expect(data in want and (error, waits) == (0, 1),
                    f"{what}: first-cycle read of {address:#05x} gave {data:#x}, PSLVERR {error}, {waits} wait states; "
                    f"expected {' or '.join(f'{value:#x}' for value in sorted(want))} with one wait state")
    return low


async def rerun(bench, scenario, problems, what, expected=None, checks=None, fuse_program=False, extra_sources=0):
    """Unlock, wait for the boot and the off-line session that follow a core reset, and check
    the session against the model. Returns the records and the last cycle seen before the boot
    was done."""
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    if fuse_program:
        await bench.apb.write(rec.REG_FUSE_CTRL, 1)
    booted, _ = await boot_and_session(bench)
    expected = scenario.expected(bench) if expected is None else expected
    records, found = await offline.finish_session(bench, scenario, expected, checks, extra_sources=extra_sources)
    problems += [f"{what}: {problem}" for problem in found]
    return records, booted


def partition_problems(bench, since, booted, tested):
    session_end = next((cycle for cycle, value in reversed(bench.part_rst_history) if value == 0), bench.cycle)
    return window_problems(bench, since, booted, session_end, tested)


def session_scenario(patterns=40):
    scenario = Scenario(BUILD, reset_policy=rec.POLICY_ALWAYS << (2 * LBIST_PARTITION))
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=patterns, length=8, interval_log=3, sig_base=0))
    scenario.add(MbistEntry(MBIST_GROUP, last_macro=3, address_bits=6, column_bits=2, latency=2))
    return scenario


def table_scenario(table):
    """An LBIST over the first four capture table entries, with the table loaded from a record
    or, without one, the reset table."""
    scenario = Scenario(BUILD)
    scenario.capture_table = table
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=12, length=4, interval_log=2, capture_first=0, capture_count=3))
    return scenario


async def start(dut, seed, scenario, fuse_program=False):
    bench = Bench(dut, seed=seed, build=BUILD)
    bench.unmeasured_counter_clocks()
    await offline.start(bench, scenario, fuse_program=fuse_program)
    return bench


async def reset_and_rerun(bench, scenario, problems, what, tested, address=rec.REG_RQ_STATUS, **options):
    """One-cycle reset, then the rerun session with the partition reset requests checked from
    the reset to the end of the session."""
    bench.lines.clear()
    low = await short_reset(bench, problems, address, what=what)
    _, booted = await rerun(bench, scenario, problems, f"after the {what}", **options)
    problems += [f"after the {what}: {problem}" for problem in partition_problems(bench, low, booted, tested)]
    return low


# capture table


async def check_capture_registers(bench, problems, want, what):
    for address in CAPTURE_REGISTERS:
        value = await bench.apb.read(address)
        problems.expect(value == want[address], f"{what}: {address:#05x} reads {value:#010x}, model {want[address]:#010x}")


def check_procedures(bench, problems, scenario, since, what):
    """Capture requests of the LBIST partition after a given count against the table in use."""
    entry = scenario.entries[0]
    want = [(proc.mask, proc.los) for proc in entry.procedures(scenario)]
    seen = bench.scan.capture_procs[LBIST_PARTITION][since:]
    problems.expect(seen == want, f"{what}: capture requests (mask, launch-on-shift) {seen}, model {want}")


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def capture_table_one_cycle_reset(dut):
    """A one-cycle core reset after a boot that loaded a capture table record returns the table
    to its reset values from the first cycle after the reset. The boot that follows from an
    image without the record keeps the reset table, whose procedures the LBIST then uses, and a
    second one-cycle reset with the record back in flash loads it again."""
    loaded = table_scenario(TABLE)
    plain = table_scenario(None)
    assert loaded.boot().valid and loaded.boot().capture_table == TABLE, "the model rejects the image"
    assert plain.boot().valid and plain.boot().capture_table == rec.CAPTURE_TABLE_RESET
    reset_values = rec.capture_table_registers(rec.CAPTURE_TABLE_RESET)
    bench = await start(dut, 81, loaded)
    problems = Problems()

    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    await check_capture_registers(bench, problems, rec.capture_table_registers(TABLE), "first boot")
    _, found = await offline.finish_session(bench, loaded, loaded.expected(bench))
    problems += [f"first boot: {problem}" for problem in found]
    check_procedures(bench, problems, loaded, 0, "first boot")

    # the image without the record
    bench.flash.load(plain.image())
    since = len(bench.scan.capture_procs[LBIST_PARTITION])
    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_CAPTURE_TABLE0, what="reset after the table was loaded")
    await check_capture_registers(bench, problems, reset_values, "right after the reset")
    await rerun(bench, plain, problems, "boot without the record")
    await check_capture_registers(bench, problems, reset_values, "boot without the record")
    check_procedures(bench, problems, plain, since, "boot without the record")

    # the record back
    bench.flash.load(loaded.image())
    since = len(bench.scan.capture_procs[LBIST_PARTITION])
    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_CAPTURE_TABLE1, what="reset before the table is loaded again")
    await rerun(bench, loaded, problems, "boot with the record again")
    await check_capture_registers(bench, problems, rec.capture_table_registers(TABLE), "boot with the record again")
    check_procedures(bench, problems, loaded, since, "boot with the record again")
    offline.conclude(bench, problems)


# off-line session


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_shift(dut):
    """A one-cycle core reset while an LBIST shifts and an MBIST reads ends both tests without
    a record. The queue is empty in the first cycle after it, every partition is held from the
    reset until the rerun session ends, and the rerun records match the model."""
    scenario = session_scenario()
    bench = await start(dut, 82, scenario)
    await bench.until(
        lambda: bench.scan.shifts[LBIST_PARTITION] >= 100 and bench.memory.reads[MBIST_GROUP] >= 50,
        60_000,
        "both tests running",
    )
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset in mid session", 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_capture(dut):
    """A one-cycle core reset in the cycle after a capture request rises: the request falls
    without a handshake, and the rerun session passes."""
    scenario = session_scenario()
    bench = await start(dut, 83, scenario)
    await bench.until(lambda: len(bench.scan.captures[LBIST_PARTITION]) >= 3, 60_000, "third capture request")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset at a capture request",
                          1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_window_open(dut):
    """A one-cycle core reset in the cycle after the off-line window of the LBIST partition
    opens (clamp up, reset release due in the next cycle)."""
    scenario = session_scenario()
    bench = await start(dut, 84, scenario)
    await bench.until(lambda: bench.sample.clamp >> LBIST_PARTITION & 1, 60_000, "window of the LBIST partition")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset at the window opening",
                          1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_session_end(dut):
    """A one-cycle core reset in the cycle after the partitions are released at the end of the
    off-line session, with the global reset request up, and the session-done event just
    raised."""
    scenario = session_scenario(patterns=8)
    bench = await start(dut, 85, scenario)
    await offline.wait_boot(bench, 20_000)
    await bench.until(lambda: bench.lines.level("o_global_rst_req"), 100_000, "global reset request")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset at the session end",
                          1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_clock_select(dut):
    """A one-cycle core reset at the first at-speed capture request after the clock-select
    acknowledge: the PLL and clock-select requests fall and are raised again by the rerun,
    whose records match the model."""
    scenario = Scenario(BUILD)
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=24, length=8, interval_log=3, at_speed=True))
    bench = await start(dut, 86, scenario)
    await bench.until(lambda: bench.pll.selected and bench.sample.cap_req >> LBIST_PARTITION & 1, 60_000,
                      "at-speed capture request")
    problems = Problems()
    requests = len(bench.pll.requests)
    await reset_and_rerun(bench, scenario, problems, "reset at an at-speed capture", 1 << LBIST_PARTITION)
    rises = [cycle for cycle, value in bench.pll.requests[requests:] if value]
    problems.expect(rises, "o_pll_req not raised again by the rerun session")
    offline.conclude(bench, problems)


# boot, fuse load and repair


def fuse_scenario():
    scenario = session_scenario(patterns=8)
    if BUILD.repair_en:
        scenario.fuse_words = [image.fuse_word(MBIST_GROUP * rec.GROUP_MACROS + m, rows=[m]) for m in range(6)]
    return scenario


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_boot_fetch(dut):
    """A one-cycle core reset while flash beats arrive (and, with repair, fuse words are taken):
    BOOT_STATUS reads 0 in the first cycle after it, the boot restarts from the header and the
    fuse load from its first word."""
    scenario = fuse_scenario()
    bench = Bench(dut, seed=87, build=BUILD)
    bench.unmeasured_counter_clocks()
    bench.fuses.gap = (2, 6)
    await offline.start(bench, scenario)
    await bench.until(
        lambda: (bench.fuses.accepted or not scenario.fuse_words) and int(dut.i_rvalid.value) and int(dut.o_rready.value),
        4_000, "boot traffic")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset in the boot fetch",
                          1 << LBIST_PARTITION | 1 << MBIST_GROUP, rec.REG_BOOT_STATUS)
    problems.expect(bench.fuses.accepted == scenario.fuse_words, "fuse words after the reset differ from the stream")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_fuse_word(dut):
    """A one-cycle core reset in the cycle after a fuse word is taken, while it is checked and
    compared with the word stored for its macro. The second word of the macro extends the first,
    so the rerun load keeps the second."""
    scenario = session_scenario(patterns=8)
    macro = MBIST_GROUP * rec.GROUP_MACROS + 1
    scenario.fuse_words = [image.fuse_word(macro, rows=[3]), image.fuse_word(macro, rows=[3, 5]),
                           image.fuse_word(macro + 1, rows=[2])]
    bench = await start(dut, 88, scenario)
    await bench.until(lambda: len(bench.fuses.accepted) >= 2, 4_000, "second fuse word taken")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset after a fuse word", 1 << LBIST_PARTITION | 1 << MBIST_GROUP,
                          rec.REG_FUSE_STATUS)
    status = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
    problems.expect(status["done"] == 1 and status["corrupt"] == 0, f"FUSE_STATUS {status} after the rerun load")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_chain_load(dut):
    """A one-cycle core reset in the middle of the soft-repair chain load of the boot: the
    chain is loaded again from its first bit and the collars get the fuse repairs."""
    scenario = fuse_scenario()
    bench = await start(dut, 89, scenario)
    await bench.until(lambda: bench.memory.chain_shifts[MBIST_GROUP] >= 400, 8_000, "chain load")
    problems = Problems()
    before = len(bench.memory.updates[MBIST_GROUP])
    await reset_and_rerun(bench, scenario, problems, "reset in the chain load", 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    problems.expect(len(bench.memory.updates[MBIST_GROUP]) > before, "no repair update of the group after the reset")
    offline.conclude(bench, problems)


def repair_scenario():
    """An MBIST whose first run repairs a stuck cell, so the repair chain is shifted before the
    verifying run, and a fuse program request follows it."""
    scenario = Scenario(BUILD)
    scenario.fuse_program = True
    entry = MbistEntry(REPAIR_GROUP, last_macro=1, address_bits=5, column_bits=1, latency=2, repair=True,
                       faults={1: [march.stuck_at(9, 40, 1)]})
    scenario.add(entry)
    outcome = entry.outcome(scenario, BUILD)
    assert outcome["status"] == rec.STATUS_RETRIED and len(outcome["fuse_programs"]) == 1, outcome["status"]
    return scenario, outcome


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_repair_shift(dut):
    """A one-cycle core reset while the chain shift of a new repair runs between the two runs
    of a march test. The repair RAM is cleared, and the rerun finds the fault, repairs it and
    requests the same fuse word again."""
    scenario, outcome = repair_scenario()
    bench = await start(dut, 90, scenario, fuse_program=True)
    await bench.until(lambda: bench.memory.reads[REPAIR_GROUP] > 0, 40_000, "first run of the march test")
    shifts = bench.memory.chain_shifts[REPAIR_GROUP]
    await bench.until(lambda: bench.memory.chain_shifts[REPAIR_GROUP] >= shifts + 300, 60_000, "repair chain shift")
    problems = Problems()
    programs = len(bench.fuses.programs)
    await reset_and_rerun(bench, scenario, problems, "reset in the repair shift", 1 << REPAIR_GROUP, fuse_program=True)
    words = [word for _, word in bench.fuses.programs[programs:]]
    problems.expect(words == outcome["fuse_programs"], f"fuse programs {words}, model {outcome['fuse_programs']}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_with_program_request(dut):
    """A one-cycle core reset while a fuse program request waits for its ready: the request is
    withdrawn at the edge that samples the reset, and the rerun requests it again."""
    scenario, outcome = repair_scenario()
    bench = Bench(dut, seed=91, build=BUILD)
    bench.unmeasured_counter_clocks()
    bench.fuses.hold_ready = True
    await offline.start(bench, scenario, fuse_program=True)
    await bench.until(lambda: int(dut.o_fuse_prog_valid.value), 100_000, "fuse program request")
    await bench.cycles(5)
    problems = Problems()
    bench.lines.clear()
    low = await short_reset(bench, problems, rec.REG_FUSE_CTRL, what="reset with a program request up")
    bench.fuses.hold_ready = False
    problems.expect(len(bench.fuses.withdrawn) == 1, f"withdrawn requests {bench.fuses.withdrawn}, expected one")
    _, booted = await rerun(bench, scenario, problems, "after the reset with a program request up", fuse_program=True)
    problems += partition_problems(bench, low, booted, 1 << REPAIR_GROUP)
    words = [word for _, word in bench.fuses.programs]
    problems.expect(words == outcome["fuse_programs"], f"fuse programs {words}, model {outcome['fuse_programs']}")
    offline.conclude(bench, problems)


# oscillator unit


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_trim(dut):
    """A one-cycle core reset in a trim window: TRIM_STATUS reads the fuse codes in the first
    cycle after it, the trim outputs return to the fuse codes, and the rerun trim passes with
    the model's codes."""
    bench = Bench(dut, seed=92, build=BUILD)
    bench.unmeasured_counter_clocks(oscillator=False)
    scenario = trim_scenario(retry=False)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    fuse = scenario.fuse_codes
    start_cycle = await trial_started(bench, 0, (16, 64, fuse[2]))
    await bench.until(lambda: bench.cycle >= start_cycle + 64 + 300, 2_000, "mid-window")
    problems = Problems()
    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_TRIM_STATUS, want=scenario.fuse_trim, what="reset in a trim window")
    problems.expect(trim_outputs(dut) == fuse, f"trim outputs {trim_outputs(dut)} after the reset, fuse codes {fuse}")
    await rerun(bench, scenario, problems, "after the reset in a trim window")
    offline.conclude(bench, problems)


async def trim_with_short_domain_reset(dut, domain, seed):
    """A one-cycle reset of one counter domain in mid-window invalidates that window, so the
    first trim run fails and the retry runs. A second one-cycle reset in the retry ends before
    its first window request, and that measurement is taken normally, so the retry passes."""
    bench = Bench(dut, seed=seed, build=BUILD)
    bench.unmeasured_counter_clocks(oscillator=False)
    scenario = trim_scenario()
    entry = scenario.entries[0]
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    fuse = scenario.fuse_codes
    first = (16, 64, fuse[2])

    start_cycle = await trial_started(bench, 0, first)
    await bench.until(lambda: bench.cycle >= start_cycle + 64 + 500, 2_000, "mid-window")
    await bench.domain_reset(domain, 1)
    reset_at = bench.cycle
    retry = await trial_started(bench, reset_at, first)
    await bench.until(lambda: bench.cycle >= retry + 30, 200, "settle of the retry")
    await bench.domain_reset(domain, 1)
    log.info("one-cycle %s reset at cycle %d in mid-window and at %d before the retry's first window", domain,
             reset_at, bench.cycle)

    await offline.wait_idle(bench, 120_000)
    prediction = entry.prediction(bench.osc, scenario.trim_table, fuse[2])
    want = rec.ResultRecord(0, rec.KIND_TRIM, 0, rec.STATUS_RETRIED, 2, rec.CAUSE_NONE, 0, prediction.detail())
    _, problems = await offline.finish_session(bench, scenario, {0: want})
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_ref_reset_in_window(dut):
    await trim_with_short_domain_reset(dut, "ref", 93)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_osc_reset_in_window(dut):
    await trim_with_short_domain_reset(dut, "osc", 94)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_pll_reset_in_window(dut):
    """A one-cycle PLL observation reset in mid PLL window fails the first trace run with an
    invalid window, and a second one while the retry measures the oscillator leaves its PLL
    windows valid."""
    bench = Bench(dut, seed=95, build=BUILD)
    scenario = Scenario(BUILD)
    scenario.fuse_codes = (12, 70, 7)
    entry = TraceEntry(window=256, samples=3, retry=True)
    scenario.add(entry)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)

    await bench.until(lambda: bench.pll.lock, 40_000, "PLL lock")
    lock_at = bench.pll.lock_changes[-1][0]
    await bench.until(lambda: bench.cycle >= lock_at + 1_030 + 500, 3_000, "first PLL window")
    await bench.domain_reset("pll", 1)
    first_reset = bench.cycle
    await bench.until(lambda: bench.cycle >= first_reset + 2_000, 3_000, "retry's oscillator windows")
    await bench.domain_reset("pll", 1)
    log.info("one-cycle pll reset at cycle %d in mid-window and at %d before the retry's windows", first_reset,
             bench.cycle)

    await offline.wait_idle(bench, 60_000)
    codes = scenario.fuse_codes
    want = entry.expect(0, codes, PLL_OBS_PERIOD_PS, runs=2)
    _, problems = await offline.finish_session(bench, scenario, {0: want}, {0: entry.check(codes, PLL_OBS_PERIOD_PS)})
    offline.conclude(bench, problems)


async def reset_ending_at(bench, domain, cycle):
    """A one-cycle reset of a counter domain whose sampling edge comes at most one period of
    that clock before the given core cycle. Returns the core cycle of that edge."""
    period = bench.pll_obs_period_ps if domain == "pll" else REF_PERIOD_PS if domain == "ref" else OSC_PERIOD_BOUND_PS
    lead = -(-2 * period // CORE_PERIOD_PS)
    await bench.until(lambda: bench.cycle >= cycle - lead, 4_000, f"{domain} reset start")
    await bench.domain_reset(domain, 1)
    return bench.cycle


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_domain_resets_at_window_start(dut):
    """One-cycle ref, osc and PLL observation resets that end just before the window request
    of a new trial code (64 cycles after the code changes), one at each of the first three
    trials, leave those windows valid. A fourth, on the fourth trial, reaches into its window
    and fails the run with an invalid window, so the record is a retry that passes with the
    model's codes."""
    bench = Bench(dut, seed=96, build=BUILD)
    bench.unmeasured_counter_clocks(oscillator=False)
    scenario = trim_scenario()
    entry = scenario.entries[0]
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    fuse = scenario.fuse_codes
    seen = 0
    for domain, end in (("ref", SETTLE_CYCLES - 2), ("osc", SETTLE_CYCLES - 2), ("pll", SETTLE_CYCLES - 2),
                        ("ref", SETTLE_CYCLES + 40)):
        await bench.until(lambda: len(bench.osc.history) > seen and bench.osc.history[-1][1] != fuse, 60_000,
                          "new trial code")
        change = bench.osc.history[-1][0]
        ended = await reset_ending_at(bench, domain, change + end)
        seen = len(bench.osc.history)
        log.info("one-cycle %s reset sampled at cycle %d, trial code changed at %d", domain, ended, change)
    await offline.wait_idle(bench, 150_000)
    prediction = entry.prediction(bench.osc, scenario.trim_table, fuse[2])
    want = rec.ResultRecord(0, rec.KIND_TRIM, 0, rec.STATUS_RETRIED, 2, rec.CAUSE_NONE, 0, prediction.detail())
    _, problems = await offline.finish_session(bench, scenario, {0: want})
    offline.conclude(bench, problems)


# result queue


async def apb_pop_with_reset(bench, sequence, offset):
    """An RQ_POP write driven on the pins, with i_rst_n driven low offset cycles after the
    o_pready cycle (0 is the o_pready cycle itself, whose ending edge then samples the reset).
    Returns the o_pready cycle, with i_rst_n low and the next edge due to sample it."""
    dut = bench.dut
    await RisingEdge(dut.i_clk)
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = 1
    dut.i_paddr.value = rec.REG_RQ_POP
    dut.i_pwdata.value = rec.RQ_POP_LAYOUT.pack(sequence=sequence)
    dut.i_pstrb.value = 0xF
    await RisingEdge(dut.i_clk)
    dut.i_penable.value = 1
    while True:
        await FallingEdge(dut.i_clk)
        if int(dut.o_pready.value):
            break
    ready = bench.cycle
    # read_at_release ends the access at the edge that samples the reset
    if offset:
        await RisingEdge(dut.i_clk)
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        for _ in range(offset - 1):
            await RisingEdge(dut.i_clk)
    bench._set_core_reset(0)
    return ready


async def pop_then_reset(dut, offset, seed):
    scenario = session_scenario(patterns=8)
    bench = await start(dut, seed, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    status = rec.RQ_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_RQ_STATUS))
    assert status["level"] == 2, f"RQ_STATUS {status} after the session"
    problems = Problems()
    bench.lines.clear()
    ready = await apb_pop_with_reset(bench, status["sequence"], offset)
    low = bench.cycle
    log.info("pop ready in cycle %d, i_rst_n low from the edge after cycle %d", ready, low)
    data, error, waits = await bench.apb.read_at_release(rec.REG_RQ_STATUS)
    problems.expect((data, error, waits) == (EMPTY_QUEUE, 0, 1),
                    f"first-cycle read of RQ_STATUS gave {data:#x}, PSLVERR {error}, {waits} wait states; "
                    f"expected {EMPTY_QUEUE:#x} with one wait state")
    _, booted = await rerun(bench, scenario, problems, "after the reset next to a pop")
    problems += partition_problems(bench, low, booted, 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_pop(dut):
    """A one-cycle core reset sampled by the edge that ends the o_pready cycle of a pop: the
    queue is empty with head sequence 0 in the first cycle after it."""
    await pop_then_reset(dut, 0, 97)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_pop(dut):
    """A one-cycle core reset in the cycle after a pop took effect."""
    await pop_then_reset(dut, 1, 98)


# scan dumps


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_dump(dut):
    """A one-cycle core reset while data bursts of a scan dump are in flight: DUMP_PTR reads 0
    in the first cycle after it, and the rerun dumps again into the same region with sequence
    number 0."""
    scenario = DumpScenario(BUILD, dump_buffer=BUFFER)
    entry = dump_entry(scenario, 3, "one-cycle reset")
    bench = await dump_session(dut, 99, scenario)
    bench.axi_write.slow(6)
    await bench.until(lambda: len(data_bursts(bench.axi_write.bursts)) >= 2, 60_000, "two data bursts")
    problems = Problems()
    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_DUMP_PTR, what="reset in a dump")
    since = bench.cycle
    problems += await register_problems(bench, dump.DumpUnit())
    problems.expect(any(item.abandoned for item in bench.axi_write.bursts), "no burst was in flight at the reset")
    unit = dump.DumpUnit(scenario.dump_config())
    expected = predict(0, entry, scenario, unit)
    await rerun(bench, scenario, problems, "after the reset in a dump", {0: expected.record})
    problems += sent_problems(bench, expected, region(bench, expected, since))
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# on-line session


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_online_window(dut):
    """A one-cycle core reset in an on-line LBIST with the window open: the quiesce request and
    the clamp fall, SESSION_STATUS reads 0 in the first cycle after it, and after the boot the
    on-line session runs again and records the model's record."""
    scenario = Scenario(BUILD)
    entry = LbistEntry(ONLINE_PARTITION, patterns=24, length=8, interval_log=3, offline=False, online=True)
    scenario.add(entry)
    bench = await start(dut, 100, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    _, problems = await offline.finish_session(bench, scenario, {})
    problems = Problems(problems)
    bench.online_mask = 1 << ONLINE_PARTITION
    await bench.apb.write(rec.REG_SESSION_CTRL, rec.SESSION_CTRL_LAYOUT.pack(target=ONLINE_PARTITION, start=1))
    await bench.until(lambda: bench.scan.shifts[ONLINE_PARTITION] >= 40, 60_000, "on-line LBIST shifting")
    bench.online_mask = 0
    bench.lines.clear()
    # the boot starts at once, so the state is reset or boot
    states = {rec.SESSION_STATUS_LAYOUT.pack(state=state) for state in (rec.SESSION_RESET, rec.SESSION_BOOT)}
    await short_reset(bench, problems, rec.REG_SESSION_STATUS, want=states, what="reset in an on-line window")
    await rerun(bench, scenario, problems, "off-line session after the reset", {})
    await run_online(bench, ONLINE_PARTITION, 100_000)
    records = await bench.apb.drain()
    want = replace(entry.expect(0, scenario), online=1)
    problems.expect(records == [want], f"on-line records {records}, model {[want]}")
    offline.conclude(bench, problems)


# state held after a session


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_stuck_channel(dut):
    """A capture-done that never comes marks the channel of the LBIST partition stuck, which
    keeps the partition in reset with its clamps on until the next cold reset. A one-cycle reset
    after the session drops the clamps in the first cycle after it, and the rerun session runs
    every entry of the partition as the model says."""
    scenario = Scenario(BUILD)
    common = dict(patterns=8, length=8, interval_log=3)
    scenario.add(LbistEntry(LBIST_PARTITION, sig_base=0, retry=True, watchdog=16, **common))
    scenario.add(LbistEntry(LBIST_PARTITION, seed=0x5A5A_1234_0F0F_9999, sig_base=1, **common))
    scenario.add(LbistEntry(ONLINE_PARTITION, seed=0x1357_9BDF_2468_ACE1, sig_base=2, **common))
    bench = Bench(dut, seed=105, build=BUILD)
    bench.scan = HeldScanBank(bench)
    bench.unmeasured_counter_clocks()
    bench.scan.hold(LBIST_PARTITION, 3)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    indexes = list(range(len(scenario.entries)))
    _, found = await offline.finish_session(bench, scenario, expected_records(scenario, indexes, stuck_entry=0),
                                            extra_sources=1 << rec.FAULT_CAPTURE_TIMEOUT, stuck=1 << LBIST_PARTITION)
    problems = Problems(f"stuck session: {problem}" for problem in found)
    await reset_and_rerun(bench, scenario, problems, "reset after a stuck channel",
                          1 << LBIST_PARTITION | 1 << ONLINE_PARTITION, expected=expected_records(scenario, indexes))
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_trim(dut):
    """After a passing trim the trim outputs and TRIM_STATUS carry its codes, and one-cycle
    resets of the ref, osc and PLL observation domains with nothing measured change nothing. A
    one-cycle core reset returns them to the fuse codes, and the rerun trim passes again."""
    bench = Bench(dut, seed=106, build=BUILD)
    bench.unmeasured_counter_clocks(oscillator=False)
    scenario = trim_scenario(retry=False)
    entry = scenario.entries[0]
    fuse = scenario.fuse_codes
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 120_000)
    prediction = entry.prediction(bench.osc, scenario.trim_table, fuse[2])
    assert prediction.passed, "the model trim does not pass"
    trimmed = (prediction.coarse, prediction.fine, prediction.temp)
    _, found = await offline.finish_session(bench, scenario, scenario.expected(bench))
    problems = Problems(f"first trim: {problem}" for problem in found)

    for domain in ("ref", "osc", "pll"):
        await bench.domain_reset(domain, 1)
        await bench.cycles(40)
    problems.expect(trim_outputs(dut) == trimmed, f"trim outputs {trim_outputs(dut)} after the counter domain resets, "
                                                  f"model {trimmed}")
    status = await bench.apb.read(rec.REG_TRIM_STATUS)
    want = rec.TRIM_CODES_LAYOUT.pack(coarse=trimmed[0], fine=trimmed[1], temp=trimmed[2])
    problems.expect(status == want, f"TRIM_STATUS {status:#x} after the passing trim, model {want:#x}")

    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_TRIM_STATUS, want=scenario.fuse_trim, what="reset after a passing trim")
    problems.expect(trim_outputs(dut) == fuse, f"trim outputs {trim_outputs(dut)} after the reset, fuse codes {fuse}")
    await rerun(bench, scenario, problems, "after the reset that followed a passing trim")
    problems.expect(trim_outputs(dut) == trimmed, f"trim outputs {trim_outputs(dut)} after the rerun, model {trimmed}")
    offline.conclude(bench, problems)


def trim_outputs(dut):
    return (dut.o_trim_coarse.value.to_unsigned(), dut.o_trim_fine.value.to_unsigned(),
            dut.o_trim_temp.value.to_unsigned())


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_with_faults_set(dut):
    """Sticky sources (key sequence, parity), both injected bits, new fault classes, interrupt
    enables, the session-done event and a queue threshold below the level of the records left
    in the queue, with both fault lines and the interrupt up: a one-cycle reset clears
    FAULT_STATUS from the first cycle after it, the lines follow, every register is back at its
    reset value, and the rerun session raises only the sources of its records."""
    scenario = session_scenario(patterns=8)
    bench = await start(dut, 107, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    problems = Problems()

    changed = {
        rec.REG_FAULT_CLASS0: 0x9999_9999,
        rec.REG_FAULT_CLASS1: 0xA,
        rec.REG_FAULT_IRQ_EN: (1 << rec.NUM_FAULT_SOURCES) - 1 | 1 << 30,
        rec.REG_RQ_THRESHOLD: 1,
    }
    for address, value in changed.items():
        await bench.apb.write(address, value)
    await bench.apb.write(rec.REG_FAULT_INJECT, 3)
    await bench.apb.write(rec.REG_KEY, 0x1234_5678)
    await bench.apb.write(rec.REG_PARITY_INJECT, 1)
    await bench.cycles(8)
    status = rec.FAULT_STATUS_LAYOUT.unpack(await bench.apb.fault_status())
    sources = 1 << rec.FAULT_KEY_SEQUENCE | 1 << rec.FAULT_PARITY
    problems.expect(status == {"sources": sources, "injected_rec": 1, "injected_unrec": 1},
                    f"FAULT_STATUS {status} before the reset")
    levels = {name: bench.lines.level(name) for name in ("o_fault_rec", "o_fault_unrec", "o_irq")}
    problems.expect(set(levels.values()) == {1}, f"lines {levels} before the reset")

    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_FAULT_STATUS, what="reset with faults set")
    levels = {name: bench.lines.level(name) for name in ("o_fault_rec", "o_fault_unrec", "o_irq")}
    problems.expect(set(levels.values()) == {0}, f"lines {levels} after the reset")
    for address in (*changed, rec.REG_EVENT_STATUS, rec.REG_RQ_STATUS):
        value = await bench.apb.read(address)
        problems.expect(value == rec.REGISTER_RESET[address],
                        f"{address:#05x} reads {value:#x} after the reset, reset value {rec.REGISTER_RESET[address]:#x}")
    await rerun(bench, scenario, problems, "after the reset with faults set")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_drain(dut):
    """A one-cycle reset after every record was popped: the head sequence number returns to 0
    in the first cycle after it, and the rerun records are numbered from 0 again."""
    scenario = session_scenario(patterns=8)
    bench = await start(dut, 108, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    records, found = await offline.finish_session(bench, scenario, scenario.expected(bench))
    problems = Problems(f"first session: {problem}" for problem in found)
    status = rec.RQ_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_RQ_STATUS))
    problems.expect(status["sequence"] == len(records), f"RQ_STATUS {status} after the drain")
    await reset_and_rerun(bench, scenario, problems, "reset after a drain", 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


# boot images


def full_scenario():
    """An image that loads every table and header field the build has: non-reset budget,
    policy and timeouts, an X-mask, a range mask, microcode, signatures, a trim table, a dump
    buffer and seed blocks."""
    seeds = [0x0123_4567_89AB_CDEF, 0x0F1E_2D3C_4B5A_6978, 0x1111_2222_3333_4445, 0x7777_0000_1234_5679]
    scenario = DumpScenario(BUILD, seeds=seeds, dump_buffer=dict(BUFFER), budget=0x300,
                            reset_policy=rec.POLICY_ON_FAIL << (2 * LBIST_PARTITION), lock_timeout=0x20,
                            clksel_timeout=0x200, quiesce_debounce=0x20, quiesce_timeout=0x20)
    scenario.xmasks[LBIST_PARTITION] = 1 << 5
    scenario.ranges[0] = rec.pack_range(first=1, last=2, chain=1, partition=LBIST_PARTITION)
    scenario.add(SeededLbistEntry(LBIST_PARTITION, patterns=8, length=8, interval_log=2, seed_base=1, seed_count=2,
                                  seed_period_log=1))
    scenario.add(MbistEntry(MBIST_GROUP, last_macro=1, address_bits=5, column_bits=1, builtin=False, program_start=8))
    if BUILD.osc_en:
        scenario.trim_table = [8 + coarse % 5 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
    assert scenario.boot().valid, "the model rejects the image"
    return scenario


HEADER_REGISTERS = (rec.REG_BUDGET, rec.REG_RESET_POLICY, rec.REG_QUIESCE_CFG, rec.REG_CLOCK_CFG, rec.REG_DUMP_BASE,
                    rec.REG_DUMP_SIZE, rec.REG_DUMP_LIMIT, rec.REG_DUMP_TIMEOUT)


async def reset_values_problems(bench, addresses, what):
    problems = []
    for address in addresses:
        value = await bench.apb.read(address)
        if value != rec.REGISTER_RESET[address]:
            problems.append(f"{what}: {address:#05x} reads {value:#x}, reset value {rec.REGISTER_RESET[address]:#x}")
    return problems


async def full_image_reset(dut, seed, trigger, what):
    scenario = full_scenario()
    bench = Bench(dut, seed=seed, build=BUILD)
    bench.unmeasured_counter_clocks()
    counter = BeatCounter(bench)
    await offline.start(bench, scenario)
    await trigger(bench, scenario, counter)
    problems = Problems()
    bench.lines.clear()
    low = await short_reset(bench, problems, rec.REG_BUDGET, what=what)
    problems += await reset_values_problems(bench, HEADER_REGISTERS, what)
    _, booted = await rerun(bench, scenario, problems, f"after the {what}")
    problems += partition_problems(bench, low, booted, 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


class BeatCounter:
    """Read data beats taken on the AXI read channel since power-on."""

    def __init__(self, bench):
        self.bench = bench
        self.beats = 0
        bench.start_task(self._count())

    async def _count(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.i_rvalid.value) and int(dut.o_rready.value) and not self.bench.core_in_reset:
                self.beats += 1


async def after_unit(bench, counter, unit):
    """Wait until every beat of a 32-byte unit of the image (the header is -1) has been taken."""
    last = (image.unit_offset(unit) + image.UNIT_BYTES) // 8
    await bench.until(lambda: counter.beats >= last, 8_000, f"beats of image unit {unit}")


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_test_records(dut):
    """A one-cycle reset once the last beat of the first test record is taken, after every table
    record was loaded."""
    async def trigger(bench, scenario, counter):
        await after_unit(bench, counter, len(scenario.table_records()))
    await full_image_reset(dut, 109, trigger, "reset at the test records")


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_seed_blocks(dut):
    """A one-cycle reset once the last beat of the first seed block is taken, after every record
    was loaded."""
    async def trigger(bench, scenario, counter):
        await after_unit(bench, counter, len(scenario.records()))
    await full_image_reset(dut, 110, trigger, "reset at the seed blocks")


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_full_boot(dut):
    """A one-cycle reset once BOOT_STATUS shows the boot of an image that loads every table and
    header field done: BUDGET reads its reset value in the first cycle after it, and so do the
    other header and dump buffer registers."""
    async def trigger(bench, scenario, counter):
        await offline.wait_boot(bench, 20_000)
    await full_image_reset(dut, 111, trigger, "reset after a full boot")


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_fallback(dut):
    """A one-cycle reset while the built-in schedule runs after a record with a bad CRC:
    BOOT_STATUS reads 0 in the first cycle after it, and the boot of a good image follows."""
    scenario = session_scenario(patterns=8)
    bad = image.corrupt_crc(scenario.image(), 1)
    boot = scenario.boot(bad)
    assert boot.fallback, "the model takes the image"
    bench = Bench(dut, seed=112, build=BUILD)
    bench.unmeasured_counter_clocks()
    await offline.start(bench, scenario, data=bad)
    configure_fallback_memories(bench)
    status = await offline.wait_boot(bench, 20_000)
    problems = Problems()
    problems.expect(rec.BOOT_STATUS_LAYOUT.pack(**status) == boot.boot_status(),
                    f"BOOT_STATUS {status}, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")
    await bench.until(lambda: bench.memory.reads[0] > 20, 8_000, "built-in march")
    bench.flash.load(scenario.image())
    bench.lines.clear()
    low = await short_reset(bench, problems, rec.REG_BOOT_STATUS, what="reset in the built-in schedule")
    for entry in scenario.entries:
        entry.configure(bench)
    _, booted = await rerun(bench, scenario, problems, "after the reset in the built-in schedule")
    problems += partition_problems(bench, low, booted, 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_corrupt_fuses(dut):
    """A one-cycle reset after a fuse load that counted a word with a bad CRC and a conflicting
    word: FUSE_STATUS reads 0 in the first cycle after it, and the rerun load counts both
    again."""
    scenario = session_scenario(patterns=8)
    macro = MBIST_GROUP * rec.GROUP_MACROS + 1
    scenario.fuse_words = [image.fuse_word(macro, rows=[3]), image.corrupt_fuse_crc(image.fuse_word(macro + 1, rows=[1])),
                           image.fuse_word(macro, rows=[4]), image.fuse_word(macro + 1, rows=[2])]
    fuses = bira.load_fuses(scenario.fuse_words)
    assert fuses.corrupt == 2, fuses.reasons
    bench = await start(dut, 113, scenario)
    await offline.wait_boot(bench, 20_000)
    status = await bench.fuses.wait_load(builds.BOOT_WATCHDOG_CYCLES)
    problems = Problems()
    problems.expect(status == {"done": 1, "corrupt": fuses.corrupt}, f"FUSE_STATUS {status} before the reset")
    bench.lines.clear()
    low = await short_reset(bench, problems, rec.REG_FUSE_STATUS, what="reset after corrupt fuse words")
    _, booted = await rerun(bench, scenario, problems, "after the reset that followed corrupt fuse words",
                            extra_sources=1 << rec.FAULT_FUSE_CRC)
    problems += partition_problems(bench, low, booted, 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    status = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
    problems.expect(status == {"done": 1, "corrupt": fuses.corrupt}, f"FUSE_STATUS {status} after the rerun load")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_bypass(dut):
    """A one-cycle reset after a bypass boot, with every partition released: the partitions are
    held again from the first cycle after it and released at once when the new bypass boot is
    done."""
    scenario = Scenario(BUILD, bypass=1)
    scenario.add(MbistEntry(MBIST_GROUP, last_macro=0, address_bits=1, column_bits=0))
    boot = scenario.boot()
    bench = await start(dut, 114, scenario)
    await offline.wait_boot(bench, 20_000)
    await bench.until(lambda: bench.sample.part_rst == 0, 4_000, "release after the bypass boot")
    problems = Problems()
    await short_reset(bench, problems, rec.REG_BOOT_STATUS, what="reset after a bypass boot")
    status = await offline.wait_boot(bench, 20_000)
    problems.expect(rec.BOOT_STATUS_LAYOUT.pack(**status) == boot.boot_status(),
                    f"BOOT_STATUS {status} after the reset, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")
    await bench.until(lambda: bench.sample.part_rst == 0, 4_000, "release after the second bypass boot")
    problems.expect(await bench.apb.read(rec.REG_RQ_STATUS) == EMPTY_QUEUE, "records after a bypass boot")
    offline.conclude(bench, problems)


# runs and their ends


@cocotb.test(timeout_time=600_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_at_test_ends(dut):
    """One-cycle resets at each of 0 to 11 cycles after the end of an LBIST (scan enable falls
    after its final unload) and of an MBIST (test mode falls after its last read data), which
    covers the verdict, the completion and the record push. Every reset empties the queue, and
    the session after the last one matches the model."""
    scenario = session_scenario(patterns=8)
    bench = await start(dut, 115, scenario)
    problems = Problems()
    lbist_end = (scenario.entries[0].patterns + 1) * scenario.entries[0].length
    for offset in range(12):
        for kind in ("lbist", "mbist"):
            shifts = bench.scan.shifts[LBIST_PARTITION]
            if kind == "lbist":
                await bench.until(lambda: bench.scan.shifts[LBIST_PARTITION] >= shifts + lbist_end, 40_000, "final unload")
                await bench.until(lambda: not bench.sample.scan_en >> LBIST_PARTITION & 1, 100, "scan enable fall")
            else:
                await bench.until(lambda: dut.o_mem_test.value.to_unsigned() >> MBIST_GROUP & 1, 40_000, "march")
                await bench.until(lambda: not dut.o_mem_test.value.to_unsigned() >> MBIST_GROUP & 1, 40_000,
                                  "test mode fall")
            if offset:
                await bench.cycles(offset)
            bench.lines.clear()
            await short_reset(bench, problems, rec.REG_RQ_STATUS, what=f"reset {offset} cycles after the {kind} end")
            await bench.apb.unlock()
            await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await rerun(bench, scenario, problems, "after the last reset")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_resets_back_to_back(dut):
    """One-cycle resets in mid session with 1, 2, 3, 5, 8, 16 and 24 cycles out of reset between
    them, then a last one with a read in the first cycle after it, and the rerun session."""
    scenario = session_scenario()
    bench = await start(dut, 116, scenario)
    await bench.until(lambda: bench.scan.shifts[LBIST_PARTITION] >= 60, 60_000, "LBIST shifting")
    problems = Problems()
    bench.lines.clear()
    low = bench.cycle + 1
    await bench.core_reset(1)
    for gap in (1, 2, 3, 5, 8, 16, 24):
        if gap > 1:
            await bench.cycles(gap - 1)
        await bench.core_reset(1)
    await bench.cycles(2)
    await short_reset(bench, problems, what="last of the back-to-back resets")
    _, booted = await rerun(bench, scenario, problems, "after the back-to-back resets")
    problems += partition_problems(bench, low, booted, 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_top_up(dut):
    """A one-cycle reset in a top-up pattern of a reseeded LBIST, a few strobes after a seed
    reload, and the rerun from the record seed and seed b."""
    seeds = [0x2468_ACE0_1357_9BDF, 0x0BAD_CAFE_DEAD_BEEF, 0x1234_5678_9ABC_DEF1]
    scenario = SeedScenario(BUILD, seeds=seeds)
    entry = SeededLbistEntry(LBIST_PARTITION, patterns=8, length=8, interval_log=2, seed_base=0, seed_count=3,
                             seed_period_log=2)
    scenario.add(entry)
    bench = await start(dut, 117, scenario)
    reload = min(shift for shift in entry.reloads(scenario) if shift > entry.patterns * entry.length)
    await bench.until(lambda: bench.scan.shifts[LBIST_PARTITION] >= reload + 3, 60_000, "top-up pattern")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset in a top-up pattern", 1 << LBIST_PARTITION)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_class_programs(dut):
    """A one-cycle reset while the built-in programs of the register files and TCAMs issue
    read-port reads and searches, and the rerun."""
    scenario = Scenario(BUILD)
    scenario.add(MbistEntry(MBIST_GROUP, first_macro=12, last_macro=15, address_bits=4, column_bits=1, latency=3))
    bench = await start(dut, 118, scenario)
    await bench.until(lambda: bench.memory.searches[MBIST_GROUP] >= 10, 60_000, "searches")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset in a TCAM program", 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_lock_timeout(dut):
    """A PLL that never locks ends the at-speed LBIST by a lock timeout. A one-cycle reset right
    after the PLL request falls, and a rerun with a PLL that locks, whose LBIST passes."""
    scenario = Scenario(BUILD, lock_timeout=2)
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=8, length=8, interval_log=3, at_speed=True))
    bench = Bench(dut, seed=119, build=BUILD)
    bench.unmeasured_counter_clocks()
    bench.pll.mode = "never"
    await offline.start(bench, scenario)
    await bench.until(lambda: any(not value for _, value in bench.pll.requests), 40_000, "PLL request fall")
    bench.pll.mode = "normal"
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset after a lock timeout", 1 << LBIST_PARTITION)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_hung_dump(dut):
    """A slave that never answers leaves the dump unit hung after the session. A one-cycle reset
    clears the hung state (DUMP_STATUS reads 0 in the first cycle after it), and with the slave
    answering again the rerun takes its dump."""
    scenario = DumpScenario(BUILD, dump_buffer=dict(BUFFER, timeout=200))
    entry = dump_entry(scenario, 3, "hung then reset")
    bench = await dump_session(dut, 120, scenario)
    bench.axi_write.hang(0, "b")
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    problems = Problems()
    hung = rec.DUMP_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_DUMP_STATUS))
    problems.expect(hung["busy"] and hung["hung"], f"DUMP_STATUS {hung} with the slave silent")
    bench.axi_write.release()
    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_DUMP_STATUS, what="reset with the dump unit hung")
    since = bench.cycle
    unit = dump.DumpUnit(scenario.dump_config())
    expected = predict(0, entry, scenario, unit)
    await rerun(bench, scenario, problems, "after the reset with the dump unit hung", {0: expected.record})
    problems += sent_problems(bench, expected, region(bench, expected, since))
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)



# on-line sessions and clock events


async def online_bench(dut, seed, scenario):
    """Power on, and run the off-line session, which has no entries."""
    bench = await start(dut, seed, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    _, found = await offline.finish_session(bench, scenario, {})
    return bench, Problems(f"first off-line session: {problem}" for problem in found)


async def online_rerun(bench, scenario, entry, problems, what):
    """The empty off-line session after a reset, then the on-line session, whose record must be
    the model's."""
    await rerun(bench, scenario, problems, what, {})
    await run_online(bench, ONLINE_PARTITION, 100_000)
    records = await bench.apb.drain()
    want = replace(entry.expect(0, scenario), online=1)
    problems.expect(records == [want], f"{what}: on-line records {records}, model {[want]}")


def online_scenario(**header):
    scenario = Scenario(BUILD, **header)
    entry = LbistEntry(ONLINE_PARTITION, patterns=24, length=8, interval_log=3, offline=False, online=True)
    scenario.add(entry)
    return scenario, entry


async def start_online(bench):
    bench.online_mask = 1 << ONLINE_PARTITION
    await bench.apb.write(rec.REG_SESSION_CTRL, rec.SESSION_CTRL_LAYOUT.pack(target=ONLINE_PARTITION, start=1))


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_after_quiesce_timeout(dut):
    """An on-line window request whose acknowledge never comes ends with the quiesce-timeout
    fault. A one-cycle reset right after the request falls, and the on-line session after the
    boot opens its window and records the model's record."""
    scenario, entry = online_scenario(quiesce_timeout=1)
    bench, problems = await online_bench(dut, 122, scenario)
    bench.scan.ack_delay = (100_000, 100_000)
    await start_online(bench)
    await bench.until(lambda: bench.sample.quiesce_req >> ONLINE_PARTITION & 1, 200, "quiesce request")
    await bench.until(lambda: not bench.sample.quiesce_req >> ONLINE_PARTITION & 1, 4_000, "quiesce timeout")
    bench.online_mask = 0
    bench.scan.ack_delay = (4, 12)
    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_FAULT_STATUS, what="reset after a quiesce timeout")
    await online_rerun(bench, scenario, entry, problems, "after the reset that followed a quiesce timeout")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_online_closing(dut):
    """A quiesce loss in an on-line LBIST closes the window one step per cycle. A one-cycle reset
    in the cycle after the first step (partition reset asserted), and the on-line session after
    the boot records the model's record."""
    scenario, entry = online_scenario()
    bench, problems = await online_bench(dut, 123, scenario)
    await start_online(bench)
    await bench.until(lambda: bench.scan.shifts[ONLINE_PARTITION] >= 40, 60_000, "on-line LBIST shifting")
    bench.scan.drop_ack(ONLINE_PARTITION)
    await bench.until(lambda: bench.sample.part_rst >> ONLINE_PARTITION & 1, 200, "window closing")
    bench.online_mask = 0
    bench.lines.clear()
    await short_reset(bench, problems, rec.REG_SESSION_STATUS,
                      want={rec.SESSION_STATUS_LAYOUT.pack(state=state) for state in (rec.SESSION_RESET, rec.SESSION_BOOT)},
                      what="reset in the window closing")
    await online_rerun(bench, scenario, entry, problems, "after the reset in the window closing")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_lock_restore(dut):
    """A lock that falls right after the clock-select acknowledge aborts the at-speed LBIST and
    starts the restore handshake. A one-cycle reset in the cycle after the clock-select request
    falls, and a rerun with a PLL that keeps its lock."""
    scenario = Scenario(BUILD)
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=8, length=8, interval_log=3, at_speed=True))
    bench = Bench(dut, seed=124, build=BUILD)
    bench.unmeasured_counter_clocks()
    bench.pll.mode = "lose_after_select"
    await offline.start(bench, scenario)
    await bench.until(lambda: any(value for _, value in bench.pll.select_requests), 40_000, "clock-select request")
    await bench.until(lambda: not int(dut.o_clk_sel_req.value), 2_000, "restore handshake")
    bench.pll.mode = "normal"
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset in the restore handshake", 1 << LBIST_PARTITION)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_trace(dut):
    """A one-cycle core reset while a trace measures its PLL windows and holds the PLL need, and
    the rerun trace, which passes with the counts of the clock ratio."""
    bench = Bench(dut, seed=125, build=BUILD)
    scenario = Scenario(BUILD)
    scenario.fuse_codes = (12, 70, 7)
    entry = TraceEntry(window=256, samples=3)
    scenario.add(entry)
    await offline.start(bench, scenario)
    await bench.until(lambda: bench.pll.lock, 40_000, "PLL lock")
    lock_at = bench.pll.lock_changes[-1][0]
    await bench.until(lambda: bench.cycle >= lock_at + 1_030 + 500, 3_000, "PLL window")
    problems = Problems()
    codes = scenario.fuse_codes
    await reset_and_rerun(bench, scenario, problems, "reset in a PLL window", 0,
                          expected={0: entry.expect(0, codes, PLL_OBS_PERIOD_PS)},
                          checks={0: entry.check(codes, PLL_OBS_PERIOD_PS)})
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_launch_on_shift(dut):
    """A one-cycle reset at the first launch-on-shift capture request of an at-speed LBIST that
    mixes both launch modes, and the rerun from the same image. The image needs a capture table
    record, so the assertion on the capture table fires here as well until it is mended."""
    scenario = Scenario(BUILD)
    scenario.capture_table = (rec.CaptureProc(0b0001), rec.CaptureProc(0b0011), rec.CaptureProc(0b0001, True),
                              rec.CaptureProc(0b0101)) + rec.CAPTURE_TABLE_RESET[4:]
    scenario.add(LbistEntry(LBIST_PARTITION, patterns=12, length=8, interval_log=2, at_speed=True, capture_first=0,
                            capture_count=3))
    bench = await start(dut, 127, scenario)
    await bench.until(lambda: (bench.sample.cap_req & bench.sample.cap_los) >> LBIST_PARTITION & 1, 60_000,
                      "launch-on-shift capture request")
    problems = Problems()
    await reset_and_rerun(bench, scenario, problems, "reset at a launch-on-shift request", 1 << LBIST_PARTITION)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_cam_write(dut):
    """A one-cycle reset a few reads after the failing read of a march test with repair, while
    the repair logic writes the fault CAM, and the rerun, which repairs the cell and requests
    the same fuse word."""
    scenario, outcome = repair_scenario()
    bench = await start(dut, 128, scenario, fuse_program=True)
    entry = scenario.entries[0]
    words = 1 << entry.address_bits
    # March C- reads every word of macro 0 five times, then macro 1 from address 0 up
    failing_read = 5 * words + entry.faults[1][0].cell[0] + 1
    await bench.until(lambda: bench.memory.reads[REPAIR_GROUP] >= failing_read + 2, 60_000, "failing read")
    problems = Problems()
    programs = len(bench.fuses.programs)
    await reset_and_rerun(bench, scenario, problems, "reset in a fault CAM write", 1 << REPAIR_GROUP, fuse_program=True)
    words = [word for _, word in bench.fuses.programs[programs:]]
    problems.expect(words == outcome["fuse_programs"], f"fuse programs {words}, model {outcome['fuse_programs']}")
    offline.conclude(bench, problems)


async def power_on_one_cycle(bench, fuse_trim, address):
    """Power-on in which every reset is sampled low at exactly one edge of its own clock (TRST
    as usual with TCK stopped), with a read of address in its setup phase in the cycle the
    core reset ends. Returns the read data, PSLVERR and wait states."""
    dut = bench.dut
    await bench.power_up(fuse_trim)

    async def release(reset, clock):
        await RisingEdge(getattr(dut, clock))
        getattr(dut, reset).value = 1

    for domain in ("ref", "osc", "pll"):
        cocotb.start_soon(release(*RESETS[domain]))
    read = await bench.apb.read_at_release(address)
    getattr(dut, JTAG_RESET).value = 1
    return read


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_power_on_resets(dut):
    """A power-on whose core, ref, osc and PLL observation resets are each one cycle of their
    own clock, from the random start state of every flop: a read of ID in the first cycle after
    the core reset completes with one wait state, and the boot and off-line session match the
    model."""
    scenario = session_scenario(patterns=8)
    bench = Bench(dut, seed=129, build=BUILD)
    bench.unmeasured_counter_clocks()
    scenario.configure(bench)
    data, error, waits = await power_on_one_cycle(bench, scenario.fuse_trim, rec.REG_ID)
    problems = Problems()
    problems.expect((data, error, waits) == (rec.ID_VALUE, 0, 1),
                    f"first-cycle read of ID gave {data:#x}, PSLVERR {error}, {waits} wait states")
    _, booted = await rerun(bench, scenario, problems, "after the one-cycle power-on resets")
    problems += partition_problems(bench, 0, booted, 1 << LBIST_PARTITION | 1 << MBIST_GROUP)
    offline.conclude(bench, problems)


# debug port


async def debug_bench(dut, seed, scenario):
    bench = Bench(dut, seed=seed, build=BUILD, debugger=True)
    bench.unmeasured_counter_clocks()
    scenario.configure(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    dut.i_dbg_en.value = 1
    debugger = Debugger(bench)
    await debugger.attach()
    return bench, debugger


def small_scenario(count=2):
    scenario = Scenario(BUILD)
    for index in range(count):
        scenario.add(MbistEntry(index, last_macro=0, address_bits=1, column_bits=0, memory_seed=7))
    return scenario


@cocotb.test(timeout_time=600_000 * CYCLE_NS, timeout_unit="ns")
async def one_cycle_reset_in_debug_access(dut):
    """One-cycle core resets struck at a range of delays after the update of a debug read or
    first key write, through every phase of the access: the answer is the reset status or the
    result as the reset table allows, a write is never seen after the reset, and the debug port
    works after the boot."""
    scenario = small_scenario()
    bench, debugger = await debug_bench(dut, 101, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    problems = Problems()
    level = len(scenario.expected(bench))

    for trial, strike in enumerate((0, 1, 2, 3, 4, 5, 6, 7, 9, 12, 20, 28, 36, 44, 52)):
        write = trial % 2 == 1
        if write:
            access = await debugger.load(debug.OP_WRITE, rec.REG_KEY, rec.KEY_FIRST)
        else:
            access = await debugger.load(debug.OP_READ, rec.REG_ID)
        await RisingEdge(dut.i_clk)
        await Timer(1, "ns")
        answer = cocotb.start_soon(answer_after_reset(debugger, 12))
        await bench.cycles(HALF_TCK_CYCLES + strike)
        reset_edge = bench.cycle + 2
        await short_reset(bench, problems, rec.REG_LOCK, what=f"reset {strike} cycles into the access")
        queue = await bench.apb.read(rec.REG_RQ_STATUS)
        await answer

        delay = reset_edge - access.start
        what = f"one-cycle reset sampled {delay} cycles after the update"
        log.info("%s: %s", what, access.describe())
        allowed = allowed_statuses(delay, 3, RESULT_TAKEN_CYCLES)
        if access.status not in allowed:
            problems.append(f"{what}: {access.describe()}, allowed {[status_name(s) for s in allowed]}")
        elif write:
            expect_answer(problems, access, (access.status, 0), what)
        else:
            expect_answer(problems, access, (access.status, rec.ID_VALUE if access.status == debug.STATUS_DONE else 0),
                          what)
        problems.expect(queue == EMPTY_QUEUE, f"{what}: RQ_STATUS {queue:#x} right after the reset")
        if write:
            await first_key_outcome(bench, problems, False, what)
        await after_boot(bench, debugger, problems, what, level)

    debugger.finish(problems)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def debug_access_after_one_cycle_reset(dut):
    """A first key write from the debug port whose update edge falls at a range of offsets
    around a one-cycle core reset: a request raised before the core half looks at it gets the
    reset status and is not performed, a later one is served, and the second key from APB
    unlocks exactly when the write was performed."""
    scenario = Scenario(BUILD, bypass=1)
    scenario.add(MbistEntry(2, last_macro=0, address_bits=1, column_bits=0))
    bench, debugger = await debug_bench(dut, 102, scenario)
    await offline.wait_boot(bench, 20_000)
    problems = Problems()
    outcomes = {}
    model = None

    for offset in (-8, -4, -2, -1, 0, 1, 2, 3, 4, 5, 6, 8, 12):
        access = await debugger.load(debug.OP_WRITE, rec.REG_KEY, rec.KEY_FIRST)
        await RisingEdge(dut.i_clk)
        await Timer(1, "ns")
        base = bench.cycle
        # core_reset started in cycle c drives i_rst_n low over edge c + 2, and the update edge
        # comes HALF_TCK_CYCLES after the answer task starts
        release = base + RESET_START + 2
        plan = sorted([(RESET_START, "reset"), (RESET_START + 2 + offset - HALF_TCK_CYCLES, "update")])
        tasks = {}
        for at, name in plan:
            wait = base + at - bench.cycle
            if wait > 0:
                await bench.cycles(wait)
                await Timer(1, "ns")
            if name == "reset":
                tasks[name] = cocotb.start_soon(bench.core_reset(1))
            else:
                tasks[name] = cocotb.start_soon(answer_after_reset(debugger, IDLE_EDGES + 2))
        await tasks["reset"]
        await tasks["update"]

        delay = access.start - release
        what = f"update {delay} cycles after the one-cycle reset"
        log.info("%s: %s", what, access.describe())
        outcomes[delay] = status_name(access.status)
        allowed = allowed_statuses(delay, -4, 4)
        if access.status not in allowed:
            problems.append(f"{what}: {access.describe()}, allowed {[status_name(s) for s in allowed]}")
        else:
            expect_answer(problems, access, (access.status, 0), what)
        model = await first_key_outcome(bench, problems, access.status == debug.STATUS_DONE, what)
    log.info("answers by update offset %s", outcomes)

    await after_boot(bench, debugger, problems, "after the last reset", 0, model.locked)
    debugger.finish(problems)
    offline.conclude(bench, problems)


async def tck_reset_in_access(dut, seed, kind):
    """A tck reset (TRST low over one TCK cycle, or five TCK edges with TMS high) after the
    update of a debug read of ID or write of RQ_THRESHOLD, from inside the update cycle to
    six Run-Test/Idle edges later, so every phase of the access is met. The next DBG_ACCESS
    capture shows status none, a read started at once after the reset is done with the right
    data, a write is performed at most once, and DBG_CTRL shows nothing outstanding."""
    scenario = Scenario(BUILD, bypass=1)
    scenario.add(MbistEntry(2, last_macro=0, address_bits=1, column_bits=0))
    bench, debugger = await debug_bench(dut, seed, scenario)
    await offline.wait_boot(bench, 20_000)
    await bench.apb.unlock()
    pins = debugger.pins
    problems = Problems()
    threshold = 0

    for trial, (edges, extra_ns) in enumerate(((0, 1.0), (0, 6.0), (0, 12.0), (1, 0.0), (1, 8.0), (2, 0.0),
                                               (3, 0.0), (4, 0.0), (6, 0.0))):
        write = trial % 2 == 1
        value = trial + 1
        if write:
            access = await debugger.load(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, value)
        else:
            access = await debugger.load(debug.OP_READ, rec.REG_ID)
        await pins.rise(0)
        access.start = bench.cycle
        high = None
        if edges == 0 and extra_ns < TCK_NS / 2:
            await Timer(extra_ns, "ns")
            high = TCK_NS / 2 - extra_ns
        else:
            await pins.fall()
            await pins.idle(edges)
            if extra_ns:
                await Timer(extra_ns, "ns")
        what = (f"{kind} after the update of a debug {'write' if write else 'read'} and {edges} edges in "
                f"Run-Test/Idle, {bench.cycle - access.start} core cycles later")
        log.info("%s", what)
        if kind == "trst":
            pins.assert_trst()
            if high is not None:
                await pins.fall(high_ns=high)
            await pins.clock(1)
            pins.release_trst()
        else:
            if high is not None:
                await pins.fall(high_ns=high)
            for _ in range(5):
                await pins.clock(1)
        debugger.instruction = tapmodel.IDCODE
        debugger.pending = access

        # the first scan after the reset finds no result of the interrupted access
        await debugger.flush()
        problems.expect((access.status, access.read_data) == (debug.STATUS_NONE, 0),
                        f"{what}: first capture after the reset {access.describe()}, expected none with data 0")
        after = await debugger.read(rec.REG_ID)
        expect_answer(problems, after, (debug.STATUS_DONE, rec.ID_VALUE), f"{what}, read after the reset")
        await debugger.expect_quiet(what)
        seen = await bench.apb.read(rec.REG_RQ_THRESHOLD)
        allowed = {threshold, value} if write else {threshold}
        problems.expect(seen in allowed, f"{what}: RQ_THRESHOLD {seen:#x}, allowed {sorted(allowed)}")
        threshold = seen
    debugger.finish(problems)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def trst_in_debug_access(dut):
    await tck_reset_in_access(dut, 103, "trst")


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def tms_reset_in_debug_access(dut):
    await tck_reset_in_access(dut, 104, "tms reset")


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def trst_in_scans(dut):
    """TRST over one TCK cycle in the middle of a DBG_ACCESS data scan that holds a write, and
    of an instruction scan: neither scan is updated, the next DBG_ACCESS capture shows status
    none, a read started at once after the reset is done, and the write is not performed."""
    scenario = Scenario(BUILD, bypass=1)
    scenario.add(MbistEntry(2, last_macro=0, address_bits=1, column_bits=0))
    bench, debugger = await debug_bench(dut, 121, scenario)
    await offline.wait_boot(bench, 20_000)
    await bench.apb.unlock()
    pins = debugger.pins
    problems = Problems()

    for state, bits in ((tapmodel.SHIFT_DR, debug.pack_access(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, 0x55)),
                        (tapmodel.SHIFT_IR, debug.IR_DBG_CTRL)):
        what = f"TRST in {state}"
        if state == tapmodel.SHIFT_DR:
            await debugger.select(debug.IR_DBG_ACCESS)
        if pins.state == tapmodel.UPDATE_DR:
            await pins.idle(1)
        await pins.goto(state)
        for bit in range(20 if state == tapmodel.SHIFT_DR else 3):
            await pins.clock(0, bits >> bit & 1)
        log.info("%s at core cycle %d", what, bench.cycle)
        pins.assert_trst()
        await pins.clock(1)
        pins.release_trst()
        debugger.instruction = tapmodel.IDCODE

        captured = await debugger.flush()
        status, data = debug.unpack_access_capture(captured)
        problems.expect((status, data) == (debug.STATUS_NONE, 0),
                        f"{what}: first capture {status_name(status)} with data {data:#x}, expected none with data 0")
        after = await debugger.read(rec.REG_ID)
        expect_answer(problems, after, (debug.STATUS_DONE, rec.ID_VALUE), f"{what}, read after the reset")
        await debugger.expect_quiet(what)
        threshold = await bench.apb.read(rec.REG_RQ_THRESHOLD)
        problems.expect(threshold == 0, f"{what}: RQ_THRESHOLD {threshold:#x}, the write was not updated")
    debugger.finish(problems)
    offline.conclude(bench, problems)


async def set_sticky_busy(debugger, problems, what):
    """A read whose result is captured at once after its update, which captures busy and sets
    sticky busy. Returns the access."""
    pins = debugger.pins
    access = await debugger.load(debug.OP_READ, rec.REG_ID)
    await pins.rise(0)
    await pins.fall()
    captured = await pins.dr_scan(debug.pack_access(debug.OP_NONE, 0), debug.ACCESS_W)
    status, _ = debug.unpack_access_capture(captured)
    problems.expect(status == debug.STATUS_BUSY, f"{what}: capture at once after the update gave {status_name(status)}")
    debugger.pending = None
    fields = await debugger.ctrl()
    problems.expect(fields["sticky_busy"] == 1, f"{what}: DBG_CTRL {fields} without sticky busy")
    return access


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def sticky_busy_clears(dut):
    """Sticky busy set by a capture while a result is pending is cleared by TRST over one TCK
    cycle, by five TCK edges with TMS high, and by a DBG_CTRL update with bit 31. A read started
    at once after each clear is done with the right data, and DBG_CTRL then shows nothing
    outstanding."""
    scenario = Scenario(BUILD, bypass=1)
    scenario.add(MbistEntry(2, last_macro=0, address_bits=1, column_bits=0))
    bench, debugger = await debug_bench(dut, 126, scenario)
    await offline.wait_boot(bench, 20_000)
    pins = debugger.pins
    problems = Problems()
    for clear in ("trst", "tms reset", "DBG_CTRL"):
        what = f"sticky busy cleared by {clear}"
        await set_sticky_busy(debugger, problems, what)
        log.info("%s at core cycle %d", what, bench.cycle)
        if clear == "trst":
            pins.assert_trst()
            await pins.clock(1)
            pins.release_trst()
            debugger.instruction = tapmodel.IDCODE
        elif clear == "tms reset":
            await pins.tms_reset()
            debugger.instruction = tapmodel.IDCODE
        else:
            await debugger.select(debug.IR_DBG_CTRL)
            await pins.dr_scan(debug.ctrl_clear_value(), debug.CTRL_W)
            debugger.instruction = debug.IR_DBG_CTRL
        after = await debugger.read(rec.REG_ID)
        expect_answer(problems, after, (debug.STATUS_DONE, rec.ID_VALUE), f"{what}, read after the clear")
        await debugger.expect_quiet(what)
    debugger.finish(problems)
    offline.conclude(bench, problems)
