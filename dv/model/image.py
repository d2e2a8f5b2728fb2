import zlib
from dataclasses import dataclass, field

from . import records as rec
from .records import DEFAULT_BUILD, HEADER_LAYOUT, KIND_LAYOUTS, RECORD_LAYOUT, UNIT_BYTES


def crc32(data):
    return zlib.crc32(bytes(data)) & 0xFFFFFFFF


def seal(unit_word, crc=None):
    """A 32-byte unit with its CRC over bytes 0 to 27, least significant byte first."""
    body = (unit_word & ((1 << 224) - 1)).to_bytes(28, "little")
    if crc is None:
        crc = crc32(body)
    return body + crc.to_bytes(4, "little")


def unit_word(unit):
    return int.from_bytes(bytes(unit), "little")


def header(record_count, bypass=0, budget=0xFFF, reset_policy=0, lock_timeout=0x0010, clksel_timeout=0x0100,
           quiesce_debounce=0x0010, quiesce_timeout=0x0010, magic=rec.FLASH_MAGIC, crc=None):
    word = HEADER_LAYOUT.pack(
        magic=magic,
        record_count=record_count,
        bypass=bypass,
        budget=budget,
        reset_policy=reset_policy,
        lock_timeout=lock_timeout,
        clksel_timeout=clksel_timeout,
        quiesce_debounce=quiesce_debounce,
        quiesce_timeout=quiesce_timeout,
    )
    return seal(word, crc)


def record(kind, index, count, payload, crc=None):
    return seal(RECORD_LAYOUT.pack(type=kind, index=index, count=count, payload=payload), crc)


def test_record(entry, desc):
    return record(rec.RECORD_TEST, entry, 1, desc)


def signature_record(index, signatures):
    payload = sum((value & ((1 << 64) - 1)) << (64 * i) for i, value in enumerate(signatures))
    return record(rec.RECORD_SIGNATURES, index, len(signatures), payload)


def microcode_record(index, instructions):
    payload = sum(value << (24 * i) for i, value in enumerate(instructions))
    return record(rec.RECORD_MICROCODE, index, len(instructions), payload)


def xmask_record(partition, mask):
    return record(rec.RECORD_XMASK, partition, 1, mask)


def range_record(index, entries):
    payload = sum(value << (64 * i) for i, value in enumerate(entries))
    return record(rec.RECORD_RANGE_MASK, index, len(entries), payload)


def trim_table_record(table):
    return record(rec.RECORD_TRIM_TABLE, 0, 1, rec.pack_trim_table(table))


def chunks(values, size):
    return [values[i : i + size] for i in range(0, len(values), size)]


def signature_records(base, signatures):
    return [signature_record(base + 3 * i, part) for i, part in enumerate(chunks(list(signatures), 3))]


def microcode_records(start, instructions):
    return [microcode_record(start + 8 * i, part) for i, part in enumerate(chunks(list(instructions), 8))]


def build_image(head, records):
    """Header fields (a dict, record_count taken from the list unless given) and records as 32-byte units."""
    head = dict(head)
    head.setdefault("record_count", len(records))
    return header(**head) + b"".join(bytes(unit) for unit in records)


# corruption helpers
def unit_offset(index):
    """Byte offset of record index in an image; -1 is the header."""
    return UNIT_BYTES * (index + 1)


def corrupt_crc(image, index=-1):
    data = bytearray(image)
    data[unit_offset(index) + 28] ^= 0x01
    return bytes(data)


def set_field(image, index, layout_name, name, value, reseal=True):
    """Rewrite one field of the header (index -1, HEADER_LAYOUT) or of a record, resealing its CRC by default."""
    data = bytearray(image)
    offset = unit_offset(index)
    word = unit_word(data[offset : offset + UNIT_BYTES])
    layout = {"header": HEADER_LAYOUT, "record": RECORD_LAYOUT}[layout_name]
    word = layout.set(word, name, value)
    unit = seal(word) if reseal else (word & ((1 << 224) - 1)).to_bytes(28, "little") + data[offset + 28 : offset + 32]
    data[offset : offset + UNIT_BYTES] = unit
    return bytes(data)


def set_payload_field(image, index, name, value, reseal=True):
    """Rewrite one descriptor field of test record index."""
    offset = unit_offset(index)
    word = unit_word(image[offset : offset + UNIT_BYTES])
    payload = RECORD_LAYOUT.get(word, "payload")
    kind = payload & 0x3
    payload = KIND_LAYOUTS[kind].set(payload, name, value)
    return set_field(image, index, "record", "payload", payload, reseal)


# repair words
def fuse_word(macro, rows=(), columns=(), crc=None):
    repair = rec.Repair.empty(macro)
    for i, row in enumerate(rows):
        repair.rows[i] = row
    for j, column in enumerate(columns):
        repair.columns[j] = column
    return repair.pack(crc)


def corrupt_fuse_crc(word):
    return word ^ (1 << 96)


def load_fuses(words, macros=rec.NUM_GROUPS * rec.GROUP_MACROS):
    """Repair per macro after the fuse load, and the corrupt word count of FUSE_STATUS.

    A later good word for the same macro replaces an earlier one."""
    repairs = {}
    corrupt = 0
    for word in words:
        if not rec.repair_crc_ok(word):
            corrupt += 1
            continue
        repair = rec.Repair.unpack(word)
        if repair.macro < macros:
            repairs[repair.macro] = repair
    return repairs, min(corrupt, 255)


# boot checks
def desc_in_range(desc, build=DEFAULT_BUILD):
    f = rec.unpack_desc(desc)
    kind = f["kind"]
    if f["target"] >= build.partitions and kind in (rec.KIND_LBIST, rec.KIND_MBIST):
        return False
    if not (f["offline"] or f["online"]):
        return False
    if f["online"] and not build.online_en:
        return False
    if f["watchdog"] == 0:
        return False
    if kind == rec.KIND_LBIST:
        patterns, length, k = f["patterns"], f["chain_length"], f["interval_log"]
        if f["seed"] == 0 or not 1 <= patterns <= rec.MAX_PATTERNS or not 1 <= length <= rec.MAX_CHAIN_LENGTH:
            return False
        if k > 20 or (length << k) < 8:
            return False
        return f["sig_base"] + -(-patterns >> k) <= rec.SIG_DEPTH
    if kind == rec.KIND_MBIST:
        if f["first_macro"] > f["last_macro"] or f["last_macro"] >= rec.GROUP_MACROS:
            return False
        if not 1 <= f["address_bits"] <= rec.MEM_ADDR_WIDTH or f["column_bits"] > f["address_bits"]:
            return False
        if not 1 <= f["data_width"] <= rec.MEM_DATA_WIDTH or not 1 <= f["read_latency"] <= 3:
            return False
        return not (f["repair_enable"] and not build.repair_en)
    if not build.osc_en:
        return False
    if kind == rec.KIND_TRIM:
        return f["target_count"] != 0 and rec.MIN_WINDOW <= f["window"] <= rec.MAX_WINDOW
    return (
        rec.MIN_WINDOW <= f["window"] <= rec.MAX_WINDOW
        and f["samples"] >= 3
        and f["osc_low"] <= f["osc_high"]
        and f["pll_low"] <= f["pll_high"]
    )


def record_in_range(kind, index, count, payload, build=DEFAULT_BUILD):
    if kind == rec.RECORD_TEST:
        return desc_in_range(payload, build)
    if kind == rec.RECORD_SIGNATURES:
        return 1 <= count <= 3 and index + count <= rec.SIG_DEPTH
    if kind == rec.RECORD_MICROCODE:
        return 1 <= count <= 8 and index + count <= rec.UCODE_DEPTH
    if kind == rec.RECORD_XMASK:
        return index < build.partitions
    if kind == rec.RECORD_RANGE_MASK:
        if not (1 <= count <= 3 and index + count <= rec.RANGE_ENTRIES):
            return False
        for i in range(count):
            entry = rec.unpack_range((payload >> (64 * i)) & ((1 << 64) - 1))
            if entry["valid"] and (entry["partition"] >= build.partitions or entry["first"] > entry["last"]):
                return False
        return True
    if kind == rec.RECORD_TRIM_TABLE:
        return build.osc_en
    return False


def builtin_schedule(build=DEFAULT_BUILD):
    """Descriptors of the fallback schedule."""
    schedule = []
    for group in range(build.groups):
        schedule.append(
            rec.pack_desc(
                rec.KIND_MBIST,
                target=group,
                offline=1,
                weight=1,
                watchdog=0xFFFF,
                builtin=1,
                first_macro=0,
                last_macro=15,
                address_bits=12,
                column_bits=2,
                fast_row=0,
                background=rec.BG_SOLID,
                data_width=144,
                read_latency=1,
                repair_enable=0,
            )
        )
    if build.osc_en:
        schedule.append(
            rec.pack_desc(
                rec.KIND_TRACE,
                offline=1,
                weight=1,
                watchdog=0xFFFF,
                window=1024,
                samples=3,
                osc_low=0,
                osc_high=0xFFFFF,
                pll_low=0,
                pll_high=0xFFFFF,
            )
        )
    return schedule


@dataclass
class BootResult:
    cause: int = rec.BOOT_CAUSE_NONE
    failed_record: int = 0
    bypass: bool = False
    schedule: list = field(default_factory=list)
    signatures: dict = field(default_factory=dict)
    microcode: dict = field(default_factory=dict)
    xmasks: dict = field(default_factory=dict)
    range_masks: dict = field(default_factory=dict)
    trim_table: list = None
    config: dict = None

    @property
    def valid(self):
        return self.cause == rec.BOOT_CAUSE_NONE

    @property
    def fallback(self):
        return not self.valid

    def boot_status(self):
        return rec.BOOT_STATUS_LAYOUT.pack(
            done=1,
            valid=int(self.valid),
            fallback=int(self.fallback),
            bypass=int(self.bypass),
            cause=self.cause,
            failed_record=self.failed_record & 0x7F,
            entries=len(self.schedule),
        )

    def offline_entries(self):
        if self.bypass:
            return []
        return [i for i, desc in enumerate(self.schedule) if rec.COMMON_LAYOUT.get(desc, "offline")]

    def online_entries(self, target):
        """Entries of an on-line session for a partition (0 to 15) or the clock unit (16)."""
        chosen = []
        for i, desc in enumerate(self.schedule):
            f = rec.unpack_desc(desc)
            if not f["online"]:
                continue
            if target == rec.ONLINE_TARGET_CLOCK and f["kind"] in (rec.KIND_TRIM, rec.KIND_TRACE):
                chosen.append(i)
            elif f["kind"] in (rec.KIND_LBIST, rec.KIND_MBIST) and f["target"] == target:
                chosen.append(i)
        return chosen

    def fault_sources(self):
        sources = 0
        if self.fallback:
            sources |= 1 << rec.FAULT_BOOT_FALLBACK
        if self.cause == rec.BOOT_CAUSE_WATCHDOG:
            sources |= 1 << rec.FAULT_BOOT_WATCHDOG
        return sources


RESET_CONFIG = {
    "budget": 0xFFF,
    "reset_policy": 0,
    "lock_timeout": 0x0010,
    "clksel_timeout": 0x0100,
    "quiesce_debounce": 0x0010,
    "quiesce_timeout": 0x0010,
}


def boot(image, build=DEFAULT_BUILD, axi_error_unit=None, watchdog_unit=None):
    """Checks an image as the boot unit does.

    axi_error_unit and watchdog_unit give the unit (-1 header, i record i) at which an AXI error
    or the boot watchdog strikes, before that unit's checks."""
    result = BootResult(config=dict(RESET_CONFIG))
    schedule = []
    offline = 0
    head = None

    def fail(cause, index):
        # a failing image never selects bypass, whatever its header said
        result.cause = cause
        result.failed_record = index
        result.bypass = False
        return finish()

    def finish():
        if result.valid:
            result.schedule = schedule
            result.config = {name: head[name] for name in RESET_CONFIG}
        else:
            result.schedule = builtin_schedule(build)
        return result

    def strike(unit):
        if watchdog_unit is not None and unit == watchdog_unit:
            return rec.BOOT_CAUSE_WATCHDOG
        if axi_error_unit is not None and unit == axi_error_unit:
            return rec.BOOT_CAUSE_AXI_ERROR
        return None

    cause = strike(-1)
    if cause:
        return fail(cause, 0)
    word = unit_word(image[0:UNIT_BYTES])
    if crc32(image[0:28]) != HEADER_LAYOUT.get(word, "crc"):
        return fail(rec.BOOT_CAUSE_HEADER_CRC, 0)
    head = HEADER_LAYOUT.unpack(word)
    if head["magic"] != rec.FLASH_MAGIC or head["record_count"] > rec.MAX_ENTRIES:
        return fail(rec.BOOT_CAUSE_HEADER_FIELD, 0)
    result.bypass = bool(head["bypass"])

    for index in range(head["record_count"]):
        cause = strike(index)
        if cause:
            return fail(cause, 0)
        offset = unit_offset(index)
        unit = image[offset : offset + UNIT_BYTES]
        if len(unit) < UNIT_BYTES:
            # the flash answers past the image with whatever it holds; the model reads erased bytes
            unit = bytes(unit) + b"\xff" * (UNIT_BYTES - len(unit))
        word = unit_word(unit)
        fields = RECORD_LAYOUT.unpack(word)
        if crc32(unit[0:28]) != fields["crc"]:
            return fail(rec.BOOT_CAUSE_RECORD_CRC, index)
        kind, first, count, payload = fields["type"], fields["index"], fields["count"], fields["payload"]
        if kind not in rec.RECORD_TYPES:
            return fail(rec.BOOT_CAUSE_RECORD_TYPE, index)
        if not record_in_range(kind, first, count, payload, build):
            return fail(rec.BOOT_CAUSE_RANGE, index)
        if kind == rec.RECORD_TEST:
            if rec.COMMON_LAYOUT.get(payload, "offline"):
                offline += 1
                if offline > rec.MAX_OFFLINE_TESTS:
                    return fail(rec.BOOT_CAUSE_OFFLINE_COUNT, index)
            schedule.append(payload)
        elif kind == rec.RECORD_SIGNATURES:
            for i in range(count):
                result.signatures[first + i] = (payload >> (64 * i)) & ((1 << 64) - 1)
        elif kind == rec.RECORD_MICROCODE:
            for i in range(count):
                result.microcode[first + i] = (payload >> (24 * i)) & ((1 << 24) - 1)
        elif kind == rec.RECORD_XMASK:
            result.xmasks[first] = payload & ((1 << 128) - 1)
        elif kind == rec.RECORD_RANGE_MASK:
            for i in range(count):
                result.range_masks[first + i] = (payload >> (64 * i)) & ((1 << 64) - 1)
        else:
            result.trim_table = [(payload >> (4 * c)) & 0xF for c in range(rec.TRIM_TABLE_ENTRIES)]

    return finish()
