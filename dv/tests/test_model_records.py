import random

import pytest

from model import records as rec


def random_fields(rng, layout):
    return {name: rng.getrandbits(size) for name, (_, size) in layout.fields.items()}


@pytest.mark.parametrize(
    "layout",
    [
        rec.HEADER_LAYOUT,
        rec.RECORD_LAYOUT,
        rec.RANGE_LAYOUT,
        rec.INSTR_LAYOUT,
        rec.RESULT_LAYOUT,
        rec.LBIST_DETAIL,
        rec.MBIST_DETAIL,
        rec.MBIST_SEARCH_DETAIL,
        rec.OSC_DETAIL,
        rec.DONE_LAYOUT,
        rec.START_LAYOUT,
        rec.REPAIR_LAYOUT,
        rec.BOOT_STATUS_LAYOUT,
        *rec.KIND_LAYOUTS.values(),
    ],
)
def test_round_trip(layout):
    rng = random.Random(layout.width)
    for _ in range(200):
        fields = random_fields(rng, layout)
        word = layout.pack(**fields)
        assert word < 1 << layout.width
        assert layout.unpack(word) == fields


def test_descriptor_bits():
    # one field at a time lands on the bits of the descriptor tables
    assert rec.pack_desc(rec.KIND_MBIST, target=0xF) == 0xF << 2 | 1
    assert rec.pack_desc(rec.KIND_LBIST, weight=0xFF) == 0xFF << 16
    assert rec.pack_desc(rec.KIND_LBIST, watchdog=0xFFFF) == 0xFFFF << 24
    assert rec.pack_desc(rec.KIND_LBIST, at_speed=1) == 1 << 176
    assert rec.pack_desc(rec.KIND_LBIST, capture_first=7) == 7 << 177
    assert rec.pack_desc(rec.KIND_LBIST, capture_count=3) == 3 << 180
    assert rec.KIND_LAYOUTS[rec.KIND_LBIST].unused_bits(1 << 175) == 1 << 175
    assert rec.pack_desc(rec.KIND_LBIST, sig_base=0xFF) == 0xFF << 167
    assert rec.pack_desc(rec.KIND_LBIST, chain_length=512) == 512 << 152
    assert rec.pack_desc(rec.KIND_MBIST, repair_enable=1) == 1 << 99 | 1
    assert rec.pack_desc(rec.KIND_MBIST, data_width=144) == 144 << 89 | 1
    assert rec.pack_desc(rec.KIND_TRIM, tolerance=0xFFF) == 0xFFF << 117 | 2
    assert rec.pack_desc(rec.KIND_TRACE, samples=0xFF) == 0xFF << 168 | 3
    assert rec.pack_desc(rec.KIND_TRACE, window=65536) == 65536 << 151 | 3


def test_result_record_fields():
    record = rec.ResultRecord(entry=0x55, kind=3, target=0xA, status=4, runs=2, cause=0xE, online=1,
                              detail=(1 << 96) - 1)
    word = record.pack()
    assert word & 0x7F == 0x55
    assert word >> 7 & 3 == 3
    assert word >> 9 & 0xF == 0xA
    assert word >> 13 & 7 == 4
    assert word >> 16 & 3 == 2
    assert word >> 18 & 0xF == 0xE
    assert word >> 22 & 1 == 1
    assert word >> 23 & 0x1FF == 0
    assert word >> 32 == (1 << 96) - 1
    assert rec.ResultRecord.unpack(word) == record
    assert rec.ResultRecord.unpack(word).words()[1] == 0xFFFFFFFF


@pytest.mark.parametrize("cause", range(17))
def test_result_record_cause_bits(cause):
    # cause bits 3 to 0 at record bits 21:18 and bit 4 at record bit 23
    record = rec.ResultRecord(entry=0, kind=1, target=0, status=2, runs=1, cause=cause, online=1)
    word = record.pack()
    assert word >> 18 & 0xF == cause & 0xF
    assert word >> 23 & 1 == cause >> 4
    assert word >> 22 & 1 == 1
    assert word >> 24 & 0xFF == 0
    assert rec.ResultRecord.unpack(word).cause == cause
    assert rec.CAUSE_CLASS_ELEMENT == 16


def test_done_word_cause():
    # slot_done_t: status [1:0], cause [6:2], new repair [7], detail [103:8]
    word = rec.DONE_LAYOUT.pack(status=1, cause=16, new_repair=1, detail=1)
    assert word == 1 | 16 << 2 | 1 << 7 | 1 << 8
    assert rec.DONE_W == 104

def test_detail_fields():
    assert rec.pack_lbist_detail(misr=1 << 63, interval=1) == 1 << 63 | 1 << 64
    detail = rec.pack_mbist_detail(macro=15, address=0xFFF, low_bit=143, fail_bits=144, repair=3, cam_overflow=1)
    assert detail == 15 | 0xFFF << 4 | 143 << 16 | 144 << 24 | 3 << 32 | 1 << 34
    search = rec.pack_mbist_detail(macro=14, address=0xABC, repair=3, search=(1, 0, 0xFFF))
    assert search == 14 | 0xABC << 4 | 1 << 16 | 0 << 17 | 0xFFF << 18 | 3 << 32 | 1 << 35
    fields = rec.ResultRecord(0, rec.KIND_MBIST, 0, 2, 1, 1, 0, search).detail_fields()
    assert (fields["search"], fields["hit"], fields["multi_hit"], fields["index"]) == (1, 1, 0, 0xFFF)
    assert rec.ResultRecord(0, rec.KIND_MBIST, 0, 2, 1, 1, 0, detail).detail_fields()["search"] == 0
    assert rec.pack_osc_detail(31, 127, 15, 0xFFFFF, 30) == 31 | 127 << 5 | 15 << 12 | 0xFFFFF << 16 | 30 << 36


def test_repair_word():
    repair = rec.Repair([0xABC, None], [None, 143, 0, None], macro=0x5A)
    word = repair.pack()
    assert word & 0x1FFF == 0x1ABC
    assert word >> 13 & 0x1FFF == 0
    assert word >> 26 & 0x1FF == 0
    assert word >> 35 & 0x1FF == 0x100 | 143
    assert word >> 44 & 0x1FF == 0x100
    assert word >> 64 & 0xFF == 0x5A
    assert rec.repair_crc_ok(word)
    assert not rec.repair_crc_ok(word ^ 1 << 70)
    assert rec.Repair.unpack(word) == repair


def test_instruction():
    # [0] down, [3:1] last op, [5:4] element, [6] solid, [7] end, op i at [5i+12:5i+8] with
    # [1:0] action, [2] inverted, [4:3] plane or outcome
    word = rec.pack_instr([(0, 1), (1, 0), (1, 1)], down=True, end=True)
    assert word == 1 | 2 << 1 | 1 << 7 | 0b00100 << 8 | 0b00001 << 13 | 0b00101 << 18
    assert rec.unpack_instr(word) == {
        "down": True, "element": 0, "solid": False, "ops": [(0, 1, 0), (1, 0, 0), (1, 1, 0)], "end": True,
    }
    word = rec.pack_instr([(2, 1, 3), (0, 0, 1)], element=rec.ELEMENT_TCAM, solid=True)
    assert word == 1 << 1 | 2 << 4 | 1 << 6 | 0b11110 << 8 | 0b01000 << 13
    assert rec.INSTR_W == 48 and rec.pack_instr([(0, 0)] * 8, unused=()) < 1 << 48
    assert rec.pack_instr([(1, 1)] * 8) >> 43 == 0b00101


RULE_CASES = [
    # one-port
    (rec.ELEMENT_ONE_PORT, [(0, 0), (1, 1)], False, True),
    (rec.ELEMENT_ONE_PORT, [(0, 0)], True, False),
    (rec.ELEMENT_ONE_PORT, [(2, 0)], False, False),
    (rec.ELEMENT_ONE_PORT, [(3, 0)], False, False),
    (rec.ELEMENT_ONE_PORT, [(1, 0, 1)], False, False),
    (rec.ELEMENT_ONE_PORT, [(0, 0, 2)], False, False),
    # two-port
    (rec.ELEMENT_TWO_PORT, [(1, 0), (0, 1)], False, True),
    (rec.ELEMENT_TWO_PORT, [(1, 1), (0, 0)], False, True),
    (rec.ELEMENT_TWO_PORT, [(1, 0), (0, 1)], True, False),
    (rec.ELEMENT_TWO_PORT, [(0, 0), (1, 1)], False, False),
    (rec.ELEMENT_TWO_PORT, [(1, 0)], False, False),
    (rec.ELEMENT_TWO_PORT, [(1, 0), (0, 1), (1, 1)], False, False),
    (rec.ELEMENT_TWO_PORT, [(1, 0, 1), (0, 1)], False, False),
    (rec.ELEMENT_TWO_PORT, [(1, 0), (0, 1, 1)], False, False),
    # TCAM
    (rec.ELEMENT_TCAM, [(0, 0, 1), (1, 1, 0), (2, 0, 3)], True, True),
    (rec.ELEMENT_TCAM, [(2, 0, 0), (2, 1, 1), (2, 0, 2)], False, True),
    (rec.ELEMENT_TCAM, [(3, 0)], False, False),
    (rec.ELEMENT_TCAM, [(1, 0, 2)], True, False),
    (rec.ELEMENT_TCAM, [(0, 0, 3)], False, False),
    # bit walk
    (rec.ELEMENT_BIT_WALK, [(2, 0), (2, 1)], False, True),
    (rec.ELEMENT_BIT_WALK, [(2, 0)], True, False),
    (rec.ELEMENT_BIT_WALK, [(2, 0, 1)], False, False),
    (rec.ELEMENT_BIT_WALK, [(1, 0)], False, False),
    (rec.ELEMENT_BIT_WALK, [(0, 0)], False, False),
]


@pytest.mark.parametrize("element, ops, solid, legal", RULE_CASES)
def test_instruction_rules(element, ops, solid, legal):
    word = rec.pack_instr(ops, element=element, solid=solid)
    assert rec.instr_ok(word) == legal, rec.instr_rule_broken(word)
    # operations above the last index are neither used nor checked
    assert rec.instr_ok(rec.pack_instr(ops, element=element, solid=solid, unused=[31] * (8 - len(ops)))) == legal


def test_macro_classes():
    # the default places register files at 12 and 13 and TCAMs at 14 and 15 of every group
    assert rec.MACRO_CLASS_DEFAULT == int("A5000000" * 16, 16)
    for group in range(rec.NUM_GROUPS):
        classes = rec.group_classes(group)
        assert classes == (0,) * 12 + (1, 1, 2, 2)
    custom = rec.pack_macro_classes([(2,) + (0,) * 15, (0,) * 15 + (1,)])
    assert rec.macro_class(0, 0, custom) == rec.MACRO_TCAM and rec.macro_class(1, 15, custom) == rec.MACRO_REGFILE
    assert custom == 2 | 1 << 62


def test_register_constants():
    assert rec.FAULT_CLASS0_RESET == 0x95555555
    assert rec.REGISTER_RESET[rec.REG_QUIESCE_CFG] == 0x00100010
    assert rec.DEFAULT_BUILD.build_register() == 0x08101007
    assert rec.REDUCED_BUILD.build_register() == 0x08101000
    assert rec.KEY_FIRST == rec.FLASH_MAGIC == int.from_bytes(b"MBST", "big")
    assert rec.KEY_SECOND == rec.KEY_FIRST ^ 0xFFFFFFFF


@pytest.mark.parametrize(
    "layout",
    [rec.FAIL_LAYOUT, rec.REPAIR_RESPONSE_LAYOUT, rec.BOOT_STATUS_PORT_LAYOUT, rec.BOOT_CONFIG_LAYOUT,
     rec.CONFIG_LAYOUT, rec.DUMP_CONFIG_LAYOUT, rec.BOOT_CONFIG_PORT_LAYOUT],
)
def test_port_layouts_fill_their_words(layout):
    # these ports carry no reserved bits, so the fields tile the word
    assert sum(size for _, size in layout.fields.values()) == layout.width
    test_round_trip(layout)


def test_dump_config_port():
    # dump_config_t is {base, size, limit, timeout} with the timeout at the bottom
    word = rec.DUMP_CONFIG_LAYOUT.pack(base=0xFFFFFF80, size=0x80, limit=1 << 20, timeout=0xBEEF)
    assert word == 0xFFFFFF80 << 69 | 0x80 << 37 | 1 << 36 | 0xBEEF
    assert rec.DUMP_CONFIG_LAYOUT.width == 32 + 32 + 21 + 16
    assert rec.DUMP_CONFIG_LAYOUT.pack(**rec.DUMP_CONFIG_RESET) == 0x400


def test_boot_config_port():
    # boot_config_t holds dump_config_t above the 108 bits of header values
    assert rec.BOOT_CONFIG_PORT_LAYOUT.width == 209
    header = {"budget": 0xABC, "reset_policy": 0x9A5A5A5A, "lock_timeout": 1, "clksel_timeout": 2,
              "quiesce_debounce": 3, "quiesce_timeout": 0xFFFF}
    dump = {"base": 0x12345680, "size": 0x100000, "limit": 77, "timeout": 5}
    word = rec.pack_boot_config(header, dump)
    assert word & ((1 << 108) - 1) == rec.BOOT_CONFIG_LAYOUT.pack(**header)
    assert word >> 108 == rec.DUMP_CONFIG_LAYOUT.pack(**dump)
    assert rec.unpack_boot_config(word) == (header, dump)
    assert rec.unpack_boot_config(rec.pack_boot_config({"budget": 1})) == (
        {**{name: 0 for name in header}, "budget": 1}, rec.DUMP_CONFIG_RESET)


def test_trim_table_word():
    table = [(3 * coarse) % 16 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
    word = rec.pack_trim_table(table)
    assert [(word >> (rec.TEMP_W * coarse)) & 0xF for coarse in range(rec.TRIM_TABLE_ENTRIES)] == table


def test_config_packing():
    word = rec.pack_config(budget=0x123, fuse_program_enable=1, fault_class=(1 << 34) - 1)
    assert rec.CONFIG_LAYOUT.unpack(word) == {
        **{name: 0 for name in rec.CONFIG_LAYOUT.fields},
        "budget": 0x123,
        "fuse_program_enable": 1,
        "fault_class": (1 << 34) - 1,
    }
    filled = rec.pack_config(random.Random(2), lock_timeout=7)
    assert rec.CONFIG_LAYOUT.get(filled, "lock_timeout") == 7
    assert rec.CONFIG_LAYOUT.unused_bits(filled) == 0 and filled != rec.pack_config(lock_timeout=7)


def test_capture_table_reset_and_registers():
    table = rec.CAPTURE_TABLE_RESET
    assert [(proc.mask, proc.los) for proc in table] == [(1, False), (3, False)] + [(1, False)] * 6
    assert rec.pack_capture_table(table) == 0x01010101_01010301
    registers = {rec.REG_CAPTURE_TABLE0: 0x01010301, rec.REG_CAPTURE_TABLE1: 0x01010101}
    assert rec.capture_table_registers(table) == registers
    assert rec.REGISTER_RESET[rec.REG_CAPTURE_TABLE0] == 0x01010301
    assert rec.REGISTER_RESET[rec.REG_CAPTURE_TABLE1] == 0x01010101
    assert (rec.REG_CAPTURE_TABLE0, rec.REG_CAPTURE_TABLE1) == (0x070, 0x074)
    # capture_table_t packs entry e at [5e+4:5e]
    assert rec.capture_table_port(table) == sum((3 if e == 1 else 1) << (5 * e) for e in range(8))


def test_capture_table_payload():
    table = tuple(rec.CaptureProc(mask, los) for mask, los in
                  [(0xF, True), (0x1, False), (0x5, True), (0xA, False), (0x2, True), (0x8, True), (0x3, False),
                   (0x6, True)])
    word = rec.pack_capture_table(table)
    assert word & 0xFF == 0x1F and word >> 16 & 0xFF == 0x15 and word >> 56 == 0x16
    assert word < 1 << 64
    assert rec.unpack_capture_table(word) == table
    # reserved bits of every byte and above bit 63 are ignored
    noisy = word | sum(0xE0 << (8 * e) for e in range(8)) | 0xABC << 64
    assert rec.unpack_capture_table(noisy) == table
    registers = rec.capture_table_registers(table)
    assert registers[rec.REG_CAPTURE_TABLE0] == 0x0A15011F
    assert registers[rec.REG_CAPTURE_TABLE1] == 0x16031812
    rng = random.Random(8)
    for _ in range(100):
        table = tuple(rec.CaptureProc(rng.randrange(16), rng.random() < 0.5) for _ in range(8))
        assert rec.unpack_capture_table(rec.pack_capture_table(table)) == table
        port = rec.capture_table_port(table)
        assert [(port >> (5 * e) & 0xF, bool(port >> (5 * e + 4) & 1)) for e in range(8)] == [
            (proc.mask, proc.los) for proc in table
        ]


def test_capture_fields_of_the_lbist_descriptor():
    desc = rec.pack_desc(rec.KIND_LBIST, capture_first=5, capture_count=2, at_speed=1)
    fields = rec.unpack_desc(desc)
    assert (fields["capture_first"], fields["capture_count"], fields["at_speed"]) == (5, 2, 1)
    assert rec.capture_entries(fields) == [5, 6, 7]
    assert "two_pulses" not in fields
    assert rec.RECORD_CAPTURE_TABLE == 0x08 and rec.RECORD_CAPTURE_TABLE in rec.RECORD_TYPES


def test_seed_fields_of_the_descriptor():
    # seed base [48:40], seed count [58:49], patterns per seed [62:59], reserved [63], in every kind
    for kind in rec.KIND_LAYOUTS:
        assert rec.pack_desc(kind, seed_base=0x1FF) == 0x1FF << 40 | kind
        assert rec.pack_desc(kind, seed_count=0x3FF) == 0x3FF << 49 | kind
        assert rec.pack_desc(kind, seed_period_log=0xF) == 0xF << 59 | kind
        assert rec.pack_desc(kind, reserved_seed=1) == 1 << 63 | kind
        assert rec.KIND_LAYOUTS[kind].unused_bits(rec.SEED_FIELDS_MASK) == 0
    assert rec.SEED_FIELDS_MASK == (1 << 64) - (1 << 40)
    assert rec.COMMON_LAYOUT.unpack(rec.pack_desc(rec.KIND_LBIST, seed_base=3, seed_count=512, seed_period_log=8))[
        "seed_count"] == 512
    fields = rec.unpack_desc(rec.pack_desc(rec.KIND_LBIST, patterns=100, seed_count=3, seed_period_log=2))
    assert rec.total_patterns(fields) == 112
    fields = rec.unpack_desc(rec.pack_desc(rec.KIND_LBIST, patterns=1 << 20, seed_count=512, seed_period_log=8))
    assert rec.total_patterns(fields) == (1 << 20) + (1 << 17)


def test_seed_constants_and_boot_causes():
    assert (rec.SEED_DEPTH, rec.SEEDS_PER_BLOCK, rec.SEED_BLOCKS) == (512, 3, 171)
    assert (rec.MAX_SEED_PERIOD_LOG, rec.MIN_SEED_SHIFTS) == (8, 8)
    assert rec.RECORD_SEED_BLOCK == 0x07 and rec.RECORD_SEED_BLOCK not in rec.RECORD_TYPES
    assert (rec.BOOT_CAUSE_SEED_CRC, rec.BOOT_CAUSE_SEED_ORDER, rec.BOOT_CAUSE_SEED_FIELD) == (9, 10, 11)


def test_header_seed_count_and_boot_status_index():
    # header bytes 20 and 21, and BOOT_STATUS [15:8] wide enough for block 170
    word = rec.HEADER_LAYOUT.pack(seed_count=0x1234)
    assert word.to_bytes(32, "little")[20:22] == b"\x34\x12"
    assert rec.BOOT_STATUS_LAYOUT.pack(failed_record=0xAA) == 0xAA00
    assert rec.BOOT_STATUS_LAYOUT.pack(cause=11, failed_record=170, entries=17) == 17 << 16 | 170 << 8 | 11 << 4
    assert rec.BOOT_STATUS_PORT_LAYOUT.fields == rec.BOOT_STATUS_LAYOUT.fields
    assert rec.BOOT_STATUS_PORT_LAYOUT.width == 24


def test_address_width_of_the_builds():
    assert rec.DEFAULT_BUILD.address_width == rec.REDUCED_BUILD.address_width == rec.MEM_ADDR_WIDTH == 12
    assert rec.NARROW_BUILD.address_width == 10
    assert rec.NARROW_BUILD.build_register() == rec.DEFAULT_BUILD.build_register()
