"""Flash image builder and reference model of the boot unit.

Field positions and rules follow the flash image and boot sections of the
interface specification. Nothing here is taken from the RTL.
"""

import zlib
from dataclasses import dataclass, field

RECORD_BYTES = 32
BEAT_BYTES = 8
FLASH_MAGIC = 0x4D425354
MAX_RECORDS = 128
MAX_OFFLINE_TESTS = 64
NUM_PARTITIONS = 16
NUM_GROUPS = 16
NUM_CHAINS = 128
SIG_DEPTH = 256
UCODE_DEPTH = 32
RANGE_ENTRIES = 16
MAX_PATTERNS = 1 << 20
MAX_CHAIN_LENGTH = 512
MAX_INTERVAL_LOG = 20
MIN_INTERVAL_SHIFTS = 8
MIN_WINDOW = 256
MAX_WINDOW = 65536

# record types
RECORD_TEST = 0x01
RECORD_SIGNATURES = 0x02
RECORD_MICROCODE = 0x03
RECORD_XMASK = 0x04
RECORD_RANGE_MASK = 0x05
RECORD_TRIM_TABLE = 0x06

# test kinds
KIND_LBIST = 0
KIND_MBIST = 1
KIND_TRIM = 2
KIND_TRACE = 3

# boot causes
CAUSE_NONE = 0
CAUSE_AXI_ERROR = 1
CAUSE_HEADER_CRC = 2
CAUSE_HEADER_FIELD = 3
CAUSE_RECORD_CRC = 4
CAUSE_RECORD_TYPE = 5
CAUSE_RANGE = 6
CAUSE_OFFLINE_COUNT = 7
CAUSE_WATCHDOG = 8

FAULT_BOOT_FALLBACK = 6

# (lsb, width) of every field
HEADER_FIELDS = {
    "magic": (0, 32),
    "record_count": (32, 8),
    "bypass": (40, 1),
    "budget": (48, 12),
    "reset_policy": (64, 32),
    "lock_timeout": (96, 16),
    "clksel_timeout": (112, 16),
    "quiesce_debounce": (128, 16),
    "quiesce_timeout": (144, 16),
}

COMMON_FIELDS = {
    "kind": (0, 2),
    "target": (2, 4),
    "offline": (6, 1),
    "online": (7, 1),
    "retry": (8, 1),
    "weight": (16, 8),
    "watchdog": (24, 16),
}

LBIST_FIELDS = {
    "seed": (64, 64),
    "patterns": (128, 24),
    "chain_length": (152, 10),
    "interval_log": (162, 5),
    "sig_base": (167, 8),
    "two_pulses": (175, 1),
    "at_speed": (176, 1),
}

MBIST_FIELDS = {
    "program_start": (64, 5),
    "builtin_program": (69, 1),
    "first_macro": (70, 4),
    "last_macro": (74, 4),
    "address_bits": (78, 4),
    "column_bits": (82, 4),
    "fast_row": (86, 1),
    "background": (87, 2),
    "data_width": (89, 8),
    "read_latency": (97, 2),
    "repair_enable": (99, 1),
}

TRIM_FIELDS = {
    "target_count": (64, 20),
    "window": (84, 17),
    "reciprocal": (101, 16),
    "tolerance": (117, 12),
}

TRACE_FIELDS = {
    "osc_low": (64, 20),
    "osc_high": (84, 20),
    "pll_low": (104, 20),
    "pll_high": (124, 20),
    "window": (151, 17),
    "samples": (168, 8),
}

KIND_FIELDS = {
    KIND_LBIST: LBIST_FIELDS,
    KIND_MBIST: MBIST_FIELDS,
    KIND_TRIM: TRIM_FIELDS,
    KIND_TRACE: TRACE_FIELDS,
}

RANGE_ENTRY_FIELDS = {
    "first_pattern": (0, 24),
    "last_pattern": (24, 24),
    "chain": (48, 7),
    "partition": (55, 4),
    "valid": (63, 1),
}

# boot_status_t and boot_config_t as seen on the unit ports
STATUS_FIELDS = {
    "done": (0, 1),
    "valid": (1, 1),
    "fallback": (2, 1),
    "bypass": (3, 1),
    "cause": (4, 4),
    "failed_record": (8, 7),
    "entries": (15, 8),
}

CONFIG_FIELDS = {
    "budget": (0, 12),
    "reset_policy": (12, 32),
    "lock_timeout": (44, 16),
    "clksel_timeout": (60, 16),
    "quiesce_debounce": (76, 16),
    "quiesce_timeout": (92, 16),
}


def pack(layout, values, base=0):
    word = base
    for name, value in values.items():
        lsb, width = layout[name]
        if value < 0 or value >= 1 << width:
            raise ValueError(f"{name} = {value} does not fit in {width} bits")
        word &= ~(((1 << width) - 1) << lsb)
        word |= value << lsb
    return word


def unpack(layout, word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in layout.items()}


@dataclass(frozen=True)
class Build:
    online_en: bool = True
    repair_en: bool = True
    osc_en: bool = True
    flash_base: int = 0


# image construction


def seal(body):
    """A 32-byte unit: 28 bytes of body and their CRC-32, little-endian."""
    assert len(body) == RECORD_BYTES - 4
    return body + zlib.crc32(body).to_bytes(4, "little")


def header(record_count, bypass=0, budget=0xFFF, reset_policy=0, lock_timeout=0, clksel_timeout=0,
           quiesce_debounce=0, quiesce_timeout=0, magic=FLASH_MAGIC):
    word = pack(HEADER_FIELDS, {
        "magic": magic,
        "record_count": record_count,
        "bypass": bypass,
        "budget": budget,
        "reset_policy": reset_policy,
        "lock_timeout": lock_timeout,
        "clksel_timeout": clksel_timeout,
        "quiesce_debounce": quiesce_debounce,
        "quiesce_timeout": quiesce_timeout,
    })
    return seal(word.to_bytes(RECORD_BYTES, "little")[:28])


def record(kind, index=0, count=0, payload=0, reserved=0):
    word = kind | index << 8 | count << 16 | reserved << 24 | payload << 32
    return seal(word.to_bytes(RECORD_BYTES, "little")[:28])


def test_payload(kind, **fields):
    common = {name: fields.pop(name) for name in list(fields) if name in COMMON_FIELDS}
    common["kind"] = kind
    word = pack(COMMON_FIELDS, common)
    return pack(KIND_FIELDS[kind], fields, word)


def test_record(kind, **fields):
    return record(RECORD_TEST, payload=test_payload(kind, **fields))


def range_entry(first_pattern, last_pattern, chain, partition, valid=1):
    return pack(RANGE_ENTRY_FIELDS, {
        "first_pattern": first_pattern,
        "last_pattern": last_pattern,
        "chain": chain,
        "partition": partition,
        "valid": valid,
    })


def flip_bit(unit, bit):
    data = bytearray(unit)
    data[bit // 8] ^= 1 << (bit % 8)
    return bytes(data)


def image(units):
    return b"".join(units)


# reference behaviour


def crc_ok(unit):
    return zlib.crc32(unit[:28]) == int.from_bytes(unit[28:32], "little")


def fields_of(unit):
    word = int.from_bytes(unit, "little")
    return {
        "kind": word & 0xFF,
        "index": (word >> 8) & 0xFF,
        "count": (word >> 16) & 0xFF,
        "payload": (word >> 32) & ((1 << 192) - 1),
    }


def test_in_range(payload, build):
    common = unpack(COMMON_FIELDS, payload)
    kind = common["kind"]
    desc = unpack(KIND_FIELDS[kind], payload)
    if kind in (KIND_TRIM, KIND_TRACE) and not build.osc_en:
        return False
    if kind in (KIND_LBIST, KIND_MBIST) and common["target"] >= NUM_PARTITIONS:
        return False
    if not (common["offline"] or common["online"]):
        return False
    if common["online"] and not build.online_en:
        return False
    if common["watchdog"] == 0:
        return False
    if kind == KIND_LBIST:
        patterns = desc["patterns"]
        chain = desc["chain_length"]
        k = desc["interval_log"]
        if desc["seed"] == 0 or not 1 <= patterns <= MAX_PATTERNS:
            return False
        if not 1 <= chain <= MAX_CHAIN_LENGTH or k > MAX_INTERVAL_LOG:
            return False
        if chain << k < MIN_INTERVAL_SHIFTS:
            return False
        intervals = -(-patterns // (1 << k))
        return desc["sig_base"] + intervals <= SIG_DEPTH
    if kind == KIND_MBIST:
        return (1 <= desc["address_bits"] <= 12
                and desc["column_bits"] <= desc["address_bits"]
                and desc["first_macro"] <= desc["last_macro"]
                and 1 <= desc["data_width"] <= 144
                and 1 <= desc["read_latency"] <= 3
                and (not desc["repair_enable"] or build.repair_en)
                and (desc["builtin_program"] or desc["program_start"] < UCODE_DEPTH))
    if kind == KIND_TRIM:
        return MIN_WINDOW <= desc["window"] <= MAX_WINDOW and desc["target_count"] != 0
    return (MIN_WINDOW <= desc["window"] <= MAX_WINDOW
            and desc["samples"] >= 3
            and desc["osc_low"] <= desc["osc_high"]
            and desc["pll_low"] <= desc["pll_high"])


def record_in_range(fields, build):
    kind, index, count, payload = fields["kind"], fields["index"], fields["count"], fields["payload"]
    if kind == RECORD_TEST:
        return test_in_range(payload, build)
    if kind == RECORD_SIGNATURES:
        return 1 <= count <= 3 and index + count <= SIG_DEPTH
    if kind == RECORD_MICROCODE:
        return 1 <= count <= 8 and index + count <= UCODE_DEPTH
    if kind == RECORD_XMASK:
        return index < NUM_PARTITIONS
    if kind == RECORD_RANGE_MASK:
        if not (1 <= count <= 3 and index + count <= RANGE_ENTRIES):
            return False
        for slot in range(count):
            entry = unpack(RANGE_ENTRY_FIELDS, (payload >> 64 * slot) & ((1 << 64) - 1))
            if entry["valid"] and (entry["partition"] >= NUM_PARTITIONS or entry["chain"] >= NUM_CHAINS
                                   or entry["first_pattern"] > entry["last_pattern"]):
                return False
        return True
    return build.osc_en


def record_writes(fields, entry):
    """Table writes of one record that passed, in order."""
    kind, index, count, payload = fields["kind"], fields["index"], fields["count"], fields["payload"]
    if kind == RECORD_TEST:
        return [("sched", entry, payload)]
    if kind == RECORD_SIGNATURES:
        return [("sig", index + i, (payload >> 64 * i) & ((1 << 64) - 1)) for i in range(count)]
    if kind == RECORD_MICROCODE:
        return [("ucode", index + i, (payload >> 24 * i) & ((1 << 24) - 1)) for i in range(count)]
    if kind == RECORD_XMASK:
        return [("xmask", index, payload & ((1 << 128) - 1))]
    if kind == RECORD_RANGE_MASK:
        return [("range", index + i, (payload >> 64 * i) & ((1 << 64) - 1)) for i in range(count)]
    return [("trim", 0, payload & ((1 << 128) - 1))]


def fallback_schedule(build):
    """The built-in schedule, as listed under Checks and fallback in the interface specification."""
    entries = []
    for group in range(NUM_GROUPS):
        entries.append(test_payload(
            KIND_MBIST, target=group, offline=1, online=0, retry=0, weight=1, watchdog=0xFFFF,
            builtin_program=1, program_start=0, first_macro=0, last_macro=15, address_bits=12,
            column_bits=2, fast_row=0, background=0, data_width=144, read_latency=1, repair_enable=0))
    if build.osc_en:
        entries.append(test_payload(
            KIND_TRACE, target=0, offline=1, online=0, retry=0, weight=1, watchdog=0xFFFF,
            window=1024, samples=3, osc_low=0, osc_high=0xFFFFF, pll_low=0, pll_high=0xFFFFF))
    return [("sched", index, desc) for index, desc in enumerate(entries)]


@dataclass
class Outcome:
    writes: list
    status: dict
    config: dict | None
    record_writes: list = field(default_factory=list)

    @property
    def fallback(self):
        return bool(self.status["fallback"])


def status(done=1, valid=0, fallback=0, bypass=0, cause=CAUSE_NONE, failed_record=0, entries=0):
    return {"done": done, "valid": valid, "fallback": fallback, "bypass": bypass, "cause": cause,
            "failed_record": failed_record, "entries": entries}


def fallback_outcome(build, writes, per_record, cause, failed_record=0):
    schedule = fallback_schedule(build)
    return Outcome(writes + schedule,
                   status(fallback=1, cause=cause, failed_record=failed_record, entries=len(schedule)),
                   None, per_record)


def expected(units, build, axi_error_unit=None):
    """Outcome of a boot from the given 32-byte units (header first).

    axi_error_unit is the unit that holds a beat with an AXI error, or None.
    """
    writes = []
    per_record = []
    if axi_error_unit == 0:
        return fallback_outcome(build, writes, per_record, CAUSE_AXI_ERROR)
    head = units[0]
    if not crc_ok(head):
        return fallback_outcome(build, writes, per_record, CAUSE_HEADER_CRC)
    values = unpack(HEADER_FIELDS, int.from_bytes(head, "little"))
    if values["magic"] != FLASH_MAGIC or values["record_count"] > MAX_RECORDS:
        return fallback_outcome(build, writes, per_record, CAUSE_HEADER_FIELD)

    tests = 0
    offline_tests = 0
    for index in range(values["record_count"]):
        if axi_error_unit == index + 1:
            return fallback_outcome(build, writes, per_record, CAUSE_AXI_ERROR)
        unit = units[index + 1]
        fields = fields_of(unit)
        if not crc_ok(unit):
            return fallback_outcome(build, writes, per_record, CAUSE_RECORD_CRC, index)
        if not RECORD_TEST <= fields["kind"] <= RECORD_TRIM_TABLE:
            return fallback_outcome(build, writes, per_record, CAUSE_RECORD_TYPE, index)
        if not record_in_range(fields, build):
            return fallback_outcome(build, writes, per_record, CAUSE_RANGE, index)
        if fields["kind"] == RECORD_TEST and unpack(COMMON_FIELDS, fields["payload"])["offline"]:
            offline_tests += 1
            if offline_tests > MAX_OFFLINE_TESTS:
                return fallback_outcome(build, writes, per_record, CAUSE_OFFLINE_COUNT, index)
        these = record_writes(fields, tests)
        if fields["kind"] == RECORD_TEST:
            tests += 1
        writes += these
        per_record.append(these)

    config = {name: values[name] for name in CONFIG_FIELDS}
    return Outcome(writes, status(valid=1, bypass=values["bypass"], entries=tests), config, per_record)
