import cocotb

from env import bootcheck, offline
from env.bench import Bench
from model import image, march
from model import records as rec

CYCLE_NS = 2.5


@cocotb.test(timeout_time=900_000 * CYCLE_NS, timeout_unit="ns")
async def fallback_fails_faulty_group(dut):
    """A corrupt microcode record selects the fallback, whose own March C- still finds a cell."""
    bench = Bench(dut, seed=23)
    scenario = bootcheck.boot_scenario()
    microcode = next(i for i, unit in enumerate(scenario.records()) if unit[0] == rec.RECORD_MICROCODE)
    data = image.corrupt_crc(scenario.image(), microcode)
    boot = scenario.boot(data)
    assert boot.cause == rec.BOOT_CAUSE_RECORD_CRC
    faults = {0: {0: [march.stuck_at(5, 70, 1)]}}
    scenario.configure(bench, data)
    bootcheck.configure_fallback_memories(bench, faults)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await bench.apb.unlock()
    status = await offline.wait_boot(bench, 20_000)
    problems = []
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"BOOT_STATUS {status}")

    # model of group 0 under the built-in program
    test = march.MarchTest.from_desc(boot.schedule[0])
    macros = {}
    for number in range(rec.GROUP_MACROS):
        macro = march.Macro(12, column_bits=2, seed=200 * 31 + number)
        macro.inject(*faults[0].get(number, ()))
        macros[number] = macro
    outcome = march.mbist_test(macros, test, repair_built=True)
    want = rec.ResultRecord(0, rec.KIND_MBIST, 0, outcome["status"], outcome["runs"], outcome["cause"], 0, outcome["detail"])

    seen = None
    for _ in range(900):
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
