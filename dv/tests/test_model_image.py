import random
import zlib

import pytest

from model import bira, image
from model import records as rec
from model import march
from model.march import MARCH_C_MINUS_CODE


def bitwise_crc32(data):
    # reflected CRC-32 one bit at a time, as the boot unit folds it per beat
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def lbist_desc(**fields):
    values = dict(target=2, offline=1, weight=3, watchdog=10, seed=0x1234, patterns=100, chain_length=16,
                  interval_log=4, sig_base=0)
    values.update(fields)
    return rec.pack_desc(rec.KIND_LBIST, **values)


def mbist_desc(**fields):
    values = dict(target=1, offline=1, weight=2, watchdog=10, builtin=1, first_macro=0, last_macro=3,
                  address_bits=6, column_bits=2, data_width=144, read_latency=2)
    values.update(fields)
    return rec.pack_desc(rec.KIND_MBIST, **values)


def trim_desc(**fields):
    values = dict(offline=1, weight=1, watchdog=10, target_count=1024, window=1024, reciprocal=4096, tolerance=5)
    values.update(fields)
    return rec.pack_desc(rec.KIND_TRIM, **values)


def trace_desc(**fields):
    values = dict(offline=1, weight=1, watchdog=10, window=1024, samples=3, osc_high=100, pll_high=100)
    values.update(fields)
    return rec.pack_desc(rec.KIND_TRACE, **values)


def full_image(**head):
    records = [
        image.test_record(0, lbist_desc()),
        image.test_record(1, mbist_desc()),
        image.test_record(2, trim_desc(offline=0, online=1)),
        image.test_record(3, trace_desc()),
        *image.signature_records(0, list(range(1, 8))),
        *image.microcode_records(4, MARCH_C_MINUS_CODE),
        image.xmask_record(3, 1 << 127 | 5),
        image.range_record(2, [rec.pack_range(0, 10, 7, 3), rec.pack_range(5, 5, 0, 15), 0]),
        image.trim_table_record(list(range(16)) * 2),
    ]
    values = dict(budget=40, reset_policy=0x12345678, lock_timeout=7, clksel_timeout=8, quiesce_debounce=9,
                  quiesce_timeout=10)
    values.update(head)
    return image.build_image(values, records)


def test_unit_crcs_match_zlib_and_bitwise():
    data = full_image()
    assert len(data) % 32 == 0
    for offset in range(0, len(data), 32):
        unit = data[offset : offset + 32]
        stored = int.from_bytes(unit[28:32], "little")
        assert stored == zlib.crc32(unit[:28])
        assert stored == bitwise_crc32(unit[:28])


def test_fuse_word_crc():
    rng = random.Random(3)
    for _ in range(50):
        word = image.fuse_word(rng.randrange(256), [rng.randrange(4096)], [rng.randrange(144), rng.randrange(144)])
        body = (word & ((1 << 96) - 1)).to_bytes(12, "little")
        assert word >> 96 == zlib.crc32(body) == bitwise_crc32(body)
        assert rec.repair_crc_ok(word)
        assert not rec.repair_crc_ok(image.corrupt_fuse_crc(word))


def test_fuse_load():
    good = image.fuse_word(17, [5], [9])
    bad = image.corrupt_fuse_crc(image.fuse_word(18, [6], []))
    fuses = bira.load_fuses([good, bad])
    repairs, corrupt = fuses.repairs, fuses.corrupt
    assert corrupt == 1
    assert sorted(repairs) == [17]
    assert repairs[17].rows == [5, None] and repairs[17].columns == [9, None, None, None]


def test_good_image_loads_every_table():
    result = image.boot(full_image())
    assert result.valid and not result.fallback and not result.bypass
    assert result.boot_status() == rec.BOOT_STATUS_LAYOUT.pack(done=1, valid=1, entries=4)
    assert result.offline_entries() == [0, 1, 3]
    assert result.online_entries(rec.ONLINE_TARGET_CLOCK) == [2]
    assert result.signatures == {i: i + 1 for i in range(7)}
    assert [result.microcode[4 + i] for i in range(6)] == MARCH_C_MINUS_CODE
    assert result.xmasks == {3: 1 << 127 | 5}
    assert rec.unpack_range(result.range_masks[2])["chain"] == 7
    assert rec.unpack_range(result.range_masks[3])["partition"] == 15
    assert result.range_masks[4] == 0
    assert result.trim_table[17] == 1
    assert result.config["budget"] == 40 and result.config["reset_policy"] == 0x12345678


def test_boot_config_of_a_valid_image():
    result = image.boot(full_image())
    assert rec.unpack_boot_config(result.boot_config()) == (
        {"budget": 40, "reset_policy": 0x12345678, "lock_timeout": 7, "clksel_timeout": 8, "quiesce_debounce": 9,
         "quiesce_timeout": 10}, rec.DUMP_CONFIG_RESET)
    records = [image.dump_buffer_record(0x4000, 0x8000, 1 << 20, 0x20), image.test_record(0, lbist_desc())]
    result = image.boot(image.build_image({"budget": 5}, records))
    config, dump = rec.unpack_boot_config(result.boot_config())
    assert config == result.config and config["budget"] == 5 and config["clksel_timeout"] == 0x0100
    assert dump == {"base": 0x4000, "size": 0x8000, "limit": 1 << 20, "timeout": 0x20}


def expect(data, cause, index, build=rec.DEFAULT_BUILD, **strikes):
    result = image.boot(data, build, **strikes)
    assert (result.cause, result.failed_record) == (cause, index)
    assert result.fallback
    assert result.schedule == image.builtin_schedule(build)
    assert result.config == image.RESET_CONFIG
    status = rec.BOOT_STATUS_LAYOUT.unpack(result.boot_status())
    assert status["fallback"] and not status["valid"] and status["cause"] == cause
    return result


def test_header_checks():
    data = full_image()
    expect(image.corrupt_crc(data, -1), rec.BOOT_CAUSE_HEADER_CRC, 0)
    expect(image.set_field(data, -1, "header", "magic", 0x4D425355), rec.BOOT_CAUSE_HEADER_FIELD, 0)
    expect(image.set_field(data, -1, "header", "record_count", 129), rec.BOOT_CAUSE_HEADER_FIELD, 0)
    expect(data, rec.BOOT_CAUSE_AXI_ERROR, 0, axi_error_unit=5)
    expect(data, rec.BOOT_CAUSE_WATCHDOG, 0, watchdog_unit=-1)


def test_record_checks_in_arrival_order():
    data = full_image()
    expect(image.corrupt_crc(data, 6), rec.BOOT_CAUSE_RECORD_CRC, 6)
    expect(image.set_field(data, 8, "record", "type", 0x07), rec.BOOT_CAUSE_RECORD_TYPE, 8)
    # a CRC error comes before the type error of a later record, and before its own type error
    both = image.corrupt_crc(image.set_field(data, 8, "record", "type", 0), 8)
    expect(both, rec.BOOT_CAUSE_RECORD_CRC, 8)
    earlier = image.set_field(image.set_field(data, 9, "record", "type", 0), 3, "record", "type", 0x10)
    expect(earlier, rec.BOOT_CAUSE_RECORD_TYPE, 3)


RANGE_CASES = [
    (0, "watchdog", 0),
    (0, "offline", 0),
    (0, "seed", 0),
    (0, "patterns", 0),
    (0, "patterns", (1 << 20) + 1),
    (0, "chain_length", 0),
    (0, "chain_length", 513),
    (0, "interval_log", 21),
    (1, "first_macro", 4),
    (1, "address_bits", 0),
    (1, "address_bits", 13),
    (1, "column_bits", 7),
    (1, "data_width", 0),
    (1, "data_width", 145),
    (1, "read_latency", 0),
    (2, "target_count", 0),
    (2, "window", 255),
    (2, "window", 65537),
    (3, "samples", 2),
    (3, "osc_low", 101),
    (3, "pll_low", 101),
]


@pytest.mark.parametrize("index,name,value", RANGE_CASES)
def test_descriptor_range(index, name, value):
    expect(image.set_payload_field(full_image(), index, name, value), rec.BOOT_CAUSE_RANGE, index)


def test_lbist_interval_rules():
    # 2^k times L of at least 8, and every signature inside the RAM
    assert image.desc_in_range(lbist_desc(interval_log=3, chain_length=1))
    assert not image.desc_in_range(lbist_desc(interval_log=2, chain_length=1))
    assert image.desc_in_range(lbist_desc(patterns=100, interval_log=0, sig_base=156))
    assert not image.desc_in_range(lbist_desc(patterns=100, interval_log=0, sig_base=157))
    assert image.desc_in_range(lbist_desc(patterns=17, interval_log=4, sig_base=254))
    assert not image.desc_in_range(lbist_desc(patterns=17, interval_log=4, sig_base=255))


def test_table_record_ranges():
    cases = [
        image.signature_record(254, [1, 2, 3]),
        image.record(rec.RECORD_SIGNATURES, 0, 0, 0),
        image.microcode_record(30, MARCH_C_MINUS_CODE[:3]),
        image.microcode_record(29, MARCH_C_MINUS_CODE[:4]),
        image.microcode_record(0, MARCH_C_MINUS_CODE[:4], count=5),
        image.microcode_record(0, MARCH_C_MINUS_CODE[:4], count=0),
        image.record(rec.RECORD_MICROCODE, 0, 9, 0),
        image.range_record(14, [0, 0, 0]),
        image.range_record(0, [rec.pack_range(5, 4, 0, 0)]),
    ]
    for case in cases:
        data = image.build_image({}, [image.test_record(0, lbist_desc()), case])
        expect(data, rec.BOOT_CAUSE_RANGE, 1)
    # an entry marked invalid is not checked
    data = image.build_image({}, [image.range_record(0, [rec.RANGE_LAYOUT.pack(first=5, last=4)])])
    assert image.boot(data).valid


def test_microcode_record_holds_four_instructions():
    words = march.encode_program(march.TCAM_PROGRAM)
    records = image.microcode_records(3, words)
    assert len(records) == 5
    result = image.boot(image.build_image({}, records))
    assert result.valid
    assert [result.microcode[3 + i] for i in range(19)] == words
    assert march.decode_program(result.microcode, 3) == list(march.TCAM_PROGRAM)
    # the last record starts at 31 with one instruction
    assert image.boot(image.build_image({}, [image.microcode_record(28, words[:4])])).valid
    assert image.boot(image.build_image({}, [image.microcode_record(31, words[:1])])).valid


@pytest.mark.parametrize("fault", range(len(image.instruction_faults())))
@pytest.mark.parametrize("slot", range(4))
def test_microcode_instruction_rules(fault, slot):
    words = [march.encode_element(item) for item in march.REGFILE_PROGRAM[6:8] + march.TCAM_PROGRAM[13:15]]
    words[slot] = image.instruction_faults()[fault]
    assert rec.instr_rule_broken(words[slot]) is not None
    data = image.build_image({}, [image.test_record(0, lbist_desc()), image.microcode_record(8, words)])
    expect(data, rec.BOOT_CAUSE_RANGE, 1)
    # an instruction past the record's count is not checked
    if slot == 3:
        data = image.build_image({}, [image.microcode_record(8, words, count=3)])
        assert image.boot(data).valid


def test_options_of_the_reduced_build():
    reduced = rec.REDUCED_BUILD
    expect(full_image(), rec.BOOT_CAUSE_RANGE, 2, reduced)
    data = image.build_image({}, [image.test_record(0, mbist_desc(repair_enable=1))])
    expect(data, rec.BOOT_CAUSE_RANGE, 0, reduced)
    assert image.boot(data).valid
    data = image.build_image({}, [image.trim_table_record([0] * 32)])
    expect(data, rec.BOOT_CAUSE_RANGE, 0, reduced)
    assert len(image.builtin_schedule(reduced)) == 16


@pytest.mark.parametrize("address_bits,column_bits,narrow", [
    (10, 0, True),
    (10, 10, True),
    (10, 11, False),
    (11, 0, False),
    (11, 11, False),
    (12, 2, False),
])
def test_address_bits_of_the_narrow_build(address_bits, column_bits, narrow):
    desc = mbist_desc(address_bits=address_bits, column_bits=column_bits)
    data = image.build_image({}, [image.test_record(0, desc)])
    if narrow:
        assert image.boot(data, rec.NARROW_BUILD).valid
    else:
        expect(data, rec.BOOT_CAUSE_RANGE, 0, rec.NARROW_BUILD)

    # the default build takes up to 12 address bits
    assert image.boot(data).valid == (column_bits <= address_bits)


def test_random_records_of_the_narrow_build():
    rng = random.Random(5)
    widest = 0
    for _ in range(20):
        records = image.random_records(rng, rec.NARROW_BUILD, rng.randrange(1, 60))
        assert image.boot(image.build_image({}, records), rec.NARROW_BUILD).valid
        for unit in records:
            fields = image.record_fields(unit)
            if fields["type"] == rec.RECORD_TEST and rec.COMMON_LAYOUT.get(fields["payload"], "kind") == rec.KIND_MBIST:
                widest = max(widest, rec.unpack_desc(fields["payload"])["address_bits"])
        position = rng.randrange(len(records))
        records[position] = image.break_record(rng, rec.NARROW_BUILD, records[position])
        result = image.boot(image.build_image({}, records), rec.NARROW_BUILD)
        assert result.fallback and result.failed_record == position
    assert widest == rec.NARROW_BUILD.address_width


def test_offline_count():
    records = [image.test_record(i, mbist_desc(target=i % 16)) for i in range(64)]
    assert image.boot(image.build_image({}, records)).valid
    records.insert(10, image.test_record(10, mbist_desc(offline=0, online=1)))
    assert image.boot(image.build_image({}, records)).valid
    records.append(image.test_record(65, mbist_desc()))
    expect(image.build_image({}, records), rec.BOOT_CAUSE_OFFLINE_COUNT, 65)


def test_bypass_and_builtin_schedule():
    result = image.boot(full_image(bypass=1))
    assert result.bypass and result.offline_entries() == []
    schedule = image.builtin_schedule()
    assert len(schedule) == 17
    for group, desc in enumerate(schedule[:16]):
        f = rec.unpack_desc(desc)
        assert (f["kind"], f["target"], f["offline"], f["online"], f["weight"], f["watchdog"]) == (1, group, 1, 0, 1,
                                                                                                 0xFFFF)
        assert (f["builtin"], f["first_macro"], f["last_macro"], f["address_bits"], f["column_bits"]) == (1, 0, 15,
                                                                                                         12, 2)
        assert (f["fast_row"], f["background"], f["data_width"], f["read_latency"], f["repair_enable"]) == (0, 0,
                                                                                                           144, 1, 0)
    f = rec.unpack_desc(schedule[16])
    assert (f["kind"], f["window"], f["samples"], f["osc_high"], f["pll_high"]) == (3, 1024, 3, 0xFFFFF, 0xFFFFF)
    assert all(image.desc_in_range(desc) for desc in schedule)


def test_table_writes_in_record_order():
    result = image.boot(full_image())
    tables = [table for table, _, _ in result.writes]
    assert tables[:4] == ["sched"] * 4
    assert tables.count("sig") == 7 and tables.count("ucode") == 6 and tables.count("range") == 3
    assert [write for write in result.writes if write[0] == "sched"] == [
        ("sched", entry, desc) for entry, desc in enumerate(result.schedule)
    ]
    assert ("xmask", 3, 1 << 127 | 5) in result.writes
    trim_writes = [data for table, _, data in result.writes if table == "trim"]
    assert trim_writes == [rec.pack_trim_table(result.trim_table)]
    assert sum(result.record_writes, []) == result.writes
    status = result.port_status()
    assert status == {"done": 1, "valid": 1, "fallback": 0, "bypass": 0, "cause": 0, "failed_record": 0, "entries": 4}


def test_fallback_writes_follow_the_records_before_the_failure():
    data = full_image()
    good = image.boot(data)
    builtin = [("sched", entry, desc) for entry, desc in enumerate(image.builtin_schedule())]
    for unit in range(len(good.record_writes) + 1):
        result = image.boot(data, watchdog_unit=unit)
        assert result.cause == rec.BOOT_CAUSE_WATCHDOG
        assert result.writes == sum(good.record_writes[:unit], []) + builtin
        assert result.port_status()["entries"] == len(builtin)
    corrupt = image.boot(image.corrupt_crc(data, 5))
    assert corrupt.writes == sum(good.record_writes[:5], []) + builtin


def test_random_records_are_legal_and_faults_break_them():
    rng = random.Random(3)
    for build in (rec.DEFAULT_BUILD, rec.REDUCED_BUILD):
        for _ in range(20):
            records = image.random_records(rng, build, rng.randrange(1, 60))
            data = image.build_image({}, records)
            assert image.boot(data, build).valid
            position = rng.randrange(len(records))
            records[position] = image.break_record(rng, build, records[position])
            result = image.boot(image.build_image({}, records), build)
            assert result.fallback and result.failed_record == position


MIXED_TABLE = (
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0011),
    rec.CaptureProc(0b0001, True),
    rec.CaptureProc(0b0101),
    rec.CaptureProc(0b1111),
    rec.CaptureProc(0b0011, True),
    rec.CaptureProc(0b1000),
    rec.CaptureProc(0b0010),
)


def test_capture_table_record_loads_the_table():
    data = image.build_image({}, [image.capture_table_record(MIXED_TABLE), image.test_record(0, lbist_desc())])
    result = image.boot(data)
    assert result.valid and result.capture_table == MIXED_TABLE
    assert result.capture_registers() == {rec.REG_CAPTURE_TABLE0: 0x05110301, rec.REG_CAPTURE_TABLE1: 0x0208130F}
    assert image.boot(full_image()).capture_table == rec.CAPTURE_TABLE_RESET
    assert image.boot(full_image()).capture_registers() == {rec.REG_CAPTURE_TABLE0: 0x01010301,
                                                            rec.REG_CAPTURE_TABLE1: 0x01010101}

    # index, count and reserved payload bits are not checked
    noisy = image.capture_table_record(MIXED_TABLE, index=0xA5, count=0, reserved=(1 << 192) - 1)
    result = image.boot(image.build_image({}, [image.xmask_record(1, 3), noisy]))
    assert result.valid and result.capture_table == MIXED_TABLE
    assert result.writes == [("xmask", 1, 3)] and result.record_writes[1] == []


@pytest.mark.parametrize("entry", range(8))
def test_capture_table_mask_not_zero(entry):
    table = list(MIXED_TABLE)
    table[entry] = rec.CaptureProc(0, table[entry].los)
    data = image.build_image({}, [image.xmask_record(0, 1), image.capture_table_record(table)])
    result = expect(data, rec.BOOT_CAUSE_RANGE, 1)
    assert result.capture_table == rec.CAPTURE_TABLE_RESET
    assert rec.BOOT_STATUS_LAYOUT.unpack(result.boot_status())["failed_record"] == 1


def test_capture_table_record_order():
    table = image.capture_table_record(MIXED_TABLE)
    other = image.capture_table_record(rec.CAPTURE_TABLE_RESET)
    data = image.build_image({}, [image.signature_record(0, [1]), table, image.test_record(0, mbist_desc())])
    assert image.boot(data).valid

    # after a test record of any kind, and a second one, are out of range
    for test in (lbist_desc(), mbist_desc(), trim_desc(), trace_desc()):
        expect(image.build_image({}, [image.test_record(0, test), table]), rec.BOOT_CAUSE_RANGE, 1)
    expect(image.build_image({}, [table, image.xmask_record(0, 1), other]), rec.BOOT_CAUSE_RANGE, 2)
    expect(image.build_image({}, [table, table]), rec.BOOT_CAUSE_RANGE, 1)

    # the first capture table record was written before the failure
    result = image.boot(image.build_image({}, [table, image.test_record(0, mbist_desc()), other]))
    assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 2)
    assert result.capture_table == MIXED_TABLE

    # a CRC or type error of the second record comes before its range check
    expect(image.corrupt_crc(image.build_image({}, [table, table]), 1), rec.BOOT_CAUSE_RECORD_CRC, 1)


def test_capture_entries_in_range():
    def boot_one(table, **fields):
        records = [image.test_record(0, lbist_desc(**fields))]
        if table is not None:
            records.insert(0, image.capture_table_record(table))
        return image.boot(image.build_image({}, records))

    for first in range(8):
        for count in range(4):
            result = boot_one(None, capture_first=first, capture_count=count)
            assert result.valid == (first + count + 1 <= 8), (first, count)
            if not result.valid:
                assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 0)

    # entries 2 and 5 of the mixed table launch on shift
    for first in range(8):
        for count in range(4):
            used = set(range(first, first + count + 1))
            for at_speed in (0, 1):
                result = boot_one(MIXED_TABLE, capture_first=first, capture_count=count, at_speed=at_speed)
                legal = max(used) < 8 and (at_speed or not used & {2, 5})
                assert result.valid == legal, (first, count, at_speed)
                if not legal:
                    assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 1)


def test_capture_rules_of_the_boot_status():
    table = image.capture_table_record(MIXED_TABLE)
    los = image.test_record(1, lbist_desc(capture_first=2, at_speed=0))
    data = image.build_image({}, [table, image.test_record(0, mbist_desc()), los])
    result = expect(data, rec.BOOT_CAUSE_RANGE, 2)
    assert result.boot_status() == rec.BOOT_STATUS_LAYOUT.pack(done=1, fallback=1, cause=6, failed_record=2,
                                                               entries=len(image.builtin_schedule()))
    data = image.build_image({}, [table, image.test_record(0, mbist_desc()),
                                  image.test_record(1, lbist_desc(capture_first=2, at_speed=1))])
    assert image.boot(data).boot_status() == rec.BOOT_STATUS_LAYOUT.pack(done=1, valid=1, entries=2)


def test_random_images_with_capture_tables():
    rng = random.Random(11)
    seen = 0
    for _ in range(40):
        records = image.random_records(rng, rec.DEFAULT_BUILD, rng.randrange(2, 40), capture_table=True)
        table = image.image_capture_table(records)
        result = image.boot(image.build_image({}, records))
        assert result.valid and result.capture_table == table
        tests = [i for i, unit in enumerate(records) if image.record_fields(unit)["type"] == rec.RECORD_TEST]
        position = [image.record_fields(unit)["type"] for unit in records].index(rec.RECORD_CAPTURE_TABLE)
        assert position <= min(tests, default=len(records))
        for desc in result.schedule:
            fields = rec.unpack_desc(desc)
            if fields["kind"] == rec.KIND_LBIST and any(table[e].los for e in rec.capture_entries(fields)):
                assert fields["at_speed"]
                seen += 1
        broken = list(records)
        index = rng.randrange(len(records))
        broken[index] = image.break_record(rng, rec.DEFAULT_BUILD, records[index], table)
        result = image.boot(image.build_image({}, broken))
        assert result.fallback and result.failed_record == index
    assert seen > 5
    assert image.launch_faults(MIXED_TABLE) == [{"at_speed": 0, "capture_first": e, "capture_count": 0} for e in (2, 5)]


SEEDS = [0x1111_0000_0000_0001 * (i + 1) for i in range(7)]


def seeded_image(seeds=SEEDS, head=None, **fields):
    """Two records, an LBIST test on the seed table and a signature record, then the seed blocks."""
    values = dict(seed_base=0, seed_count=len(seeds), seed_period_log=0)
    values.update(fields)
    records = [image.test_record(0, lbist_desc(**values)), image.signature_record(0, [1, 2, 3])]
    return image.build_image(head or {}, records, image.seed_blocks(seeds))


def test_seed_blocks_follow_the_records():
    data = seeded_image()
    assert len(data) == 32 * (1 + 2 + 3)
    assert data[20:22] == (7).to_bytes(2, "little")
    for offset in range(0, len(data), 32):
        assert int.from_bytes(data[offset + 28 : offset + 32], "little") == bitwise_crc32(data[offset : offset + 28])
    blocks = [image.record_fields(data[offset : offset + 32]) for offset in (96, 128, 160)]
    assert [(block["type"], block["index"], block["count"]) for block in blocks] == [(7, 0, 3), (7, 1, 3), (7, 2, 1)]
    assert blocks[2]["payload"] == SEEDS[6]
    assert blocks[1]["payload"] == SEEDS[3] | SEEDS[4] << 64 | SEEDS[5] << 128

    result = image.boot(data)
    assert result.valid and result.seeds == SEEDS
    assert result.writes[-7:] == [("seed", address, seed) for address, seed in enumerate(SEEDS)]
    assert [table for table, _, _ in result.writes[:-7]] == ["sched", "sig", "sig", "sig"]
    assert sum(result.record_writes, []) == result.writes and len(result.record_writes) == 5


def test_seed_count_of_the_header():
    for count in (0, 1, 3, 4, rec.SEED_DEPTH):
        seeds = [0x5EED + i for i in range(count)]
        data = image.build_image({}, [], image.seed_blocks(seeds))
        result = image.boot(data)
        assert result.valid and result.seeds == seeds
        assert len(data) == 32 * (1 + -(-count // 3))
    assert len(image.seed_blocks(range(1, 513))) == rec.SEED_BLOCKS == 171
    for count in (rec.SEED_DEPTH + 1, 0xFFFF):
        expect(image.set_field(seeded_image(), -1, "header", "seed_count", count), rec.BOOT_CAUSE_HEADER_FIELD, 0)


def replace_block(data, block, unit, records=2):
    offset = image.unit_offset(records + block)
    return data[:offset] + bytes(unit) + data[offset + 32 :]


SEED_BLOCK_CASES = {
    "crc": (lambda data: image.corrupt_crc(data, 3), rec.BOOT_CAUSE_SEED_CRC, 1),
    "crc before type": (lambda data: image.corrupt_crc(image.set_field(data, 3, "record", "type", 1), 3),
                        rec.BOOT_CAUSE_SEED_CRC, 1),
    "record type": (lambda data: image.set_field(data, 2, "record", "type", rec.RECORD_TEST),
                    rec.BOOT_CAUSE_SEED_ORDER, 0),
    "unknown type": (lambda data: image.set_field(data, 4, "record", "type", 0xFF), rec.BOOT_CAUSE_SEED_ORDER, 2),
    "index": (lambda data: image.set_field(data, 4, "record", "index", 3), rec.BOOT_CAUSE_SEED_ORDER, 2),
    "swapped": (lambda data: replace_block(replace_block(data, 0, image.seed_block_record(1, SEEDS[3:6])), 1,
                                           image.seed_block_record(0, SEEDS[:3])), rec.BOOT_CAUSE_SEED_ORDER, 0),
    "type before count": (lambda data: image.set_field(image.set_field(data, 3, "record", "count", 2), 3, "record",
                                                       "index", 0), rec.BOOT_CAUSE_SEED_ORDER, 1),
    "short block": (lambda data: image.set_field(data, 2, "record", "count", 2), rec.BOOT_CAUSE_SEED_FIELD, 0),
    "long last block": (lambda data: image.set_field(data, 4, "record", "count", 2), rec.BOOT_CAUSE_SEED_FIELD, 2),
    "empty last block": (lambda data: image.set_field(data, 4, "record", "count", 0), rec.BOOT_CAUSE_SEED_FIELD, 2),
    "count past three": (lambda data: image.set_field(data, 3, "record", "count", 4), rec.BOOT_CAUSE_SEED_FIELD, 1),
    "zero seed": (lambda data: replace_block(data, 1, image.seed_block_record(1, [SEEDS[3], 0, SEEDS[5]])),
                  rec.BOOT_CAUSE_SEED_FIELD, 1),
    "zero last seed": (lambda data: replace_block(data, 2, image.seed_block_record(2, [0])),
                       rec.BOOT_CAUSE_SEED_FIELD, 2),
    "missing block": (lambda data: data[:-32], rec.BOOT_CAUSE_SEED_CRC, 2),
}


@pytest.mark.parametrize("case", SEED_BLOCK_CASES)
def test_seed_block_checks(case):
    change, cause, block = SEED_BLOCK_CASES[case]
    good = image.boot(seeded_image())
    result = expect(change(seeded_image()), cause, block)
    assert result.failed_index == block
    assert rec.BOOT_STATUS_LAYOUT.unpack(result.boot_status())["failed_record"] == block
    assert result.seeds == SEEDS[: 3 * block]
    builtin = [("sched", entry, desc) for entry, desc in enumerate(image.builtin_schedule())]
    assert result.writes == sum(good.record_writes[: 2 + block], []) + builtin


def test_seed_block_checks_in_image_order():
    data = image.set_field(image.corrupt_crc(seeded_image(), 4), 3, "record", "count", 1)
    expect(data, rec.BOOT_CAUSE_SEED_FIELD, 1)
    data = image.set_field(seeded_image(), 1, "record", "count", 0)
    expect(image.corrupt_crc(data, 2), rec.BOOT_CAUSE_RANGE, 1)


def test_unchecked_parts_of_a_seed_block():
    # the reserved byte and the payload slots past the count
    last = image.seed_block_record(2, [SEEDS[6], 0, 0xDEAD], count=1)
    data = image.set_field(replace_block(seeded_image(), 2, last), 2, "record", "reserved", 0xA5)
    result = image.boot(data)
    assert result.valid and result.seeds == SEEDS


def test_last_seed_block_index_reads_back_whole():
    seeds = [i + 1 for i in range(rec.SEED_DEPTH)]
    data = image.build_image({}, [image.test_record(0, lbist_desc(seed_count=512, chain_length=8))],
                             image.seed_blocks(seeds))
    assert image.boot(data).valid
    result = expect(image.corrupt_crc(data, 1 + 170), rec.BOOT_CAUSE_SEED_CRC, 170)
    assert (result.boot_status() >> 8) & 0xFF == 170 and len(result.seeds) == 510


def test_seed_block_failure_drops_bypass():
    assert image.boot(seeded_image(head={"bypass": 1})).bypass
    result = expect(image.corrupt_crc(seeded_image(head={"bypass": 1}), 4), rec.BOOT_CAUSE_SEED_CRC, 2)
    assert not result.bypass


def test_strikes_during_the_seed_blocks():
    data = seeded_image()
    good = image.boot(data)
    builtin = [("sched", entry, desc) for entry, desc in enumerate(image.builtin_schedule())]
    for unit in range(2, 6):
        result = expect(data, rec.BOOT_CAUSE_WATCHDOG, 0, watchdog_unit=unit)
        assert result.writes == sum(good.record_writes[:unit], []) + builtin
    for unit in range(2, 5):
        expect(data, rec.BOOT_CAUSE_AXI_ERROR, 0, axi_error_unit=unit)
    assert image.boot(data, axi_error_unit=5).valid and image.boot(data, watchdog_unit=6).valid


SEED_RULES = [
    # (descriptor fields, header seed count, legal)
    (dict(seed_count=0, seed_base=511, seed_period_log=15), 0, True),
    (dict(seed_count=0, reserved_seed=1), 0, False),
    (dict(seed_count=7, reserved_seed=1), 7, False),
    (dict(seed_count=1, seed_base=0), 0, False),
    (dict(seed_count=1, seed_base=0), 1, True),
    (dict(seed_count=3, seed_base=4), 7, True),
    (dict(seed_count=3, seed_base=5), 7, False),
    (dict(seed_count=512, seed_base=0), 512, True),
    (dict(seed_count=512, seed_base=1), 512, False),
    (dict(seed_count=511, seed_base=1), 512, True),
    (dict(seed_count=513, seed_base=0), 512, False),
    (dict(seed_count=1, seed_base=511), 512, True),
    (dict(seed_count=1, seed_period_log=8), 1, True),
    (dict(seed_count=1, seed_period_log=9), 1, False),
    (dict(seed_count=1, seed_period_log=15), 1, False),
    (dict(seed_count=1, seed_period_log=3, chain_length=1, interval_log=3), 1, True),
    (dict(seed_count=1, seed_period_log=2, chain_length=1, interval_log=3), 1, False),
    (dict(seed_count=1, seed_period_log=0, chain_length=8), 1, True),
    (dict(seed_count=1, seed_period_log=0, chain_length=7, interval_log=1), 1, False),
    (dict(seed_count=1, seed_period_log=3, chain_length=1, interval_log=3, patterns=8), 1, True),
    (dict(seed_count=1, seed_period_log=3, chain_length=1, interval_log=3, patterns=7), 1, False),
    (dict(seed_count=0, chain_length=1, interval_log=3, patterns=7), 0, True),
    (dict(seed_count=1, seed_period_log=0, chain_length=8, patterns=1), 1, True),
    (dict(seed_count=1, seed_period_log=8, patterns=(1 << 20) - 256, interval_log=20), 1, True),
    (dict(seed_count=1, seed_period_log=8, patterns=(1 << 20) - 255, interval_log=20), 1, False),
    (dict(seed_count=2, seed_period_log=0, patterns=1 << 20, interval_log=20), 2, False),
    (dict(seed_count=1, seed_period_log=4, patterns=16, interval_log=4, sig_base=254), 1, True),
    (dict(seed_count=1, seed_period_log=4, patterns=16, interval_log=4, sig_base=255), 1, False),
    (dict(seed_count=1, seed_period_log=4, patterns=17, interval_log=4, sig_base=253), 1, True),
    (dict(seed_count=1, seed_period_log=4, patterns=17, interval_log=4, sig_base=254), 1, False),
]


@pytest.mark.parametrize("fields,seeds,legal", SEED_RULES)
def test_lbist_seed_rules(fields, seeds, legal):
    desc = lbist_desc(**fields)
    assert image.desc_in_range(desc, seed_count=seeds) == legal
    records = [image.signature_record(0, [1]), image.test_record(0, desc)]
    data = image.build_image({}, records, image.seed_blocks(range(1, seeds + 1)))
    if legal:
        assert image.boot(data).valid
    else:
        expect(data, rec.BOOT_CAUSE_RANGE, 1)


@pytest.mark.parametrize("kind", [rec.KIND_MBIST, rec.KIND_TRIM, rec.KIND_TRACE])
def test_seed_fields_only_in_lbist(kind):
    desc = {rec.KIND_MBIST: mbist_desc, rec.KIND_TRIM: trim_desc, rec.KIND_TRACE: trace_desc}[kind]
    assert image.desc_in_range(desc(), seed_count=512)
    for bit in range(40, 64):
        assert not image.desc_in_range(desc() | 1 << bit, seed_count=512), f"bit {bit}"
    for change in image.seed_faults(kind):
        data = image.build_image({}, [image.test_record(0, desc(**change))], image.seed_blocks(range(1, 8)))
        expect(data, rec.BOOT_CAUSE_RANGE, 0)


def test_lbist_seed_faults():
    for seeds in (0, 7):
        for change in image.seed_faults(rec.KIND_LBIST, seeds):
            desc = lbist_desc(**dict(dict(seed_count=seeds, seed_base=0), **change))
            data = image.build_image({}, [image.test_record(0, desc)], image.seed_blocks(range(1, seeds + 1)))
            expect(data, rec.BOOT_CAUSE_RANGE, 0)


def test_random_images_with_seeds():
    rng = random.Random(8)
    seeded = 0
    for _ in range(30):
        seeds = image.random_seeds(rng, rng.randrange(0, 40))
        records = image.random_records(rng, rec.DEFAULT_BUILD, rng.randrange(1, 40), seed_count=len(seeds))
        result = image.boot(image.build_image({}, records, image.seed_blocks(seeds)))
        assert result.valid and result.seeds == seeds
        for desc in result.schedule:
            f = rec.unpack_desc(desc)
            if f["kind"] == rec.KIND_LBIST and f["seed_count"]:
                seeded += 1
                assert f["seed_base"] + f["seed_count"] <= len(seeds)
    assert seeded >= 10
