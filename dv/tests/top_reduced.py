import cocotb

from env import bootcheck, offline
from env.bench import Bench
from env.scenario import LbistEntry, MbistEntry, Scenario, TraceEntry, TrimEntry
from model import image
from model import records as rec

CYCLE_NS = 2.5
BUILD = rec.REDUCED_BUILD
ABSENT = (rec.REG_SESSION_CTRL, rec.REG_FUSE_CTRL, rec.REG_FUSE_STATUS, rec.REG_TRIM_STATUS)


def reduced_scenario():
    scenario = Scenario(BUILD, reset_policy=rec.POLICY_ON_FAIL << 4)
    scenario.fuse_codes = (9, 33, 4)
    scenario.fuse_words = [image.fuse_word(5 * 16 + 1, rows=[3])]
    scenario.add(LbistEntry(2, patterns=16, length=8, interval_log=2, sig_base=40))
    scenario.add(MbistEntry(5, last_macro=2, address_bits=5, column_bits=1, latency=3, builtin=False, program_start=2))
    scenario.xmasks[2] = 1 << 100
    return scenario


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def reduced_main_path(dut):
    """Off-line session of the reduced build: no fuse load, no repair chain, no trim outputs
    but the fuse codes, and the option registers read 0 and refuse writes."""
    bench = Bench(dut, seed=61, build=BUILD)
    bench.unmeasured_counter_clocks()
    scenario = reduced_scenario()
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    records, problems = await offline.finish_session(bench, scenario, scenario.expected(bench))

    apb = bench.apb
    build = await apb.read(rec.REG_BUILD)
    if build != BUILD.build_register():
        problems.append(f"BUILD {build:#x}, expected {BUILD.build_register():#x}")
    for address in ABSENT:
        value = await apb.read(address)
        if value:
            problems.append(f"register {address:#x} of an absent option reads {value:#x}")
        await apb.write(address, 0x101, error=True)
    if bench.fuses.accepted:
        problems.append("fuse words taken in the reduced build")
    if any(bench.memory.updates) or any(bench.memory.chain_shifts):
        problems.append("repair chain activity in the reduced build")
    pins = (dut.o_trim_coarse.value.to_unsigned(), dut.o_trim_fine.value.to_unsigned(), dut.o_trim_temp.value.to_unsigned())
    if pins != scenario.fuse_codes:
        problems.append(f"trim outputs {pins}, fuse codes {scenario.fuse_codes}")
    if bench.lines.changes["o_pll_req"] or int(dut.o_pll_req.value):
        problems.append("o_pll_req moved in the reduced build")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def reduced_range_checks(dut):
    """Records that need an absent option fail the range check, and the built-in schedule
    holds no trace entry (DR-11)."""
    bench = Bench(dut, seed=62, build=BUILD)
    bench.unmeasured_counter_clocks()
    scenario = reduced_scenario()
    scenario.configure(bench)
    bootcheck.configure_fallback_memories(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await offline.wait_boot(bench, 20_000)

    cases = [
        ("trim table", scenario.records()[:1] + [image.trim_table_record([8] * 32)] + scenario.records()[1:]),
        ("trim test", scenario.records() + [image.test_record(2, TrimEntry().desc())]),
        ("trace test", scenario.records() + [image.test_record(2, TraceEntry().desc())]),
        ("on-line test", scenario.records() + [image.test_record(2, MbistEntry(3, online=True).desc())]),
        ("repair enable", scenario.records() + [image.test_record(2, MbistEntry(3, repair=True).desc())]),
    ]
    problems = []
    for name, records in cases:
        data = image.build_image(scenario.header, records)
        boot = image.boot(data, BUILD)
        assert boot.cause == rec.BOOT_CAUSE_RANGE and len(boot.schedule) == 16, f"{name}: model {boot.cause}"
        assert image.boot(data, rec.DEFAULT_BUILD).valid, f"{name}: the default build rejects it too"
        problems += await bootcheck.boot_case(bench, name, data, boot)
    offline.conclude(bench, problems)
