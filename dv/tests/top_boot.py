import cocotb

from env import bootcheck, builds, offline
from env.bench import Bench
from env.scenario import LbistEntry, MbistEntry, Scenario
from model import image, lbist
from model import records as rec

CYCLE_NS = 2.5
FALLBACK = 1 << rec.FAULT_BOOT_FALLBACK


def test_index(scenario, entry):
    """Position of test record `entry` among the image's records."""
    return len(scenario.table_records()) + entry


def error_cases(scenario, build):
    """(name, image, model boot result, flash error beat) for every check that selects the fallback."""
    good = scenario.image()
    records = scenario.records()
    lbist_index = test_index(scenario, 0)
    mbist_index = test_index(scenario, 1)
    xmask_index = next(i for i, unit in enumerate(records) if unit[0] == rec.RECORD_XMASK)
    cases = [
        ("header crc", image.corrupt_crc(good, -1)),
        ("header magic", image.set_field(good, -1, "header", "magic", 0x4D425355)),
        ("record count", image.set_field(good, -1, "header", "record_count", 129)),
        ("record crc", image.corrupt_crc(good, 2)),
        ("record type", image.set_field(good, 1, "record", "type", 0x07)),
        ("record type zero", image.set_field(good, lbist_index, "record", "type", 0x00)),
        ("watchdog bound zero", image.set_payload_field(good, lbist_index, "watchdog", 0)),
        ("neither session", image.set_payload_field(image.set_payload_field(good, mbist_index, "offline", 0), mbist_index, "online", 0)),
        ("x-mask of a nonexistent partition", image.set_field(good, xmask_index, "record", "index", 16)),
        ("lbist seed zero", image.set_payload_field(good, lbist_index, "seed", 0)),
        ("lbist no patterns", image.set_payload_field(good, lbist_index, "patterns", 0)),
        ("lbist too many patterns", image.set_payload_field(good, lbist_index, "patterns", (1 << 20) + 1)),
        ("lbist chain length zero", image.set_payload_field(good, lbist_index, "chain_length", 0)),
        ("lbist chain too long", image.set_payload_field(good, lbist_index, "chain_length", 513)),
        ("lbist interval too short", image.set_payload_field(image.set_payload_field(good, lbist_index, "chain_length", 1), lbist_index, "interval_log", 2)),
        ("lbist interval exponent", image.set_payload_field(good, lbist_index, "interval_log", 21)),
        ("signatures past the ram", image.set_payload_field(good, lbist_index, "sig_base", 254)),
        ("mbist first above last", image.set_payload_field(good, mbist_index, "first_macro", 2)),
        ("mbist no address bits", image.set_payload_field(good, mbist_index, "address_bits", 0)),
        ("mbist address bits", image.set_payload_field(good, mbist_index, "address_bits", 13)),
        ("mbist column bits", image.set_payload_field(good, mbist_index, "column_bits", 6)),
        ("mbist data width zero", image.set_payload_field(good, mbist_index, "data_width", 0)),
        ("mbist data width", image.set_payload_field(good, mbist_index, "data_width", 145)),
        ("mbist latency zero", image.set_payload_field(good, mbist_index, "read_latency", 0)),
    ]

    # table records out of range, appended to a good schedule
    tables = [
        ("signature record past the ram", image.signature_record(255, [1, 2])),
        ("signature count zero", image.record(rec.RECORD_SIGNATURES, 0, 0, 0)),
        ("microcode past the store", image.microcode_record(30, [0x100000, 0x100000, 0x100000])),
        ("microcode count nine", image.record(rec.RECORD_MICROCODE, 0, 9, 0)),
        ("microcode count five", image.record(rec.RECORD_MICROCODE, 0, 5, 0)),
        ("range mask first above last", image.range_record(4, [rec.pack_range(first=9, last=3, chain=0, partition=1)])),
        ("range mask past the table", image.range_record(15, [0, 0])),
    ]
    for rule, word in enumerate(image.instruction_faults()):
        name = f"instruction rule {rule}: {rec.instr_rule_broken(word)}"
        tables.append((name, image.microcode_record(2, [rec.pack_instr([(0, 0)]), word])))
    for name, unit in tables:
        cases.append((name, image.build_image(scenario.header, records[:1] + [unit] + records[1:])))

    # more than 64 off-line tests
    many = [image.test_record(i, MbistEntry(i % 16, builtin=True).desc()) for i in range(65)]
    cases.append(("65 off-line tests", image.build_image(scenario.header, many)))

    result = [(name, data, image.boot(data, build), None) for name, data in cases]
    result.append(("axi slverr", good, image.boot(good, build, axi_error_unit=1), 4 + 4 * 1 + 2))
    result.append(("axi slverr on the header", good, image.boot(good, build, axi_error_unit=-1), 0))
    return result


@cocotb.test(timeout_time=2_000_000 * CYCLE_NS, timeout_unit="ns")
async def boot_checks_select_fallback(dut):
    bench = Bench(dut, seed=21)
    bench.unmeasured_counter_clocks(oscillator=False)
    scenario = bootcheck.boot_scenario()
    scenario.configure(bench)
    bootcheck.configure_fallback_memories(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    good = await offline.wait_boot(bench, 20_000)
    problems = []
    if not good["valid"]:
        problems.append(f"good image not accepted: {good}")

    # the largest image runs past 4 KB, so its bursts must split at the boundary
    largest = [image.signature_record(i, [i * 0x0101_0101]) for i in range(68)]
    largest += [image.test_record(i, MbistEntry(i % 16, last_macro=0, address_bits=2).desc()) for i in range(60)]
    data = image.build_image(scenario.header, largest)
    assert len(data) > 0x1000
    problems += await bootcheck.boot_case(bench, "128 records across 4 KB", data, image.boot(data))

    cases = error_cases(scenario, rec.DEFAULT_BUILD)
    for name, data, boot, error_beat in cases:
        assert boot.fallback, f"{name}: the model accepts this image"
        bench.flash.error_beat = error_beat
        problems += await bootcheck.boot_case(bench, name, data, boot)
        bench.flash.error_beat = None

    # a fallback session runs the built-in march on every group
    await bench.until(lambda: all(bench.memory.first_access[g] is not None for g in range(8)), 4_000, "fallback march")
    bench.log.info("%d boot failure cases checked", len(cases))
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=600_000 * CYCLE_NS, timeout_unit="ns")
async def boot_watchdog_with_stalled_slave(dut):
    bench = Bench(dut, seed=22)
    bench.unmeasured_counter_clocks()
    scenario = bootcheck.boot_scenario()
    scenario.configure(bench)
    bootcheck.configure_fallback_memories(bench)
    bench.flash.stall_beat = 6
    bench.flash.stall_cycles = builds.BOOT_WATCHDOG_CYCLES + 2_000
    bench.fuses.hold_done = True
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    start = bench.cycle
    status = await offline.wait_boot(bench, builds.BOOT_WATCHDOG_CYCLES + 10_000)
    problems = []
    boot = scenario.boot(watchdog_unit=0)
    word = rec.BOOT_STATUS_LAYOUT.pack(**status)
    if word != boot.boot_status():
        problems.append(f"BOOT_STATUS {status}, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")
    elapsed = bench.cycle - start
    if not builds.BOOT_WATCHDOG_CYCLES <= elapsed <= builds.BOOT_WATCHDOG_CYCLES + 1_000:
        problems.append(f"boot ended {elapsed} cycles after reset with the watchdog at {builds.BOOT_WATCHDOG_CYCLES}")
    sources = await bench.apb.fault_status()
    if sources != boot.fault_sources():
        problems.append(f"FAULT_STATUS {sources:#x}, expected {boot.fault_sources():#x}")

    # late beats arrive after the expiry and are dropped
    await bench.until(lambda: bench.flash.late_beats_sent, 4_000, "late beats")
    await bench.cycles(200)
    if int(dut.o_rready.value) != 1:
        problems.append("o_rready low after the watchdog expiry")
    if int(dut.o_fuse_ready.value) != 0:
        problems.append("o_fuse_ready high after the fuse load ended by the watchdog")
    status = await bench.apb.boot_status()
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"BOOT_STATUS changed by late beats: {status}")
    fuse = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
    if not fuse["done"]:
        problems.append("FUSE_STATUS not done after the watchdog ended the fuse load")
    await bench.until(lambda: all(bench.memory.first_access[g] is not None for g in range(8)), 4_000, "fallback march")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def partial_intervals_and_signature_end(dut):
    """Every interval is compared (DR-3): N not a multiple of 2^k, N below 2^k and signatures
    ending at the last RAM word pass, and a wrong stored signature fails its own interval,
    whether it is the first, a middle, the last full or the last partial one."""
    bench = Bench(dut, seed=24)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    shapes = [
        # partition, patterns, k, base, seed, wrong interval, flipped bits
        (1, 13, 2, 100, 0x9E37_79B9_7F4A_7C15, None, 0),
        (6, 3, 3, 252, 0x9E37_79B9_7F4A_7C15, None, 0),
        (8, 10, 2, 253, 0x1234_5678_9ABC_DEF0, 2, 1 << 63),
        (9, 8, 2, 10, 0x0F0F_1234_5678_9ABC, 1, 1 << 0),
        (10, 10, 2, 20, 0x0F0F_1234_5678_9ABC, 2, 1 << 17),
        (11, 10, 2, 30, 0x0F0F_1234_5678_9ABC, 1, 1 << 40),
        (12, 12, 2, 40, 0x0F0F_1234_5678_9ABC, 0, 0xFFFF_FFFF_FFFF_FFFF),
        (13, 12, 2, 50, 0x0F0F_1234_5678_9ABC, 1, 0x5555_5555_5555_5555),
    ]
    records = []
    stored = {}
    for partition, patterns, k, base, seed, wrong, flip in shapes:
        entry = LbistEntry(
            partition, seed=seed, patterns=patterns, length=4 if k == 2 else 8, interval_log=k, sig_base=base,
            capture_first=1 if partition == 6 else 0,
        )
        scenario.add(entry)
        signatures = list(entry.signatures(scenario))
        if wrong is not None:
            signatures[wrong] ^= flip
        stored[len(scenario.entries) - 1] = signatures
        records += image.signature_records(base, signatures)
    records += [image.test_record(i, entry.desc()) for i, entry in enumerate(scenario.entries)]
    data = scenario.image(records)
    boot = scenario.boot(data)
    assert boot.valid

    await offline.start(bench, scenario, data=data)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 200_000)

    expected = {}
    for index, entry in enumerate(scenario.entries):
        status, cause, detail = lbist.lbist_outcome(entry.partition_model(), entry.test(scenario), stored[index])
        record_status = rec.STATUS_PASS if status == rec.DONE_PASS else rec.STATUS_FAIL
        expected[index] = rec.ResultRecord(index, rec.KIND_LBIST, entry.partition, record_status, 1, cause, 0, detail)
    records, problems = await offline.finish_session(bench, scenario, expected, boot=boot)
    if bench.scan.capture_procs[6] != [(0b0011, False)] * 3:
        problems.append(f"partition 6 capture procedures {bench.scan.capture_procs[6]}, launch-on-capture 0011 expected")
    if set(bench.scan.capture_procs[1]) != {(0b0001, False)}:
        problems.append(f"partition 1 capture procedures {bench.scan.capture_procs[1]}, launch-on-capture 0001 expected")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def bypass_then_online(dut):
    """Bypass skips the off-line session only: partitions are released at once, and an on-line
    session runs the stored on-line entries of its target."""
    bench = Bench(dut, seed=25)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD, bypass=1, quiesce_debounce=8, quiesce_timeout=4)
    scenario.add(LbistEntry(7, patterns=10, length=4, interval_log=2, sig_base=0, offline=True, online=True))
    scenario.add(MbistEntry(7, last_macro=1, address_bits=4, column_bits=1, offline=False, online=True))
    scenario.add(MbistEntry(9, last_macro=0, address_bits=4, column_bits=1, offline=True, online=True))
    boot = scenario.boot()
    assert boot.bypass and boot.valid

    await offline.start(bench, scenario, irq=0)
    status = await offline.wait_boot(bench, 20_000)
    problems = []
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"BOOT_STATUS {status}, model {rec.BOOT_STATUS_LAYOUT.unpack(boot.boot_status())}")
    await bench.until(lambda: bench.dut.o_part_rst_req.value.to_unsigned() == 0, 3_000, "release after bypass")
    await offline.wait_idle(bench, 3_000)
    if any(bench.scan.shifts) or any(bench.memory.reads):
        problems.append("test activity after a bypass header")
    if await bench.apb.pop() is not None:
        problems.append("a record after a bypass header")

    # on-line session of partition 7: its LBIST and MBIST entries, in list order, behind a
    # chattering acknowledge that the debounce must filter
    bench.scan.chatter[7] = True
    bench.online_mask = 1 << 7
    await bench.apb.write(rec.REG_SESSION_CTRL, 7 | 1 << 8)
    await bench.cycles(50)
    await offline.wait_idle(bench, 100_000)
    bench.online_mask = 0
    records = await bench.apb.drain()
    expected = {0: scenario.entries[0].expect(0, scenario), 1: scenario.entries[1].expect(1, scenario)}
    from env.scoreboard import compare

    problems += compare(records, expected, online=True)
    if not bench.scan.quiesce_rises[7]:
        problems.append("no quiesce request for the on-line window")
    if bench.dut.o_quiesce_req.value.to_unsigned() or bench.dut.o_clamp.value.to_unsigned():
        problems.append("quiesce request or clamps left on after the on-line session")
    offline.conclude(bench, problems)
