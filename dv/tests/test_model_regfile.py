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


def escapes(name, fast_row):
    """Whether a fault class is out of reach of every program in an address order: the port
    interaction between words that are not neighbours in that order."""
    return name.startswith("port interaction") and fast_row != fast_row_for(name)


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


def test_read_beside_a_stray_write_returns_the_old_word():
    # the write decoder of word 2 also reaches word 3, which the read port reads in that cycle
    macro = regfile.RegisterFile(3, width=8)
    macro.inject(regfile.write_decoder_both(2, 3))
    macro.access(write=(3, 0x0F))
    assert macro.access(write=(2, 0xF0), read=3) == 0x0F
    assert macro.access(read=3) == 0xF0
    with pytest.raises(march.CollarError):
        macro.access(write=(2, 0), read=2)


@pytest.mark.parametrize("fault", [regfile.write_decoder_both(0, -1), regfile.up_coupling(7, 2),
                                   regfile.port_interaction(3, 8, 0), march.coupling_inversion((-1, 0), (2, 0)),
                                   regfile.read_decoder_other(1, 9)],
                         ids=str)
def test_fault_off_the_macro_is_refused(fault):
    macro = regfile.RegisterFile(3, width=8)
    with pytest.raises(ValueError):
        macro.inject(fault)


def test_catalogue_fits_every_geometry():
    for address_bits in range(2, 9):
        for column_bits in range(address_bits + 1):
            for width in (1, 4, 144):
                for faults in regfile.fault_catalogue(address_bits, column_bits, width).values():
                    macro = regfile.RegisterFile(address_bits, column_bits=column_bits)
                    macro.inject(*faults)
    with pytest.raises(ValueError):
        regfile.fault_catalogue(1, 0)


def test_port_interaction_needs_the_same_cycle():
    macro = regfile.RegisterFile(3, width=8)
    macro.inject(regfile.port_interaction(4, 5, 2))
    macro.access(write=(5, 0))
    assert macro.access(write=(4, 0xFF), read=5) == 0x04
    assert macro.access(read=5) == 0
    assert macro.access(write=(6, 0xFF), read=5) == 0


# every fault class against the built-in program
@pytest.mark.parametrize("fast_row", [False, True])
@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("name", sorted(CATALOGUE))
def test_builtin_program_finds_every_fault_class(name, background, fast_row):
    for fault in CATALOGUE[name]:
        assert detected([fault], background=background, fast_row=fast_row) != escapes(name, fast_row), (name, fault)


# every placement in an 8-word file
PLACE_BITS = (0, 5)


def every_placement(address_bits=3):
    words = 1 << address_bits
    faults = []
    for address in range(words):
        for bit in PLACE_BITS:
            for value in (0, 1):
                faults += [march.stuck_at(address, bit, value), march.transition(address, bit, bool(value))]
        for other in range(words):
            if other == address:
                continue
            faults += [make(address, other) for make in (march.decoder_other, march.decoder_both,
                                                         regfile.read_decoder_other, regfile.read_decoder_both,
                                                         regfile.write_decoder_other, regfile.write_decoder_both)]
            for rising in (True, False):
                faults.append(march.coupling_inversion((address, 1), (other, 4), rising))
                faults += [march.coupling_idempotent((address, 1), (other, 4), rising, value) for value in (0, 1)]
    return faults


@pytest.mark.parametrize("fast_row", [False, True])
@pytest.mark.parametrize("background", BACKGROUNDS)
def test_builtin_program_finds_every_placement(background, fast_row):
    faults = every_placement()
    assert len(faults) == 736
    missed = [fault for fault in faults
              if not detected([fault], background=background, fast_row=fast_row, address_bits=3, column_bits=1,
                              width=8)]
    assert not missed, missed[:4]


@pytest.mark.parametrize("fast_row", [False, True])
@pytest.mark.parametrize("background", BACKGROUNDS)
def test_port_interaction_found_between_neighbours_of_the_order_only(background, fast_row):
    order = march.address_sequence(3, 1, fast_row)
    place = {address: index for index, address in enumerate(order)}
    for writer in range(8):
        for reader in range(8):
            if reader == writer:
                continue
            fault = regfile.port_interaction(writer, reader, 6)
            options = dict(background=background, fast_row=fast_row, address_bits=3, column_bits=1, width=8)
            neighbours = abs(place[writer] - place[reader]) == 1
            assert detected([fault], **options) == neighbours, (writer, reader)
            assert not detected([fault], march.MARCH_C_MINUS, **options), (writer, reader)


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


@pytest.mark.parametrize("fast_row", [False, True])
@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("program", sorted(STORED))
def test_stored_programs_find_every_fault_class(program, background, fast_row):
    words = march.encode_program(STORED[program])
    elements = march.decode_program(words, 0)
    assert not detected([], elements, background=background, fast_row=fast_row)
    for name, faults in CATALOGUE.items():
        for fault in faults:
            found = detected([fault], elements, background=background, fast_row=fast_row)
            assert found != escapes(name, fast_row), (name, fault)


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


@pytest.mark.parametrize("fast_row", [False, True])
def test_tr1_faults_to_the_next_word_of_the_order(fast_row):
    # in fast-row order the word that the two-port element reads beside a write is in the next row
    order = march.address_sequence(3, 1, fast_row)
    options = dict(address_bits=3, column_bits=1, fast_row=fast_row)
    for word, following in zip(order, order[1:]):
        faults = [regfile.write_decoder_both(word, following)]
        for bit in (0, 9):
            for rising in (True, False):
                faults.append(march.coupling_inversion((word, bit), (following, bit), rising))
                faults += [march.coupling_idempotent((word, bit), (following, bit), rising, value) for value in (0, 1)]
        for fault in faults:
            assert detected([fault], **options), fault
            assert detected([fault], march.MARCH_C_MINUS, **options), fault
            assert not detected([fault], march.RF_TWO_PORT_PART, **options), fault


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
