import logging

import cocotb

from env import builds, offline
from env.bench import Bench
from env.scenario import LbistEntry, MbistEntry, Scenario, TrimEntry
from model import bira, image, march
from model import records as rec

CYCLE_NS = 2.5
log = logging.getLogger("cocotb.top")
LBIST_PARTITION = 3
MBIST_GROUP = 5
UNTESTED_PARTITION = 7
POLICY = (
    rec.POLICY_ALWAYS << (2 * LBIST_PARTITION)
    | rec.POLICY_ON_FAIL << (2 * MBIST_GROUP)
    | rec.POLICY_ALWAYS << (2 * UNTESTED_PARTITION)
)


def fuse_words():
    return [
        image.fuse_word(MBIST_GROUP * 16 + 1, rows=[3]),
        image.fuse_word(MBIST_GROUP * 16 + 2, columns=[17, 90]),
        image.fuse_word(9 * 16 + 0, rows=[7, 12], columns=[100]),
    ]


def main_scenario(build=rec.DEFAULT_BUILD, trim_entry=True, lbist=None, mbist=None):
    scenario = Scenario(build, reset_policy=POLICY)
    scenario.fuse_words = fuse_words() if build.repair_en else []
    scenario.fuse_codes = (6, 50, 9)
    scenario.add(lbist or LbistEntry(LBIST_PARTITION, patterns=24, length=8, interval_log=3, sig_base=10))
    scenario.add(
        mbist
        or MbistEntry(
            MBIST_GROUP,
            first_macro=0,
            last_macro=3,
            address_bits=6,
            column_bits=2,
            background=rec.BG_CHECKERBOARD,
            latency=2,
            builtin=False,
            program_start=4,
        )
    )
    scenario.xmasks[LBIST_PARTITION] = (1 << 5) | (1 << 77)
    scenario.ranges[2] = rec.pack_range(first=4, last=9, chain=9, partition=LBIST_PARTITION)
    scenario.ranges[3] = rec.pack_range(first=0, last=30, chain=10, partition=LBIST_PARTITION + 1)
    if trim_entry and build.osc_en:
        scenario.trim_table = [8 + (coarse % 3) - 1 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
        scenario.add(TrimEntry(target_count=1010, window=256, reciprocal=683, tolerance=6))
    return scenario


def pick_trim_target(bench, scenario):
    """Move the trim target until the prediction does not hinge on a single count."""
    entry = [entry for entry in scenario.entries if entry.kind == rec.KIND_TRIM][0]
    entry.find_robust_target(bench.osc, scenario.trim_table, scenario.fuse_codes[2])
    return entry


def trim_check(bench, scenario, entry):
    fields, model_check = entry.check(bench.osc, scenario.trim_table, scenario.fuse_codes[2])

    def check(record):
        problems = model_check(record)
        count = record.detail_fields()["count"]
        if abs(count - entry.target_count) > entry.tolerance:
            problems.append(f"final median {count} outside the tolerance of {entry.target_count}")
        if record.detail >> 44:
            problems.append("detail bits above the window count are set")
        return problems

    return fields, check


async def run_main(dut, seed, lbist=None, mbist=None, trim_entry=True, fuse_program=False):
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks(oscillator=False)
    bench.osc.jitter = 0.0008
    scenario = main_scenario(trim_entry=trim_entry, lbist=lbist, mbist=mbist)
    scenario.fuse_program = fuse_program
    checks = {}
    if trim_entry:
        entry = pick_trim_target(bench, scenario)
        checks[scenario.entries.index(entry)] = trim_check(bench, scenario, entry)

    await offline.start(bench, scenario, fuse_program=fuse_program)
    await offline.wait_boot(bench, 20_000)

    # fuse load and collar repair words
    fuses = bira.load_fuses(scenario.fuse_words)
    repairs, corrupt = fuses.repairs, fuses.corrupt
    fuse_status = await bench.fuses.wait_load(builds.BOOT_WATCHDOG_CYCLES)
    assert fuse_status == {"done": 1, "corrupt": corrupt}, f"FUSE_STATUS {fuse_status}"
    assert bench.fuses.accepted == scenario.fuse_words, "fuse words not all taken in order"
    await bench.until(lambda: all(bench.memory.updates[g] for g in range(rec.NUM_GROUPS)), 8_000, "repair chain updates")
    for group in range(rec.NUM_GROUPS):
        for number in range(rec.GROUP_MACROS):
            macro_id = group * rec.GROUP_MACROS + number
            want = repairs.get(macro_id, rec.Repair.empty(macro_id))
            seen = bench.memory.active[group][number]
            assert (seen.rows, seen.columns) == (want.rows, want.columns), f"collar {macro_id} holds {seen}, fuse {want}"

    await offline.wait_idle(bench, 200_000)
    expected = scenario.expected(bench)
    records, problems = await offline.finish_session(bench, scenario, expected, checks)

    trim_record = [record for record in records if record.kind == rec.KIND_TRIM]
    if trim_record and trim_record[0].status == rec.STATUS_PASS:
        detail = trim_record[0].detail_fields()
        codes = rec.TRIM_CODES_LAYOUT.unpack(await bench.apb.read(rec.REG_TRIM_STATUS))
        if codes != {k: detail[k] for k in ("coarse", "fine", "temp")}:
            problems.append(f"TRIM_STATUS {codes} after a passing trim")
        pins = (dut.o_trim_coarse.value.to_unsigned(), dut.o_trim_fine.value.to_unsigned(), dut.o_trim_temp.value.to_unsigned())
        if pins != (detail["coarse"], detail["fine"], detail["temp"]):
            problems.append(f"trim outputs {pins} after a passing trim")
    group = bench.memory
    log.info(
        "group %d: %d reads, %d writes, accesses from cycle %s to %s",
        MBIST_GROUP, group.reads[MBIST_GROUP], group.writes[MBIST_GROUP],
        group.first_access[MBIST_GROUP], group.last_access[MBIST_GROUP],
    )
    return bench, scenario, records, problems


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def main_path_pass(dut):
    bench, scenario, records, problems = await run_main(dut, seed=11)
    if not all(record.status == rec.STATUS_PASS for record in records):
        problems.append("a fault-free session did not pass")
    if len(bench.scan.captures[LBIST_PARTITION]) != 24:
        problems.append("LBIST capture count differs from the pattern count")
    if bench.scan.shifts[LBIST_PARTITION] != 25 * 8:
        problems.append("LBIST shift count differs from (N + 1) L")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def main_path_lbist_stuck_flop(dut):
    lbist = LbistEntry(
        LBIST_PARTITION, patterns=24, length=8, interval_log=3, sig_base=10, retry=True, faults=((20, 3, 1),)
    )
    bench, scenario, records, problems = await run_main(dut, seed=12, lbist=lbist, trim_entry=False)
    record = [record for record in records if record.kind == rec.KIND_LBIST][0]
    if not (record.status == rec.STATUS_FAIL and record.runs == 2):
        problems.append(f"stuck flop not failed twice: {record.describe()}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def main_path_mbist_stuck_cell(dut):
    mbist = MbistEntry(
        MBIST_GROUP,
        first_macro=0,
        last_macro=3,
        address_bits=6,
        column_bits=2,
        background=rec.BG_CHECKERBOARD,
        latency=2,
        builtin=False,
        program_start=4,
        faults={2: [march.stuck_at(0x15, 33, 1)]},
    )
    bench, scenario, records, problems = await run_main(dut, seed=13, mbist=mbist, trim_entry=False)
    record = [record for record in records if record.kind == rec.KIND_MBIST][0]
    if record.status != rec.STATUS_FAIL:
        problems.append(f"stuck cell not found: {record.describe()}")
    if bench.fuses.programs:
        problems.append("fuse program request without repair")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def main_path_repair(dut):
    mbist = MbistEntry(
        MBIST_GROUP,
        first_macro=0,
        last_macro=3,
        address_bits=6,
        column_bits=2,
        latency=3,
        repair=True,
        faults={3: [march.stuck_at(0x2A, 100, 0), march.stuck_at(0x2B, 7, 1)]},
    )
    bench, scenario, records, problems = await run_main(dut, seed=14, mbist=mbist, trim_entry=False, fuse_program=True)
    record = [record for record in records if record.kind == rec.KIND_MBIST][0]
    if not (record.status == rec.STATUS_RETRIED and record.runs == 2):
        problems.append(f"repair not verified: {record.describe()}")

    outcome = mbist.outcome(scenario, rec.DEFAULT_BUILD)
    programmed = [data for _, data in bench.fuses.programs]
    if programmed != outcome["fuse_programs"]:
        problems.append(f"fuse program requests {[hex(d) for d in programmed]}, model {[hex(d) for d in outcome['fuse_programs']]}")
    last_access = bench.memory.last_access[MBIST_GROUP]
    if any(cycle <= last_access for cycle, _ in bench.fuses.programs):
        problems.append("fuse program request before the second run ended")
    repaired = bench.memory.active[MBIST_GROUP][3]
    want = outcome["run_results"][0].repairs[3]
    if (repaired.rows, repaired.columns) != (want.rows, want.columns):
        problems.append(f"collar holds {repaired}, model repair {want}")
    if len(bench.memory.updates[MBIST_GROUP]) != 2:
        problems.append(f"group {MBIST_GROUP} repair chain updated {len(bench.memory.updates[MBIST_GROUP])} times, not at boot and after the repair")
    offline.conclude(bench, problems)
