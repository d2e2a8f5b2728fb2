import random
import time

import pytest

from model import march, tcam
from model import records as rec

ADDRESS_BITS = 4
WIDTH = 16
CATALOGUE = tcam.fault_catalogue(ADDRESS_BITS, WIDTH)
BACKGROUNDS = (rec.BG_SOLID, rec.BG_CHECKERBOARD, rec.BG_ROW_STRIPE, rec.BG_COLUMN_STRIPE)
CLASSES = (rec.MACRO_TCAM,) * rec.GROUP_MACROS


def run(faults, program=None, background=rec.BG_SOLID, address_bits=ADDRESS_BITS, width=WIDTH, fast_row=False,
        column_bits=0, seed=7):
    test = march.MarchTest(
        address_bits=address_bits,
        column_bits=column_bits,
        fast_row=fast_row,
        background=background,
        data_width=width,
        elements=program or (),
        builtin=program is None,
    )
    macro = march.new_macro(rec.MACRO_TCAM, address_bits, column_bits, width, seed=seed, faults=faults)
    return march.run_march({0: macro}, test, CLASSES)


def detected(faults, program=None, **options):
    return run(faults, program, **options).detected


def reference_search(data, masks, key, width):
    """Lowest matching entry and match count by the rule of the specification."""
    care = (1 << width) - 1
    hits = [entry for entry in range(len(data)) if not (data[entry] ^ key) & ~masks[entry] & care]
    return bool(hits), len(hits) > 1, hits[0] if hits else 0


# match semantics and collar rules
def test_search_against_the_match_rule():
    rng = random.Random(11)
    width = 6
    macro = tcam.Tcam(5, width=width, seed=3)
    for _ in range(2000):
        entry = rng.randrange(32)
        if rng.random() < 0.6:
            macro.access(write=(entry, rng.getrandbits(width)), plane=rec.PLANE_DATA)
        else:
            mask = rng.choice([0, 0, 0, 1 << rng.randrange(width), rng.getrandbits(width)])
            macro.access(write=(entry, mask), plane=rec.PLANE_MASK)
        key = rng.getrandbits(width)
        expected = reference_search(macro.planes[0], macro.planes[1], key, width)
        assert macro.access(search=key) == expected
        assert macro.search_slow(key) == expected


def test_mask_one_is_dont_care():
    macro = tcam.Tcam(1, width=4)
    macro.access(write=(0, 0b1010))
    macro.access(write=(0, 0b0000), plane=rec.PLANE_MASK)
    macro.access(write=(1, 0b1111))
    macro.access(write=(1, 0b0001), plane=rec.PLANE_MASK)
    assert macro.access(search=0b1010) == (True, False, 0)
    assert macro.access(search=0b1110) == (True, False, 1)
    assert macro.access(search=0b1111) == (True, False, 1)
    macro.access(write=(1, 0b0101), plane=rec.PLANE_MASK)
    assert macro.access(search=0b1010) == (True, True, 0)
    assert macro.access(read=1, plane=rec.PLANE_MASK) == 0b0101


def test_one_strobe_a_cycle():
    macro = tcam.Tcam(2, width=4)
    with pytest.raises(march.CollarError):
        macro.access(write=(1, 0), read=2)
    with pytest.raises(march.CollarError):
        macro.access(read=1, search=0)
    with pytest.raises(march.CollarError):
        macro.access(search=0, plane=rec.PLANE_MASK)


def test_later_search_sees_the_write():
    macro = tcam.Tcam(2, width=4)
    for entry in range(4):
        macro.access(write=(entry, 0xF))
        macro.access(write=(entry, 0), plane=rec.PLANE_MASK)
    assert macro.access(search=0) == (False, False, 0)
    macro.access(write=(2, 0))
    assert macro.access(search=0) == (True, False, 2)


# every fault class against the built-in program
@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("name", sorted(CATALOGUE))
def test_builtin_program_finds_every_fault_class(name, background):
    for fault in CATALOGUE[name]:
        assert detected([fault], background=background), (name, fault)


@pytest.mark.parametrize("address_bits", range(1, 12))
def test_fault_free_tcams_pass(address_bits):
    for background in BACKGROUNDS:
        result = run([], background=background, address_bits=address_bits, width=rec.MEM_DATA_WIDTH,
                     column_bits=min(2, address_bits), fast_row=True)
        assert not result.detected
        assert result.cycles == 30 * (1 << address_bits) + 2 * rec.MEM_DATA_WIDTH


def test_fault_free_tcam_of_4096_entries_passes():
    start = time.monotonic()
    for background in (rec.BG_SOLID, rec.BG_CHECKERBOARD):
        result = run([], background=background, address_bits=12, width=rec.MEM_DATA_WIDTH, column_bits=2)
        assert not result.detected
        assert result.cycles == 30 * 4096 + 2 * 144
    assert time.monotonic() - start < 60


@pytest.mark.parametrize("address_bits", [1, 2, 3, 6])
def test_every_encoder_bit_found_at_every_size(address_bits):
    for bit in range(address_bits):
        for value in (0, 1):
            assert detected([tcam.encoder(bit, value)], address_bits=address_bits), (bit, value)


def test_top_encoder_bits_of_the_largest_tcam():
    for bit in (0, 11):
        for value in (0, 1):
            assert detected([tcam.encoder(bit, value)], address_bits=12, width=8), (bit, value)


def test_search_cost_does_not_grow_with_matching_entries():
    macro = tcam.Tcam(12, width=rec.MEM_DATA_WIDTH)
    for entry in range(4096):
        macro.access(write=(entry, 0))
        macro.access(write=(entry, 0), plane=rec.PLANE_MASK)
    start = time.monotonic()
    for entry in range(4096):
        assert macro.access(search=0) == (True, entry < 4095, entry)
        macro.access(write=(entry, 1))
    assert time.monotonic() - start < 2


# stored programs: three that find every class, and weaker ones with the classes they miss
STORED = {
    "mats planes": march.TCAM_MATS,
    "searches only": march.TCAM_SEARCHES,
    "inverted keys": march.TCAM_INVERTED,
}


@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("program", sorted(STORED))
def test_stored_programs_find_every_fault_class(program, background):
    elements = march.decode_program(march.encode_program(STORED[program]), 0)
    assert not detected([], elements, background=background)
    for name, faults in CATALOGUE.items():
        for fault in faults:
            assert detected([fault], elements, background=background), (program, name, fault)


@pytest.mark.parametrize("background", BACKGROUNDS)
def test_program_without_the_mask_walk_misses_a_mask_without_effect(background):
    # only element 19 searches an entry whose don't care bits should hide a mismatch
    for fault in CATALOGUE["mask without effect"]:
        assert not detected([fault], march.TCAM_WITHOUT_MASK_WALK, background=background)


SEARCH_CLASSES = [name for name in CATALOGUE if not name.startswith(("data stuck", "decoder"))]


@pytest.mark.parametrize("name", SEARCH_CLASSES)
def test_one_port_march_misses_the_search_faults(name):
    # a one-port element reads and writes the data plane only and never searches
    for fault in CATALOGUE[name]:
        assert not detected([fault], march.MARCH_C_MINUS)


# review rows TR-2, TR-3 and TR-4 on the model
def test_tr2_down_walk_over_matching_entries_fails_a_good_tcam():
    rejected = march.TCAM_PROGRAM[:12] + (
        march.tcam("up", "wd0", "wm0", solid=True),
        march.tcam("down", "s0-below", "wd1", solid=True),
    )
    result = run([], rejected)
    assert result.detected and result.first.index == 0 and result.first.address == (1 << ADDRESS_BITS) - 1


@pytest.mark.parametrize("outcome", ["multi", "single"])
def test_tr3_one_flag_expectation_for_every_address_fails_a_good_tcam(outcome):
    rejected = march.TCAM_PROGRAM[:13] + (march.tcam("up", f"s0-{outcome}", "wd1", solid=True),)
    assert detected([], rejected)


def test_tr4_searches_use_solid_data_whatever_the_background():
    # the same walk with entries set up from the background holds no entry that matches the key
    rejected = march.TCAM_PROGRAM[:12] + (
        march.tcam("up", "wm0", solid=True),
        march.tcam("up", "wd0"),
        march.tcam("up", "s0-below", "wd1"),
    )
    assert not detected([], rejected, background=rec.BG_SOLID)
    assert detected([], rejected, background=rec.BG_CHECKERBOARD)


def test_bit_walk_names_the_key_bit():
    fault = tcam.comparator(3, 5, True)
    result = run([fault], march.TCAM_PROGRAM[:16])
    first = result.first
    assert first.search and first.address == 5 and first.hit and first.index == 3


def test_decoder_fault_reaches_both_planes():
    macro = tcam.Tcam(2, width=4)
    macro.inject(tcam.decoder_both(1, 3))
    macro.access(write=(3, 0xF))
    macro.access(write=(1, 0x5))
    assert macro.access(read=3) == 0x5
    macro.access(write=(1, 0x3), plane=rec.PLANE_MASK)
    assert macro.access(read=3, plane=rec.PLANE_MASK) == 0x3
    for entry in range(4):
        macro.access(write=(entry, 0xF), plane=rec.PLANE_MASK)
    assert macro.access(search=0) == (True, True, 0)
