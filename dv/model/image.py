import zlib
from dataclasses import dataclass, field

from . import records as rec
from .records import DEFAULT_BUILD, HEADER_LAYOUT, KIND_LAYOUTS, RECORD_LAYOUT, UNIT_BYTES


MICROCODE_PER_RECORD = rec.PAYLOAD_W // rec.INSTR_W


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


def record_fields(unit):
    return RECORD_LAYOUT.unpack(unit_word(unit))


def header(record_count, bypass=0, budget=0xFFF, reset_policy=0, lock_timeout=0x0010, clksel_timeout=0x0100,
           quiesce_debounce=0x0010, quiesce_timeout=0x0010, magic=rec.FLASH_MAGIC, crc=None, seed_count=0):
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
        seed_count=seed_count,
    )
    return seal(word, crc)


def record(kind, index, count, payload, crc=None, reserved=0):
    return seal(RECORD_LAYOUT.pack(type=kind, index=index, count=count, reserved=reserved, payload=payload), crc)


def test_record(entry, desc):
    return record(rec.RECORD_TEST, entry, 1, desc)


def signature_record(index, signatures):
    payload = sum((value & ((1 << 64) - 1)) << (64 * i) for i, value in enumerate(signatures))
    return record(rec.RECORD_SIGNATURES, index, len(signatures), payload)


def microcode_record(index, instructions, count=None):
    """Up to four 48-bit instructions from index; count defaults to the number given."""
    payload = sum(value << (rec.INSTR_W * i) for i, value in enumerate(instructions))
    return record(rec.RECORD_MICROCODE, index, len(instructions) if count is None else count, payload)


def xmask_record(partition, mask):
    return record(rec.RECORD_XMASK, partition, 1, mask)


def range_record(index, entries):
    payload = sum(value << (64 * i) for i, value in enumerate(entries))
    return record(rec.RECORD_RANGE_MASK, index, len(entries), payload)


def trim_table_record(table):
    return record(rec.RECORD_TRIM_TABLE, 0, 1, rec.pack_trim_table(table))


def capture_table_record(table, index=0, count=1, reserved=0):
    """reserved fills the payload bits outside the procedures."""
    payload = rec.pack_capture_table(table)
    spare = sum(0xE0 << (8 * e) for e in range(rec.CAPTURE_ENTRIES)) | ((1 << 192) - (1 << 64))
    return record(rec.RECORD_CAPTURE_TABLE, index, count, payload | (reserved & spare))


def dump_buffer_payload(base=0, size=0, limit=0, timeout=rec.DUMP_TIMEOUT_RESET, reserved=0):
    """reserved fills payload bits [191:112], which must be 0."""
    payload = rec.DUMP_RECORD_LAYOUT.pack(base=base, size=size, limit=limit, timeout=timeout)
    return payload | (reserved << 112) & ((1 << rec.PAYLOAD_W) - 1)


def dump_buffer_record(base=0, size=0, limit=0, timeout=rec.DUMP_TIMEOUT_RESET, index=0, count=1, reserved=0, crc=None):
    return record(rec.RECORD_DUMP_BUFFER, index, count, dump_buffer_payload(base, size, limit, timeout, reserved), crc)


def seed_block_record(index, seeds, count=None, crc=None):
    """Seed block index with up to three seeds; count defaults to the number of seeds given."""
    payload = sum((value & ((1 << 64) - 1)) << (64 * i) for i, value in enumerate(seeds))
    return record(rec.RECORD_SEED_BLOCK, index, len(seeds) if count is None else count, payload, crc)


def chunks(values, size):
    return [values[i : i + size] for i in range(0, len(values), size)]


def signature_records(base, signatures):
    return [signature_record(base + 3 * i, part) for i, part in enumerate(chunks(list(signatures), 3))]


def microcode_records(start, instructions):
    parts = chunks(list(instructions), MICROCODE_PER_RECORD)
    return [microcode_record(start + MICROCODE_PER_RECORD * i, part) for i, part in enumerate(parts)]


def seed_blocks(seeds):
    """The seed table as seed blocks, three seeds a block."""
    return [seed_block_record(i, part) for i, part in enumerate(chunks(list(seeds), rec.SEEDS_PER_BLOCK))]


def build_image(head, records, seed_blocks=()):
    """Header fields (a dict) and records and seed blocks as 32-byte units. The header's record
    count is the number of records and its seed count the sum of the block counts, unless given."""
    head = dict(head)
    head.setdefault("record_count", len(records))
    head.setdefault("seed_count", sum(record_fields(unit)["count"] for unit in seed_blocks))
    return header(**head) + b"".join(bytes(unit) for unit in list(records) + list(seed_blocks))


# corruption helpers
def unit_offset(index):
    """Byte offset of record index in an image; -1 is the header, and seed block j is unit
    record_count + j."""
    return UNIT_BYTES * (index + 1)


def flip_bit(unit, bit):
    data = bytearray(unit)
    data[bit // 8] ^= 1 << (bit % 8)
    return bytes(data)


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


# boot checks
def capture_in_range(fields, table=rec.CAPTURE_TABLE_RESET):
    """Capture rules of an LBIST descriptor against the table in force."""
    if fields["capture_first"] + fields["capture_count"] + 1 > rec.CAPTURE_ENTRIES:
        return False
    return fields["at_speed"] or not any(table[e].los for e in rec.capture_entries(fields))


def seeds_in_range(f, seed_count):
    """Seed rules of an LBIST descriptor against the header's seed count."""
    seeds, length = f["seed_count"], f["chain_length"]
    if f["reserved_seed"] or seeds > rec.SEED_DEPTH:
        return False
    if not seeds:
        return True
    if f["seed_base"] + seeds > seed_count or f["seed_period_log"] > rec.MAX_SEED_PERIOD_LOG:
        return False
    return (length << f["seed_period_log"]) >= rec.MIN_SEED_SHIFTS and f["patterns"] * length >= rec.MIN_SEED_SHIFTS


def desc_in_range(desc, build=DEFAULT_BUILD, capture_table=rec.CAPTURE_TABLE_RESET, seed_count=0):
    """Range rules of a test descriptor; seed_count is the header's."""
    f = rec.unpack_desc(desc)
    kind = f["kind"]
    if kind != rec.KIND_LBIST and (desc & rec.SEED_FIELDS_MASK or f["dump"]):
        return False
    if f["dump"] and not f["retry"]:
        return False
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
        if k > rec.MAX_INTERVAL_LOG or (length << k) < rec.MIN_INTERVAL_SHIFTS:
            return False
        if not capture_in_range(f, capture_table) or not seeds_in_range(f, seed_count):
            return False
        total = rec.total_patterns(f)
        return total <= rec.MAX_PATTERNS and f["sig_base"] + -(-total >> k) <= rec.SIG_DEPTH
    if kind == rec.KIND_MBIST:
        if f["first_macro"] > f["last_macro"] or f["last_macro"] >= rec.GROUP_MACROS:
            return False
        if not 1 <= f["address_bits"] <= build.address_width or f["column_bits"] > f["address_bits"]:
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


def microcode_in_range(index, count, payload):
    """Range rules of a microcode record: count, index and the instruction rules of each of the
    count instructions."""
    if not (1 <= count <= MICROCODE_PER_RECORD and index + count <= rec.UCODE_DEPTH):
        return False
    words = [(payload >> (rec.INSTR_W * i)) & ((1 << rec.INSTR_W) - 1) for i in range(count)]
    return all(rec.instr_ok(word) for word in words)


def record_in_range(kind, index, count, payload, build=DEFAULT_BUILD, capture_table=rec.CAPTURE_TABLE_RESET,
                    after_test=False, after_capture_table=False, seed_count=0, after_dump_buffer=False):
    """Range rules of one record. capture_table, after_test, after_capture_table and
    after_dump_buffer carry what the records before it left: the capture table in force, and
    whether a test record, a capture table record or a dump buffer record came earlier.
    seed_count is the header's."""
    if kind == rec.RECORD_TEST:
        return desc_in_range(payload, build, capture_table, seed_count)
    if kind == rec.RECORD_CAPTURE_TABLE:
        if after_test or after_capture_table:
            return False
        return all(proc.mask for proc in rec.unpack_capture_table(payload))
    if kind == rec.RECORD_SIGNATURES:
        return 1 <= count <= 3 and index + count <= rec.SIG_DEPTH
    if kind == rec.RECORD_MICROCODE:
        return microcode_in_range(index, count, payload)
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
    if kind == rec.RECORD_DUMP_BUFFER:
        return not after_dump_buffer and dump_buffer_in_range(payload)
    return False


def dump_buffer_in_range(payload):
    """Range rules of a dump buffer payload; index and count are not checked."""
    f = rec.DUMP_RECORD_LAYOUT.unpack(payload)
    if f["base"] % rec.DUMP_ALIGN or f["size"] % rec.DUMP_ALIGN or f["base"] + f["size"] > 1 << 32:
        return False
    return f["limit"] <= rec.MAX_DUMP_LIMIT and not payload >> 112


def record_writes(kind, index, count, payload, entry):
    """Table writes of a record that passed its checks, as (table, index, data); entry is the
    schedule entry a test record takes."""
    if kind == rec.RECORD_TEST:
        return [("sched", entry, payload)]
    if kind == rec.RECORD_SIGNATURES:
        return [("sig", index + i, (payload >> (64 * i)) & ((1 << 64) - 1)) for i in range(count)]
    if kind == rec.RECORD_MICROCODE:
        return [("ucode", index + i, (payload >> (rec.INSTR_W * i)) & ((1 << rec.INSTR_W) - 1)) for i in range(count)]
    if kind == rec.RECORD_XMASK:
        return [("xmask", index, payload & ((1 << rec.NUM_CHAINS) - 1))]
    if kind == rec.RECORD_RANGE_MASK:
        return [("range", index + i, (payload >> (64 * i)) & ((1 << 64) - 1)) for i in range(count)]
    if kind in (rec.RECORD_CAPTURE_TABLE, rec.RECORD_DUMP_BUFFER):
        # registers loaded by the boot unit, not table writes; see BootResult.capture_table and dump
        return []
    return [("trim", 0, payload & ((1 << (rec.TEMP_W * rec.TRIM_TABLE_ENTRIES)) - 1))]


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
                address_bits=build.address_width,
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
    capture_table: tuple = rec.CAPTURE_TABLE_RESET
    seeds: list = field(default_factory=list)
    config: dict = None
    dump: dict = field(default_factory=lambda: dict(rec.DUMP_CONFIG_RESET))
    dump_record: dict = None
    writes: list = field(default_factory=list)
    record_writes: list = field(default_factory=list)

    @property
    def valid(self):
        return self.cause == rec.BOOT_CAUSE_NONE

    @property
    def fallback(self):
        return not self.valid

    @property
    def failed_index(self):
        """Failing record, or failing seed block for causes 9 to 11."""
        return self.failed_record

    def boot_status(self):
        return rec.BOOT_STATUS_LAYOUT.pack(
            done=1,
            valid=int(self.valid),
            fallback=int(self.fallback),
            bypass=int(self.bypass),
            cause=self.cause,
            failed_record=self.failed_record,
            entries=len(self.schedule),
        )

    def dump_registers(self):
        """DUMP_BASE, DUMP_SIZE, DUMP_LIMIT, DUMP_TIMEOUT and DUMP_PTR after boot."""
        dump = self.dump
        return {rec.REG_DUMP_BASE: dump["base"], rec.REG_DUMP_SIZE: dump["size"], rec.REG_DUMP_LIMIT: dump["limit"],
                rec.REG_DUMP_TIMEOUT: dump["timeout"], rec.REG_DUMP_PTR: 0}

    def boot_config(self):
        """boot_config_t that goes out with the configuration pulse of a valid image."""
        return rec.pack_boot_config(self.config, self.dump)

    def capture_registers(self):
        """CAPTURE_TABLE0 and CAPTURE_TABLE1 after boot."""
        return rec.capture_table_registers(self.capture_table)

    def port_status(self):
        """boot_status_t fields as the boot unit drives them."""
        return {
            "done": 1,
            "valid": int(self.valid),
            "fallback": int(self.fallback),
            "bypass": int(self.bypass),
            "cause": self.cause,
            "failed_record": self.failed_record,
            "entries": len(self.schedule),
        }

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
    """Checks an image as the boot unit does, and lists the table writes in order.

    axi_error_unit and watchdog_unit give the unit (-1 header, i record i, record_count + j seed
    block j) at which an AXI error or the boot watchdog strikes, before that unit's checks. A
    watchdog at the unit after the last seed block strikes once every unit is checked. The seed
    RAM writes are listed as ("seed", address, seed)."""
    result = BootResult(config=dict(RESET_CONFIG))
    schedule = []
    offline = 0
    head = None
    capture_loaded = False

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
            if result.dump_record is not None:
                result.dump = dict(result.dump_record)
        else:
            result.schedule = builtin_schedule(build)
            result.writes += [("sched", entry, desc) for entry, desc in enumerate(result.schedule)]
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
    if head["seed_count"] > rec.SEED_DEPTH:
        return fail(rec.BOOT_CAUSE_HEADER_FIELD, 0)
    result.bypass = bool(head["bypass"])

    for index in range(head["record_count"]):
        cause = strike(index)
        if cause:
            return fail(cause, 0)
        unit = read_unit(image, index)
        word = unit_word(unit)
        fields = RECORD_LAYOUT.unpack(word)
        if crc32(unit[0:28]) != fields["crc"]:
            return fail(rec.BOOT_CAUSE_RECORD_CRC, index)
        kind, first, count, payload = fields["type"], fields["index"], fields["count"], fields["payload"]
        if kind not in rec.RECORD_TYPES:
            return fail(rec.BOOT_CAUSE_RECORD_TYPE, index)
        if not record_in_range(kind, first, count, payload, build, result.capture_table, bool(schedule),
                               capture_loaded, head["seed_count"], result.dump_record is not None):
            return fail(rec.BOOT_CAUSE_RANGE, index)
        if kind == rec.RECORD_TEST and rec.COMMON_LAYOUT.get(payload, "offline"):
            offline += 1
            if offline > rec.MAX_OFFLINE_TESTS:
                return fail(rec.BOOT_CAUSE_OFFLINE_COUNT, index)
        writes = record_writes(kind, first, count, payload, len(schedule))
        result.writes += writes
        result.record_writes.append(writes)
        if kind == rec.RECORD_TEST:
            schedule.append(payload)
        elif kind == rec.RECORD_SIGNATURES:
            for i in range(count):
                result.signatures[first + i] = (payload >> (64 * i)) & ((1 << 64) - 1)
        elif kind == rec.RECORD_MICROCODE:
            for i in range(count):
                result.microcode[first + i] = (payload >> (rec.INSTR_W * i)) & ((1 << rec.INSTR_W) - 1)
        elif kind == rec.RECORD_XMASK:
            result.xmasks[first] = payload & ((1 << rec.NUM_CHAINS) - 1)
        elif kind == rec.RECORD_RANGE_MASK:
            for i in range(count):
                result.range_masks[first + i] = (payload >> (64 * i)) & ((1 << 64) - 1)
        elif kind == rec.RECORD_CAPTURE_TABLE:
            result.capture_table = rec.unpack_capture_table(payload)
            capture_loaded = True
        elif kind == rec.RECORD_DUMP_BUFFER:
            result.dump_record = rec.DUMP_RECORD_LAYOUT.unpack(payload)
        else:
            result.trim_table = [(payload >> (4 * c)) & 0xF for c in range(rec.TRIM_TABLE_ENTRIES)]

    blocks = -(-head["seed_count"] // rec.SEEDS_PER_BLOCK)
    for block in range(blocks):
        cause = strike(head["record_count"] + block)
        if cause:
            return fail(cause, 0)
        unit = read_unit(image, head["record_count"] + block)
        fields = RECORD_LAYOUT.unpack(unit_word(unit))
        if crc32(unit[0:28]) != fields["crc"]:
            return fail(rec.BOOT_CAUSE_SEED_CRC, block)
        if fields["type"] != rec.RECORD_SEED_BLOCK or fields["index"] != block:
            return fail(rec.BOOT_CAUSE_SEED_ORDER, block)
        count = min(rec.SEEDS_PER_BLOCK, head["seed_count"] - rec.SEEDS_PER_BLOCK * block)
        seeds = [(fields["payload"] >> (64 * s)) & ((1 << 64) - 1) for s in range(count)]
        if fields["count"] != count or 0 in seeds:
            return fail(rec.BOOT_CAUSE_SEED_FIELD, block)
        writes = [("seed", len(result.seeds) + s, seed) for s, seed in enumerate(seeds)]
        result.writes += writes
        result.record_writes.append(writes)
        result.seeds += seeds

    if watchdog_unit == head["record_count"] + blocks:
        return fail(rec.BOOT_CAUSE_WATCHDOG, 0)
    return finish()


def read_unit(image, index):
    offset = unit_offset(index)
    unit = bytes(image[offset : offset + UNIT_BYTES])
    # the flash answers past the image with whatever it holds; the model reads erased bytes
    return unit + b"\xff" * (UNIT_BYTES - len(unit))


# random images
def random_common(rng, build, kind):
    online = rng.random() < 0.3 if build.online_en else False
    offline = 1 if not online else rng.randrange(2)
    target = rng.randrange(build.partitions) if kind in (rec.KIND_LBIST, rec.KIND_MBIST) else 0
    return {
        "target": target,
        "offline": int(offline),
        "online": int(online),
        "retry": rng.randrange(2),
        "weight": rng.randrange(256),
        "watchdog": rng.randrange(1, 1 << 16),
    }


def random_capture_table(rng, los=0.3):
    """Eight procedures, each launch-on-shift with probability los."""
    return tuple(rec.CaptureProc(rng.randrange(1, 16), rng.random() < los) for _ in range(rec.CAPTURE_ENTRIES))


def random_lbist(rng, capture_table=rec.CAPTURE_TABLE_RESET, seed_count=0):
    """Legal LBIST fields. With a header seed count, half of the tests take some of their
    patterns from seeds; without one the random draws are those of a plain test."""
    count = rng.randrange(rec.MAX_CAPTURE_USED)
    first = rng.randrange(rec.CAPTURE_ENTRIES - count)
    los = any(capture_table[e].los for e in range(first, first + count + 1))
    k = rng.randrange(0, 9)
    chain = rng.randrange(max(1, -(-rec.MIN_INTERVAL_SHIFTS // (1 << k))), rec.MAX_CHAIN_LENGTH + 1)
    intervals = rng.randrange(1, 33)
    low = (intervals - 1) * (1 << k) + 1
    high = min(intervals * (1 << k), rec.MAX_PATTERNS)
    fields = {
        "seed": rng.randrange(1, 1 << rec.PRPG_W),
        "patterns": rng.randrange(low, high + 1),
        "chain_length": chain,
        "interval_log": k,
        "sig_base": rng.randrange(0, rec.SIG_DEPTH - intervals + 1),
        "at_speed": 1 if los else rng.randrange(2),
        "capture_first": first,
        "capture_count": count,
    }
    if seed_count and rng.random() < 0.5:
        fields.update(random_seed_fields(rng, fields["patterns"], chain, seed_count))
    return fields


def random_seed_fields(rng, total, chain, seed_count):
    """Seed fields that keep T = total patterns for a chain length, or none when N would
    fall below its minimum."""
    least = -(-rec.MIN_SEED_SHIFTS // chain)
    period_log = rng.randrange((least - 1).bit_length(), rec.MAX_SEED_PERIOD_LOG + 1)
    most = min(seed_count, (total - least) >> period_log)
    if most < 1:
        return {}
    seeds = rng.randrange(1, most + 1)
    return {
        "patterns": total - (seeds << period_log),
        "seed_base": rng.randrange(seed_count - seeds + 1),
        "seed_count": seeds,
        "seed_period_log": period_log,
    }


def random_mbist(rng, build):
    address_bits = rng.randrange(1, build.address_width + 1)
    first = rng.randrange(rec.GROUP_MACROS)
    return {
        "program_start": rng.randrange(rec.UCODE_DEPTH),
        "builtin": rng.randrange(2),
        "first_macro": first,
        "last_macro": rng.randrange(first, rec.GROUP_MACROS),
        "address_bits": address_bits,
        "column_bits": rng.randrange(0, address_bits + 1),
        "fast_row": rng.randrange(2),
        "background": rng.randrange(4),
        "data_width": rng.randrange(1, rec.MEM_DATA_WIDTH + 1),
        "read_latency": rng.randrange(1, 4),
        "repair_enable": rng.randrange(2) if build.repair_en else 0,
    }


def random_trim(rng):
    return {
        "target_count": rng.randrange(1, 1 << rec.COUNT_W),
        "window": rng.randrange(rec.MIN_WINDOW, rec.MAX_WINDOW + 1),
        "reciprocal": rng.randrange(1 << 16),
        "tolerance": rng.randrange(1 << 12),
    }


def random_trace(rng):
    osc_low = rng.randrange(1 << rec.COUNT_W)
    pll_low = rng.randrange(1 << rec.COUNT_W)
    return {
        "osc_low": osc_low,
        "osc_high": rng.randrange(osc_low, 1 << rec.COUNT_W),
        "pll_low": pll_low,
        "pll_high": rng.randrange(pll_low, 1 << rec.COUNT_W),
        "window": rng.randrange(rec.MIN_WINDOW, rec.MAX_WINDOW + 1),
        "samples": rng.randrange(3, 256),
    }


def random_test(rng, build, offline=None, capture_table=rec.CAPTURE_TABLE_RESET, seed_count=0):
    """A legal test record; offline=False gives an on-line only test. seed_count is the header's."""
    kinds = [rec.KIND_LBIST, rec.KIND_MBIST] + ([rec.KIND_TRIM, rec.KIND_TRACE] if build.osc_en else [])
    kind = rng.choice(kinds)
    fields = random_common(rng, build, kind)
    if offline is not None:
        fields["offline"] = int(offline)
        if not offline:
            fields["online"] = 1
    if kind == rec.KIND_LBIST:
        fields.update(random_lbist(rng, capture_table, seed_count))
    elif kind == rec.KIND_MBIST:
        fields.update(random_mbist(rng, build))
    elif kind == rec.KIND_TRIM:
        fields.update(random_trim(rng))
    else:
        fields.update(random_trace(rng))
    return record(rec.RECORD_TEST, 0, 0, rec.pack_desc(kind, **fields), reserved=rng.randrange(256))


def random_data(rng, build):
    """A legal table record of a random type."""
    kinds = [rec.RECORD_SIGNATURES, rec.RECORD_MICROCODE, rec.RECORD_XMASK, rec.RECORD_RANGE_MASK]
    if build.osc_en:
        kinds.append(rec.RECORD_TRIM_TABLE)
    kind = rng.choice(kinds)
    payload = rng.randrange(1 << 192)
    if kind == rec.RECORD_SIGNATURES:
        count = rng.randrange(1, 4)
        return record(kind, rng.randrange(0, rec.SIG_DEPTH - count + 1), count, payload)
    if kind == rec.RECORD_MICROCODE:
        count = rng.randrange(1, MICROCODE_PER_RECORD + 1)
        words = [random_instruction(rng) for _ in range(count)]
        return microcode_record(rng.randrange(0, rec.UCODE_DEPTH - count + 1), words)
    if kind == rec.RECORD_XMASK:
        return record(kind, rng.randrange(build.partitions), rng.randrange(256), payload)
    if kind == rec.RECORD_RANGE_MASK:
        count = rng.randrange(1, 4)
        entries = 0
        for slot in range(3):
            first = rng.randrange(1 << rec.PATTERN_W)
            last = rng.randrange(first, 1 << rec.PATTERN_W)
            chain = rng.randrange(rec.NUM_CHAINS)
            partition = rng.randrange(build.partitions)
            entries |= rec.pack_range(first, last, chain, partition, rng.randrange(2)) << (64 * slot)
        return record(kind, rng.randrange(0, rec.RANGE_ENTRIES - count + 1), count, entries)
    return record(kind, rng.randrange(256), rng.randrange(256), payload)


def random_instruction(rng, element=None):
    """A 48-bit instruction that passes the instruction rules, with random bits in the unused
    operation slots and in the inverted bits."""
    element = rng.randrange(4) if element is None else element
    if element == rec.ELEMENT_TWO_PORT:
        ops = [(rec.ACTION_READ, rng.randrange(2)), (rec.ACTION_WRITE, rng.randrange(2))]
        solid = False
    else:
        ops = []
        for _ in range(rng.randrange(1, rec.MARCH_OPS + 1)):
            if element == rec.ELEMENT_ONE_PORT:
                ops.append((rng.randrange(2), rng.randrange(2)))
            elif element == rec.ELEMENT_BIT_WALK:
                ops.append((rec.ACTION_SEARCH, rng.randrange(2), rec.OUTCOME_MISS))
            else:
                action = rng.randrange(3)
                ops.append((action, rng.randrange(2), rng.randrange(4 if action == rec.ACTION_SEARCH else 2)))
        solid = element == rec.ELEMENT_TCAM and bool(rng.randrange(2))
    unused = [rng.randrange(1 << rec.OP_W) for _ in range(rec.MARCH_OPS - len(ops))]
    return rec.pack_instr(ops, down=rng.randrange(2), end=rng.randrange(2), element=element, solid=solid,
                          unused=unused)


def instruction_faults():
    """Instructions that break exactly one instruction rule, one for every rule."""
    def one_port(**change):
        return rec.pack_instr(change.pop("ops", [(0, 0), (1, 0)]), element=rec.ELEMENT_ONE_PORT, **change)

    def two_port(ops, **change):
        return rec.pack_instr(ops, element=rec.ELEMENT_TWO_PORT, **change)

    def tcam(ops):
        return rec.pack_instr(ops, element=rec.ELEMENT_TCAM)

    def walk(ops, **change):
        return rec.pack_instr(ops, element=rec.ELEMENT_BIT_WALK, **change)

    return [
        one_port(solid=True),
        one_port(ops=[(0, 0), (rec.ACTION_SEARCH, 0)]),
        one_port(ops=[(3, 1)]),
        one_port(ops=[(1, 0, rec.PLANE_MASK)]),
        one_port(ops=[(0, 1, 2)]),
        two_port([(1, 0), (0, 1)], solid=True),
        two_port([(1, 0), (0, 1), (1, 1)]),
        two_port([(1, 0)]),
        two_port([(0, 0), (1, 1)]),
        two_port([(1, 0), (1, 1)]),
        two_port([(1, 0, 1), (0, 1)]),
        two_port([(1, 0), (0, 1, 2)]),
        tcam([(0, 0), (3, 0)]),
        tcam([(1, 0, 2)]),
        tcam([(0, 1, 3)]),
        walk([(rec.ACTION_SEARCH, 0)], solid=True),
        walk([(rec.ACTION_SEARCH, 1, rec.OUTCOME_HIT_MULTI)]),
        walk([(rec.ACTION_READ, 0)]),
        walk([(rec.ACTION_SEARCH, 0), (rec.ACTION_WRITE, 0)]),
    ]


def random_seeds(rng, count):
    """A seed table of nonzero seeds."""
    return [rng.randrange(1, 1 << rec.PRPG_W) for _ in range(count)]


def random_records(rng, build, count, offline_limit=rec.MAX_OFFLINE_TESTS, capture_table=None, seed_count=0):
    """count legal records, about half of them tests, at most offline_limit off-line.

    capture_table True or False asks for one capture table record or none; by default a third
    of the images hold one. It is placed before the first test record, and the LBIST tests
    follow its rules. seed_count is the header's, for the LBIST seed fields."""
    if capture_table is None:
        capture_table = count > 0 and rng.random() < 0.3
    table = random_capture_table(rng) if capture_table else rec.CAPTURE_TABLE_RESET
    records = []
    offline_tests = 0
    for _ in range(count - 1 if capture_table else count):
        full = offline_tests >= offline_limit
        if rng.random() < 0.5 and (build.online_en or not full):
            unit = random_test(rng, build, offline=False if full else None, capture_table=table, seed_count=seed_count)
            if rec.COMMON_LAYOUT.get(record_fields(unit)["payload"], "offline"):
                offline_tests += 1
        else:
            unit = random_data(rng, build)
        records.append(unit)
    if capture_table:
        tests = [i for i, unit in enumerate(records) if record_fields(unit)["type"] == rec.RECORD_TEST]
        position = rng.randrange(min(tests, default=len(records)) + 1)
        unit = capture_table_record(table, rng.randrange(256), rng.randrange(256), rng.getrandbits(192))
        records.insert(position, unit)
    return records


def image_capture_table(records):
    """The capture table that the records of a legal image leave."""
    for unit in records:
        values = record_fields(unit)
        if values["type"] == rec.RECORD_CAPTURE_TABLE:
            return rec.unpack_capture_table(values["payload"])
    return rec.CAPTURE_TABLE_RESET


def with_record_fields(unit, **fields):
    """The record with some header fields (RECORD_LAYOUT names) or its payload replaced, resealed."""
    values = record_fields(unit)
    values.update(fields)
    return record(values["type"], values["index"], values["count"], values["payload"], reserved=values["reserved"])


def with_test_fields(unit, **fields):
    """The test record with some descriptor fields replaced, resealed."""
    payload = record_fields(unit)["payload"]
    kind = rec.COMMON_LAYOUT.get(payload, "kind")
    return with_record_fields(unit, payload=KIND_LAYOUTS[kind].pack(payload, **fields))


def descriptor_faults(build):
    """Descriptor changes that break exactly one range rule, by test kind."""
    faults = {
        rec.KIND_LBIST: [
            {"seed": 0},
            {"patterns": 0},
            {"patterns": rec.MAX_PATTERNS + 1, "interval_log": rec.MAX_INTERVAL_LOG, "sig_base": 0},
            {"chain_length": 0},
            {"chain_length": rec.MAX_CHAIN_LENGTH + 1},
            {"interval_log": rec.MAX_INTERVAL_LOG + 1, "chain_length": 8},
            {"chain_length": 3, "interval_log": 1},
            {"chain_length": 1, "interval_log": 2},
            {"patterns": 1000, "interval_log": 6, "sig_base": 250, "chain_length": 8},
            {"watchdog": 0},
            {"offline": 0, "online": 0},
            {"capture_first": 7, "capture_count": 1},
            {"capture_first": 5, "capture_count": 3},
        ],
        rec.KIND_MBIST: [
            {"address_bits": 0, "column_bits": 0},
            {"address_bits": build.address_width + 1},
            {"address_bits": 4, "column_bits": 5},
            {"first_macro": 9, "last_macro": 8},
            {"data_width": 0},
            {"data_width": rec.MEM_DATA_WIDTH + 1},
            {"read_latency": 0},
            {"watchdog": 0},
        ],
        rec.KIND_TRIM: [
            {"window": rec.MIN_WINDOW - 1},
            {"window": rec.MAX_WINDOW + 1},
            {"target_count": 0},
        ],
        rec.KIND_TRACE: [
            {"window": rec.MIN_WINDOW - 1},
            {"window": rec.MAX_WINDOW + 1},
            {"samples": 2},
            {"osc_low": 5, "osc_high": 4},
            {"pll_low": 7, "pll_high": 6},
        ],
    }
    if not build.repair_en:
        faults[rec.KIND_MBIST].append({"repair_enable": 1})
    if not build.online_en:
        faults[rec.KIND_LBIST].append({"online": 1})
    return faults


def seed_faults(kind, seed_count=0):
    """Descriptor changes that break a seed rule of a legal test of a kind, against the
    header's seed count. For LBIST they suit a test with N and L of at least 8."""
    if kind != rec.KIND_LBIST:
        return [{"seed_base": 1}, {"seed_count": 1}, {"seed_period_log": 1}, {"reserved_seed": 1},
                {"seed_base": 1 << 8}, {"seed_count": 1 << 9}, {"seed_period_log": 8}]
    return [
        {"reserved_seed": 1},
        {"seed_count": rec.SEED_DEPTH + 1, "seed_base": 0},
        {"seed_count": 1, "seed_base": seed_count},
        {"seed_count": seed_count, "seed_base": 1} if seed_count else {"seed_count": 1, "seed_base": 0},
        {"seed_count": 1, "seed_base": 0, "seed_period_log": rec.MAX_SEED_PERIOD_LOG + 1},
        {"seed_count": 1, "seed_base": 0, "seed_period_log": 0, "chain_length": rec.MIN_SEED_SHIFTS - 1},
        {"seed_count": 1, "seed_base": 0, "seed_period_log": 3, "chain_length": 1, "patterns": rec.MIN_SEED_SHIFTS - 1,
         "interval_log": 3},
    ]


def dump_flag_faults(kind):
    """Descriptor changes that break a rule of the dump flag in a legal test of a kind."""
    if kind == rec.KIND_LBIST:
        return [{"dump": 1, "retry": 0}]
    return [{"dump": 1}, {"dump": 1, "retry": 1}]


def dump_buffer_faults():
    """Dump buffer payload fields that break exactly one range rule, as dump_buffer_payload
    arguments; a second record is out of range too."""
    return [
        {"base": 0x1040, "size": 0x1000},
        {"base": 0x1000, "size": 0x1001},
        {"base": 0x1000, "size": 0x1040},
        {"base": (1 << 32) - 0x1000, "size": 0x1080},
        {"base": 0, "size": 0x1000, "limit": rec.MAX_DUMP_LIMIT + 1},
        {"base": 0, "size": 0x1000, "reserved": 1},
        {"base": 0, "size": 0x1000, "reserved": 1 << 79},
    ]


def table_faults(build):
    """Header changes of table records that break exactly one range rule, as (type, change)."""
    return [
        (rec.RECORD_SIGNATURES, {"count": 0}),
        (rec.RECORD_SIGNATURES, {"count": 4, "index": 0}),
        (rec.RECORD_SIGNATURES, {"count": 2, "index": rec.SIG_DEPTH - 1}),
        (rec.RECORD_MICROCODE, {"count": 0}),
        (rec.RECORD_MICROCODE, {"count": MICROCODE_PER_RECORD + 1, "index": 0}),
        (rec.RECORD_MICROCODE, {"count": MICROCODE_PER_RECORD, "index": rec.UCODE_DEPTH - MICROCODE_PER_RECORD + 1}),
        (rec.RECORD_XMASK, {"index": build.partitions}),
        (rec.RECORD_XMASK, {"index": 200}),
        (rec.RECORD_RANGE_MASK, {"count": 0}),
        (rec.RECORD_RANGE_MASK, {"count": 4, "index": 0}),
        (rec.RECORD_RANGE_MASK, {"count": 3, "index": rec.RANGE_ENTRIES - 2}),
    ]


def capture_table_faults(payload):
    """Payloads of a legal capture table record with one procedure mask cleared, one per entry."""
    return [payload & ~(0xF << (8 * e)) for e in range(rec.CAPTURE_ENTRIES)]


def launch_faults(capture_table):
    """LBIST descriptor changes that use a launch-on-shift entry of the table without at speed."""
    return [
        {"at_speed": 0, "capture_first": e, "capture_count": 0}
        for e, proc in enumerate(capture_table)
        if proc.los
    ]


def break_record(rng, build, unit, capture_table=rec.CAPTURE_TABLE_RESET):
    """One random fault in a legal record: a range rule broken, a flipped bit or a bad type.
    capture_table is the table in force for the record."""
    choice = rng.random()
    if choice < 0.15:
        return flip_bit(unit, rng.randrange(256))
    if choice < 0.25:
        return with_record_fields(unit, type=rng.choice([0x00, 0x07, 0x0A, 0x41, 0xFF]))
    values = record_fields(unit)
    if values["type"] == rec.RECORD_TEST:
        kind = rec.COMMON_LAYOUT.get(values["payload"], "kind")
        options = descriptor_faults(build)[kind]
        if kind == rec.KIND_LBIST:
            options = options + launch_faults(capture_table)
        return with_test_fields(unit, **rng.choice(options))
    if values["type"] == rec.RECORD_CAPTURE_TABLE:
        return with_record_fields(unit, payload=rng.choice(capture_table_faults(values["payload"])))
    options = [change for kind, change in table_faults(build) if kind == values["type"]]
    if values["type"] == rec.RECORD_RANGE_MASK:
        slot = rng.randrange(values["count"])
        bad = rec.pack_range(10, 9, 0, 0, 1) << (64 * slot)
        keep = values["payload"] & ~(((1 << 64) - 1) << (64 * slot))
        options.append({"payload": keep | bad})
    if values["type"] == rec.RECORD_MICROCODE and 1 <= values["count"] <= MICROCODE_PER_RECORD:
        slot = rng.randrange(values["count"])
        keep = values["payload"] & ~(((1 << rec.INSTR_W) - 1) << (rec.INSTR_W * slot))
        bad = rng.choice(instruction_faults()) << (rec.INSTR_W * slot)
        options.append({"payload": keep | bad})
    if not options:
        return flip_bit(unit, rng.randrange(256))
    return with_record_fields(unit, **rng.choice(options))
