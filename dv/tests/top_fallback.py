import cocotb

from env import bootcheck, offline
from env.bench import Bench
from env.corner_session import corner_bench, fault_sources
from model import image, march
from model import records as rec

CYCLE_NS = 2.5
FAULTS = {0: {0: [march.stuck_at(5, 70, 1)]}}


def end_flag_image(scenario):
    """The scenario's image with the end flag set on the first microcode instruction and the
    record's CRC left as it was, so a store loaded from it would only write."""
    data = scenario.image()
    index = next(i for i, unit in enumerate(scenario.records()) if unit[0] == rec.RECORD_MICROCODE)
    offset = image.unit_offset(index)
    word = image.unit_word(data[offset : offset + image.UNIT_BYTES])
    payload = image.RECORD_LAYOUT.get(word, "payload")
    first = payload & ((1 << rec.INSTR_W) - 1)
    payload ^= first ^ rec.INSTR_LAYOUT.set(first, "end", 1)
    assert payload != image.RECORD_LAYOUT.get(word, "payload"), "the first instruction already ends the program"
    program = march.decode_program({0: rec.INSTR_LAYOUT.set(first, "end", 1)}, 0)
    assert all(op[0] == rec.ACTION_WRITE for item in program for op in item.ops), "the flipped program still reads"
    return image.set_field(data, index, "record", "payload", payload, reseal=False)


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def fallback_runs_builtin_march(dut):
    """DR-1, short form: a microcode record whose first end flag is flipped fails its CRC, and
    the fallback marches group 0 with the built-in March C-, reads included, not with the store."""
    bench = corner_bench(dut, seed=24)
    scenario = bootcheck.boot_scenario()
    data = end_flag_image(scenario)
    boot = scenario.boot(data)
    assert boot.cause == rec.BOOT_CAUSE_RECORD_CRC, f"model boot cause {boot.cause}"
    operations = 2 * (1 << rec.MEM_ADDR_WIDTH) + 64
    bench.memory.op_limit = operations
    scenario.configure(bench, data)
    bootcheck.configure_fallback_memories(bench, FAULTS)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await bench.apb.unlock()
    status = await offline.wait_boot(bench, 20_000)
    problems = []
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"BOOT_STATUS {status}, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")

    await bench.until(lambda: len(bench.memory.ops[0]) >= operations, 40_000, "fallback march of group 0")
    want = bootcheck.builtin_operations(0, operations)
    seen = [op[1:] for op in bench.memory.ops[0]]
    mismatch = next((i for i, (a, b) in enumerate(zip(seen, want)) if a != b), None)
    if mismatch is not None:
        problems.append(f"group 0 operation {mismatch} is {seen[mismatch]}, built-in March C- {want[mismatch]}")
    reads = sum(1 for op in seen if not op[2])
    if reads != sum(1 for op in want if not op[2]):
        problems.append(f"{reads} reads in the first {operations} operations of group 0")
    sources = await fault_sources(bench)
    if sources != boot.fault_sources():
        problems.append(f"FAULT_STATUS sources {sources:#x}, expected {boot.fault_sources():#x}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=1_200_000 * CYCLE_NS, timeout_unit="ns")
async def fallback_fails_faulty_group(dut):
    """DR-1, long form: a corrupt microcode record selects the fallback, whose own March C-
    still finds a cell."""
    bench = Bench(dut, seed=23)
    scenario = bootcheck.boot_scenario()
    microcode = next(i for i, unit in enumerate(scenario.records()) if unit[0] == rec.RECORD_MICROCODE)
    data = image.corrupt_crc(scenario.image(), microcode)
    boot = scenario.boot(data)
    assert boot.cause == rec.BOOT_CAUSE_RECORD_CRC
    faults = FAULTS
    scenario.configure(bench, data)
    bootcheck.configure_fallback_memories(bench, faults)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await bench.apb.unlock()
    status = await offline.wait_boot(bench, 20_000)
    problems = []
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"BOOT_STATUS {status}")

    # model of group 0 under the built-in program of each class
    test = march.MarchTest.from_desc(boot.schedule[0])
    classes = rec.group_classes(0)
    macros = march.build_macros(test, classes, seed=200, faults=faults[0])
    outcome = march.mbist_test(macros, test, repair_built=True, classes=classes)
    want = rec.ResultRecord(0, rec.KIND_MBIST, 0, outcome["status"], outcome["runs"], outcome["cause"], 0, outcome["detail"])

    # the group's record follows the class programs of all sixteen positions
    cycles = sum(count for count, _ in march.operation_counts(test, classes).values())
    seen = None
    for _ in range(cycles // 800 + 100):
        record = await bench.apb.pop()
        if record is not None and record.entry == 0:
            seen = record
            break
        if record is not None and record.status != rec.STATUS_PASS:
            problems.append(f"fallback entry failed: {record.describe()}")
        await bench.cycles(800)
    if seen is None:
        problems.append("no record for group 0 of the fallback")
    elif seen != want:
        problems.append(f"group 0 record {seen.describe()}, model {want.describe()}")
    offline.conclude(bench, problems)
