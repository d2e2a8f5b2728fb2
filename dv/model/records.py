from dataclasses import dataclass

# build sizes
NUM_PARTITIONS = 16
NUM_CHAINS = 128
MAX_CHAIN_LENGTH = 512
NUM_GROUPS = 16
GROUP_MACROS = 16
NUM_ENGINES = 8
MEM_ADDR_WIDTH = 12
MEM_DATA_WIDTH = 144
MAX_ENTRIES = 128
MAX_OFFLINE_TESTS = 64
RQ_DEPTH = 64
RQ_SEQ_W = 8
RQ_SEQ_LSB = 16
RQ_SEQ_MODULO = 1 << RQ_SEQ_W
SIG_DEPTH = 256
UCODE_DEPTH = 32
RANGE_ENTRIES = 16
TRIM_TABLE_ENTRIES = 32
SPARE_ROWS = 2
SPARE_COLUMNS = 4
CAM_ENTRIES = 8
WDOG_UNIT_CYCLES = 1024
MAX_PATTERNS = 1 << 20
MIN_WINDOW = 256
MAX_WINDOW = 65536
CAPTURE_TIMEOUT_CYCLES = 4096
CAPTURE_ENTRIES = 8
MAX_CAPTURE_USED = 4
PULSE_MASK_W = 4
LOCK_STABLE_CYCLES = 1024
MAX_INTERVAL_LOG = 20
MIN_INTERVAL_SHIFTS = 8
BOOT_WATCHDOG_CYCLES = 1 << 20
SEED_DEPTH = 512
SEEDS_PER_BLOCK = 3
SEED_BLOCKS = -(-SEED_DEPTH // SEEDS_PER_BLOCK)
MAX_SEED_PERIOD_LOG = 8
MIN_SEED_SHIFTS = 8
GLOBAL_RESET_CYCLES = 64

# field widths
MACRO_W = 4
MACRO_ID_W = 8
BIT_W = 8
COARSE_W = 5
FINE_W = 7
TEMP_W = 4
COUNT_W = 20
WINDOW_W = 17
PRPG_W = 64
PATTERN_W = 24
MISR_W = 64
INSTR_W = 48
OP_W = 5
MARCH_OPS = 8
DETAIL_W = 96
PAYLOAD_W = 192

# execution slots
SLOT_LBIST_BASE = 0
SLOT_ENGINE_BASE = NUM_PARTITIONS
SLOT_OSC = NUM_PARTITIONS + NUM_ENGINES
NUM_SLOTS = SLOT_OSC + 1

# key values
FLASH_MAGIC = 0x4D425354
KEY_FIRST = 0x4D425354
KEY_SECOND = 0xB2BDACAB
ID_VALUE = 0x4D420100

# test kinds
KIND_LBIST = 0
KIND_MBIST = 1
KIND_TRIM = 2
KIND_TRACE = 3
KIND_NAMES = ("lbist", "mbist", "trim", "trace")

# march backgrounds
BG_SOLID = 0
BG_CHECKERBOARD = 1
BG_ROW_STRIPE = 2
BG_COLUMN_STRIPE = 3

# macro classes, two bits per position, position p of group g at [32g+2p+1:32g+2p]
MACRO_SRAM = 0
MACRO_REGFILE = 1
MACRO_TCAM = 2
MACRO_CLASS_NAMES = ("sram", "regfile", "tcam")
MACRO_CLASS_W = 2 * NUM_GROUPS * GROUP_MACROS
MACRO_CLASS_DEFAULT = sum(0xA5000000 << (32 * group) for group in range(NUM_GROUPS))


def macro_class(group, position, classes=MACRO_CLASS_DEFAULT):
    return (classes >> (32 * group + 2 * position)) & 3


def group_classes(group, classes=MACRO_CLASS_DEFAULT):
    """Classes of the sixteen positions of a group."""
    return tuple(macro_class(group, position, classes) for position in range(GROUP_MACROS))


def pack_macro_classes(groups):
    """The MACRO_CLASS value of per-group class lists, group 0 first."""
    value = 0
    for group, positions in enumerate(groups):
        for position, kind in enumerate(positions):
            value |= kind << (32 * group + 2 * position)
    return value


DEFAULT_GROUP_CLASSES = group_classes(0)

# march elements, actions, planes and search outcomes
ELEMENT_ONE_PORT = 0
ELEMENT_TWO_PORT = 1
ELEMENT_TCAM = 2
ELEMENT_BIT_WALK = 3
ELEMENT_NAMES = ("one-port", "two-port", "tcam", "bit walk")
ACTION_WRITE = 0
ACTION_READ = 1
ACTION_SEARCH = 2
PLANE_DATA = 0
PLANE_MASK = 1
OUTCOME_MISS = 0
OUTCOME_HIT_MULTI = 1
OUTCOME_HIT_SINGLE = 2
OUTCOME_HIT_MULTI_BELOW = 3
CLASS_ELEMENTS = {
    MACRO_SRAM: (ELEMENT_ONE_PORT,),
    MACRO_REGFILE: (ELEMENT_ONE_PORT, ELEMENT_TWO_PORT),
    MACRO_TCAM: (ELEMENT_ONE_PORT, ELEMENT_TCAM, ELEMENT_BIT_WALK),
}

# reset policies and fault classes
POLICY_NONE = 0
POLICY_ALWAYS = 1
POLICY_ON_FAIL = 2
CLASS_NONE = 0
CLASS_RECOVERABLE = 1
CLASS_UNRECOVERABLE = 2

# result status
STATUS_PASS = 0
STATUS_RETRIED = 1
STATUS_FAIL = 2
STATUS_TIMEOUT = 3
STATUS_SKIPPED = 4
STATUS_NAMES = ("pass", "retried", "fail", "timeout", "skipped")

# result causes
CAUSE_NONE = 0
CAUSE_MISMATCH = 1
CAUSE_WATCHDOG = 2
CAUSE_LOCK_LOSS = 3
CAUSE_LOCK_TIMEOUT = 4
CAUSE_QUIESCE_TIMEOUT = 5
CAUSE_QUIESCE_LOSS = 6
CAUSE_TARGET_TIMED_OUT = 7
CAUSE_OVER_BUDGET = 8
CAUSE_UNREPAIRABLE = 9
CAUSE_TOLERANCE = 10
CAUSE_INVALID_WINDOW = 11
CAUSE_LIMIT = 12
CAUSE_CLKSEL_TIMEOUT = 13
CAUSE_CAPTURE_TIMEOUT = 14
CAUSE_CAPTURE_STUCK = 15
CAUSE_CLASS_ELEMENT = 16

# repair outcome of an MBIST record
REPAIR_NONE = 0
REPAIR_REPAIRED = 1
REPAIR_UNREPAIRABLE = 2
REPAIR_DISABLED = 3

# slot completion status
DONE_PASS = 0
DONE_FAIL = 1
DONE_ABORTED = 2
DONE_SKIPPED = 3

# march to repair stream
FAIL_WORD = 0
FAIL_MACRO_END = 1
FAIL_RUN_END = 2

# fault sources
FAULT_LBIST_FAIL = 0
FAULT_LBIST_TIMEOUT = 1
FAULT_MBIST_FAIL = 2
FAULT_MBIST_TIMEOUT = 3
FAULT_OSC_FAIL = 4
FAULT_OSC_TIMEOUT = 5
FAULT_BOOT_FALLBACK = 6
FAULT_BOOT_WATCHDOG = 7
FAULT_FUSE_CRC = 8
FAULT_LOCK_TIMEOUT = 9
FAULT_LOCK_LOSS = 10
FAULT_CLKSEL_TIMEOUT = 11
FAULT_QUIESCE_TIMEOUT = 12
FAULT_QUIESCE_LOSS = 13
FAULT_KEY_SEQUENCE = 14
FAULT_PARITY = 15
FAULT_CAPTURE_TIMEOUT = 16
FAULT_DUMP = 17
NUM_FAULT_SOURCES = 18

# boot causes
BOOT_CAUSE_NONE = 0
BOOT_CAUSE_AXI_ERROR = 1
BOOT_CAUSE_HEADER_CRC = 2
BOOT_CAUSE_HEADER_FIELD = 3
BOOT_CAUSE_RECORD_CRC = 4
BOOT_CAUSE_RECORD_TYPE = 5
BOOT_CAUSE_RANGE = 6
BOOT_CAUSE_OFFLINE_COUNT = 7
BOOT_CAUSE_WATCHDOG = 8
BOOT_CAUSE_SEED_CRC = 9
BOOT_CAUSE_SEED_ORDER = 10
BOOT_CAUSE_SEED_FIELD = 11

# flash record types
RECORD_TEST = 0x01
RECORD_SIGNATURES = 0x02
RECORD_MICROCODE = 0x03
RECORD_XMASK = 0x04
RECORD_RANGE_MASK = 0x05
RECORD_TRIM_TABLE = 0x06
RECORD_SEED_BLOCK = 0x07
RECORD_CAPTURE_TABLE = 0x08
RECORD_DUMP_BUFFER = 0x09
RECORD_TYPES = (
    RECORD_TEST,
    RECORD_SIGNATURES,
    RECORD_MICROCODE,
    RECORD_XMASK,
    RECORD_RANGE_MASK,
    RECORD_TRIM_TABLE,
    RECORD_CAPTURE_TABLE,
    RECORD_DUMP_BUFFER,
)
# a seed block is legal only after the records, so it is not among RECORD_TYPES

# session states
SESSION_RESET = 0
SESSION_BOOT = 1
SESSION_OFFLINE = 2
SESSION_IDLE = 3
SESSION_ONLINE = 4
SESSION_CLOSING = 5
ONLINE_TARGET_CLOCK = NUM_PARTITIONS

# register map, byte addresses
REG_ID = 0x000
REG_KEY = 0x004
REG_LOCK = 0x008
REG_BOOT_STATUS = 0x00C
REG_SESSION_STATUS = 0x010
REG_SESSION_CTRL = 0x014
REG_BUDGET = 0x018
REG_RESET_POLICY = 0x01C
REG_FAULT_STATUS = 0x020
REG_FAULT_CLASS0 = 0x024
REG_FAULT_CLASS1 = 0x028
REG_FAULT_IRQ_EN = 0x02C
REG_FAULT_INJECT = 0x030
REG_EVENT_STATUS = 0x034
REG_RQ_STATUS = 0x038
REG_RQ_THRESHOLD = 0x03C
REG_RQ_DATA0 = 0x040
REG_RQ_DATA1 = 0x044
REG_RQ_DATA2 = 0x048
REG_RQ_DATA3 = 0x04C
REG_RQ_POP = 0x050
REG_PARITY_INJECT = 0x054
REG_QUIESCE_CFG = 0x058
REG_CLOCK_CFG = 0x05C
REG_FUSE_CTRL = 0x060
REG_FUSE_STATUS = 0x064
REG_TRIM_STATUS = 0x068
REG_BUILD = 0x06C
REG_CAPTURE_TABLE0 = 0x070
REG_CAPTURE_TABLE1 = 0x074
REG_DUMP_BASE = 0x078
REG_DUMP_SIZE = 0x07C
REG_DUMP_LIMIT = 0x080
REG_DUMP_TIMEOUT = 0x084
REG_DUMP_PTR = 0x088
REG_DUMP_STATUS = 0x08C
DUMP_REGISTERS = (REG_DUMP_BASE, REG_DUMP_SIZE, REG_DUMP_LIMIT, REG_DUMP_TIMEOUT, REG_DUMP_PTR, REG_DUMP_STATUS)

# scan dump configuration and its reset values
DUMP_TIMEOUT_RESET = 0x400
MAX_DUMP_LIMIT = 1 << 20
DUMP_ALIGN = 128
DUMP_CONFIG_RESET = {"base": 0, "size": 0, "limit": 0, "timeout": DUMP_TIMEOUT_RESET}

# reset values; TRIM_STATUS resets to the fuse codes and BUILD depends on the build
FAULT_CLASS0_RESET = sum(CLASS_RECOVERABLE << (2 * source) for source in range(15)) | (CLASS_UNRECOVERABLE << 30)
REGISTER_RESET = {
    REG_ID: ID_VALUE,
    REG_LOCK: 1,
    REG_BOOT_STATUS: 0,
    REG_SESSION_STATUS: 0,
    REG_BUDGET: 0xFFF,
    REG_RESET_POLICY: 0,
    REG_FAULT_STATUS: 0,
    REG_FAULT_CLASS0: FAULT_CLASS0_RESET,
    REG_FAULT_CLASS1: 0x5,
    REG_FAULT_IRQ_EN: 0,
    REG_EVENT_STATUS: 0,
    REG_RQ_STATUS: 0x100,
    REG_RQ_THRESHOLD: 0,
    REG_RQ_DATA0: 0,
    REG_RQ_DATA1: 0,
    REG_RQ_DATA2: 0,
    REG_RQ_DATA3: 0,
    REG_QUIESCE_CFG: 0x00100010,
    REG_CLOCK_CFG: 0x01000010,
    REG_FUSE_CTRL: 0,
    REG_FUSE_STATUS: 0,
    REG_CAPTURE_TABLE0: 0x01010301,
    REG_CAPTURE_TABLE1: 0x01010101,
    REG_DUMP_BASE: 0,
    REG_DUMP_SIZE: 0,
    REG_DUMP_LIMIT: 0,
    REG_DUMP_TIMEOUT: DUMP_TIMEOUT_RESET,
    REG_DUMP_PTR: 0,
    REG_DUMP_STATUS: 0,
}
WRITE_ONLY_REGISTERS = (REG_KEY, REG_SESSION_CTRL, REG_FAULT_INJECT, REG_RQ_POP, REG_PARITY_INJECT)


@dataclass(frozen=True)
class Build:
    online_en: bool = True
    repair_en: bool = True
    osc_en: bool = True
    partitions: int = NUM_PARTITIONS
    groups: int = NUM_GROUPS
    engines: int = NUM_ENGINES
    # MEM_ADDR_WIDTH, which BUILD does not report
    address_width: int = MEM_ADDR_WIDTH

    def build_register(self):
        return (
            int(self.online_en)
            | int(self.repair_en) << 1
            | int(self.osc_en) << 2
            | self.partitions << 8
            | self.groups << 16
            | self.engines << 24
        )


DEFAULT_BUILD = Build()
REDUCED_BUILD = Build(online_en=False, repair_en=False, osc_en=False)
NARROW_BUILD = Build(address_width=10)


class Layout:
    """Named bit fields of a packed word, each as (name, lsb, width)."""

    def __init__(self, width, fields):
        self.width = width
        self.fields = {name: (lsb, size) for name, lsb, size in fields}
        used = 0
        for name, (lsb, size) in self.fields.items():
            mask = ((1 << size) - 1) << lsb
            if lsb + size > width or used & mask:
                raise ValueError(f"field {name} overlaps or lies outside the word")
            used |= mask

    def pack(self, word=0, **values):
        for name, value in values.items():
            word = self.set(word, name, value)
        return word

    def set(self, word, name, value):
        lsb, size = self.fields[name]
        value = int(value)
        if not 0 <= value < 1 << size:
            raise ValueError(f"{name}={value} does not fit in {size} bits")
        return (word & ~(((1 << size) - 1) << lsb)) | (value << lsb)

    def get(self, word, name):
        lsb, size = self.fields[name]
        return (word >> lsb) & ((1 << size) - 1)

    def unpack(self, word):
        return {name: self.get(word, name) for name in self.fields}

    def unused_bits(self, word):
        """Bits of the word outside every field."""
        used = 0
        for lsb, size in self.fields.values():
            used |= ((1 << size) - 1) << lsb
        return word & ~used & ((1 << self.width) - 1)


# test descriptor, the 192-bit payload of a test record
DESC_W = 192
DESC_COMMON = [
    ("kind", 0, 2),
    ("target", 2, 4),
    ("offline", 6, 1),
    ("online", 7, 1),
    ("retry", 8, 1),
    ("dump", 9, 1),
    ("weight", 16, 8),
    ("watchdog", 24, 16),
    ("seed_base", 40, 9),
    ("seed_count", 49, 10),
    ("seed_period_log", 59, 4),
    ("reserved_seed", 63, 1),
]
SEED_FIELDS_MASK = ((1 << 24) - 1) << 40
LBIST_FIELDS = [
    ("seed", 64, 64),
    ("patterns", 128, 24),
    ("chain_length", 152, 10),
    ("interval_log", 162, 5),
    ("sig_base", 167, 8),
    ("at_speed", 176, 1),
    ("capture_first", 177, 3),
    ("capture_count", 180, 2),
]
MBIST_FIELDS = [
    ("program_start", 64, 5),
    ("builtin", 69, 1),
    ("first_macro", 70, 4),
    ("last_macro", 74, 4),
    ("address_bits", 78, 4),
    ("column_bits", 82, 4),
    ("fast_row", 86, 1),
    ("background", 87, 2),
    ("data_width", 89, 8),
    ("read_latency", 97, 2),
    ("repair_enable", 99, 1),
]
TRIM_FIELDS = [
    ("target_count", 64, 20),
    ("window", 84, 17),
    ("reciprocal", 101, 16),
    ("tolerance", 117, 12),
]
TRACE_FIELDS = [
    ("osc_low", 64, 20),
    ("osc_high", 84, 20),
    ("pll_low", 104, 20),
    ("pll_high", 124, 20),
    ("window", 151, 17),
    ("samples", 168, 8),
]
COMMON_LAYOUT = Layout(DESC_W, DESC_COMMON)
KIND_LAYOUTS = {
    KIND_LBIST: Layout(DESC_W, DESC_COMMON + LBIST_FIELDS),
    KIND_MBIST: Layout(DESC_W, DESC_COMMON + MBIST_FIELDS),
    KIND_TRIM: Layout(DESC_W, DESC_COMMON + TRIM_FIELDS),
    KIND_TRACE: Layout(DESC_W, DESC_COMMON + TRACE_FIELDS),
}


def pack_desc(kind, **fields):
    """A test descriptor; the window length of trim and trace is given in reference cycles."""
    return KIND_LAYOUTS[kind].pack(kind=kind, **fields)


def unpack_desc(word):
    kind = COMMON_LAYOUT.get(word, "kind")
    return KIND_LAYOUTS[kind].unpack(word)


def total_patterns(fields):
    """Patterns of an LBIST descriptor's test, T = N + S * P."""
    return fields["patterns"] + (fields["seed_count"] << fields["seed_period_log"])


def desc_partition(fields):
    """Partition of a descriptor's test, None for the oscillator kinds."""
    return fields["target"] if fields["kind"] in (KIND_LBIST, KIND_MBIST) else None


# flash header and records, 256 bits with byte i at bits [8i+7:8i]
UNIT_BYTES = 32
HEADER_LAYOUT = Layout(
    256,
    [
        ("magic", 0, 32),
        ("record_count", 32, 8),
        ("bypass", 40, 1),
        ("budget", 48, 12),
        ("reset_policy", 64, 32),
        ("lock_timeout", 96, 16),
        ("clksel_timeout", 112, 16),
        ("quiesce_debounce", 128, 16),
        ("quiesce_timeout", 144, 16),
        ("seed_count", 160, 16),
        ("crc", 224, 32),
    ],
)
RECORD_LAYOUT = Layout(
    256,
    [
        ("type", 0, 8),
        ("index", 8, 8),
        ("count", 16, 8),
        ("reserved", 24, 8),
        ("payload", 32, 192),
        ("crc", 224, 32),
    ],
)

RANGE_LAYOUT = Layout(
    64,
    [
        ("first", 0, 24),
        ("last", 24, 24),
        ("chain", 48, 7),
        ("partition", 55, 4),
        ("valid", 63, 1),
    ],
)

OP_LAYOUT = Layout(OP_W, [("action", 0, 2), ("invert", 2, 1), ("mode", 3, 2)])
INSTR_LAYOUT = Layout(
    INSTR_W,
    [
        ("down", 0, 1),
        ("last_op", 1, 3),
        ("element", 4, 2),
        ("solid", 6, 1),
        ("end", 7, 1),
    ]
    + [(f"op{i}", 8 + OP_W * i, OP_W) for i in range(MARCH_OPS)],
)


# capture procedures, entry e of the table at [8e+4:8e] of the record payload and the registers
CAPTURE_PROC_LAYOUT = Layout(5, [("mask", 0, PULSE_MASK_W), ("los", 4, 1)])


@dataclass(frozen=True)
class CaptureProc:
    """Pulse mask (bit i is a pulse in cycle i of the capture window) and launch-on-shift."""

    mask: int
    los: bool = False

    def pack(self):
        return CAPTURE_PROC_LAYOUT.pack(mask=self.mask, los=int(self.los))

    @classmethod
    def unpack(cls, value):
        return cls(CAPTURE_PROC_LAYOUT.get(value, "mask"), bool(CAPTURE_PROC_LAYOUT.get(value, "los")))


CAPTURE_TABLE_RESET = (CaptureProc(0b0001), CaptureProc(0b0011)) + (CaptureProc(0b0001),) * 6


def pack_capture_table(table):
    """The 64-bit payload of a capture table record, also CAPTURE_TABLE1 and CAPTURE_TABLE0 read
    as one word."""
    return sum(proc.pack() << (8 * e) for e, proc in enumerate(table))


def unpack_capture_table(payload):
    """Procedures of a capture table payload; reserved bits are ignored."""
    return tuple(CaptureProc.unpack(payload >> (8 * e)) for e in range(CAPTURE_ENTRIES))


def capture_table_port(table):
    """The table as capture_table_t, entry e at [5e+4:5e]."""
    return sum(proc.pack() << (CAPTURE_PROC_LAYOUT.width * e) for e, proc in enumerate(table))


def capture_table_registers(table):
    """Read-back values of CAPTURE_TABLE0 and CAPTURE_TABLE1."""
    word = pack_capture_table(table)
    return {REG_CAPTURE_TABLE0: word & 0xFFFFFFFF, REG_CAPTURE_TABLE1: word >> 32}


def capture_entries(fields):
    """Table entries used by an LBIST descriptor's fields, in pattern order."""
    first = fields["capture_first"]
    return list(range(first, first + fields["capture_count"] + 1))


def pack_range(first, last, chain, partition, valid=1):
    return RANGE_LAYOUT.pack(first=first, last=last, chain=chain, partition=partition, valid=valid)


def unpack_range(word):
    return RANGE_LAYOUT.unpack(word)


def pack_op(op):
    """An operation given as (action, inverted) or (action, inverted, mode); a read or write of
    the old two-field form is (is_read, inverted)."""
    action, inverted, *rest = op
    return OP_LAYOUT.pack(action=int(action), invert=int(inverted), mode=int(rest[0]) if rest else 0)


def unpack_op(value):
    fields = OP_LAYOUT.unpack(value)
    return fields["action"], fields["invert"], fields["mode"]


def pack_instr(ops, down=False, end=False, element=ELEMENT_ONE_PORT, solid=False, unused=()):
    """ops is a list of one to eight operations as pack_op takes them; unused fills the op slots
    above the last operation index with raw 5-bit values."""
    if not 1 <= len(ops) <= MARCH_OPS:
        raise ValueError("an element has one to eight operations")
    word = INSTR_LAYOUT.pack(down=int(down), last_op=len(ops) - 1, element=element, solid=int(solid), end=int(end))
    for i, op in enumerate(ops):
        word = INSTR_LAYOUT.set(word, f"op{i}", pack_op(op))
    for i, value in enumerate(unused, start=len(ops)):
        word = INSTR_LAYOUT.set(word, f"op{i}", value)
    return word


def unpack_instr(word):
    """Fields of an instruction; ops are (action, inverted, mode) up to the last operation index."""
    fields = INSTR_LAYOUT.unpack(word)
    ops = [unpack_op(fields[f"op{i}"]) for i in range(fields["last_op"] + 1)]
    return {
        "down": bool(fields["down"]),
        "element": fields["element"],
        "solid": bool(fields["solid"]),
        "ops": ops,
        "end": bool(fields["end"]),
    }


def instr_rule_broken(word):
    """Which instruction rule of the Records section a word breaks, None when it passes."""
    instr = unpack_instr(word)
    element, ops, solid = instr["element"], instr["ops"], instr["solid"]
    if element == ELEMENT_ONE_PORT:
        if solid:
            return "solid one-port"
        if any(action not in (ACTION_WRITE, ACTION_READ) or mode for action, _, mode in ops):
            return "one-port operation"
    elif element == ELEMENT_TWO_PORT:
        if solid:
            return "solid two-port"
        if len(ops) != 2 or ops[0][0] != ACTION_READ or ops[1][0] != ACTION_WRITE or ops[0][2] or ops[1][2]:
            return "two-port operations"
    elif element == ELEMENT_TCAM:
        for action, _, mode in ops:
            if action == 3:
                return "tcam action"
            if action != ACTION_SEARCH and mode > PLANE_MASK:
                return "tcam plane"
    else:
        if solid:
            return "solid bit walk"
        if any(action != ACTION_SEARCH or mode != OUTCOME_MISS for action, _, mode in ops):
            return "bit walk operation"
    return None


def instr_ok(word):
    return instr_rule_broken(word) is None


# result record
RECORD_W = 128
DETAIL_LSB = 32
RESULT_LAYOUT = Layout(
    RECORD_W,
    [
        ("entry", 0, 7),
        ("kind", 7, 2),
        ("target", 9, 4),
        ("status", 13, 3),
        ("runs", 16, 2),
        ("cause_low", 18, 4),
        ("online", 22, 1),
        ("cause_high", 23, 1),
        ("reserved", 24, 8),
        ("detail", 32, 96),
    ],
)
LBIST_DETAIL = Layout(96, [("misr", 0, 64), ("interval", 64, 24)])
# the same detail with the dump status and sequence bits 4:0 of the run
LBIST_DUMP_DETAIL = Layout(96, [("misr", 0, 64), ("interval", 64, 24), ("dump_status", 88, 3), ("dump_seq", 91, 5)])
MBIST_DETAIL = Layout(
    96,
    [
        ("macro", 0, 4),
        ("address", 4, 12),
        ("low_bit", 16, 8),
        ("fail_bits", 24, 8),
        ("repair", 32, 2),
        ("cam_overflow", 34, 1),
        ("search", 35, 1),
    ],
)
# the same detail when bit 35 marks the first failure as a search
MBIST_SEARCH_DETAIL = Layout(
    96,
    [
        ("macro", 0, 4),
        ("address", 4, 12),
        ("hit", 16, 1),
        ("multi_hit", 17, 1),
        ("index", 18, 12),
        ("reserved_search", 30, 2),
        ("repair", 32, 2),
        ("cam_overflow", 34, 1),
        ("search", 35, 1),
    ],
)
OSC_DETAIL = Layout(96, [("coarse", 0, 5), ("fine", 5, 7), ("temp", 12, 4), ("count", 16, 20), ("windows", 36, 8)])
DETAIL_LAYOUTS = {KIND_LBIST: LBIST_DETAIL, KIND_MBIST: MBIST_DETAIL, KIND_TRIM: OSC_DETAIL, KIND_TRACE: OSC_DETAIL}


@dataclass(frozen=True)
class ResultRecord:
    entry: int
    kind: int
    target: int
    status: int
    runs: int
    cause: int
    online: int
    detail: int = 0
    reserved: int = 0

    def pack(self):
        return RESULT_LAYOUT.pack(
            entry=self.entry,
            kind=self.kind,
            target=self.target,
            status=self.status,
            runs=self.runs,
            cause_low=self.cause & 0xF,
            cause_high=self.cause >> 4,
            online=self.online,
            reserved=self.reserved,
            detail=self.detail,
        )

    @classmethod
    def unpack(cls, word):
        fields = RESULT_LAYOUT.unpack(word)
        fields["cause"] = fields.pop("cause_high") << 4 | fields.pop("cause_low")
        return cls(**fields)

    def words(self):
        """The record as RQ_DATA0 to RQ_DATA3."""
        word = self.pack()
        return [(word >> (32 * i)) & 0xFFFFFFFF for i in range(4)]

    def detail_fields(self):
        if self.kind == KIND_MBIST:
            return mbist_detail_fields(self.detail)
        return DETAIL_LAYOUTS[self.kind].unpack(self.detail)

    def describe(self):
        return (
            f"entry {self.entry} {KIND_NAMES[self.kind]} target {self.target} "
            f"{STATUS_NAMES[self.status] if self.status < 5 else self.status} runs {self.runs} "
            f"cause {self.cause} online {self.online} detail {self.detail:#x}"
        )


def pack_lbist_detail(misr, interval, dump_status=0, dump_seq=0):
    """dump_seq is the whole sequence number; the detail keeps bits 4:0."""
    return LBIST_DUMP_DETAIL.pack(misr=misr, interval=interval, dump_status=dump_status, dump_seq=dump_seq & 0x1F)


def pack_mbist_detail(macro=0, address=0, low_bit=0, fail_bits=0, repair=0, cam_overflow=0, search=None):
    """MBIST detail; search is None for a read, or (hit, multi_hit, index) for a failing search."""
    if search is None:
        return MBIST_DETAIL.pack(
            macro=macro, address=address, low_bit=low_bit, fail_bits=fail_bits, repair=repair,
            cam_overflow=cam_overflow,
        )
    hit, multi_hit, index = search
    return MBIST_SEARCH_DETAIL.pack(
        macro=macro, address=address, hit=hit, multi_hit=multi_hit, index=index, repair=repair,
        cam_overflow=cam_overflow, search=1,
    )


def mbist_detail_fields(detail):
    layout = MBIST_SEARCH_DETAIL if MBIST_DETAIL.get(detail, "search") else MBIST_DETAIL
    return layout.unpack(detail)


def pack_osc_detail(coarse, fine, temp, count, windows):
    return OSC_DETAIL.pack(coarse=coarse, fine=fine, temp=temp, count=count, windows=windows)


# slot interface of the scheduler
DONE_W = 104
DONE_LAYOUT = Layout(DONE_W, [("status", 0, 2), ("cause", 2, 5), ("new_repair", 7, 1), ("detail", 8, 96)])
START_W = DESC_W + 9
START_LAYOUT = Layout(START_W, [("desc", 0, DESC_W), ("online", 192, 1), ("run", 193, 1), ("entry", 194, 7)])

# march to repair stream and its answer
# a search fail word carries hit, multiple hit and index in the low bits of bits; an uncovered
# fail word never reaches the CAM
FAIL_W = 6 + MACRO_W + MEM_ADDR_WIDTH + MEM_DATA_WIDTH
FAIL_LAYOUT = Layout(
    FAIL_W,
    [("kind", 0, 2), ("run_passed", 2, 1), ("uncovered", 3, 1), ("search", 4, 1), ("macro", 5, 4),
     ("address", 9, 12), ("bits", 21, MEM_DATA_WIDTH), ("run_failed", 21 + MEM_DATA_WIDTH, 1)],
)
SEARCH_RESULT_LAYOUT = Layout(16, [("hit", 0, 1), ("multi_hit", 1, 1), ("index", 2, 12), ("reserved", 14, 2)])
REPAIR_RESPONSE_W = 4
REPAIR_RESPONSE_LAYOUT = Layout(REPAIR_RESPONSE_W, [("outcome", 0, 2), ("cam_overflow", 2, 1), ("new_repair", 3, 1)])

# repair and fuse words; the low REPAIR_W bits are the word a collar chain holds
REPAIR_W = 62
REPAIR_WORD_W = 128
REPAIR_LAYOUT = Layout(
    REPAIR_WORD_W,
    [
        ("row0", 0, 12),
        ("row0_valid", 12, 1),
        ("row1", 13, 12),
        ("row1_valid", 25, 1),
        ("col0", 26, 8),
        ("col0_valid", 34, 1),
        ("col1", 35, 8),
        ("col1_valid", 43, 1),
        ("col2", 44, 8),
        ("col2_valid", 52, 1),
        ("col3", 53, 8),
        ("col3_valid", 61, 1),
        ("reserved_low", 62, 2),
        ("macro", 64, 8),
        ("reserved_high", 72, 24),
        ("crc", 96, 32),
    ],
)


@dataclass
class Repair:
    """Spare slots of one macro: rows[i] and columns[j] are None when the slot is empty."""

    rows: list
    columns: list
    macro: int = 0

    @classmethod
    def empty(cls, macro=0):
        return cls([None] * SPARE_ROWS, [None] * SPARE_COLUMNS, macro)

    def copy(self):
        return Repair(list(self.rows), list(self.columns), self.macro)

    def used_rows(self):
        return [row for row in self.rows if row is not None]

    def used_columns(self):
        return [column for column in self.columns if column is not None]

    def encode(self):
        """The repair word of a collar chain, without macro and CRC."""
        word = 0
        for i, row in enumerate(self.rows):
            if row is not None:
                word = REPAIR_LAYOUT.pack(word, **{f"row{i}": row, f"row{i}_valid": 1})
        for j, column in enumerate(self.columns):
            if column is not None:
                word = REPAIR_LAYOUT.pack(word, **{f"col{j}": column, f"col{j}_valid": 1})
        return word

    def pack(self, crc=None, reserved_low=0, reserved_high=0):
        """The 128-bit fuse word; the CRC is computed with zlib unless given."""
        import zlib

        word = REPAIR_LAYOUT.pack(
            self.encode(), macro=self.macro, reserved_low=reserved_low, reserved_high=reserved_high
        )
        if crc is None:
            crc = zlib.crc32((word & ((1 << 96) - 1)).to_bytes(12, "little"))
        return REPAIR_LAYOUT.set(word, "crc", crc)

    @classmethod
    def unpack(cls, word):
        fields = REPAIR_LAYOUT.unpack(word)
        rows = [fields[f"row{i}"] if fields[f"row{i}_valid"] else None for i in range(SPARE_ROWS)]
        columns = [fields[f"col{j}"] if fields[f"col{j}_valid"] else None for j in range(SPARE_COLUMNS)]
        return cls(rows, columns, fields["macro"])


def repair_crc_ok(word):
    import zlib

    return zlib.crc32((word & ((1 << 96) - 1)).to_bytes(12, "little")) == REPAIR_LAYOUT.get(word, "crc")


# boot_status_t and boot_config_t on the boot unit ports
BOOT_STATUS_PORT_LAYOUT = Layout(
    24,
    [
        ("done", 0, 1),
        ("valid", 1, 1),
        ("fallback", 2, 1),
        ("bypass", 3, 1),
        ("cause", 4, 4),
        # the record index, or the seed block index for causes 9 to 11
        ("failed_record", 8, 8),
        ("entries", 16, 8),
    ],
)
BOOT_CONFIG_LAYOUT = Layout(
    108,
    [
        ("budget", 0, 12),
        ("reset_policy", 12, 32),
        ("lock_timeout", 44, 16),
        ("clksel_timeout", 60, 16),
        ("quiesce_debounce", 76, 16),
        ("quiesce_timeout", 92, 16),
    ],
)

# dump_config_t, and boot_config_t with it above the header values
DUMP_CONFIG_LAYOUT = Layout(101, [("timeout", 0, 16), ("limit", 16, 21), ("size", 37, 32), ("base", 69, 32)])
BOOT_CONFIG_PORT_LAYOUT = Layout(
    BOOT_CONFIG_LAYOUT.width + DUMP_CONFIG_LAYOUT.width,
    [(name, lsb, size) for name, (lsb, size) in BOOT_CONFIG_LAYOUT.fields.items()]
    + [("dump_" + name, BOOT_CONFIG_LAYOUT.width + lsb, size)
       for name, (lsb, size) in DUMP_CONFIG_LAYOUT.fields.items()],
)


def pack_boot_config(config, dump=DUMP_CONFIG_RESET):
    """boot_config_t from header values (BOOT_CONFIG_LAYOUT names) and a dump configuration;
    a header value not given is 0."""
    return BOOT_CONFIG_PORT_LAYOUT.pack(**config, **{"dump_" + name: value for name, value in dump.items()})


def unpack_boot_config(word):
    """(header values, dump configuration) of a boot_config_t."""
    fields = BOOT_CONFIG_PORT_LAYOUT.unpack(word)
    return ({name: fields[name] for name in BOOT_CONFIG_LAYOUT.fields},
            {name: fields["dump_" + name] for name in DUMP_CONFIG_LAYOUT.fields})


# online_cmd_t from the register block
ONLINE_CMD_LAYOUT = Layout(6, [("valid", 0, 1), ("target", 1, 5)])

# config_t from the register block
CONFIG_LAYOUT = Layout(
    172,
    [
        ("fuse_program_enable", 0, 1),
        ("queue_threshold", 1, 7),
        ("queue_irq_enable", 8, 1),
        ("session_irq_enable", 9, 1),
        ("fault_irq_enable", 10, NUM_FAULT_SOURCES),
        ("fault_class", 28, 2 * NUM_FAULT_SOURCES),
        ("reset_policy", 64, 32),
        ("clksel_timeout", 96, 16),
        ("lock_timeout", 112, 16),
        ("quiesce_timeout", 128, 16),
        ("quiesce_debounce", 144, 16),
        ("budget", 160, 12),
    ],
)

# registers with fields
BOOT_STATUS_LAYOUT = Layout(
    32,
    [
        ("done", 0, 1),
        ("valid", 1, 1),
        ("fallback", 2, 1),
        ("bypass", 3, 1),
        ("cause", 4, 4),
        # the record index, or the seed block index for causes 9 to 11
        ("failed_record", 8, 8),
        ("entries", 16, 8),
    ],
)
SESSION_STATUS_LAYOUT = Layout(32, [("state", 0, 3), ("target", 4, 5)])
SESSION_CTRL_LAYOUT = Layout(32, [("target", 0, 5), ("start", 8, 1)])
RQ_STATUS_LAYOUT = Layout(32, [("level", 0, 7), ("empty", 8, 1), ("full", 9, 1), ("sequence", RQ_SEQ_LSB, RQ_SEQ_W)])
RQ_POP_LAYOUT = Layout(32, [("sequence", 0, RQ_SEQ_W)])
QUIESCE_CFG_LAYOUT = Layout(32, [("debounce", 0, 16), ("timeout", 16, 16)])
CLOCK_CFG_LAYOUT = Layout(32, [("lock_timeout", 0, 16), ("clksel_timeout", 16, 16)])
FUSE_STATUS_LAYOUT = Layout(32, [("done", 0, 1), ("corrupt", 8, 8)])
TRIM_STATUS_LAYOUT = Layout(32, [("coarse", 0, 5), ("fine", 5, 7), ("temp", 12, 4)])
FAULT_STATUS_LAYOUT = Layout(32, [("sources", 0, NUM_FAULT_SOURCES), ("injected_rec", 30, 1), ("injected_unrec", 31, 1)])
FAULT_IRQ_EN_LAYOUT = Layout(32, [("sources", 0, NUM_FAULT_SOURCES), ("session_done", 29, 1), ("queue", 30, 1)])
DUMP_STATUS_LAYOUT = Layout(32, [("busy", 0, 1), ("hung", 1, 1), ("next_seq", 8, 8)])
DUMP_RECORD_LAYOUT = Layout(PAYLOAD_W, [("base", 0, 32), ("size", 32, 32), ("limit", 64, 32), ("timeout", 96, 16)])

# trim codes, as on the fuse port {temp, fine, coarse}
TRIM_CODES_LAYOUT = Layout(16, [("coarse", 0, 5), ("fine", 5, 7), ("temp", 12, 4)])


def pack_trim_table(table):
    """Temperature codes of the trim table, entry c at bits [4c+3:4c]."""
    return sum((code & 0xF) << (TEMP_W * coarse) for coarse, code in enumerate(table))


def pack_config(rng=None, **values):
    """config_t; a field not given is zero, or random from rng so that a unit must ignore it."""
    word = 0
    for name, (_, size) in sorted(CONFIG_LAYOUT.fields.items(), key=lambda item: -item[1][0]):
        value = values.get(name, rng.getrandbits(size) if rng else 0)
        word = CONFIG_LAYOUT.set(word, name, value & ((1 << size) - 1))
    return word
