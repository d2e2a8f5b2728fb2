import random
from dataclasses import dataclass, field
from functools import lru_cache

from . import records as rec

UP = False
DOWN = True


def op_fields(op):
    """(action, inverted, mode) of an operation written with or without its mode."""
    action, inverted, *rest = op
    return int(action), int(inverted), int(rest[0]) if rest else 0


def _canonical(op):
    action, inverted, mode = op_fields(op)
    return (action, inverted, mode) if mode else (action, inverted)


class Element(tuple):
    """A march element as the pair (down, ops), with its type and solid bit as attributes.

    An operation is (action, inverted) or (action, inverted, mode), mode being the plane of a
    read or write or the expected outcome of a search. A one-port element compares equal to the
    plain pair of release 1.0, whose operations (is_read, inverted) are the same numbers."""

    def __new__(cls, down, ops, kind=rec.ELEMENT_ONE_PORT, solid=False):
        self = super().__new__(cls, (bool(down), tuple(_canonical(op) for op in ops)))
        self.kind = kind
        self.solid = bool(solid)
        return self

    @classmethod
    def of(cls, value):
        return value if isinstance(value, Element) else cls(*value)

    @property
    def down(self):
        return self[0]

    @property
    def ops(self):
        return self[1]

    def key(self):
        return (self[0], self[1], self.kind, self.solid)

    def __eq__(self, other):
        if isinstance(other, tuple) and len(other) == 2:
            return self.key() == Element.of(other).key()
        return NotImplemented

    def __ne__(self, other):
        equal = self.__eq__(other)
        return equal if equal is NotImplemented else not equal

    def __hash__(self):
        # a one-port element hashes as the plain pair it equals
        if self.kind == rec.ELEMENT_ONE_PORT and not self.solid:
            return tuple.__hash__(self)
        return hash(self.key())

    def __repr__(self):
        order = "down" if self[0] else "up"
        kind = rec.ELEMENT_NAMES[self.kind]
        return f"Element({kind}{' solid' if self.solid else ''} {order} {list(self[1])})"

    def __reduce__(self):
        return (Element, (self[0], self[1], self.kind, self.solid))


OUTCOME_WORDS = {
    "miss": rec.OUTCOME_MISS,
    "multi": rec.OUTCOME_HIT_MULTI,
    "single": rec.OUTCOME_HIT_SINGLE,
    "below": rec.OUTCOME_HIT_MULTI_BELOW,
}


def parse_op(text):
    """An operation in program notation: r0, w1 (one-port and two-port), rd0, wm1 (plane reads
    and writes), s0-miss, s1-multi, s0-single, s0-below (searches with their outcome)."""
    if text[0] == "s":
        key, outcome = text[1:].split("-")
        return (rec.ACTION_SEARCH, int(key), OUTCOME_WORDS[outcome])
    action = {"r": rec.ACTION_READ, "w": rec.ACTION_WRITE}[text[0]]
    if text[1] in "dm":
        return (action, int(text[2]), rec.PLANE_MASK if text[1] == "m" else rec.PLANE_DATA)
    return (action, int(text[1]))


def element(order, *ops, kind=rec.ELEMENT_ONE_PORT, solid=False):
    """An element written as in the literature, element("down", "r0", "w1"), 0 for the background."""
    if order not in ("up", "down"):
        raise ValueError(f"order {order} is neither up nor down")
    return Element(order == "down", [parse_op(op) for op in ops], kind, solid)


def two_port(order, *ops):
    return element(order, *ops, kind=rec.ELEMENT_TWO_PORT)


def tcam(order, *ops, solid=False):
    return element(order, *ops, kind=rec.ELEMENT_TCAM, solid=solid)


def bit_walk(order, *ops):
    return element(order, *ops, kind=rec.ELEMENT_BIT_WALK)


# march C-: up(w0), up(r0,w1), up(r1,w0), down(r0,w1), down(r1,w0), up(r0)
MARCH_C_MINUS = (
    element("up", "w0"),
    element("up", "r0", "w1"),
    element("up", "r1", "w0"),
    element("down", "r0", "w1"),
    element("down", "r1", "w0"),
    element("up", "r0"),
)

REGFILE_PROGRAM = MARCH_C_MINUS + (two_port("up", "r0", "w1"), two_port("down", "r1", "w0"))


def _plane_march(plane):
    return (
        tcam("up", f"w{plane}0"),
        tcam("up", f"r{plane}0", f"w{plane}1"),
        tcam("up", f"r{plane}1", f"w{plane}0"),
        tcam("down", f"r{plane}0", f"w{plane}1"),
        tcam("down", f"r{plane}1", f"w{plane}0"),
        tcam("up", f"r{plane}0"),
    )


TCAM_PROGRAM = (
    _plane_march("d")
    + _plane_march("m")
    + (
        tcam("up", "wd0", "wm0", solid=True),
        tcam("up", "s0-below", "wd1", solid=True),
        tcam("down", "wd0", "s0-below", solid=True),
        bit_walk("up", "s0-miss"),
        tcam("up", "wd1", solid=True),
        bit_walk("up", "s1-miss"),
        tcam("up", "wm1", "s0-single", "wm0", solid=True),
    )
)

BUILTIN_PROGRAMS = {
    rec.MACRO_SRAM: MARCH_C_MINUS,
    rec.MACRO_REGFILE: REGFILE_PROGRAM,
    rec.MACRO_TCAM: TCAM_PROGRAM,
}


def encode_element(item, end=False):
    item = Element.of(item)
    return rec.pack_instr(list(item.ops), down=item.down, end=end, element=item.kind, solid=item.solid)


def decode_element(word):
    """The element of an instruction word and its end flag."""
    instr = rec.unpack_instr(word)
    return Element(instr["down"], instr["ops"], instr["element"], instr["solid"]), instr["end"]


def instruction_rule(word):
    """The instruction rule a word breaks, None when it passes."""
    return rec.instr_rule_broken(word)


def encode_program(elements):
    """Microcode words of a program, the end flag on its last element."""
    last = len(elements) - 1
    return [encode_element(item, end=i == last) for i, item in enumerate(elements)]


def decode_program(store, start):
    """Elements from the start to the first instruction with its end flag.

    A program without an end flag runs to the last instruction of the store."""
    elements = []
    for address in range(start, rec.UCODE_DEPTH):
        item, end = decode_element(store.get(address, 0) if isinstance(store, dict) else store[address])
        elements.append(item)
        if end:
            break
    return elements


MARCH_C_MINUS_CODE = encode_program(MARCH_C_MINUS)


def operations(elements):
    return sum(len(ops) for _, ops in elements)


def march_c_minus_budget(words):
    return 10 * words + 32


def address_sequence(address_bits, column_bits, fast_row, down=False):
    words = 1 << address_bits
    if fast_row:
        rows = 1 << (address_bits - column_bits)
        order = [(row << column_bits) | column for column in range(1 << column_bits) for row in range(rows)]
    else:
        order = list(range(words))
    return order[::-1] if down else order


@lru_cache(maxsize=None)
def _bit_masks(data_width):
    """The even and the odd bits of a word, and all of its bits."""
    ones = (1 << data_width) - 1
    even = int("01" * ((data_width + 1) // 2), 2) & ones
    return even, ones & ~even, ones


def background_word(address, column_bits, background, data_width):
    row = address >> column_bits
    column = address & ((1 << column_bits) - 1)
    even, odd, ones = _bit_masks(data_width)
    if background == rec.BG_SOLID:
        return 0
    if background == rec.BG_CHECKERBOARD:
        return even if (row ^ column) & 1 else odd
    if background == rec.BG_ROW_STRIPE:
        return ones if row & 1 else 0
    return even if column & 1 else odd


# fault kinds
STUCK_AT = "stuck_at"
TRANSITION = "transition"
COUPLING_INVERSION = "coupling_inversion"
COUPLING_IDEMPOTENT = "coupling_idempotent"
DECODER_OTHER = "decoder_other"
DECODER_BOTH = "decoder_both"


@dataclass(frozen=True)
class Fault:
    """A memory fault. Cells are (address, bit) of the main array.

    stuck_at: cell, value. transition: cell, value 1 for a cell that cannot rise, 0 for one that
    cannot fall. coupling: aggressor, cell (victim), rising (trigger), value (idempotent only).
    decoder_other: address reaches the word of other instead of its own. decoder_both: address
    reaches its own word and other's, and reads return the AND of both. The register file and
    TCAM models add kinds of their own, which use plane and bit as well."""

    kind: str
    cell: tuple = None
    value: int = 0
    aggressor: tuple = None
    rising: bool = True
    address: int = None
    other: int = None
    plane: int = 0
    bit: int = None


class CollarError(Exception):
    """A strobe combination that the collar rules forbid."""


def stuck_at(address, bit, value):
    return Fault(STUCK_AT, cell=(address, bit), value=value)


def transition(address, bit, rising):
    return Fault(TRANSITION, cell=(address, bit), value=1 if rising else 0)


def coupling_inversion(aggressor, victim, rising=True):
    return Fault(COUPLING_INVERSION, cell=victim, aggressor=aggressor, rising=rising)


def coupling_idempotent(aggressor, victim, rising=True, value=1):
    return Fault(COUPLING_IDEMPOTENT, cell=victim, aggressor=aggressor, rising=rising, value=value)


def decoder_other(address, other):
    return Fault(DECODER_OTHER, address=address, other=other)


def decoder_both(address, other):
    return Fault(DECODER_BOTH, address=address, other=other)


class Macro:
    """SRAM macro of 2^address_bits words of width bits with injectable faults and a collar
    that applies a repair word. Spare cells are fault free; the main array is written on every
    write and reads take replaced rows and bits from the spares."""

    OWN_FAULTS = ()

    def __init__(self, address_bits, width=rec.MEM_DATA_WIDTH, column_bits=0, repair=None, seed=0):
        self.address_bits = address_bits
        self.words = 1 << address_bits
        self.width = width
        self.mask = (1 << width) - 1
        self.column_bits = column_bits
        rng = random.Random(seed)
        self.main = [rng.getrandbits(width) for _ in range(self.words)]
        self.spare_rows = [[0] * (1 << column_bits) for _ in range(rec.SPARE_ROWS)]
        self.spare_columns = [[0] * self.words for _ in range(rec.SPARE_COLUMNS)]
        self.repair = repair.copy() if repair is not None else rec.Repair.empty()
        self.faults = []
        self._index()

    def inject(self, *faults):
        self.faults.extend(faults)
        self._index()

    def apply_repair(self, repair):
        self.repair = repair.copy()

    def _index(self):
        self.stuck = {}
        self.transitions = {}
        self.couplings = {}
        self.decoder = {}
        self.stuck_bits = {}
        self.transition_bits = {}
        for fault in self.faults:
            if fault.kind == STUCK_AT:
                self.stuck[fault.cell] = fault.value
                self.stuck_bits.setdefault(fault.cell[0], {})[fault.cell[1]] = fault.value
            elif fault.kind == TRANSITION:
                self.transitions[fault.cell] = fault.value
                self.transition_bits.setdefault(fault.cell[0], {})[fault.cell[1]] = fault.value
            elif fault.kind in (COUPLING_INVERSION, COUPLING_IDEMPOTENT):
                self.couplings.setdefault(fault.aggressor[0], []).append(fault)
            elif fault.kind == DECODER_OTHER:
                self.decoder[fault.address] = [fault.other]
            elif fault.kind == DECODER_BOTH:
                self.decoder[fault.address] = [fault.address, fault.other]
            elif fault.kind not in self.OWN_FAULTS:
                raise ValueError(f"fault {fault.kind} does not apply to {type(self).__name__}")
        for (address, bit), value in self.stuck.items():
            self.main[address] = (self.main[address] & ~(1 << bit)) | (value << bit)

    def _store(self, address, data):
        old = self.main[address]
        new = data
        for bit, rising in self.transition_bits.get(address, {}).items():
            before = (old >> bit) & 1
            after = (new >> bit) & 1
            if rising and before == 0 and after == 1 or not rising and before == 1 and after == 0:
                new ^= 1 << bit
        for bit, value in self.stuck_bits.get(address, {}).items():
            new = (new & ~(1 << bit)) | (value << bit)
        self.main[address] = new
        for fault in self.couplings.get(address, ()):
            bit = fault.aggressor[1]
            before = (old >> bit) & 1
            after = (new >> bit) & 1
            if before == after or (after == 1) != fault.rising:
                continue
            victim_address, victim_bit = fault.cell
            if (victim_address, victim_bit) in self.stuck:
                continue
            if fault.kind == COUPLING_INVERSION:
                self.main[victim_address] ^= 1 << victim_bit
            else:
                word = self.main[victim_address] & ~(1 << victim_bit)
                self.main[victim_address] = word | (fault.value << victim_bit)

    def _row_slot(self, address):
        row = address >> self.column_bits
        for slot, spare in enumerate(self.repair.rows):
            if spare is not None and spare == row:
                return slot
        return None

    def write(self, address, data):
        data &= self.mask
        for target in self.decoder.get(address, [address]):
            self._store(target, data)
        slot = self._row_slot(address)
        if slot is not None:
            self.spare_rows[slot][address & ((1 << self.column_bits) - 1)] = data
        for j, bit in enumerate(self.repair.columns):
            if bit is not None:
                self.spare_columns[j][address] = (data >> bit) & 1

    def access(self, write=None, read=None, search=None, plane=rec.PLANE_DATA):
        """One cycle of strobes: write is (address, data), read an address. An SRAM takes one
        strobe a cycle and no search or plane select."""
        if search is not None or plane:
            raise CollarError("search or plane select on an SRAM")
        if write is not None:
            if read is not None:
                raise CollarError("read and write of an SRAM in one cycle")
            self.write(*write)
            return None
        return self.read(read)

    def read(self, address):
        targets = self.decoder.get(address, [address])
        data = self.mask
        for target in targets:
            data &= self.main[target]
        slot = self._row_slot(address)
        if slot is not None:
            data = self.spare_rows[slot][address & ((1 << self.column_bits) - 1)]
        for j, bit in enumerate(self.repair.columns):
            if bit is not None:
                data = (data & ~(1 << bit)) | (self.spare_columns[j][address] << bit)
        return data


@dataclass
class MarchTest:
    """An MBIST test as its record gives it. builtin None means built-in exactly when the
    elements are March C-, as in release 1.0; a built-in test runs the program of each macro's
    class."""

    first_macro: int = 0
    last_macro: int = 0
    address_bits: int = 4
    column_bits: int = 0
    fast_row: bool = False
    background: int = rec.BG_SOLID
    data_width: int = rec.MEM_DATA_WIDTH
    elements: tuple = MARCH_C_MINUS
    read_latency: int = 1
    repair_enable: bool = False
    builtin: bool = None

    def __post_init__(self):
        if self.builtin is None:
            self.builtin = tuple(self.elements) == MARCH_C_MINUS

    @property
    def is_builtin(self):
        return self.builtin

    def program(self, macro_class=rec.MACRO_SRAM):
        """The elements a macro of a class runs."""
        if self.is_builtin:
            return BUILTIN_PROGRAMS[macro_class]
        return tuple(Element.of(item) for item in self.elements)

    @property
    def words(self):
        return 1 << self.address_bits

    @classmethod
    def from_desc(cls, desc, microcode=None):
        f = rec.unpack_desc(desc)
        elements = MARCH_C_MINUS if f["builtin"] else decode_program(microcode or {}, f["program_start"])
        return cls(
            first_macro=f["first_macro"],
            last_macro=f["last_macro"],
            address_bits=f["address_bits"],
            column_bits=f["column_bits"],
            fast_row=bool(f["fast_row"]),
            background=f["background"],
            data_width=f["data_width"],
            elements=tuple(elements),
            read_latency=f["read_latency"],
            repair_enable=bool(f["repair_enable"]),
            builtin=bool(f["builtin"]),
        )

    def desc(self, target, program_start=None, **common):
        """The descriptor of the test: the built-in programs without a program start, else the
        stored program at program_start, which must hold the test's elements."""
        if program_start is None and not self.is_builtin:
            raise ValueError("a stored program needs its start in the store")
        fields = {"offline": 1, "weight": 1, "watchdog": 0xFFFF, **common}
        return rec.pack_desc(
            rec.KIND_MBIST,
            target=target,
            builtin=int(program_start is None),
            program_start=program_start or 0,
            first_macro=self.first_macro,
            last_macro=self.last_macro,
            address_bits=self.address_bits,
            column_bits=self.column_bits,
            fast_row=int(self.fast_row),
            background=self.background,
            data_width=self.data_width,
            read_latency=self.read_latency,
            repair_enable=int(self.repair_enable),
            **fields,
        )


@dataclass
class FailingRead:
    macro: int
    address: int
    bits: int
    uncovered: bool = False
    search = False

    @property
    def low_bit(self):
        return (self.bits & -self.bits).bit_length() - 1

    @property
    def count(self):
        return bin(self.bits).count("1")


@dataclass
class FailingSearch:
    """A search whose result broke its expectation; address is the searched entry, or the key
    bit of a bit walk."""

    macro: int
    address: int
    hit: bool
    multi_hit: bool
    index: int
    uncovered: bool = True
    search = True

    @property
    def bits(self):
        """The low bits of the fail word, search_result_t."""
        return rec.SEARCH_RESULT_LAYOUT.pack(hit=int(self.hit), multi_hit=int(self.multi_hit), index=self.index)


@dataclass
class MarchRun:
    failures: list = field(default_factory=list)
    operations: int = 0
    cycles: int = 0
    lacks: tuple = None
    macros_done: list = field(default_factory=list)
    macro_cycles: dict = field(default_factory=dict)

    @property
    def detected(self):
        return bool(self.failures)

    @property
    def failed(self):
        return bool(self.failures) or self.lacks is not None

    @property
    def first(self):
        return self.failures[0] if self.failures else None

    @property
    def uncovered(self):
        """A failure that repair does not cover, or an element that a class lacks."""
        return self.lacks is not None or any(failure.uncovered for failure in self.failures)

    def failures_of(self, macro):
        """Failing reads of a macro as (address, bits), searches left out."""
        return [(read.address, read.bits) for read in self.failures if read.macro == macro and not read.search]


class Geometry:
    """Address orders and backgrounds of a test, computed once for every macro."""

    def __init__(self, test):
        self.words = 1 << test.address_bits
        self.width = test.data_width
        self.ones = (1 << test.data_width) - 1
        self.orders = {
            down: address_sequence(test.address_bits, test.column_bits, test.fast_row, down) for down in (False, True)
        }
        self.numeric = {False: range(self.words), True: range(self.words - 1, -1, -1)}
        self.backgrounds = [
            background_word(address, test.column_bits, test.background, test.data_width)
            for address in range(self.words)
        ]


WRITE = rec.ACTION_WRITE
READ = rec.ACTION_READ
SEARCH = rec.ACTION_SEARCH


def element_accesses(item, geometry):
    """The cycles of one element, each a tuple of accesses (action, address, data, plane,
    outcome): the write data, the expected read data or the search key. A two-port cycle holds
    the write and then the read; every other cycle one access."""
    item = Element.of(item)
    ones = geometry.ones
    backgrounds = geometry.backgrounds
    ops = [op_fields(op) for op in item.ops]
    if item.kind == rec.ELEMENT_TWO_PORT:
        (_, read_inverted, _), (_, write_inverted, _) = ops
        order = geometry.orders[item.down]
        read_flip = ones if read_inverted else 0
        write_flip = ones if write_inverted else 0
        previous = None
        for address in order:
            read = (READ, address, backgrounds[address] ^ read_flip, 0, 0)
            if previous is None:
                yield (read,)
            else:
                yield ((WRITE, previous, backgrounds[previous] ^ write_flip, 0, 0), read)
            previous = address
        yield ((WRITE, previous, backgrounds[previous] ^ write_flip, 0, 0),)
    elif item.kind == rec.ELEMENT_BIT_WALK:
        bits = range(geometry.width - 1, -1, -1) if item.down else range(geometry.width)
        for bit in bits:
            for _, inverted, _ in ops:
                yield ((SEARCH, bit, (ones if inverted else 0) ^ (1 << bit), 0, rec.OUTCOME_MISS),)
    elif item.kind == rec.ELEMENT_TCAM:
        for address in geometry.numeric[item.down]:
            background = 0 if item.solid else backgrounds[address]
            for action, inverted, mode in ops:
                if action == SEARCH:
                    yield ((SEARCH, address, ones if inverted else 0, 0, mode),)
                else:
                    yield ((action, address, background ^ (ones if inverted else 0), mode, 0),)
    else:
        for address in geometry.orders[item.down]:
            background = backgrounds[address]
            for action, inverted, _ in ops:
                yield ((action, address, background ^ (ones if inverted else 0), 0, 0),)


def lacking_element(elements, macro_class):
    """Index of the first element whose type the class lacks, None when it has them all."""
    allowed = rec.CLASS_ELEMENTS[macro_class]
    for index, item in enumerate(elements):
        if Element.of(item).kind not in allowed:
            return index
    return None


def search_failed(result, outcome, address, highest):
    """Whether a search result breaks its expected outcome at an address."""
    hit, multi, index = result
    if outcome == rec.OUTCOME_MISS:
        return bool(hit or multi)
    if not hit or index != address:
        return True
    if outcome == rec.OUTCOME_HIT_MULTI:
        return not multi
    if outcome == rec.OUTCOME_HIT_SINGLE:
        return bool(multi)
    return bool(multi) != (address < highest)


def march_accesses(test, classes=None):
    """(macro, cycle) of a test in order over its range, up to an element that a class lacks."""
    classes = classes or rec.DEFAULT_GROUP_CLASSES
    geometry = Geometry(test)
    for number in range(test.first_macro, test.last_macro + 1):
        elements = test.program(classes[number])
        stop = lacking_element(elements, classes[number])
        for item in elements[:stop]:
            for cycle in element_accesses(item, geometry):
                yield number, cycle
        if stop is not None:
            return


def march_operations(test, classes=None):
    """Every access of a test in order, as (macro, is_read, address, data); is_read is None for
    a search, whose data is the key and address the entry or key bit."""
    for number, cycle in march_accesses(test, classes):
        for action, address, data, _, _ in cycle:
            yield number, (None if action == SEARCH else action == READ), address, data


def run_macro(macro, number, elements, geometry, run, macro_class=rec.MACRO_SRAM):
    """Runs the elements on one macro model. Returns False when an element is one the class
    lacks, which ends the run before it issues anything."""
    ones = geometry.ones
    highest = geometry.words - 1
    uncovered = macro_class != rec.MACRO_SRAM
    failures = run.failures
    cycles = 0
    operations = 0
    stop = lacking_element(elements, macro_class)
    for item in elements[:stop]:
        for cycle in element_accesses(item, geometry):
            cycles += 1
            if len(cycle) == 2:
                (_, write_address, write_data, _, _), (_, address, expected, _, _) = cycle
                operations += 2
                seen = macro.access(write=(write_address, write_data), read=address) & ones
                if seen != expected:
                    failures.append(FailingRead(number, address, seen ^ expected, uncovered))
                continue
            action, address, data, plane, outcome = cycle[0]
            operations += 1
            if action == WRITE:
                macro.access(write=(address, data), plane=plane)
            elif action == READ:
                seen = macro.access(read=address, plane=plane) & ones
                if seen != data:
                    failures.append(FailingRead(number, address, seen ^ data, uncovered))
            else:
                result = macro.access(search=data)
                if search_failed(result, outcome, address, highest):
                    failures.append(FailingSearch(number, address, *result))
    run.cycles += cycles
    run.operations += operations
    run.macro_cycles[number] = cycles
    if stop is not None:
        run.lacks = (number, stop)
        return False
    run.macros_done.append(number)
    return True


def run_march(macros, test, classes=None):
    """Runs a march test over macros (a dict or list indexed by macro in group), each running
    the program of its class. classes defaults to the default class table."""
    classes = classes or rec.DEFAULT_GROUP_CLASSES
    result = MarchRun()
    geometry = Geometry(test)
    for number in range(test.first_macro, test.last_macro + 1):
        macro_class = classes[number]
        if not run_macro(macros[number], number, test.program(macro_class), geometry, result, macro_class):
            break
    return result


# operation counts
def element_cycles(item, words, width):
    item = Element.of(item)
    if item.kind == rec.ELEMENT_TWO_PORT:
        return words + 1
    if item.kind == rec.ELEMENT_BIT_WALK:
        return width * len(item.ops)
    return words * len(item.ops)


def program_cycles(elements, words, width=rec.MEM_DATA_WIDTH):
    """Cycles of a program on a fault-free macro, one per operation and one per paired
    two-port cycle: 10N for March C-, 12N + 2 for the register file and 30N + 2W for the TCAM."""
    return sum(element_cycles(item, words, width) for item in elements)


def program_operations(elements, words, width=rec.MEM_DATA_WIDTH):
    """Strobes of a program, two in a paired two-port cycle."""
    return sum(
        2 * words if Element.of(item).kind == rec.ELEMENT_TWO_PORT else element_cycles(item, words, width)
        for item in elements
    )


CYCLE_SLACK = 32


def macro_cycles(test, macro_class):
    """Operation cycles of one macro of a class under a test, up to an element the class lacks."""
    elements = test.program(macro_class)
    return program_cycles(elements[: lacking_element(elements, macro_class)], test.words, test.data_width)


def cycle_bound(test, macro_class):
    """Most cycles from the first strobe on a fault-free macro to its last result."""
    return macro_cycles(test, macro_class) + CYCLE_SLACK


def operation_counts(test, classes=None):
    """Operation cycles and bound of every macro of a test's range, as {macro: (cycles, bound)}."""
    classes = classes or rec.DEFAULT_GROUP_CLASSES
    counts = {}
    for number in range(test.first_macro, test.last_macro + 1):
        counts[number] = (macro_cycles(test, classes[number]), cycle_bound(test, classes[number]))
        if lacking_element(test.program(classes[number]), classes[number]) is not None:
            break
    return counts


# macro models
def macro_model(macro_class):
    """The model class of a macro class."""
    from .regfile import RegisterFile
    from .tcam import Tcam

    return {rec.MACRO_SRAM: Macro, rec.MACRO_REGFILE: RegisterFile, rec.MACRO_TCAM: Tcam}[macro_class]


def new_macro(macro_class, address_bits, column_bits=0, data_width=rec.MEM_DATA_WIDTH, repair=None, seed=0,
              faults=(), factory=None):
    """A macro model of a class. A TCAM compares data_width bits; SRAMs and register files are
    144 bits wide whatever the test's width."""
    factory = factory or macro_model(macro_class)
    extra = {"width": data_width} if macro_class == rec.MACRO_TCAM else {}
    macro = factory(address_bits, column_bits=column_bits, repair=repair, seed=seed, **extra)
    macro.inject(*faults)
    return macro


def build_macros(test, classes=None, seed=0, faults=None, repairs=None, group=0, factories=None):
    """Models of the sixteen positions of a group for a test: faults maps position to a list of
    faults, repairs macro id to a repair word, factories position to a model class. Position p
    is seeded with seed * 31 + p, as the memory bank seeds it."""
    classes = classes or rec.DEFAULT_GROUP_CLASSES
    faults = faults or {}
    repairs = repairs or {}
    factories = factories or {}
    macros = {}
    for number in range(rec.GROUP_MACROS):
        macro_id = group * rec.GROUP_MACROS + number
        macros[number] = new_macro(
            classes[number],
            test.address_bits,
            test.column_bits,
            test.data_width,
            repairs.get(macro_id, rec.Repair.empty(macro_id)),
            seed * 31 + number,
            faults.get(number, ()),
            factories.get(number),
        )
    return macros


def march_detail(run, repair_outcome=rec.REPAIR_DISABLED, cam_overflow=False):
    first = run.first
    if first is None:
        macro = run.lacks[0] if run.lacks else 0
        return rec.pack_mbist_detail(macro=macro, repair=repair_outcome, cam_overflow=int(cam_overflow))
    if first.search:
        return rec.pack_mbist_detail(
            macro=first.macro,
            address=first.address,
            repair=repair_outcome,
            cam_overflow=int(cam_overflow),
            search=(int(first.hit), int(first.multi_hit), first.index),
        )
    return rec.pack_mbist_detail(
        macro=first.macro,
        address=first.address,
        low_bit=first.low_bit,
        fail_bits=first.count,
        repair=repair_outcome,
        cam_overflow=int(cam_overflow),
    )


@dataclass
class MbistRunResult:
    status: int
    cause: int
    detail: int
    new_repair: bool
    run: MarchRun
    outcomes: dict
    repairs: dict


def mbist_run(macros, test, repair_built=True, classes=None):
    """One run of an MBIST test with repair analysis of every SRAM that finished; the new repairs
    are applied to the macros so that a second run sees them. A run that meets an element its
    macro's class lacks fails with cause 16, and the macro it stopped on has no macro end."""
    from . import bira

    classes = classes or rec.DEFAULT_GROUP_CLASSES
    run = run_march(macros, test, classes)
    outcomes = {}
    repairs = {}
    overflow = False
    if test.repair_enable and repair_built:
        for number in run.macros_done:
            if classes[number] != rec.MACRO_SRAM:
                continue
            analysis = bira.analyse(macros[number].repair, run.failures_of(number), test.column_bits)
            outcomes[number] = analysis
            overflow |= analysis.overflow
            if analysis.outcome == rec.REPAIR_REPAIRED:
                repairs[number] = analysis.repair
                macros[number].apply_repair(analysis.repair)
        repair_outcome, _ = bira.run_outcome(outcomes.values(), run.uncovered)
    elif run.failed:
        repair_outcome = rec.REPAIR_DISABLED
    else:
        repair_outcome = rec.REPAIR_NONE
    if run.lacks is not None:
        status, cause = rec.DONE_FAIL, rec.CAUSE_CLASS_ELEMENT
    elif not run.detected:
        status, cause = rec.DONE_PASS, rec.CAUSE_NONE
    elif repair_outcome == rec.REPAIR_UNREPAIRABLE:
        status, cause = rec.DONE_FAIL, rec.CAUSE_UNREPAIRABLE
    else:
        status, cause = rec.DONE_FAIL, rec.CAUSE_MISMATCH
    detail = march_detail(run, repair_outcome, overflow)
    return MbistRunResult(status, cause, detail, bool(repairs), run, outcomes, repairs)


def mbist_test(macros, test, retry=False, repair_built=True, program_fuses=False, group=0, classes=None):
    """Both runs of an MBIST test: the record status, runs, cause and detail, and the fuse program
    requests that follow a passing second run. classes is the class of each position of the
    group, the default class table unless given."""
    first = mbist_run(macros, test, repair_built, classes)
    runs = [first]
    failed = first.status != rec.DONE_PASS
    if (failed and retry) or first.new_repair:
        runs.append(mbist_run(macros, test, repair_built, classes))
    last = runs[-1]
    if last.status == rec.DONE_PASS:
        status = rec.STATUS_PASS if len(runs) == 1 else rec.STATUS_RETRIED
    else:
        status = rec.STATUS_FAIL
    detail = last.detail
    # a repair allocated by the first run is reported unless the last run found a macro unrepairable
    if len(runs) == 2 and first.new_repair and (detail >> 32) & 3 != rec.REPAIR_UNREPAIRABLE:
        detail = (detail & ~(3 << 32)) | (rec.REPAIR_REPAIRED << 32)
    programs = []
    if program_fuses and len(runs) == 2 and last.status == rec.DONE_PASS:
        for number, repair in sorted(first.repairs.items()):
            word = repair.copy()
            word.macro = group * rec.GROUP_MACROS + number
            programs.append(word.pack())
    return {
        "status": status,
        "runs": len(runs),
        "cause": last.cause,
        "detail": detail,
        "run_results": runs,
        "fuse_programs": programs,
    }


# stored programs for register files and TCAMs
def _inverted(item):
    item = Element.of(item)
    ops = [(action, inverted ^ 1, mode) for action, inverted, mode in map(op_fields, item.ops)]
    return Element(item.down, ops, item.kind, item.solid)


def _mirrored(item):
    item = Element.of(item)
    return Element(not item.down, item.ops, item.kind, item.solid)


RF_MIRRORED = tuple(map(_mirrored, REGFILE_PROGRAM))
RF_INVERTED = tuple(map(_inverted, REGFILE_PROGRAM))

RF_MARCH_SS_TWO_PORT = (
    element("up", "w0"),
    element("up", "r0", "r0", "w0", "r0", "w1"),
    element("up", "r1", "r1", "w1", "r1", "w0"),
    element("down", "r0", "r0", "w0", "r0", "w1"),
    element("down", "r1", "r1", "w1", "r1", "w0"),
    element("up", "r0"),
    two_port("down", "r0", "w1"),
    two_port("up", "r1", "w0"),
)

# weaker register file programs and what they show
RF_MATS_TWO_PORT = (
    element("up", "w0"),
    element("up", "r0", "w1"),
    element("down", "r1", "w0"),
    two_port("up", "r0", "w1"),
    two_port("down", "r1", "w0"),
)

# March C- with every read-and-write element in two-port form, the program that TR-1 rejected
RF_TWO_PORT_MARCH_C = (
    element("up", "w0"),
    two_port("up", "r0", "w1"),
    two_port("up", "r1", "w0"),
    two_port("down", "r0", "w1"),
    two_port("down", "r1", "w0"),
    element("up", "r0"),
)

RF_TWO_PORT_PART = (element("up", "w0"),) + REGFILE_PROGRAM[6:]


def _plane_mats(plane):
    return (
        tcam("up", f"w{plane}0"),
        tcam("up", f"r{plane}0", f"w{plane}1"),
        tcam("down", f"r{plane}1", f"w{plane}0"),
    )


TCAM_MATS = _plane_mats("d") + _plane_mats("m") + TCAM_PROGRAM[12:]
TCAM_SEARCHES = TCAM_PROGRAM[12:]

# the walks in the other key polarity: every entry matches key 1 to start with
TCAM_INVERTED = tuple(map(_inverted, TCAM_PROGRAM[:12])) + (
    tcam("up", "wd1", "wm0", solid=True),
    tcam("up", "s1-below", "wd0", solid=True),
    tcam("down", "wd1", "s1-below", solid=True),
    bit_walk("down", "s1-miss"),
    tcam("up", "wd0", solid=True),
    bit_walk("down", "s0-miss"),
    tcam("up", "wm1", "s1-single", "wm0", solid=True),
)

TCAM_WITHOUT_MASK_WALK = TCAM_PROGRAM[:18]

# weaker programs for fault escape checks, written with their any-order elements up
# MATS+: any(w0), up(r0,w1), down(r1,w0)
MATS_PLUS = (
    (UP, ((0, 0),)),
    (UP, ((1, 0), (0, 1))),
    (DOWN, ((1, 1), (0, 0))),
)

# march X: any(w0), up(r0,w1), down(r1,w0), any(r0)
MARCH_X = (
    (UP, ((0, 0),)),
    (UP, ((1, 0), (0, 1))),
    (DOWN, ((1, 1), (0, 0))),
    (UP, ((1, 0),)),
)

# march SS: any(w0), up(r0,r0,w0,r0,w1), up(r1,r1,w1,r1,w0), down(r0,r0,w0,r0,w1),
# down(r1,r1,w1,r1,w0), any(r0)
MARCH_SS = (
    (UP, ((0, 0),)),
    (UP, ((1, 0), (1, 0), (0, 0), (1, 0), (0, 1))),
    (UP, ((1, 1), (1, 1), (0, 1), (1, 1), (0, 0))),
    (DOWN, ((1, 0), (1, 0), (0, 0), (1, 0), (0, 1))),
    (DOWN, ((1, 1), (1, 1), (0, 1), (1, 1), (0, 0))),
    (UP, ((1, 0),)),
)


def mirror(elements):
    """The same program with every element in the opposite address order."""
    return tuple(Element(not item.down, item.ops, item.kind, item.solid) for item in map(Element.of, elements))
