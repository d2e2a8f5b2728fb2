"""Repair model for the mbst_bira tests, written from the repair rules of the
interface specification: per-word processing into the fault CAM with the
must-repair rules, the exhaustive allocation in its fixed enumeration order,
the new repair word, the fuse word layout with its CRC, and the chain order.
"""

import zlib
from dataclasses import dataclass, field
from itertools import combinations

SPARE_ROWS = 2
SPARE_COLUMNS = 4
CAM_ENTRIES = 8
GROUP_MACROS = 16
REPAIR_W = 62
ROW_W = 12

REPAIR_NONE, REPAIR_REPAIRED, REPAIR_UNREPAIRABLE, REPAIR_DISABLED = range(4)
FAIL_WORD, FAIL_MACRO_END, FAIL_RUN_END = range(3)


@dataclass
class Repair:
    """repair_t: rows[0..1] of (valid, row) and columns[0..3] of (valid, bit)."""

    rows: list = field(default_factory=lambda: [None] * SPARE_ROWS)
    columns: list = field(default_factory=lambda: [None] * SPARE_COLUMNS)

    def encode(self):
        word = 0
        for slot, row in enumerate(self.rows):
            if row is not None:
                word |= ((1 << 12) | row) << (13 * slot)
        for slot, bit in enumerate(self.columns):
            if bit is not None:
                word |= ((1 << 8) | bit) << (26 + 9 * slot)
        return word

    @classmethod
    def decode(cls, word):
        repair = cls()
        for slot in range(SPARE_ROWS):
            value = (word >> (13 * slot)) & 0x1FFF
            repair.rows[slot] = value & 0xFFF if value >> 12 else None
        for slot in range(SPARE_COLUMNS):
            value = (word >> (26 + 9 * slot)) & 0x1FF
            repair.columns[slot] = value & 0xFF if value >> 8 else None
        return repair

    def copy(self):
        return Repair(list(self.rows), list(self.columns))


def crc_of(word):
    return zlib.crc32((word & ((1 << 96) - 1)).to_bytes(12, "little"))


def fuse_word(macro_id, repair, reserved_high=0, reserved_low=0):
    """fuse_word_t with a correct CRC."""
    payload = repair.encode() | (reserved_low << 62) | (macro_id << 64) | (reserved_high << 72)
    return payload | (crc_of(payload) << 96)


@dataclass
class MacroResult:
    outcome: int
    overflow: bool
    repair: Repair
    new: bool


def repair_macro(existing, words):
    """Processes the failing reads of one macro, (row, bit set) in order, and
    returns the outcome and the repair word after the macro end."""
    free_rows = sum(1 for row in existing.rows if row is None)
    free_columns = sum(1 for bit in existing.columns if bit is None)
    used_columns = {bit for bit in existing.columns if bit is not None}
    must_rows = []
    must_columns = []
    cam = []
    unrepairable = False
    overflow = False

    for row, bits in words:
        if unrepairable:
            break
        bits = set(bits) - used_columns
        if row in must_rows or not bits:
            continue
        if len(bits | {b for r, b in cam if r == row}) > free_columns:
            if free_rows == 0:
                unrepairable = True
                continue
            free_rows -= 1
            must_rows.append(row)
            cam = [entry for entry in cam if entry[0] != row]
            continue
        for bit in sorted(bits):
            if (row, bit) not in cam:
                if len(cam) == CAM_ENTRIES:
                    overflow = unrepairable = True
                    break
                cam.append((row, bit))
            if sum(1 for _, b in cam if b == bit) > free_rows:
                if free_columns == 0:
                    unrepairable = True
                    break
                free_columns -= 1
                must_columns.append(bit)
                used_columns.add(bit)
                cam = [entry for entry in cam if entry[1] != bit]

    if unrepairable:
        return MacroResult(REPAIR_UNREPAIRABLE, overflow, existing.copy(), False)
    if not cam and not must_rows and not must_columns:
        return MacroResult(REPAIR_NONE, False, existing.copy(), False)

    rows_list = []
    for row, _ in cam:
        if row not in rows_list:
            rows_list.append(row)
    chosen = None
    for count in range(free_rows + 1):
        for subset in combinations(range(len(rows_list)), count):
            picked = {rows_list[position] for position in subset}
            bits = sorted({bit for row, bit in cam if row not in picked})
            if len(bits) <= free_columns:
                chosen = ([rows_list[position] for position in subset], bits)
                break
        if chosen is not None:
            break
    if chosen is None:
        return MacroResult(REPAIR_UNREPAIRABLE, False, existing.copy(), False)

    repair = existing.copy()
    new_rows = must_rows + chosen[0]
    for slot in range(SPARE_ROWS):
        if repair.rows[slot] is None and new_rows:
            repair.rows[slot] = new_rows.pop(0)
    new_columns = sorted(must_columns + chosen[1])
    for slot in range(SPARE_COLUMNS):
        if repair.columns[slot] is None and new_columns:
            repair.columns[slot] = new_columns.pop(0)
    assert not new_rows and not new_columns
    return MacroResult(REPAIR_REPAIRED, False, repair, True)


def chain_words(shifted_bits):
    """Splits a group's 992-bit chain into the 16 repair words, macro 0 lowest."""
    mask = (1 << REPAIR_W) - 1
    return [(shifted_bits >> (REPAIR_W * macro)) & mask for macro in range(GROUP_MACROS)]
