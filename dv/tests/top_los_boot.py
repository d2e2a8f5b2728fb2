import cocotb

from env import bootcheck, offline
from env.bench import Bench
from env.scenario import LbistEntry, Scenario
from model import image
from model import records as rec

CYCLE_NS = 2.5
TABLE = (
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0011),
    rec.CaptureProc(0b0001, True),
    rec.CaptureProc(0b0101, True),
    rec.CaptureProc(0b1001),
    rec.CaptureProc(0b0110, True),
    rec.CaptureProc(0b1111),
    rec.CaptureProc(0b0010, True),
)


def table_scenario():
    """Bypass keeps the stored LBISTs from running after a good boot, so every case can follow
    at once."""
    scenario = Scenario(bypass=1)
    scenario.capture_table = TABLE
    scenario.add(LbistEntry(3, patterns=8, length=4, interval_log=1, sig_base=0, at_speed=True, capture_first=2,
                            capture_count=3))
    scenario.add(LbistEntry(5, patterns=6, length=4, interval_log=1, sig_base=4, capture_first=0, capture_count=1))
    return scenario


def bad_images(scenario):
    """(name, image, cause and failing record index the specification gives) of every case."""
    tables = scenario.table_records()
    tests = [image.test_record(index, entry.desc()) for index, entry in enumerate(scenario.entries)]
    good = scenario.image()
    position = len(tables) - 1
    assert image.record_fields(tables[position])["type"] == rec.RECORD_CAPTURE_TABLE
    others = tables[:position]
    capture = tables[position]
    zero = list(TABLE)
    zero[6] = rec.CaptureProc(0)
    no_speed = LbistEntry(7, patterns=4, length=4, interval_log=1, sig_base=8, capture_first=1, capture_count=1)
    past_end = LbistEntry(7, patterns=4, length=4, interval_log=1, sig_base=8, at_speed=True, capture_first=6,
                          capture_count=2)
    head = scenario.header
    return [
        ("capture table CRC", image.corrupt_crc(good, position), rec.BOOT_CAUSE_RECORD_CRC, position),
        ("zero mask", image.build_image(head, others + [image.capture_table_record(zero)] + tests), rec.BOOT_CAUSE_RANGE,
         position),
        ("capture table after a test record", image.build_image(head, others + tests[:1] + [capture] + tests[1:]),
         rec.BOOT_CAUSE_RANGE, position + 1),
        ("two capture table records", image.build_image(head, others + [capture, capture] + tests), rec.BOOT_CAUSE_RANGE,
         position + 1),
        ("launch-on-shift without at speed",
         image.build_image(head, tables + tests + [image.test_record(2, no_speed.desc())]), rec.BOOT_CAUSE_RANGE,
         len(tables) + len(tests)),
        ("entries past the table", image.build_image(head, tables + tests + [image.test_record(2, past_end.desc())]),
         rec.BOOT_CAUSE_RANGE, len(tables) + len(tests)),
    ]


async def capture_registers(bench):
    return {address: await bench.apb.read(address) for address in (rec.REG_CAPTURE_TABLE0, rec.REG_CAPTURE_TABLE1)}


def register_problems(name, seen, want):
    return [f"{name}: {address:#05x} reads {seen[address]:#010x}, model {want[address]:#010x}"
            for address in want if seen[address] != want[address]]


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def capture_table_records(dut):
    """The capture table reads back through CAPTURE_TABLE0 and CAPTURE_TABLE1 after a good
    image and holds its reset values without a capture table record. A capture table record
    with a wrong CRC or a zero mask, one after a test record, a second one, a test that is not
    at speed but uses a launch-on-shift entry, and a test whose entries run past the table each
    select the built-in schedule with the boot-fallback fault and the boot status the model
    gives, the table keeps what was loaded before the failing record, and the stored LBISTs
    never run."""
    bench = Bench(dut, seed=71)
    scenario = table_scenario()
    good = scenario.image()
    boot = scenario.boot(good)
    assert boot.valid and boot.bypass, "the model rejects the good image"
    assert boot.capture_table == TABLE, "the model does not load the capture table"

    scenario.configure(bench)
    bootcheck.configure_fallback_memories(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    status = await offline.wait_boot(bench, 20_000)
    problems = []
    if rec.BOOT_STATUS_LAYOUT.pack(**status) != boot.boot_status():
        problems.append(f"good image: BOOT_STATUS {status}")
    problems += register_problems("good image", await capture_registers(bench), boot.capture_registers())

    plain = Scenario(bypass=1)
    plain.entries = scenario.entries
    data = image.build_image(plain.header, [unit for unit in plain.table_records()]
                             + [image.test_record(index, entry.desc()) for index, entry in enumerate(plain.entries)])
    plain_boot = image.boot(data)
    assert plain_boot.valid and plain_boot.capture_table == rec.CAPTURE_TABLE_RESET
    problems += await bootcheck.boot_case(bench, "no capture table record", data, plain_boot)
    want = {rec.REG_CAPTURE_TABLE0: rec.REGISTER_RESET[rec.REG_CAPTURE_TABLE0],
            rec.REG_CAPTURE_TABLE1: rec.REGISTER_RESET[rec.REG_CAPTURE_TABLE1]}
    assert plain_boot.capture_registers() == want
    problems += register_problems("no capture table record", await capture_registers(bench), want)

    for name, data, cause, index in bad_images(scenario):
        boot = image.boot(data)
        if (boot.fallback, boot.cause, boot.failed_record) != (True, cause, index):
            problems.append(f"{name}: the model gives fallback {boot.fallback}, cause {boot.cause}, record "
                            f"{boot.failed_record}; the specification gives cause {cause} at record {index}")
            continue
        shifts = sum(bench.scan.shifts)
        problems += await bootcheck.boot_case(bench, name, data, boot)
        problems += register_problems(name, await capture_registers(bench), boot.capture_registers())
        await bench.until(lambda: bench.memory.first_access[0] is not None, 4_000, f"{name}: fallback march")
        if sum(bench.scan.shifts) != shifts:
            problems.append(f"{name}: scan shifts with the built-in schedule")
        for group in range(rec.NUM_GROUPS):
            bench.memory.first_access[group] = None
    offline.conclude(bench, problems)
