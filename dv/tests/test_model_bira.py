import random
import zlib

from model import bira
from model import records as rec


def random_case(rng):
    column_bits = rng.choice((0, 1, 2))
    existing = rec.Repair.empty()
    for i in range(rng.randint(0, 1)):
        existing.rows[i] = rng.randrange(64)
    for j in range(rng.randint(0, 2)):
        existing.columns[j] = rng.randrange(16)
    rows = [rng.randrange(32) for _ in range(rng.randint(1, 5))]
    pairs = {(rng.choice(rows), rng.randrange(16)) for _ in range(rng.randint(1, 10))}
    words = {}
    for row, bit in pairs:
        address = row << column_bits | rng.randrange(1 << column_bits)
        words[address] = words.get(address, 0) | 1 << bit
    # a failing word is read a few times, as the read elements of a march do
    reads = [(address, bits) for address, bits in words.items() for _ in range(rng.randint(1, 3))]
    rng.shuffle(reads)
    return existing, reads, column_bits


def test_procedure_matches_brute_force():
    rng = random.Random(7)
    checked = repaired = 0
    for _ in range(4000):
        existing, reads, column_bits = random_case(rng)
        analysis = bira.analyse(existing, reads, column_bits)
        if analysis.overflow:
            continue
        checked += 1
        solution = bira.brute_force(existing, reads, column_bits)
        assert (analysis.outcome != rec.REPAIR_UNREPAIRABLE) == (solution is not None), (existing, reads)
        if solution is None:
            assert analysis.repair == existing
            continue
        repaired += analysis.outcome == rec.REPAIR_REPAIRED
        repair = analysis.repair
        assert bira.covers(repair, reads, column_bits)
        # existing spares stay in their slots
        for i, row in enumerate(existing.rows):
            if row is not None:
                assert repair.rows[i] == row
        for j, column in enumerate(existing.columns):
            if column is not None:
                assert repair.columns[j] == column
    assert checked > 3500 and repaired > 1500


def test_must_repair_row_and_column():
    # row 5 fails on five bits, more than the four columns, and bit 9 fails in three rows
    reads = [(5, 0b11111), (1, 1 << 9), (2, 1 << 9), (3, 1 << 9)]
    analysis = bira.analyse(rec.Repair.empty(), reads, 0)
    assert analysis.must_rows == [5]
    assert analysis.must_columns == [9]
    assert analysis.repair.rows == [5, None] and analysis.repair.columns == [9, None, None, None]


def test_exhaustive_search_order():
    # one free column and rows 7, 3 and 8 in arrival order: no single row leaves at most one bit,
    # and {7, 3} is the first pair in the search order
    existing = rec.Repair([None, None], [1, 2, 3, None])
    reads = [(7, 1 << 10), (3, 1 << 11), (8, 1 << 12)]
    analysis = bira.analyse(existing, reads, 0)
    assert analysis.must_rows == [] and analysis.must_columns == []
    assert analysis.chosen_rows == [7, 3] and analysis.chosen_columns == [12]
    assert analysis.repair.rows == [7, 3] and analysis.repair.columns == [1, 2, 3, 12]
    # with no spare row used up, the empty subset comes first
    analysis = bira.analyse(rec.Repair.empty(), [(7, 1 << 10), (3, 1 << 11)], 0)
    assert analysis.chosen_rows == [] and analysis.repair.columns == [10, 11, None, None]


def test_reads_in_repaired_rows_and_columns_are_dropped():
    existing = rec.Repair([None, None], [4, None, None, None])
    analysis = bira.analyse(existing, [(6, 1 << 4)], 1)
    assert analysis.outcome == rec.REPAIR_NONE and analysis.repair == existing
    reads = [(6 << 1, 0b11111), (6 << 1 | 1, 1 << 20)]
    analysis = bira.analyse(rec.Repair.empty(), reads, 1)
    assert analysis.must_rows == [6] and analysis.chosen_columns == []


def test_cam_overflow():
    reads = [(row, 1 << row) for row in range(9)]
    analysis = bira.analyse(rec.Repair.empty(), reads, 0)
    assert analysis.overflow and analysis.outcome == rec.REPAIR_UNREPAIRABLE
    assert bira.brute_force(rec.Repair.empty(), reads, 0) is None
    # a must-repair column keeps the CAM from filling
    reads = [(row, 1) for row in range(9)]
    analysis = bira.analyse(rec.Repair.empty(), reads, 0)
    assert not analysis.overflow and analysis.must_columns == [0]


def test_unrepairable_keeps_the_word():
    existing = rec.Repair([100, 101], [None] * 4, macro=3)
    analysis = bira.analyse(existing, [(0, 0b11111)], 0)
    assert analysis.outcome == rec.REPAIR_UNREPAIRABLE and analysis.repair == existing


def quiet_read(trace, address, bits):
    """The specification's test for a read that changes nothing in the CAM, on the state before it."""
    if trace.unrepairable:
        return True
    row = address >> trace.column_bits
    left = [b for b in range(bits.bit_length()) if bits >> b & 1 and b not in trace.used]
    if row in trace.must_rows or not left:
        return True
    row_entries = [b for r, b in trace.entries if r == row]
    return (
        all((row, b) in trace.entries for b in left)
        and len(row_entries) <= trace.free_columns
        and all(sum(1 for _, c in trace.entries if c == b) <= trace.free_rows for b in left)
    )


def test_cam_writes_of_a_stuck_column():
    # four rows of four words, bit 77 failing everywhere: the first read, the entry of row 1 and
    # the must-repair column of row 2
    reads = [(address, 1 << 77) for address in range(16)] * 2
    assert bira.cam_writes(rec.Repair.empty(), reads, 2) == [0, 4, 8]
    # one free spare row left: row 1 makes the column
    assert bira.cam_writes(rec.Repair([9, None], [None] * 4), reads, 2) == [0, 4]
    # under a fuse spare column only the first read counts, as it loads the word
    assert bira.cam_writes(rec.Repair([None, None], [None, 77, None, None]), reads, 2) == [0]
    # a read that fails again on a held bit changes nothing
    assert bira.cam_writes(rec.Repair.empty(), [(5, 1 << 3), (5, 1 << 3), (5, 1 << 3 | 1 << 4)], 0) == [0, 2]


def test_cam_writes_against_the_rules():
    rng = random.Random(11)
    writes = quiet = unrepairable = overflows = 0
    for _ in range(1500):
        existing, reads, column_bits = random_case(rng)
        trace = bira.CamTrace(existing, column_bits)
        positions = []
        for index, (address, bits) in enumerate(reads):
            expected = index == 0 or not quiet_read(trace, address, bits)
            assert trace.read(address, bits) == expected, (existing, reads[: index + 1])
            if expected:
                positions.append(index)

            # the must-repair decisions so far are the analysis's
            if not trace.unrepairable:
                analysis = bira.analyse(existing, reads[: index + 1], column_bits)
                assert (trace.must_rows, trace.must_columns) == (analysis.must_rows, analysis.must_columns)
        analysis = bira.analyse(existing, reads, column_bits)
        if trace.unrepairable:
            unrepairable += 1
            overflows += trace.overflow
            assert analysis.outcome == rec.REPAIR_UNREPAIRABLE and analysis.overflow == trace.overflow
        else:
            assert not analysis.overflow
        assert bira.cam_writes(existing, reads, column_bits) == positions
        writes += len(positions)
        quiet += len(reads) - len(positions)
    assert writes > 3000 and quiet > 1000 and unrepairable > 50 and overflows > 10

def test_run_outcome():
    repaired = bira.Analysis(rec.REPAIR_REPAIRED, rec.Repair.empty())
    clean = bira.Analysis(rec.REPAIR_NONE, rec.Repair.empty())
    failed = bira.Analysis(rec.REPAIR_UNREPAIRABLE, rec.Repair.empty())
    assert bira.run_outcome([]) == (rec.REPAIR_NONE, False)
    assert bira.run_outcome([clean, repaired]) == (rec.REPAIR_REPAIRED, True)
    assert bira.run_outcome([repaired, failed]) == (rec.REPAIR_UNREPAIRABLE, True)
    assert bira.run_outcome([clean, failed]) == (rec.REPAIR_UNREPAIRABLE, False)


def test_chain_words_and_fuse_word():
    repairs = [rec.Repair([macro, None], [None, None, macro + 3, None], macro) for macro in range(rec.GROUP_MACROS)]
    chain = sum(repair.encode() << (rec.REPAIR_W * macro) for macro, repair in enumerate(repairs))
    assert chain < 1 << bira.CHAIN_BITS == 1 << 992
    assert bira.chain_words(chain) == [repair.encode() for repair in repairs]

    word = repairs[5].pack(reserved_low=2, reserved_high=0xABCDEF)
    fields = rec.REPAIR_LAYOUT.unpack(word)
    assert (fields["macro"], fields["reserved_low"], fields["reserved_high"]) == (5, 2, 0xABCDEF)
    assert word & ((1 << rec.REPAIR_W) - 1) == repairs[5].encode()
    assert rec.repair_crc_ok(word) and rec.Repair.unpack(word) == repairs[5]


def fuse(macro, rows=(), columns=(), **reserved):
    repair = rec.Repair.empty(macro)
    for slot, row in rows:
        repair.rows[slot] = row
    for slot, column in columns:
        repair.columns[slot] = column
    return repair.pack(**reserved)


def test_fuse_word_checks():
    good = fuse(3, rows=[(0, 4095)], columns=[(0, 0), (3, 143)])
    assert bira.fuse_word_fault(good) is None
    assert bira.fuse_word_fault(good ^ 1 << 100) == bira.FUSE_CRC
    assert bira.fuse_word_fault(fuse(3, reserved_low=2)) == bira.FUSE_RESERVED
    assert bira.fuse_word_fault(fuse(3, reserved_high=1 << 23)) == bira.FUSE_RESERVED
    for column in (144, 200, 255):
        assert bira.fuse_word_fault(fuse(3, columns=[(2, column)])) == bira.FUSE_COLUMN
    # a slot whose valid bit is clear is not checked
    word = rec.REPAIR_LAYOUT.pack(fuse(3), col1=255, row1=0xFFF)
    assert bira.fuse_word_fault(word) == bira.FUSE_CRC
    assert bira.fuse_word_fault(bira.seal(word)) is None
    assert bira.seal(word) >> 96 == zlib.crc32((word & (1 << 96) - 1).to_bytes(12, "little"))
    # rows are checked against the address width of the build
    assert bira.fuse_word_fault(fuse(3, rows=[(1, 1 << 10)]), address_width=10) == bira.FUSE_ROW
    assert bira.fuse_word_fault(fuse(3, rows=[(1, (1 << 10) - 1)]), address_width=10) is None
    assert bira.fuse_word_fault(fuse(200), macros=128) == bira.FUSE_MACRO


def test_fuse_load_counts_and_drops():
    words = [
        fuse(1, rows=[(0, 7)]),
        fuse(2, columns=[(0, 150)]),
        fuse(3, rows=[(0, 9)], reserved_high=4),
        fuse(4, rows=[(1, 2)]) ^ 1 << 97,
        fuse(5, columns=[(1, 143)]),
    ]
    load = bira.load_fuses(words)
    assert load.corrupt == 3 and load.fault
    assert load.reasons == {1: bira.FUSE_COLUMN, 2: bira.FUSE_RESERVED, 3: bira.FUSE_CRC}
    assert sorted(load.repairs) == [1, 5]
    assert load.repairs[1].rows == [7, None] and load.repairs[5].columns == [None, 143, None, None]
    assert load.chain_word(1) == words[0] & (1 << 62) - 1 and load.chain_word(2) == 0
    assert not bira.load_fuses(words[:1] + words[4:]).fault

    # the count saturates
    assert bira.load_fuses([fuse(0) ^ 1 << 96] * 300).corrupt == 255


def test_two_words_for_one_macro():
    earlier = fuse(9, rows=[(0, 5)], columns=[(0, 40)])
    # a field repair keeps the earlier spares in their slots
    later = fuse(9, rows=[(0, 5), (1, 6)], columns=[(0, 40), (1, 41)])
    load = bira.load_fuses([earlier, fuse(10, rows=[(0, 1)]), later])
    assert load.stored[9] == later and load.corrupt == 0
    # the same word twice
    assert bira.load_fuses([earlier, earlier]).stored[9] == earlier

    # a spare lost, moved to another slot or changed: both words are lost and the new one counts
    for other in (fuse(9, rows=[(0, 5)]), fuse(9, rows=[(1, 5)], columns=[(0, 40)]),
                  fuse(9, rows=[(0, 5)], columns=[(0, 41)])):
        load = bira.load_fuses([earlier, other])
        assert load.stored[9] == 0 and load.corrupt == 1 and load.reasons == {1: bira.FUSE_CONFLICT}
        assert load.repairs[9].used_rows() == [] and load.repairs[9].used_columns() == []
        # a third word is compared with the cleared one and loaded
        third = fuse(9, columns=[(3, 7)])
        load = bira.load_fuses([earlier, other, third])
        assert load.stored[9] == third and load.corrupt == 1

    # a corrupt later word changes nothing
    load = bira.load_fuses([earlier, later ^ 1 << 99])
    assert load.stored[9] == earlier and load.reasons == {1: bira.FUSE_CRC}


def test_fuse_word_for_a_position_other_than_sram_is_corrupt():
    from model import image

    words = [image.fuse_word(group * 16 + position, [1], [2]) for group in (0, 9) for position in (11, 12, 13, 14, 15)]
    load = bira.load_fuses(words)
    assert load.corrupt == 8
    assert sorted(load.stored) == [11, 9 * 16 + 11]
    assert set(load.reasons.values()) == {bira.FUSE_CLASS}
    # with every position an SRAM the same words load
    assert bira.load_fuses(words, classes=0).corrupt == 0
    # the CRC is checked first
    assert bira.fuse_word_fault(words[1] ^ 1 << 100) == bira.FUSE_CRC


def test_run_outcome_of_an_uncovered_failure():
    repaired = bira.Analysis(rec.REPAIR_REPAIRED, rec.Repair.empty())
    unrepairable = bira.Analysis(rec.REPAIR_UNREPAIRABLE, rec.Repair.empty())
    clean = bira.Analysis(rec.REPAIR_NONE, rec.Repair.empty())
    assert bira.run_outcome([clean], uncovered=True) == (rec.REPAIR_DISABLED, False)
    assert bira.run_outcome([], uncovered=True) == (rec.REPAIR_DISABLED, False)
    assert bira.run_outcome([clean, repaired], uncovered=True) == (rec.REPAIR_REPAIRED, True)
    assert bira.run_outcome([repaired, unrepairable], uncovered=True) == (rec.REPAIR_UNREPAIRABLE, True)
    assert bira.run_outcome([clean]) == (rec.REPAIR_NONE, False)
