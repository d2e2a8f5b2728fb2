"""March test model, SRAM model and field packing for the march unit tests.

Everything here follows the MBIST section of the interface specification:
element order, address orders, backgrounds, the data-width mask and the
built-in March C- program. Nothing is taken from the RTL.
"""

from dataclasses import dataclass, field

# package sizes
NUM_GROUPS = 16
NUM_ENGINES = 8
MACRO_W = 4
MEM_ADDR_WIDTH = 12
MEM_DATA_WIDTH = 144
UCODE_DEPTH = 32

# encodings
BG_SOLID, BG_CHECKERBOARD, BG_ROW_STRIPE, BG_COLUMN_STRIPE = range(4)
FAIL_WORD, FAIL_MACRO_END, FAIL_RUN_END = range(3)
DONE_PASS, DONE_FAIL, DONE_ABORTED, DONE_SKIPPED = range(4)
CAUSE_NONE, CAUSE_MISMATCH, CAUSE_UNREPAIRABLE = 0, 1, 9
REPAIR_NONE, REPAIR_REPAIRED, REPAIR_UNREPAIRABLE, REPAIR_DISABLED = range(4)
KIND_MBIST = 1
FAULT_PARITY = 15


class Fields:
    """Packs and unpacks LSB-first bit fields of a packed struct."""

    def __init__(self, *layout):
        self.layout = []
        position = 0
        for name, width in layout:
            self.layout.append((name, position, width))
            position += width
        self.width = position

    def pack(self, **values):
        word = 0
        for name, position, width in self.layout:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), (name, value)
            word |= value << position
        return word

    def unpack(self, word):
        return {
            name: (word >> position) & ((1 << width) - 1)
            for name, position, width in self.layout
        }


MBIST_FIELDS = Fields(
    ("program_start", 5),
    ("builtin_program", 1),
    ("first_macro", 4),
    ("last_macro", 4),
    ("address_bits", 4),
    ("column_bits", 4),
    ("fast_row", 1),
    ("background", 2),
    ("data_width", 8),
    ("read_latency", 2),
    ("repair_enable", 1),
    ("reserved", 92),
)
COMMON_FIELDS = Fields(
    ("kind", 2),
    ("target", 4),
    ("offline", 1),
    ("online", 1),
    ("retry", 1),
    ("reserved_low", 7),
    ("weight", 8),
    ("watchdog", 16),
    ("reserved_high", 24),
)
START_FIELDS = Fields(("desc", 192), ("online", 1), ("run", 1), ("entry", 7))
DONE_FIELDS = Fields(("status", 2), ("cause", 4), ("new_repair", 1), ("detail", 96))
DETAIL_FIELDS = Fields(
    ("macro", 4),
    ("address", 12),
    ("low_bit", 8),
    ("fail_bits", 8),
    ("repair", 2),
    ("cam_overflow", 1),
    ("reserved", 61),
)
FAIL_FIELDS = Fields(
    ("kind", 2), ("run_passed", 1), ("macro", 4), ("address", 12), ("bits", 144)
)
RESPONSE_FIELDS = Fields(("outcome", 2), ("cam_overflow", 1), ("new_repair", 1))
INSTR_FIELDS = Fields(
    ("down", 1),
    ("last_op", 3),
    ("is_read", 8),
    ("polarity", 8),
    ("end_flag", 1),
    ("reserved", 3),
)


@dataclass
class Element:
    """One march element: order and operations (is_read, inverted)."""

    down: bool
    ops: list
    end: bool = False

    def encode(self):
        is_read = sum(1 << i for i, (read, _) in enumerate(self.ops) if read)
        polarity = sum(1 << i for i, (_, inv) in enumerate(self.ops) if inv)
        return INSTR_FIELDS.pack(
            down=int(self.down),
            last_op=len(self.ops) - 1,
            is_read=is_read,
            polarity=polarity,
            end_flag=int(self.end),
        )


def element(order, *ops, end=False):
    """element("up", "w0", "r0", "w1") with 0 = background, 1 = inverse."""
    parsed = [(op[0] == "r", op[1] == "1") for op in ops]
    return Element(down=order == "down", ops=parsed, end=end)


MARCH_C_MINUS = [
    element("up", "w0"),
    element("up", "r0", "w1"),
    element("up", "r1", "w0"),
    element("down", "r0", "w1"),
    element("down", "r1", "w0"),
    element("up", "r0", end=True),
]


def decode_program(store, start):
    """Elements from start to the first end flag, as a stored program runs."""
    program = []
    index = start
    while True:
        fields_ = INSTR_FIELDS.unpack(store[index])
        ops = [
            ((fields_["is_read"] >> i) & 1 == 1, (fields_["polarity"] >> i) & 1 == 1)
            for i in range(fields_["last_op"] + 1)
        ]
        program.append(Element(down=bool(fields_["down"]), ops=ops, end=bool(fields_["end_flag"])))
        if fields_["end_flag"] or index == UCODE_DEPTH - 1:
            return program
        index += 1


@dataclass
class MarchTest:
    group: int = 0
    first_macro: int = 0
    last_macro: int = 0
    address_bits: int = 12
    column_bits: int = 2
    fast_row: int = 0
    background: int = BG_SOLID
    data_width: int = 144
    read_latency: int = 1
    repair_enable: int = 0
    builtin_program: int = 1
    program_start: int = 0
    run: int = 0
    entry: int = 0

    def start_word(self):
        fields_ = MBIST_FIELDS.pack(
            program_start=self.program_start,
            builtin_program=self.builtin_program,
            first_macro=self.first_macro,
            last_macro=self.last_macro,
            address_bits=self.address_bits,
            column_bits=self.column_bits,
            fast_row=self.fast_row,
            background=self.background,
            data_width=self.data_width,
            read_latency=self.read_latency,
            repair_enable=self.repair_enable,
        )
        common = COMMON_FIELDS.pack(
            kind=KIND_MBIST, target=self.group, offline=1, weight=1, watchdog=0xFFFF
        )
        return START_FIELDS.pack(desc=(fields_ << 64) | common, run=self.run, entry=self.entry)

    @property
    def mask(self):
        return (1 << min(self.data_width, MEM_DATA_WIDTH)) - 1


def address_order(test, down):
    words = 1 << test.address_bits
    c = test.column_bits
    if test.fast_row:
        rows = 1 << (test.address_bits - c)
        order = [(row << c) | col for col in range(1 << c) for row in range(rows)]
    else:
        order = list(range(words))
    return order[::-1] if down else order


def background(test, address):
    c = test.column_bits
    row = address >> c
    col = address & ((1 << c) - 1)
    word = 0
    for b in range(min(test.data_width, MEM_DATA_WIDTH)):
        if test.background == BG_SOLID:
            value = 0
        elif test.background == BG_CHECKERBOARD:
            value = (row ^ col ^ b) & 1
        elif test.background == BG_ROW_STRIPE:
            value = row & 1
        else:
            value = (col ^ b) & 1
        word |= value << b
    return word


def operations(test, program):
    """Every operation of the run, in order: (macro, is_read, address, data)."""
    ops = []
    for macro in range(test.first_macro, test.last_macro + 1):
        for elem in program:
            for address in address_order(test, elem.down):
                base = background(test, address)
                for is_read, inverted in elem.ops:
                    data = base ^ (test.mask if inverted else 0)
                    ops.append((macro, is_read, address, data))
    return ops


@dataclass
class StuckAt:
    group: int
    macro: int
    bit: int
    value: int
    address: int = None  # None: the whole bit column


@dataclass
class SramModel:
    """Collared macros of every group, with stuck-at cells."""

    faults: list = field(default_factory=list)
    cells: dict = field(default_factory=dict)

    def _force(self, group, macro, address, data):
        for fault in self.faults:
            if (fault.group, fault.macro) != (group, macro):
                continue
            if fault.address is not None and fault.address != address:
                continue
            data = (data & ~(1 << fault.bit)) | (fault.value << fault.bit)
        return data

    def write(self, group, macro, address, data):
        self.cells[(group, macro, address)] = data

    def read(self, group, macro, address):
        return self._force(group, macro, address, self.cells.get((group, macro, address), 0))


def expected_fails(test, program, faults):
    """Failing reads of a run on an SRAM with the given faults."""
    sram = SramModel(faults=list(faults))
    fails = []
    for macro, is_read, address, data in operations(test, program):
        if is_read:
            bits = (sram.read(test.group, macro, address) ^ data) & test.mask
            if bits:
                fails.append((macro, address, bits))
        else:
            sram.write(test.group, macro, address, data & test.mask)
    return fails
