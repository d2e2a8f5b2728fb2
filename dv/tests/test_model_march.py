import random

import pytest

from model import march
from model import records as rec


def macro(address_bits=5, column_bits=2, seed=0, width=rec.MEM_DATA_WIDTH):
    return march.Macro(address_bits, width=width, column_bits=column_bits, seed=seed)


def march_test(**fields):
    values = dict(address_bits=5, column_bits=2, data_width=rec.MEM_DATA_WIDTH)
    values.update(fields)
    return march.MarchTest(**values)


def test_march_c_minus_code():
    assert march.decode_program(march.MARCH_C_MINUS_CODE, 0) == list(march.MARCH_C_MINUS)
    store = {5 + i: word for i, word in enumerate(march.MARCH_C_MINUS_CODE)}
    assert march.decode_program(store, 5) == list(march.MARCH_C_MINUS)
    assert march.operations(march.MARCH_C_MINUS) == 10


def test_elements_keep_the_release_one_form():
    assert march.element("down", "r0", "w1") == (True, ((1, 0), (0, 1)))
    assert march.MARCH_C_MINUS[1] == (False, ((1, 0), (0, 1)))
    assert march.two_port("up", "r0", "w1") != march.element("up", "r0", "w1")
    assert march.tcam("up", "wd0", solid=True) != march.tcam("up", "wd0")
    for down, ops in march.MARCH_C_MINUS:
        assert all(len(op) == 2 for op in ops)
    assert {march.element("up", "r0"), (False, ((1, 0),))} == {(False, ((1, 0),))}
    assert len({march.two_port("up", "r0", "w1"), march.element("up", "r0", "w1")}) == 2


@pytest.mark.parametrize("program", ["MARCH_C_MINUS", "REGFILE_PROGRAM", "TCAM_PROGRAM"])
def test_programs_round_trip(program):
    elements = getattr(march, program)
    words = march.encode_program(elements)
    assert all(rec.instr_ok(word) for word in words)
    assert [rec.unpack_instr(word)["end"] for word in words] == [False] * (len(words) - 1) + [True]
    decoded = march.decode_program({9 + i: word for i, word in enumerate(words)}, 9)
    assert decoded == list(elements)
    assert [(item.kind, item.solid) for item in decoded] == [(item.kind, item.solid) for item in elements]


def test_tcam_program_words():
    # elements 13 to 19 written out bit by bit from the Records section
    words = march.encode_program(march.TCAM_PROGRAM)
    assert len(words) == 19
    wd0, wd1, wm0, wm1 = 0b00000, 0b00100, 0b01000, 0b01100
    s0_below, s0_single, s0_miss, s1_miss = 0b11010, 0b10010, 0b00010, 0b00110
    tcam_solid = 2 << 4 | 1 << 6
    assert words[12] == 1 << 1 | tcam_solid | wd0 << 8 | wm0 << 13
    assert words[13] == 1 << 1 | tcam_solid | s0_below << 8 | wd1 << 13
    assert words[14] == 1 | 1 << 1 | tcam_solid | wd0 << 8 | s0_below << 13
    assert words[15] == 3 << 4 | s0_miss << 8
    assert words[16] == tcam_solid | wd1 << 8
    assert words[17] == 3 << 4 | s1_miss << 8
    assert words[18] == 2 << 1 | tcam_solid | 1 << 7 | wm1 << 8 | s0_single << 13 | wm0 << 18
    # the mask plane march reads and writes plane 1 with the background
    assert words[7] == 1 << 1 | 2 << 4 | (0b01001) << 8 | (0b01100) << 13


def test_cycle_budget():
    assert march.operations(march.MARCH_C_MINUS) * 4096 <= march.march_c_minus_budget(4096) == 40992
    run = march.run_march({0: macro(address_bits=8)}, march_test(address_bits=8))
    assert run.operations == 10 * 256 and not run.detected


def test_address_sequences():
    assert march.address_sequence(3, 1, fast_row=False) == list(range(8))
    assert march.address_sequence(3, 1, fast_row=True) == [0, 2, 4, 6, 1, 3, 5, 7]
    assert march.address_sequence(3, 1, fast_row=True, down=True) == [7, 5, 3, 1, 6, 4, 2, 0]
    assert march.address_sequence(2, 0, fast_row=True) == [0, 1, 2, 3]


def test_backgrounds():
    # row 1, column 2 of a macro with two column bits is address 6
    assert march.background_word(6, 2, rec.BG_SOLID, 8) == 0
    assert march.background_word(6, 2, rec.BG_CHECKERBOARD, 8) == 0b01010101
    assert march.background_word(5, 2, rec.BG_CHECKERBOARD, 8) == 0b10101010
    assert march.background_word(6, 2, rec.BG_ROW_STRIPE, 8) == 0xFF
    assert march.background_word(2, 2, rec.BG_ROW_STRIPE, 8) == 0
    assert march.background_word(6, 2, rec.BG_COLUMN_STRIPE, 8) == 0b10101010


def cells(rng, words, width):
    first = (rng.randrange(words), rng.randrange(width))
    while True:
        second = (rng.randrange(words), rng.randrange(width))
        if second[0] != first[0]:
            return first, second


def fault_set(rng, words, width):
    a, b = cells(rng, words, width)
    address, other = a[0], b[0]
    return [
        march.stuck_at(*a, 0),
        march.stuck_at(*a, 1),
        march.transition(*a, rising=True),
        march.transition(*a, rising=False),
        march.coupling_inversion(a, b, rising=True),
        march.coupling_inversion(a, b, rising=False),
        march.coupling_idempotent(a, b, rising=True, value=0),
        march.coupling_idempotent(a, b, rising=True, value=1),
        march.coupling_idempotent(a, b, rising=False, value=0),
        march.coupling_idempotent(a, b, rising=False, value=1),
        march.decoder_other(address, other),
        march.decoder_both(address, other),
    ]



def test_backgrounds_bit_by_bit():
    # the pattern of every bit from its definition, at odd and even widths
    for data_width in (1, 17, 72, 143, 144):
        for column_bits in (0, 1, 3):
            for address in range(32):
                row = address >> column_bits
                column = address & ((1 << column_bits) - 1)
                patterns = {
                    rec.BG_SOLID: lambda bit: 0,
                    rec.BG_CHECKERBOARD: lambda bit: (row ^ column ^ bit) & 1,
                    rec.BG_ROW_STRIPE: lambda bit: row & 1,
                    rec.BG_COLUMN_STRIPE: lambda bit: (column ^ bit) & 1,
                }
                for background, pattern in patterns.items():
                    word = sum(pattern(bit) << bit for bit in range(data_width))
                    assert march.background_word(address, column_bits, background, data_width) == word

@pytest.mark.parametrize("background", range(4))
@pytest.mark.parametrize("fast_row", [False, True])
def test_march_c_minus_detects_every_fault_kind(background, fast_row):
    rng = random.Random(background * 2 + fast_row)
    test = march_test(background=background, fast_row=fast_row)
    for _ in range(4):
        for fault in fault_set(rng, 32, rec.MEM_DATA_WIDTH):
            memory = macro(seed=rng.getrandbits(16))
            memory.inject(fault)
            run = march.run_march({0: memory}, test)
            assert run.detected, fault


def test_first_failing_read():
    memory = macro()
    memory.inject(march.stuck_at(9, 7, 1), march.stuck_at(9, 100, 1))
    run = march.run_march({0: macro(), 1: memory}, march_test(first_macro=0, last_macro=1))
    first = run.first
    assert (first.macro, first.address, first.low_bit, first.count) == (1, 9, 7, 2)
    detail = rec.MBIST_DETAIL.unpack(march.march_detail(run))
    assert (detail["macro"], detail["address"], detail["low_bit"], detail["fail_bits"]) == (1, 9, 7, 2)
    # a stuck-at-1 cell fails the r0 reads of elements 2, 4 and 6
    assert run.failures_of(1) == [(9, 1 << 7 | 1 << 100)] * 3


def test_bits_above_the_width_are_not_compared():
    memory = macro()
    memory.inject(march.stuck_at(3, 20, 1))
    assert not march.run_march({0: memory}, march_test(data_width=20)).detected
    assert march.run_march({0: memory}, march_test(data_width=21)).detected


def test_spares_hide_faults():
    memory = macro()
    memory.inject(march.stuck_at(9, 7, 1), march.stuck_at(20, 33, 0))
    assert march.run_march({0: memory}, march_test()).detected
    memory.apply_repair(rec.Repair([9 >> 2, None], [33, None, None, None]))
    assert not march.run_march({0: memory}, march_test()).detected


def test_custom_program_and_missed_faults():
    # a write-only program detects nothing, and up(w0), up(r0) misses a stuck-at-0
    write_only = march.encode_program([(False, ((0, 0), (0, 1)))])
    memory = macro()
    memory.inject(march.stuck_at(3, 3, 1))
    test = march_test(elements=tuple(march.decode_program(write_only, 0)))
    assert not march.run_march({0: memory}, test).detected
    short = tuple(march.decode_program(march.encode_program([(False, ((0, 0),)), (False, ((1, 0),))]), 0))
    memory = macro()
    memory.inject(march.stuck_at(3, 3, 0))
    assert not march.run_march({0: memory}, march_test(elements=short)).detected


def test_mbist_with_repair_retries_and_programs():
    memories = {0: macro(), 1: macro()}
    memories[1].inject(march.stuck_at(9, 7, 1), march.stuck_at(21, 50, 0))
    test = march_test(first_macro=0, last_macro=1, repair_enable=True)
    outcome = march.mbist_test(memories, test, program_fuses=True, group=3)
    assert outcome["status"] == rec.STATUS_RETRIED and outcome["runs"] == 2
    first, second = outcome["run_results"]
    assert first.status == rec.DONE_FAIL and first.new_repair
    assert second.status == rec.DONE_PASS and not second.new_repair
    assert len(outcome["fuse_programs"]) == 1
    word = outcome["fuse_programs"][0]
    assert rec.repair_crc_ok(word)
    assert rec.Repair.unpack(word).macro == 3 * 16 + 1


def test_mbist_unrepairable():
    memories = {0: macro()}
    for row in range(3):
        for bit in range(5):
            memories[0].inject(march.stuck_at(row << 2, bit, 1))
    outcome = march.mbist_test(memories, march_test(repair_enable=True), retry=True)
    assert outcome["status"] == rec.STATUS_FAIL and outcome["cause"] == rec.CAUSE_UNREPAIRABLE
    assert rec.MBIST_DETAIL.unpack(outcome["detail"])["repair"] == rec.REPAIR_UNREPAIRABLE
    assert outcome["fuse_programs"] == []


def test_mbist_without_repair():
    memories = {0: macro()}
    memories[0].inject(march.stuck_at(1, 1, 1))
    outcome = march.mbist_test(memories, march_test())
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH)
    assert rec.MBIST_DETAIL.unpack(outcome["detail"])["repair"] == rec.REPAIR_DISABLED


def test_elements_as_written():
    assert march.element("up", "w0") == march.MARCH_C_MINUS[0]
    assert march.element("down", "r1", "w0") == march.MARCH_C_MINUS[4]
    with pytest.raises(ValueError):
        march.element("sideways", "r0")


def test_operation_sequence():
    test = march_test(address_bits=3, column_bits=1, fast_row=True, first_macro=2, last_macro=3, data_width=4)
    operations = list(march.march_operations(test))
    assert len(operations) == 2 * 10 * 8
    assert operations[:3] == [(2, False, 0, 0), (2, False, 2, 0), (2, False, 4, 0)]
    # the fourth element reads and writes in the fast-row down order
    down = [op for op in operations[:80] if op[1]][16:18]
    assert down == [(2, True, 7, 0), (2, True, 5, 0)]
    assert operations[80][0] == 3
    # bit 1 stuck at 1 fails exactly the reads that expect it low
    assert run_reads(test) == sum(1 for _, is_read, _, data in operations if is_read and not data & 2)


def run_reads(test):
    faulty = {number: macro(address_bits=3, column_bits=1) for number in range(4)}
    for number in (2, 3):
        faulty[number].inject(*[march.stuck_at(address, 1, 1) for address in range(8)])
    return len(march.run_march(faulty, test).failures)


@pytest.mark.parametrize("program_start", [None, 9])
def test_descriptor_round_trip(program_start):
    elements = march.MARCH_C_MINUS if program_start is None else (march.element("up", "w1"), march.element("up", "r1"))
    test = march_test(first_macro=1, last_macro=14, fast_row=True, background=rec.BG_COLUMN_STRIPE, data_width=77,
                      read_latency=3, repair_enable=True, elements=elements)
    desc = test.desc(5, program_start, weight=9)
    fields = rec.unpack_desc(desc)
    assert (fields["kind"], fields["target"], fields["weight"], fields["offline"]) == (rec.KIND_MBIST, 5, 9, 1)
    store = {9 + i: word for i, word in enumerate(march.encode_program(elements))}
    assert march.MarchTest.from_desc(desc, store) == test


def test_descriptor_needs_a_program_start():
    with pytest.raises(ValueError):
        march_test(elements=(march.element("up", "w0"),)).desc(0)


def test_fully_stuck_bit_line():
    faulty = macro(address_bits=12, column_bits=2)
    faulty.inject(*[march.stuck_at(address, 7, 0) for address in range(1 << 12)])
    run = march.run_march({0: faulty}, march_test(address_bits=12))
    assert len(run.failures) == 2 * (1 << 12)
    assert {read.bits for read in run.failures} == {1 << 7}


# classes in one group
def group_test(**fields):
    values = dict(first_macro=10, last_macro=15, address_bits=4, column_bits=2, data_width=16)
    values.update(fields)
    return march.MarchTest(**values)


def group_macros(test, faults=None, seed=4):
    return march.build_macros(test, rec.DEFAULT_GROUP_CLASSES, seed=seed, faults=faults)


def test_builtin_runs_the_program_of_each_class():
    test = group_test()
    run = march.run_march(group_macros(test), test)
    assert not run.detected and run.lacks is None
    words, width = 16, 16
    assert run.macro_cycles == {10: 10 * words, 11: 10 * words, 12: 12 * words + 2, 13: 12 * words + 2,
                                14: 30 * words + 2 * width, 15: 30 * words + 2 * width}
    bounds = {number: (cycles, cycles + 32) for number, cycles in run.macro_cycles.items()}
    assert march.operation_counts(test) == bounds
    kinds = {}
    for number, cycle in march.march_accesses(test):
        kinds.setdefault(number, set()).update(access[0] for access in cycle)
        if len(cycle) == 2:
            assert number in (12, 13)
    assert kinds[10] == kinds[11] == kinds[12] == {march.WRITE, march.READ}
    assert kinds[14] == {march.WRITE, march.READ, march.SEARCH}


def test_operation_counts_of_the_specification():
    for words in (2, 64, 4096):
        for width in (1, 144):
            assert march.program_cycles(march.MARCH_C_MINUS, words, width) == 10 * words
            assert march.program_cycles(march.REGFILE_PROGRAM, words, width) == 12 * words + 2
            assert march.program_cycles(march.TCAM_PROGRAM, words, width) == 30 * words + 2 * width
            assert march.program_operations(march.REGFILE_PROGRAM, words, width) == 14 * words


def test_two_port_element_pairs_each_write_with_the_next_read():
    test = group_test(first_macro=12, last_macro=12, address_bits=3, column_bits=1, fast_row=True,
                      elements=(march.two_port("down", "r1", "w0"),))
    cycles = [cycle for _, cycle in march.march_accesses(test)]
    order = march.address_sequence(3, 1, True, down=True)
    assert len(cycles) == 9
    assert [access[:2] for access in cycles[0]] == [(march.READ, order[0])]
    for k in range(1, 8):
        assert [access[:2] for access in cycles[k]] == [(march.WRITE, order[k - 1]), (march.READ, order[k])]
    assert [access[:2] for access in cycles[8]] == [(march.WRITE, order[7])]


@pytest.mark.parametrize("fast_row", [False, True])
@pytest.mark.parametrize("order", ["up", "down"])
def test_two_port_element_in_every_order(order, fast_row):
    test = group_test(first_macro=13, last_macro=13, address_bits=4, column_bits=2, fast_row=fast_row,
                      background=rec.BG_COLUMN_STRIPE, elements=(march.two_port(order, "r0", "w1"),))
    visits = march.address_sequence(4, 2, fast_row, down=order == "down")
    cycles = [cycle for _, cycle in march.march_accesses(test)]
    pairs = [tuple((access[0], access[1]) for access in cycle) for cycle in cycles]
    assert pairs == ([((march.READ, visits[0]),)]
                     + [((march.WRITE, visits[k - 1]), (march.READ, visits[k])) for k in range(1, 16)]
                     + [((march.WRITE, visits[15]),)])
    ones = (1 << 16) - 1
    for cycle in cycles:
        for action, address, data, plane, _ in cycle:
            background = march.background_word(address, 2, rec.BG_COLUMN_STRIPE, 16)
            assert data == (background if action == march.READ else background ^ ones) and plane == 0


def test_tcam_solid_bit_and_planes():
    # a TCAM element reads and writes either plane, with 0 in place of the background when solid,
    # and a one-port element on a TCAM reaches the data plane
    test = group_test(first_macro=14, last_macro=14, address_bits=2, column_bits=1, background=rec.BG_CHECKERBOARD,
                      data_width=8, elements=(march.element("down", "w1"), march.tcam("up", "wm1", "rd0", solid=True),
                                              march.tcam("down", "wm0", "wd1")))
    accesses = [cycle[0] for _, cycle in march.march_accesses(test)]

    def background(address):
        return march.background_word(address, 1, rec.BG_CHECKERBOARD, 8)

    data, mask = rec.PLANE_DATA, rec.PLANE_MASK
    assert accesses[:4] == [(march.WRITE, address, background(address) ^ 0xFF, data, 0) for address in (3, 2, 1, 0)]
    assert accesses[4:12] == [access for address in range(4)
                              for access in ((march.WRITE, address, 0xFF, mask, 0), (march.READ, address, 0, data, 0))]
    assert accesses[12:] == [access for address in (3, 2, 1, 0)
                             for access in ((march.WRITE, address, background(address), mask, 0),
                                            (march.WRITE, address, background(address) ^ 0xFF, data, 0))]


def test_search_expectations():
    highest = 7
    for address in (0, 3, highest):
        for hit in (False, True):
            for multi in (False, True):
                for index in (0, address, address ^ 4):
                    right = hit and index == address
                    fails = {
                        rec.OUTCOME_MISS: hit or multi,
                        rec.OUTCOME_HIT_MULTI: not (right and multi),
                        rec.OUTCOME_HIT_SINGLE: not (right and not multi),
                        rec.OUTCOME_HIT_MULTI_BELOW: not (right and multi == (address < highest)),
                    }
                    for outcome, fail in fails.items():
                        result = (hit, multi, index)
                        assert march.search_failed(result, outcome, address, highest) == fail, (result, outcome)


STORED_CLASS_PROGRAMS = ["RF_MIRRORED", "RF_INVERTED", "RF_MARCH_SS_TWO_PORT", "RF_MATS_TWO_PORT",
                         "RF_TWO_PORT_MARCH_C", "RF_TWO_PORT_PART", "TCAM_MATS", "TCAM_SEARCHES", "TCAM_INVERTED",
                         "TCAM_WITHOUT_MASK_WALK"]


@pytest.mark.parametrize("name", STORED_CLASS_PROGRAMS)
def test_stored_class_programs_keep_the_instruction_rules(name):
    program = getattr(march, name)
    words = march.encode_program(program)
    assert len(words) <= rec.UCODE_DEPTH
    assert [march.instruction_rule(word) for word in words] == [None] * len(words)
    assert march.decode_program(words, 0) == list(program)
    macro_class = rec.MACRO_REGFILE if name.startswith("RF") else rec.MACRO_TCAM
    assert march.lacking_element(program, macro_class) is None


def test_tcam_element_visits_entries_in_numeric_order_and_searches_solid_keys():
    test = group_test(first_macro=14, last_macro=14, address_bits=3, column_bits=1, fast_row=True,
                      background=rec.BG_CHECKERBOARD, data_width=8,
                      elements=(march.tcam("down", "rm1", "s1-single"), march.bit_walk("down", "s0-miss")))
    accesses = [cycle[0] for _, cycle in march.march_accesses(test)]
    reads = [access for access in accesses if access[0] == march.READ]
    assert [access[1] for access in reads] == list(range(7, -1, -1))
    assert all(access[3] == rec.PLANE_MASK for access in reads)
    assert all(access[2] == march.background_word(access[1], 1, rec.BG_CHECKERBOARD, 8) ^ 0xFF for access in reads)
    searches = [access for access in accesses if access[0] == march.SEARCH]
    assert [access[2] for access in searches[:8]] == [0xFF] * 8
    assert [(access[1], access[2]) for access in searches[8:]] == [(bit, 1 << bit) for bit in range(7, -1, -1)]


def test_element_the_class_lacks_ends_the_test_with_cause_16():
    program = (march.element("up", "w0"), march.element("up", "r0"), march.tcam("up", "s0-miss"))
    test = group_test(first_macro=11, last_macro=14, elements=program)
    macros = group_macros(test)
    outcome = march.mbist_test(macros, test)
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 1, rec.CAUSE_CLASS_ELEMENT)
    detail = rec.mbist_detail_fields(outcome["detail"])
    assert detail == {"macro": 11, "address": 0, "low_bit": 0, "fail_bits": 0, "repair": rec.REPAIR_DISABLED,
                      "cam_overflow": 0, "search": 0}
    run = outcome["run_results"][0].run
    # both one-port elements ran on macro 11, nothing on the macros after it
    assert run.lacks == (11, 2) and run.cycles == 2 * 16 and run.macros_done == []
    record = rec.ResultRecord(0, rec.KIND_MBIST, 3, outcome["status"], outcome["runs"], outcome["cause"], 0,
                              outcome["detail"])
    assert record.pack() >> 23 & 1 == 1 and record.pack() >> 18 & 0xF == 0


def test_cause_16_keeps_an_earlier_failure_and_retries():
    program = (march.element("up", "w0"), march.element("up", "r0"), march.two_port("up", "r0", "w1"))
    test = group_test(first_macro=12, last_macro=15, elements=program)
    macros = group_macros(test, {13: [march.stuck_at(5, 7, 1)]})
    outcome = march.mbist_test(macros, test, retry=True)
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 2, rec.CAUSE_CLASS_ELEMENT)
    detail = rec.mbist_detail_fields(outcome["detail"])
    assert (detail["macro"], detail["address"], detail["low_bit"], detail["fail_bits"]) == (13, 5, 7, 1)
    assert detail["repair"] == rec.REPAIR_DISABLED
    assert outcome["run_results"][0].run.lacks == (14, 2)


def test_failing_search_detail():
    from model import tcam

    test = group_test(first_macro=14, last_macro=15)
    macros = group_macros(test, {15: [tcam.match_line(6, False)]})
    outcome = march.mbist_test(macros, test)
    assert (outcome["status"], outcome["cause"]) == (rec.STATUS_FAIL, rec.CAUSE_MISMATCH)
    detail = rec.mbist_detail_fields(outcome["detail"])
    # element 14 searches at entry 6 and finds entry 7 first, with entries above it matching
    assert detail == {"macro": 15, "address": 6, "hit": 1, "multi_hit": 1, "index": 7, "reserved_search": 0,
                      "repair": rec.REPAIR_DISABLED, "cam_overflow": 0, "search": 1}
    assert outcome["detail"] >> 30 & 3 == 0


def test_repair_over_a_mixed_range():
    from model import regfile

    test = group_test(first_macro=11, last_macro=12, repair_enable=True)
    sram_fault = march.stuck_at(9, 3, 1)
    regfile_fault = regfile.port_interaction(4, 5, 2)

    # a failure of the register file is never repaired
    outcome = march.mbist_test(group_macros(test, {12: [regfile_fault]}), test)
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH)
    detail = rec.mbist_detail_fields(outcome["detail"])
    assert (detail["macro"], detail["repair"]) == (12, rec.REPAIR_DISABLED)
    assert outcome["run_results"][0].outcomes.keys() == {11}

    # the SRAM is repaired, and the second run still fails on the register file
    macros = group_macros(test, {11: [sram_fault], 12: [regfile_fault]})
    outcome = march.mbist_test(macros, test)
    assert (outcome["status"], outcome["runs"], outcome["cause"]) == (rec.STATUS_FAIL, 2, rec.CAUSE_MISMATCH)
    assert rec.mbist_detail_fields(outcome["detail"])["repair"] == rec.REPAIR_REPAIRED
    # one failing bit takes a spare column before any row
    assert macros[11].repair.used_columns() == [3] and macros[12].repair.used_columns() == []

    # an SRAM failure alone keeps release 1.0 behaviour
    outcome = march.mbist_test(group_macros(test, {11: [sram_fault]}), test)
    assert (outcome["status"], outcome["runs"]) == (rec.STATUS_RETRIED, 2)


def test_fallback_schedule_passes_a_fault_free_group():
    from model import image

    test = march.MarchTest.from_desc(image.builtin_schedule()[3])
    assert test.is_builtin and (test.first_macro, test.last_macro, test.address_bits) == (0, 15, 12)
    small = march.MarchTest(first_macro=0, last_macro=15, address_bits=5, column_bits=2, builtin=True)
    assert march.mbist_test(group_macros(small), small)["status"] == rec.STATUS_PASS
    counts = march.operation_counts(test)
    assert counts[0] == (40960, 40992) and counts[12] == (49154, 49186) and counts[15] == (123168, 123200)


def test_wrong_model_for_a_class_is_caught():
    # a search sent to an SRAM model is a collar error, never a silent pass
    test = group_test(first_macro=14, last_macro=14)
    macros = {14: march.Macro(4, width=16)}
    with pytest.raises(march.CollarError):
        march.run_march(macros, test)


@pytest.mark.parametrize("position", [12, 13, 14, 15])
def test_tr5_fallback_program_fails_a_faulty_register_file_or_tcam(position):
    import dataclasses

    from model import image, regfile, tcam

    test = march.MarchTest.from_desc(image.builtin_schedule()[7])
    # the fallback settings on the four positions that are not SRAMs
    test = dataclasses.replace(test, first_macro=12, last_macro=15)
    if position < 14:
        fault = regfile.port_interaction(1000, 1001, 77)
    else:
        fault = tcam.match_line(2000, True)
    outcome = march.mbist_test(group_macros(test, {position: [fault]}), test)
    assert (outcome["status"], outcome["cause"]) == (rec.STATUS_FAIL, rec.CAUSE_MISMATCH)
    detail = rec.mbist_detail_fields(outcome["detail"])
    assert detail["macro"] == position and detail["repair"] == rec.REPAIR_DISABLED
    assert detail["search"] == (position >= 14)
