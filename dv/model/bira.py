from dataclasses import dataclass, field
from itertools import combinations

from . import records as rec

# How step 3 counts a row's failing bits. "union" counts the distinct bits of the read and of the
# row's CAM entries; "sum" adds the two counts as the text reads, which counts a bit that fails
# again twice.
ROW_COUNT_UNION = "union"
ROW_COUNT_SUM = "sum"


def set_bits(value):
    """Positions of the ones of a value, lowest first."""
    positions = []
    while value:
        low = value & -value
        positions.append(low.bit_length() - 1)
        value ^= low
    return positions


@dataclass
class Analysis:
    outcome: int
    repair: rec.Repair
    overflow: bool = False
    must_rows: list = field(default_factory=list)
    must_columns: list = field(default_factory=list)
    chosen_rows: list = field(default_factory=list)
    chosen_columns: list = field(default_factory=list)
    cam_peak: int = 0


def analyse(existing, reads, column_bits, cam_size=rec.CAM_ENTRIES, row_count=ROW_COUNT_UNION):
    """Repair analysis of one macro: existing repair word, failing reads as (address, bits) in
    arrival order. Returns the outcome and the new repair word."""
    existing = existing.copy() if existing is not None else rec.Repair.empty()
    free_rows = existing.rows.count(None)
    free_columns = existing.columns.count(None)
    columns_in_use = set(existing.used_columns())
    must_rows = []
    must_columns = []
    cam = []
    peak = 0

    def unrepairable(overflow=False):
        return Analysis(rec.REPAIR_UNREPAIRABLE, existing, overflow, must_rows, must_columns, cam_peak=peak)

    for address, bits in reads:
        row = address >> column_bits
        if row in must_rows:
            continue
        left = [b for b in set_bits(bits) if b not in columns_in_use]
        if not left:
            continue

        row_bits = [b for r, b in cam if r == row]
        if row_count == ROW_COUNT_SUM:
            count = len(left) + len(row_bits)
        else:
            count = len(set(left) | set(row_bits))
        if count > free_columns:
            if free_rows == 0:
                return unrepairable()
            free_rows -= 1
            must_rows.append(row)
            cam = [(r, b) for r, b in cam if r != row]
            continue

        for b in left:
            if (row, b) not in cam:
                if len(cam) == cam_size:
                    return unrepairable(overflow=True)
                cam.append((row, b))
                peak = max(peak, len(cam))
            if sum(1 for _, c in cam if c == b) > free_rows:
                if free_columns == 0:
                    return unrepairable()
                free_columns -= 1
                must_columns.append(b)
                columns_in_use.add(b)
                cam = [(r, c) for r, c in cam if c != b]

    candidates = []
    for r, _ in cam:
        if r not in candidates:
            candidates.append(r)
    chosen = None
    for n in range(free_rows + 1):
        for subset in combinations(range(len(candidates)), n):
            rows = [candidates[i] for i in subset]
            bits = sorted({b for r, b in cam if r not in rows})
            if len(bits) <= free_columns:
                chosen = (rows, bits)
                break
        if chosen is not None:
            break
    if chosen is None:
        return unrepairable()

    rows, bits = chosen
    repair = existing.copy()
    for row in must_rows + rows:
        repair.rows[repair.rows.index(None)] = row
    for bit in sorted(must_columns + bits):
        repair.columns[repair.columns.index(None)] = bit
    outcome = rec.REPAIR_REPAIRED if (must_rows or must_columns or rows or bits) else rec.REPAIR_NONE
    return Analysis(outcome, repair, False, must_rows, must_columns, rows, bits, peak)


def run_outcome(analyses, uncovered=False):
    """Repair outcome of a run end from the analyses of its SRAMs, and whether it has a new repair.
    A run end marked uncovered (a failing read or search of a register file or TCAM, or an
    element a class lacks) gives outcome 3 unless a macro is unrepairable or a repair is new."""
    analyses = list(analyses)
    new_repair = any(analysis.outcome == rec.REPAIR_REPAIRED for analysis in analyses)
    if any(analysis.outcome == rec.REPAIR_UNREPAIRABLE for analysis in analyses):
        return rec.REPAIR_UNREPAIRABLE, new_repair
    if new_repair:
        return rec.REPAIR_REPAIRED, True
    return (rec.REPAIR_DISABLED if uncovered else rec.REPAIR_NONE), False


class CamTrace:
    """The fault CAM of one macro under the repair rules, read by read. A read is a CAM write when
    it changes the CAM state (entries, free spares, must-repair rows or columns, unrepairable),
    and the first failing read of the macro is one because it loads the repair word. Reads after
    the macro is made unrepairable change nothing."""

    def __init__(self, existing=None, column_bits=0):
        existing = existing if existing is not None else rec.Repair.empty()
        self.column_bits = column_bits
        self.free_rows = existing.rows.count(None)
        self.free_columns = existing.columns.count(None)
        self.used = set(existing.used_columns())
        self.must_rows = []
        self.must_columns = []
        self.entries = []
        self.unrepairable = False
        self.overflow = False
        self.reads = 0

    def state(self):
        return (
            self.free_rows,
            self.free_columns,
            tuple(self.must_rows),
            tuple(self.must_columns),
            tuple(self.entries),
            self.unrepairable,
        )

    def read(self, address, bits):
        """Applies one failing read; True when it is a CAM write."""
        before = self.state()
        if not self.unrepairable:
            self._apply(address >> self.column_bits, bits)
        self.reads += 1
        return self.reads == 1 or self.state() != before

    def _apply(self, row, bits):
        if row in self.must_rows:
            return
        left = [b for b in set_bits(bits) if b not in self.used]
        if not left:
            return
        held = {b for r, b in self.entries if r == row}
        if len(held | set(left)) > self.free_columns:
            if self.free_rows == 0:
                self.unrepairable = True
                return
            self.free_rows -= 1
            self.must_rows.append(row)
            self.entries = [(r, b) for r, b in self.entries if r != row]
            return
        for b in left:
            if (row, b) not in self.entries:
                if len(self.entries) == rec.CAM_ENTRIES:
                    self.unrepairable = self.overflow = True
                    return
                self.entries.append((row, b))
            if sum(1 for _, c in self.entries if c == b) > self.free_rows:
                if self.free_columns == 0:
                    self.unrepairable = True
                    return
                self.free_columns -= 1
                self.must_columns.append(b)
                self.used.add(b)
                self.entries = [(r, c) for r, c in self.entries if c != b]


def cam_writes(existing, reads, column_bits):
    """Positions of the CAM writes among the failing reads of one macro, given as (address, bits)
    in arrival order. Their number times the write allowance is what the reads may add to a run."""
    trace = CamTrace(existing, column_bits)
    return [index for index, (address, bits) in enumerate(reads) if trace.read(address, bits)]


# collar chain of a group, macro 0 in the lowest bits
CHAIN_BITS = rec.GROUP_MACROS * rec.REPAIR_W


def chain_words(chain):
    mask = (1 << rec.REPAIR_W) - 1
    return [(chain >> (rec.REPAIR_W * macro)) & mask for macro in range(rec.GROUP_MACROS)]


def failing_pairs(reads, column_bits):
    pairs = set()
    for address, bits in reads:
        row = address >> column_bits
        for b in range(bits.bit_length()):
            if bits >> b & 1:
                pairs.add((row, b))
    return pairs


def brute_force(existing, reads, column_bits):
    """Every assignment of at most the free spare rows and columns: the first (fewest spares)
    that covers every failing (row, bit) pair not already covered by a spare column in use, or
    None when there is none."""
    existing = existing if existing is not None else rec.Repair.empty()
    free_rows = existing.rows.count(None)
    free_columns = existing.columns.count(None)
    in_use = set(existing.used_columns())
    pairs = {(r, b) for r, b in failing_pairs(reads, column_bits) if b not in in_use}
    rows = sorted({r for r, _ in pairs})
    for n in range(min(free_rows, len(rows)) + 1):
        for chosen in combinations(rows, n):
            bits = {b for r, b in pairs if r not in chosen}
            if len(bits) <= free_columns:
                return list(chosen), sorted(bits)
    return None


def covers(repair, reads, column_bits):
    """Whether a repair word covers every failing pair."""
    rows = set(repair.used_rows())
    columns = set(repair.used_columns())
    return all(r in rows or b in columns for r, b in failing_pairs(reads, column_bits))


# fuse load
FUSE_CRC = "crc"
FUSE_RESERVED = "reserved"
FUSE_COLUMN = "column"
FUSE_ROW = "row"
FUSE_MACRO = "macro"
FUSE_CLASS = "class"
FUSE_CONFLICT = "conflict"
MACROS = rec.NUM_GROUPS * rec.GROUP_MACROS


def seal(word):
    """The word with the CRC of its bits [95:0], as zlib computes it."""
    import zlib

    return rec.REPAIR_LAYOUT.set(word, "crc", zlib.crc32((word & ((1 << 96) - 1)).to_bytes(12, "little")))


def fuse_word_fault(word, address_width=rec.MEM_ADDR_WIDTH, data_width=rec.MEM_DATA_WIDTH, macros=MACROS,
                    classes=rec.MACRO_CLASS_DEFAULT):
    """Why a fuse word is corrupt on its own, None when it passes its checks. Only the valid
    slots are checked, and a word for a position whose class is not SRAM is corrupt."""
    if not rec.repair_crc_ok(word):
        return FUSE_CRC
    fields = rec.REPAIR_LAYOUT.unpack(word)
    if fields["reserved_low"] or fields["reserved_high"]:
        return FUSE_RESERVED
    for j in range(rec.SPARE_COLUMNS):
        if fields[f"col{j}_valid"] and fields[f"col{j}"] >= data_width:
            return FUSE_COLUMN
    for i in range(rec.SPARE_ROWS):
        if fields[f"row{i}_valid"] and fields[f"row{i}"] >> address_width:
            return FUSE_ROW
    if fields["macro"] >= macros:
        return FUSE_MACRO
    group, position = divmod(fields["macro"], rec.GROUP_MACROS)
    if rec.macro_class(group, position, classes) != rec.MACRO_SRAM:
        return FUSE_CLASS
    return None


def keeps_spares(stored, word):
    """Whether every valid spare of the stored word is valid in the same slot of the new word,
    with the same row or bit."""
    old = rec.REPAIR_LAYOUT.unpack(stored)
    new = rec.REPAIR_LAYOUT.unpack(word)
    slots = [(f"row{i}_valid", f"row{i}") for i in range(rec.SPARE_ROWS)]
    slots += [(f"col{j}_valid", f"col{j}") for j in range(rec.SPARE_COLUMNS)]
    return all(not old[valid] or (new[valid] and new[value] == old[value]) for valid, value in slots)


@dataclass
class FuseLoad:
    """Result of a fuse load: the stored word of each macro (0 once cleared), the corrupt count of
    FUSE_STATUS, and the reason of every word that counted as corrupt, by its position."""

    stored: dict
    corrupt: int
    reasons: dict

    @property
    def repairs(self):
        """Repair of each macro with a stored word, an empty one for a cleared word."""
        result = {}
        for macro, word in self.stored.items():
            repair = rec.Repair.unpack(word)
            repair.macro = macro
            result[macro] = repair
        return result

    def chain_word(self, macro):
        """The 62 bits the soft-repair chain loads into the macro's collar."""
        return self.stored.get(macro, 0) & ((1 << rec.REPAIR_W) - 1)

    @property
    def fault(self):
        return bool(self.reasons)


def load_fuses(words, address_width=rec.MEM_ADDR_WIDTH, data_width=rec.MEM_DATA_WIDTH, macros=MACROS,
               classes=rec.MACRO_CLASS_DEFAULT):
    """The fuse load of the repair words in the order they are taken. A corrupt word is dropped.
    A good word replaces the word stored for its macro when it keeps the stored word's spares;
    otherwise the stored word is cleared and the new word counts as corrupt."""
    stored = {}
    reasons = {}
    for position, word in enumerate(words):
        reason = fuse_word_fault(word, address_width, data_width, macros, classes)
        if reason is None:
            macro = rec.REPAIR_LAYOUT.get(word, "macro")
            if macro not in stored or keeps_spares(stored[macro], word):
                stored[macro] = word
                continue
            stored[macro] = 0
            reason = FUSE_CONFLICT
        reasons[position] = reason
    return FuseLoad(stored, min(len(reasons), 255), reasons)
