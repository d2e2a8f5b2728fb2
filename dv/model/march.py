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
    reaches its own word and other's, and reads return the AND of both."""

    kind: str
    cell: tuple = None
    value: int = 0
    aggressor: tuple = None
    rising: bool = True
    address: int = None
    other: int = None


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
            else:
                self.decoder[fault.address] = [fault.address, fault.other]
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
        )

    def desc(self, target, program_start=None, **common):
        """The descriptor of the test: the built-in March C- without a program start, else the
        stored program at program_start, which must hold the test's elements."""
        if program_start is None and tuple(self.elements) != MARCH_C_MINUS:
            raise ValueError("a program other than March C- needs its start in the store")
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

    @property
    def low_bit(self):
        return (self.bits & -self.bits).bit_length() - 1

    @property
    def count(self):
        return bin(self.bits).count("1")


@dataclass
class MarchRun:
    failures: list = field(default_factory=list)
    operations: int = 0

    @property
    def detected(self):
        return bool(self.failures)

    @property
    def first(self):
        return self.failures[0] if self.failures else None

    def failures_of(self, macro):
        return [(read.address, read.bits) for read in self.failures if read.macro == macro]


def march_operations(test):
    """Every operation of a test in order, as (macro, is_read, address, data)."""
    width_mask = (1 << test.data_width) - 1
    orders = {
        down: address_sequence(test.address_bits, test.column_bits, test.fast_row, down) for down in (False, True)
    }
    backgrounds = [
        background_word(address, test.column_bits, test.background, test.data_width)
        for address in range(1 << test.address_bits)
    ]
    for number in range(test.first_macro, test.last_macro + 1):
        for down, ops in test.elements:
            for address in orders[down]:
                for is_read, inverted in ops:
                    yield number, bool(is_read), address, backgrounds[address] ^ (width_mask if inverted else 0)


def run_march(macros, test):
    """Runs a march test over macros (a dict or list indexed by macro in group)."""
    result = MarchRun()
    width_mask = (1 << test.data_width) - 1
    for number, is_read, address, data in march_operations(test):
        macro = macros[number]
        result.operations += 1
        if is_read:
            seen = macro.read(address) & width_mask
            if seen != data:
                result.failures.append(FailingRead(number, address, seen ^ data))
        else:
            macro.write(address, data)
    return result


def march_detail(run, repair_outcome=rec.REPAIR_DISABLED, cam_overflow=False):
    first = run.first
    if first is None:
        return rec.pack_mbist_detail(repair=repair_outcome, cam_overflow=int(cam_overflow))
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


def mbist_run(macros, test, repair_built=True):
    """One run of an MBIST test with repair analysis per macro; the new repairs are applied to the
    macros so that a second run sees them."""
    from . import bira

    run = run_march(macros, test)
    outcomes = {}
    repairs = {}
    overflow = False
    if test.repair_enable and repair_built:
        for number in range(test.first_macro, test.last_macro + 1):
            analysis = bira.analyse(macros[number].repair, run.failures_of(number), test.column_bits)
            outcomes[number] = analysis
            overflow |= analysis.overflow
            if analysis.outcome == rec.REPAIR_REPAIRED:
                repairs[number] = analysis.repair
                macros[number].apply_repair(analysis.repair)
        repair_outcome, _ = bira.run_outcome(outcomes.values())
    elif run.detected:
        repair_outcome = rec.REPAIR_DISABLED
    else:
        repair_outcome = rec.REPAIR_NONE
    if not run.detected:
        status, cause = rec.DONE_PASS, rec.CAUSE_NONE
    elif repair_outcome == rec.REPAIR_UNREPAIRABLE:
        status, cause = rec.DONE_FAIL, rec.CAUSE_UNREPAIRABLE
    else:
        status, cause = rec.DONE_FAIL, rec.CAUSE_MISMATCH
    detail = march_detail(run, repair_outcome, overflow)
    return MbistRunResult(status, cause, detail, bool(repairs), run, outcomes, repairs)


def mbist_test(macros, test, retry=False, repair_built=True, program_fuses=False, group=0):
    """Both runs of an MBIST test: the record status, runs, cause and detail, and the fuse program
    requests that follow a passing second run."""
    first = mbist_run(macros, test, repair_built)
    runs = [first]
    failed = first.status != rec.DONE_PASS
    if (failed and retry) or first.new_repair:
        runs.append(mbist_run(macros, test, repair_built))
    last = runs[-1]
    if last.status == rec.DONE_PASS:
        status = rec.STATUS_PASS if len(runs) == 1 else rec.STATUS_RETRIED
    else:
        status = rec.STATUS_FAIL
    detail = last.detail
    # a repair allocated by the first run is reported even when the second run found nothing
    if len(runs) == 2 and first.new_repair and (detail >> 32) & 3 == rec.REPAIR_NONE:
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
