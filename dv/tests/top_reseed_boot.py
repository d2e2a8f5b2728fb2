import random

import cocotb

from env import bootcheck, offline
from env.bench import Bench
from env.scenario import LbistEntry, MbistEntry, Scenario, TraceEntry, TrimEntry
from env.seeds import SeededLbistEntry, SeedScenario
from model import image
from model import records as rec

CYCLE_NS = 2.5
MAX_SEEDS = 512
BLOCK_SEEDS = 3
BOOT_LIMIT = 80_000


def seed_values(count, seed):
    rng = random.Random(seed)
    return [rng.randrange(1, 1 << rec.PRPG_W) for _ in range(count)]


def seed_image(head, records, seed_count, blocks):
    return image.build_image(dict(head, seed_count=seed_count), records, blocks)


def block_index(seed):
    return seed // BLOCK_SEEDS


def with_reserved_bit(desc, bit):
    return desc | 1 << bit


async def boot_status_word(bench):
    return await bench.apb.read(rec.REG_BOOT_STATUS)


def spec_problems(name, boot, cause, index):
    """The model's verdict against the cause and index that the specification gives."""
    if cause == rec.BOOT_CAUSE_NONE:
        if not boot.valid:
            return [f"{name}: the model rejects this image with cause {boot.cause} at {boot.failed_record}"]
        return []
    if (boot.cause, boot.failed_record) != (cause, index):
        return [f"{name}: the model gives cause {boot.cause} at {boot.failed_record}, the specification gives "
                f"cause {cause} at {index}"]
    return []


async def run_case(bench, name, data, cause, index):
    """Boot an image after a core reset and check it against the model and the specification."""
    boot = image.boot(data)
    problems = spec_problems(name, boot, cause, index)
    if problems:
        return problems
    shifts = sum(bench.scan.shifts)
    start = bench.cycle
    problems += await bootcheck.boot_case(bench, name, data, boot, limit=BOOT_LIMIT)

    # cause and index as the register map places them
    word = await boot_status_word(bench)
    seen = (word >> 4 & 0xF, word >> 8 & 0xFF, word >> 2 & 1)
    want = (cause, index, int(cause != rec.BOOT_CAUSE_NONE))
    if seen != want:
        problems.append(f"{name}: BOOT_STATUS {word:#010x} gives cause, index and fallback {seen}, expected {want}")

    # the built-in schedule marches and never shifts
    if boot.fallback and seen[2]:
        if not await marching(bench, start + 8):
            problems.append(f"{name}: no march of group 0 after the fallback")
        if sum(bench.scan.shifts) != shifts:
            problems.append(f"{name}: scan shifts with the built-in schedule")
    return problems


async def marching(bench, since, limit=4_000):
    for _ in range(0, limit, 16):
        if (bench.memory.last_access[0] or 0) > since:
            return True
        await bench.cycles(16)
    return False


async def run_cases(bench, cases):
    problems = []
    for name, data, cause, index in cases:
        problems += await run_case(bench, name, data, cause, index)
    bench.log.info("%d images checked", len(cases))
    return problems


async def power_on_with(bench, scenario, data):
    scenario.configure(bench, data)
    bootcheck.configure_fallback_memories(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await offline.wait_boot(bench, BOOT_LIMIT)


def table_scenario(seeds):
    """A bypass image whose one LBIST uses every seed of the table."""
    scenario = SeedScenario(seeds=seeds, bypass=1)
    scenario.add(SeededLbistEntry(2, patterns=8, length=4, interval_log=3, sig_base=0, seed_base=0,
                                  seed_count=len(seeds), seed_period_log=1))
    scenario.add(MbistEntry(4, last_macro=1, address_bits=5, column_bits=1))
    return scenario


def block_cases(scenario, seeds):
    """(name, image, cause, index) of every seed block fault."""
    head = scenario.header
    records = scenario.records()
    count = len(seeds)
    last = block_index(count - 1)
    good = image.seed_blocks(seeds)
    signature = image.signature_record(10, [1, 2, 3])
    test = image.test_record(130, scenario.entries[1].desc())

    def changed(**replace):
        blocks = list(good)
        for position, unit in replace.items():
            blocks[int(position[1:])] = unit
        return seed_image(head, records, count, blocks)

    def block(index, first=None, values=None, **kwargs):
        first = BLOCK_SEEDS * index if first is None else first
        return image.seed_block_record(index, values if values is not None else seeds[first:first + BLOCK_SEEDS],
                                       **kwargs)

    swapped = list(good)
    swapped[3], swapped[4] = swapped[4], swapped[3]
    swapped_high = list(good)
    swapped_high[128], swapped_high[129] = swapped_high[129], swapped_high[128]
    return [
        ("crc of block 0", changed(b0=image.flip_bit(good[0], 224)), rec.BOOT_CAUSE_SEED_CRC, 0),
        ("crc of block 150", changed(b150=image.flip_bit(good[150], 224)), rec.BOOT_CAUSE_SEED_CRC, 150),
        ("crc of the last block", changed(**{f"b{last}": image.flip_bit(good[last], 231)}), rec.BOOT_CAUSE_SEED_CRC,
         last),
        ("payload bit of block 60", changed(b60=image.flip_bit(good[60], 100)), rec.BOOT_CAUSE_SEED_CRC, 60),
        ("zero seed in block 5", changed(b5=block(5, values=[seeds[15], 0, seeds[17]])), rec.BOOT_CAUSE_SEED_FIELD,
         5),
        ("zero seed in block 140", changed(b140=block(140, values=[seeds[420], seeds[421], 0])),
         rec.BOOT_CAUSE_SEED_FIELD, 140),
        ("zero seed in the last block", changed(**{f"b{last}": block(last, values=[seeds[3 * last], 0])}),
         rec.BOOT_CAUSE_SEED_FIELD, last),
        ("blocks 3 and 4 swapped", seed_image(head, records, count, swapped), rec.BOOT_CAUSE_SEED_ORDER, 3),
        ("blocks 128 and 129 swapped", seed_image(head, records, count, swapped_high), rec.BOOT_CAUSE_SEED_ORDER,
         128),
        ("block 4 repeated", changed(b5=good[4]), rec.BOOT_CAUSE_SEED_ORDER, 5),
        ("index 4 with the seeds of block 5", changed(b5=block(4, first=15)), rec.BOOT_CAUSE_SEED_ORDER, 5),
        ("block 160 with index 32", changed(b160=block(32, first=480)), rec.BOOT_CAUSE_SEED_ORDER, 160),
        ("count 2 in block 7", changed(b7=block(7, count=2)), rec.BOOT_CAUSE_SEED_FIELD, 7),
        ("count 0 in block 7", changed(b7=block(7, count=0)), rec.BOOT_CAUSE_SEED_FIELD, 7),
        ("count 4 in block 133", changed(b133=block(133, count=4)), rec.BOOT_CAUSE_SEED_FIELD, 133),
        ("count 3 in the last block",
         changed(**{f"b{last}": block(last, values=seeds[3 * last:] + [0x5A5A_5A5A_5A5A_5A5A], count=3)}),
         rec.BOOT_CAUSE_SEED_FIELD, last),
        ("count 1 in the last block", changed(**{f"b{last}": block(last, values=seeds[3 * last:], count=1)}),
         rec.BOOT_CAUSE_SEED_FIELD, last),
        ("signature record at block 10", changed(b10=signature), rec.BOOT_CAUSE_SEED_ORDER, 10),
        ("test record at block 130", changed(b130=test), rec.BOOT_CAUSE_SEED_ORDER, 130),
        ("type checked before the seeds",
         changed(b20=image.record(rec.RECORD_SIGNATURES, 20, 3, seeds[61] << 64)), rec.BOOT_CAUSE_SEED_ORDER, 20),
        ("index checked before the seeds", changed(b21=block(22, values=[0, 0, 0])), rec.BOOT_CAUSE_SEED_ORDER, 21),
        ("crc checked before the type", changed(b30=image.flip_bit(signature, 225)), rec.BOOT_CAUSE_SEED_CRC, 30),
        ("last block missing", seed_image(head, records, count, good[:last]), rec.BOOT_CAUSE_SEED_CRC, last),
    ]


@cocotb.test(timeout_time=6_000_000 * CYCLE_NS, timeout_unit="ns")
async def seed_block_faults(dut):
    """Every seed block fault selects the built-in schedule with the boot-fallback fault, and
    BOOT_STATUS names its own cause and the block index counted from the first block, also
    above 127 (LR-5). Checks run CRC first, then type and index, then count and seeds."""
    bench = Bench(dut, seed=141)
    bench.unmeasured_counter_clocks()
    seeds = seed_values(MAX_SEEDS, 141)
    scenario = table_scenario(seeds)
    good = seed_image(scenario.header, scenario.records(), len(seeds), image.seed_blocks(seeds))
    boot = image.boot(good)
    assert boot.valid and boot.bypass, f"the model rejects the good image with cause {boot.cause}"
    assert list(boot.seeds[:len(seeds)]) == seeds, "the model loads other seeds than the table holds"

    await power_on_with(bench, scenario, good)
    problems = await run_case(bench, "good image", good, rec.BOOT_CAUSE_NONE, 0)
    problems += await run_cases(bench, block_cases(scenario, seeds))
    offline.conclude(bench, problems)


def reserved_scenario(lbist_desc=None, mbist_desc=None, trim_desc=None, trace_desc=None):
    """A bypass image with one test of each kind; a given descriptor replaces that test's own."""
    scenario = Scenario(bypass=1)
    scenario.trim_table = [7] * rec.TRIM_TABLE_ENTRIES
    scenario.add(LbistEntry(2, patterns=8, length=4, interval_log=2, sig_base=0))
    scenario.add(MbistEntry(4, last_macro=1, address_bits=5, column_bits=1))
    scenario.add(TrimEntry(target_count=1000))
    scenario.add(TraceEntry(samples=3))
    descs = [entry.desc() for entry in scenario.entries]
    for position, desc in enumerate((lbist_desc, mbist_desc, trim_desc, trace_desc)):
        if desc is not None:
            descs[position] = desc
    tables = scenario.table_records()
    records = tables + [image.test_record(i, desc) for i, desc in enumerate(descs)]
    return scenario, records, len(tables)


def range_cases():
    """Seed ranges of a test, reserved descriptor bits of every kind (LR-2),
    and a seed block among the records."""
    seeds = seed_values(300, 142)
    blocks = image.seed_blocks(seeds)
    cases = []

    # seeds past the loaded count
    entry = SeededLbistEntry(2, patterns=8, length=4, interval_log=2, seed_base=290, seed_count=11,
                             seed_period_log=1)
    scenario, records, first_test = reserved_scenario(lbist_desc=entry.desc())
    cases.append(("base plus count one past the table", seed_image(scenario.header, records, 300, blocks),
                  rec.BOOT_CAUSE_RANGE, first_test))
    entry = SeededLbistEntry(2, patterns=8, length=4, interval_log=2, seed_base=0, seed_count=1,
                             seed_period_log=1)
    scenario, records, first_test = reserved_scenario(lbist_desc=entry.desc())
    cases.append(("seeds without a seed table", seed_image(scenario.header, records, 0, []), rec.BOOT_CAUSE_RANGE,
                  first_test))

    # one reserved bit in a test of another kind
    plain = [entry.desc() for entry in reserved_scenario()[0].entries]
    arguments = {rec.KIND_MBIST: "mbist_desc", rec.KIND_TRIM: "trim_desc", rec.KIND_TRACE: "trace_desc"}
    for kind, bits in ((rec.KIND_MBIST, (40, 48, 49, 58, 59, 63)), (rec.KIND_TRIM, (40, 52, 62)),
                       (rec.KIND_TRACE, (44, 57, 63))):
        for bit in bits:
            scenario, records, first_test = reserved_scenario(**{arguments[kind]: with_reserved_bit(plain[kind], bit)})
            cases.append((f"{rec.KIND_NAMES[kind]} with bit {bit}", seed_image(scenario.header, records, 300, blocks),
                          rec.BOOT_CAUSE_RANGE, first_test + kind))
    for entry in (LbistEntry(2, patterns=8, length=4, interval_log=2),
                  SeededLbistEntry(2, patterns=8, length=4, interval_log=2, seed_base=10, seed_count=5,
                                   seed_period_log=1)):
        scenario, records, first_test = reserved_scenario(lbist_desc=with_reserved_bit(entry.desc(), 63))
        name = "lbist with bit 63" + (" and seeds" if isinstance(entry, SeededLbistEntry) else "")
        cases.append((name, seed_image(scenario.header, records, 300, blocks), rec.BOOT_CAUSE_RANGE, first_test))

    # a seed block inside record_count
    scenario, records, first_test = reserved_scenario()
    inside = records[:1] + [blocks[0]] + records[1:]
    cases.append(("seed block among the records", seed_image(scenario.header, inside, 300, blocks),
                  rec.BOOT_CAUSE_RECORD_TYPE, 1))
    inside = [blocks[0]] + records
    cases.append(("seed block as the first record without a table", seed_image(scenario.header, inside, 0, []),
                  rec.BOOT_CAUSE_RECORD_TYPE, 0))
    inside = records + [image.seed_block_record(0, seeds[0:3])]
    cases.append(("seed block as the last record", seed_image(scenario.header, inside, 300, blocks),
                  rec.BOOT_CAUSE_RECORD_TYPE, len(records)))
    return cases


@cocotb.test(timeout_time=4_000_000 * CYCLE_NS, timeout_unit="ns")
async def seed_ranges_and_reserved_bits(dut):
    """A test whose seeds run one past the table or use a missing table, one bit of [63:40] in
    an MBIST, trim or trace test, bit 63 of an LBIST (LR-2) and a seed block among the records
    each select the built-in schedule with the cause and index that the specification gives."""
    bench = Bench(dut, seed=142)
    bench.unmeasured_counter_clocks()
    seeds = seed_values(300, 142)
    scenario, records, _ = reserved_scenario()
    good = seed_image(scenario.header, records, len(seeds), image.seed_blocks(seeds))
    await power_on_with(bench, scenario, good)
    problems = await run_case(bench, "good image", good, rec.BOOT_CAUSE_NONE, 0)
    problems += await run_cases(bench, range_cases())
    offline.conclude(bench, problems)


def limit_cases():
    """(name, image, cause, index) of every new field at its limit and one past it."""
    full = seed_values(MAX_SEEDS, 144)
    full_blocks = image.seed_blocks(full)
    ten = seed_values(10, 145)
    cases = []

    def lbist_image(name, cause, seeds, blocks=None, **fields):
        entry = SeededLbistEntry(3, **fields)
        scenario, records, first_test = reserved_scenario(lbist_desc=entry.desc())
        data = seed_image(scenario.header, records, len(seeds), image.seed_blocks(seeds) if blocks is None else blocks)
        cases.append((name, data, cause, first_test if cause else 0))

    ok, bad = rec.BOOT_CAUSE_NONE, rec.BOOT_CAUSE_RANGE
    short = {"patterns": 8, "length": 4, "interval_log": 3, "sig_base": 0}

    # seed count and base
    lbist_image("S 512", ok, full, full_blocks, **short, seed_count=512, seed_period_log=1)
    lbist_image("S 513", bad, full, full_blocks, **short, seed_count=513, seed_period_log=1)
    lbist_image("base 511 and S 1 at the count", ok, full, full_blocks, **short, seed_base=511, seed_count=1,
                seed_period_log=1)
    lbist_image("base 1 and S 512", bad, full, full_blocks, **short, seed_base=1, seed_count=512, seed_period_log=1)
    lbist_image("base plus S equal to a count of 10", ok, ten, **short, seed_base=7, seed_count=3, seed_period_log=1)
    lbist_image("base plus S one past a count of 10", bad, ten, **short, seed_base=8, seed_count=3,
                seed_period_log=1)
    lbist_image("base 511 past a count of 511", bad, full[:511], **short, seed_base=511, seed_count=1,
                seed_period_log=1)

    # patterns per seed
    lbist_image("P 256", ok, ten, **short, seed_count=2, seed_period_log=8)
    lbist_image("P 512", bad, ten, **short, seed_count=2, seed_period_log=9)
    lbist_image("P log 15", bad, ten, **short, seed_count=2, seed_period_log=15)

    # P times L and N times L
    lbist_image("P L 8 and N L 8 at L 1", ok, ten, patterns=8, length=1, interval_log=3, seed_count=4,
                seed_period_log=3)
    lbist_image("P L 8 and N L 8 at L 8", ok, ten, patterns=1, length=8, interval_log=0, seed_count=4,
                seed_period_log=0)
    lbist_image("P L 4 at L 1", bad, ten, patterns=8, length=1, interval_log=3, seed_count=4, seed_period_log=2)
    lbist_image("P L 7", bad, ten, patterns=2, length=7, interval_log=1, seed_count=4, seed_period_log=0)
    lbist_image("N L 7 at L 1", bad, ten, patterns=7, length=1, interval_log=3, seed_count=4, seed_period_log=3)
    lbist_image("N L 7", bad, ten, patterns=1, length=7, interval_log=1, seed_count=4, seed_period_log=1)

    # S of 0 leaves the other seed fields and N L unchecked
    lbist_image("S 0 with base 511, P log 15 and N L 1", ok, [], patterns=1, length=1, interval_log=3, seed_base=511,
                seed_count=0, seed_period_log=15)

    # T and the signature range
    top = rec.MAX_PATTERNS
    lbist_image("T 2^20", ok, ten, patterns=top - 4 * 256, length=1, interval_log=20, sig_base=0, seed_count=4,
                seed_period_log=8)
    lbist_image("T 2^20 + 1", bad, ten, patterns=top - 4 * 256 + 1, length=1, interval_log=20, sig_base=0,
                seed_count=4, seed_period_log=8)
    lbist_image("N 2^20 and one seed", bad, ten, patterns=top, length=8, interval_log=20, sig_base=0, seed_count=1,
                seed_period_log=0)
    lbist_image("T 2^20 with the last signature", ok, ten, patterns=top - 4 * 256, length=1, interval_log=20,
                sig_base=255, seed_count=4, seed_period_log=8)
    lbist_image("signatures end at 256", ok, ten, patterns=8, length=2, interval_log=2, sig_base=251, seed_count=3,
                seed_period_log=2)
    lbist_image("signatures end at 257", bad, ten, patterns=8, length=2, interval_log=2, sig_base=252, seed_count=3,
                seed_period_log=2)
    lbist_image("partial interval ends at 256", ok, ten, patterns=9, length=2, interval_log=2, sig_base=250,
                seed_count=3, seed_period_log=2)
    lbist_image("partial interval ends at 257", bad, ten, patterns=9, length=2, interval_log=2, sig_base=251,
                seed_count=3, seed_period_log=2)

    # header seed count and block counts
    scenario, records, _ = reserved_scenario()
    cases.append(("header seed count 512", seed_image(scenario.header, records, 512, full_blocks), ok, 0))
    cases.append(("header seed count 513", seed_image(scenario.header, records, 513, full_blocks),
                  rec.BOOT_CAUSE_HEADER_FIELD, 0))
    cases.append(("header seed count 0xFFFF", seed_image(scenario.header, records, 0xFFFF, full_blocks),
                  rec.BOOT_CAUSE_HEADER_FIELD, 0))
    cases.append(("last block of one seed", seed_image(scenario.header, records, 511, image.seed_blocks(full[:511])),
                  ok, 0))
    spare = image.seed_block_record(170, full[510:512] + [0xA5A5_A5A5_A5A5_A5A5], count=2)
    cases.append(("unused slot of the last block set", seed_image(scenario.header, records, 512,
                                                                   full_blocks[:170] + [spare]), ok, 0))
    reserved = image.record(rec.RECORD_SEED_BLOCK, 0, 3, image.record_fields(full_blocks[0])["payload"], reserved=0xC3)
    cases.append(("reserved byte of a block set", seed_image(scenario.header, records, 512,
                                                              [reserved] + full_blocks[1:]), ok, 0))
    beyond = full_blocks[:1] + [image.flip_bit(full_blocks[1], 224)]
    cases.append(("bad unit past the header seed count", seed_image(scenario.header, records, 3, beyond), ok, 0))
    return cases


@cocotb.test(timeout_time=8_000_000 * CYCLE_NS, timeout_unit="ns")
async def seed_field_limits(dut):
    """Every new field at its limit on a passing bypass image, and one past each limit
    selecting the built-in schedule: S of 512 in 171 blocks, base plus S at the count, P of 256,
    P times L and N times L of 8, T of 2^20 and signatures ending at address 255."""
    bench = Bench(dut, seed=143)
    bench.unmeasured_counter_clocks()
    scenario, records, _ = reserved_scenario()
    good = seed_image(scenario.header, records, 0, [])
    await power_on_with(bench, scenario, good)
    problems = await run_cases(bench, limit_cases())
    offline.conclude(bench, problems)


def run_scenario(seeds, shapes):
    scenario = SeedScenario(rec.DEFAULT_BUILD, seeds=seeds)
    for shape in shapes:
        shape = dict(shape)
        scenario.add(SeededLbistEntry(shape.pop("partition"), seed=0x0F0F_1234_5678_9ABC + len(scenario.entries),
                                      **shape))
    return scenario


def reseed_image(scenario, seeds):
    return seed_image(scenario.header, scenario.records(), len(seeds), image.seed_blocks(seeds))


async def run_passing(dut, seed, shapes):
    """Boot an image of short reseeded LBISTs and check the session against the model."""
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    # capture-done at once, to shorten the 520 patterns of the full table
    bench.scan.cap_delay = [(0, 0)] * rec.NUM_PARTITIONS
    seeds = seed_values(MAX_SEEDS, seed)
    scenario = run_scenario(seeds, shapes)
    data = reseed_image(scenario, seeds)
    boot = scenario.boot(data)
    assert boot.valid, f"the model rejects the image with cause {boot.cause} at {boot.failed_record}"
    expected = scenario.expected(bench)
    assert all(record.status == rec.STATUS_PASS for record in expected.values())

    await offline.start(bench, scenario, data=data)
    await offline.wait_boot(bench, BOOT_LIMIT)
    await offline.wait_idle(bench, 200_000)
    _, problems = await offline.finish_session(bench, scenario, expected, boot=boot)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def reseeded_tests_at_limits(dut):
    """Short LBISTs at the limits pass with the records, MISR values and boot status that the
    model gives: every seed of a full table, P of 256, P times L and N times L of 8 at L = 1
    and L = 8, base plus S at the count and signatures ending at address 255. Every one of the
    512 seeds must reach the seed RAM."""
    await run_passing(dut, 144, [
        dict(partition=0, patterns=8, length=8, interval_log=2, sig_base=0, seed_base=0, seed_count=512,
             seed_period_log=0),
        dict(partition=1, patterns=8, length=1, interval_log=3, sig_base=130, seed_base=100, seed_count=2,
             seed_period_log=8),
        dict(partition=2, patterns=8, length=1, interval_log=3, sig_base=195, seed_base=507, seed_count=5,
             seed_period_log=3),
        dict(partition=3, patterns=1, length=8, interval_log=0, sig_base=201, seed_base=20, seed_count=3,
             seed_period_log=0),
        dict(partition=4, patterns=8, length=2, interval_log=2, sig_base=251, seed_base=40, seed_count=3,
             seed_period_log=2),
    ])


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def unused_seed_fields(dut):
    """With S = 0 a seed base of 511, a patterns-per-seed field of 15 and N times L of 1 are
    not checked, and the test runs its N patterns alone."""
    await run_passing(dut, 146, [
        dict(partition=5, patterns=1, length=1, interval_log=3, sig_base=0, seed_base=511, seed_count=0,
             seed_period_log=15),
    ])


async def next_burst(bench, predicate, limit, what):
    """Cycle and address of the next accepted read burst whose address satisfies predicate."""
    dut = bench.dut
    found = []

    def accepted():
        if bench.core_in_reset or not (int(dut.o_arvalid.value) and int(dut.i_arready.value)):
            return False
        address = dut.o_araddr.value.to_unsigned()
        if predicate(address):
            found.append((bench.cycle, address))
            return True
        return False

    await bench.until(accepted, limit, what)
    return found[0]


async def reset_in_seed_fetch(dut, seed, block):
    """Core reset once a burst at or past seed block `block` is accepted, with other seeds in
    the flash for the second boot."""
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    first = seed_values(MAX_SEEDS, seed)
    second = seed_values(MAX_SEEDS, seed + 1)
    shapes = [dict(partition=6 + position, patterns=8, length=8, interval_log=3, sig_base=23 * position,
                   seed_base=base, seed_count=count, seed_period_log=0)
              for position, (base, count) in enumerate(((0, 171), (171, 171), (342, 170)))]
    scenario = run_scenario(first, shapes)
    again = run_scenario(second, shapes)
    data = reseed_image(again, second)
    boot = again.boot(data)
    assert boot.valid, f"the model rejects the image with cause {boot.cause} at {boot.failed_record}"
    expected = again.expected(bench)
    table_start = image.unit_offset(len(scenario.records()))
    target = table_start + block * image.UNIT_BYTES

    await offline.start(bench, scenario, data=reseed_image(scenario, first))
    problems = []
    _, address = await next_burst(bench, lambda value: value >= target, 40_000, "seed block fetch")
    status = rec.BOOT_STATUS_LAYOUT.unpack(await boot_status_word(bench))
    if status["done"]:
        problems.append(f"boot done before the reset at seed block address {address:#x}: {status}")
    bench.log.info("core reset at cycle %d after seed block %d was requested", bench.cycle,
                   (address - table_start) // image.UNIT_BYTES)
    bench.flash.load(data)
    await bench.core_reset(4)
    released = bench.cycle

    cycle, address = await next_burst(bench, lambda value: True, 2_000, "header fetch after the reset")
    bench.log.info("first burst %d cycles after the reset, at %#x", cycle - released, address)
    if address != 0:
        problems.append(f"the first burst after the reset reads {address:#x}, not the header")
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await offline.wait_boot(bench, BOOT_LIMIT)
    await offline.wait_idle(bench, 200_000)
    _, found = await offline.finish_session(bench, again, expected, boot=boot)
    offline.conclude(bench, problems + found)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_in_seed_fetch(dut):
    """A core reset while the seed blocks are fetched and written, then a good boot that starts
    from the header in the first cycles after the reset ends. The flash holds other seeds for
    the second boot, so three LBISTs that together use every seed pass only if each seed RAM
    word was written again."""
    await reset_in_seed_fetch(dut, 147, 80)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_at_last_seed_block(dut):
    """The same with the reset in the burst that holds the last seed block, when the boot is
    about to end."""
    await reset_in_seed_fetch(dut, 149, rec.SEED_BLOCKS - 4)
