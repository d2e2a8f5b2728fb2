import pytest

from model import march, regfile
from model import records as rec

ADDRESS_BITS = 4
COLUMN_BITS = 2
WIDTH = 16
CATALOGUE = regfile.fault_catalogue(ADDRESS_BITS, COLUMN_BITS, WIDTH)
BACKGROUNDS = (rec.BG_SOLID, rec.BG_CHECKERBOARD, rec.BG_ROW_STRIPE, rec.BG_COLUMN_STRIPE)
CLASSES = (rec.MACRO_REGFILE,) * rec.GROUP_MACROS


def fast_row_for(name):
    # a two-port element pairs a write with the next word of its order, the next column in
    # fast-column order and the next row in fast-row order
    return name == "port interaction column"


def run(faults, program=None, background=rec.BG_SOLID, fast_row=False, address_bits=ADDRESS_BITS,
        column_bits=COLUMN_BITS, width=WIDTH, seed=5):
    test = march.MarchTest(
        address_bits=address_bits,
        column_bits=column_bits,
        fast_row=fast_row,
        background=background,
        data_width=width,
        elements=program or (),
        builtin=program is None,
    )
    macro = march.new_macro(rec.MACRO_REGFILE, address_bits, column_bits, width, seed=seed, faults=faults)
    return march.run_march({0: macro}, test, CLASSES)


def detected(faults, program=None, **options):
    return run(faults, program, **options).detected


# collar rules
def test_read_and_write_of_one_word_in_a_cycle_raise():
    macro = regfile.RegisterFile(3)
    with pytest.raises(march.CollarError):
        macro.access(write=(5, 1), read=5)


def test_read_beside_a_write_returns_the_old_word_and_later_reads_see_the_write():
    macro = regfile.RegisterFile(3, width=8)
    macro.access(write=(2, 0x11))
    macro.access(write=(3, 0x22))
    assert macro.access(write=(2, 0x33), read=3) == 0x22
    assert macro.access(write=(3, 0x44), read=2) == 0x33
    assert macro.access(read=3) == 0x44


def test_search_or_plane_select_on_a_register_file_raise():
    macro = regfile.RegisterFile(3)
    with pytest.raises(march.CollarError):
        macro.access(search=0)
    with pytest.raises(march.CollarError):
        macro.access(write=(1, 0), plane=rec.PLANE_MASK)


def test_port_decoder_faults_act_on_their_own_port():
    macro = regfile.RegisterFile(3, width=8)
    for address in range(8):
        macro.access(write=(address, address))
    macro.inject(regfile.read_decoder_other(1, 6))
    assert macro.access(read=1) == 6
    macro.access(write=(1, 0x55))
    assert macro.main[1] == 0x55 and macro.main[6] == 6
    macro = regfile.RegisterFile(3, width=8)
    macro.inject(regfile.write_decoder_both(2, 3))
    macro.access(write=(3, 0x0F))
    macro.access(write=(2, 0xF0))
    assert (macro.access(read=2), macro.access(read=3)) == (0xF0, 0xF0)


def test_port_interaction_needs_the_same_cycle():
    macro = regfile.RegisterFile(3, width=8)
    macro.inject(regfile.port_interaction(4, 5, 2))
    macro.access(write=(5, 0))
    assert macro.access(write=(4, 0xFF), read=5) == 0x04
    assert macro.access(read=5) == 0
    assert macro.access(write=(6, 0xFF), read=5) == 0


# every fault class against the built-in program
@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("name", sorted(CATALOGUE))
def test_builtin_program_finds_every_fault_class(name, background):
    for fault in CATALOGUE[name]:
        assert detected([fault], background=background, fast_row=fast_row_for(name)), (name, fault)


@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("fast_row", [False, True])
def test_fault_free_register_file_passes(background, fast_row):
    for address_bits in (1, 2, 3, 6):
        result = run([], background=background, fast_row=fast_row, address_bits=address_bits,
                     column_bits=min(address_bits, 2))
        assert not result.detected
        assert result.cycles == 12 * (1 << address_bits) + 2


# stored programs: three that find every class, and weaker ones with the classes they miss
STORED = {
    "mirrored": march.RF_MIRRORED,
    "inverted": march.RF_INVERTED,
    "march ss": march.RF_MARCH_SS_TWO_PORT,
}


@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("program", sorted(STORED))
def test_stored_programs_find_every_fault_class(program, background):
    words = march.encode_program(STORED[program])
    elements = march.decode_program(words, 0)
    for name, faults in CATALOGUE.items():
        for fault in faults:
            assert detected([fault], elements, background=background, fast_row=fast_row_for(name)), (name, fault)


@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("name", ["port interaction row", "port interaction column"])
def test_one_port_march_misses_the_port_interaction(name, background):
    # a one-port element never issues a write and a read in one cycle
    for fault in CATALOGUE[name]:
        assert not detected([fault], march.MARCH_C_MINUS, background=background, fast_row=fast_row_for(name))
        assert detected([fault], march.RF_TWO_PORT_PART, background=background, fast_row=fast_row_for(name))


@pytest.mark.parametrize("background", BACKGROUNDS)
def test_two_port_part_misses_up_coupling(background):
    # the read of word i + 1 beside the write of word i sees the old value, and the next cycle
    # overwrites word i + 1 before anything reads it again
    for name in ("up-coupling inversion", "up-coupling idempotent"):
        for fault in CATALOGUE[name]:
            assert not detected([fault], march.RF_TWO_PORT_PART, background=background), (name, fault)
            assert detected([fault], march.MARCH_C_MINUS, background=background), (name, fault)


# the register file cases of review row TR-1
def eight_words(program, fault, background=rec.BG_SOLID):
    return detected([fault], program, background=background, address_bits=3, column_bits=1)


TR1_FAULTS = [
    regfile.write_decoder_both(2, 3),
    *[regfile.up_coupling(word, bit, rising, inversion, value)
      for word in range(7) for bit in (0, 9) for rising in (True, False)
      for inversion, value in ((True, 1), (False, 0), (False, 1))],
]


@pytest.mark.parametrize("fault", TR1_FAULTS, ids=str)
def test_tr1_faults_found_by_the_one_port_part_only(fault):
    assert eight_words(None, fault)
    assert eight_words(march.MARCH_C_MINUS, fault)
    assert not eight_words(march.RF_TWO_PORT_PART, fault)


def test_tr1_write_decoder_hides_from_the_two_port_march():
    # the rejected program: March C- with its read-and-write elements in two-port form
    fault = regfile.write_decoder_both(2, 3)
    assert not eight_words(march.RF_TWO_PORT_MARCH_C, fault)
    assert eight_words(None, fault)


def test_weaker_programs():
    # MATS+ with two-port elements still finds the port interaction and the inversion coupling,
    # but not every idempotent coupling, which needs reads in both orders after each write
    assert all(detected([fault], march.RF_MATS_TWO_PORT) for fault in CATALOGUE["port interaction row"])
    assert all(detected([fault], march.RF_MATS_TWO_PORT) for fault in CATALOGUE["coupling inversion"])
    assert not all(detected([fault], march.RF_MATS_TWO_PORT) for fault in CATALOGUE["coupling idempotent"])


def test_register_file_ignores_a_repair_word():
    repair = rec.Repair([1, None], [3, None, None, None])
    macro = regfile.RegisterFile(3, width=8, column_bits=1, repair=repair)
    macro.inject(march.stuck_at(2, 3, 1))
    macro.access(write=(2, 0))
    assert macro.access(read=2) == 0x08
