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


def test_key_bits_above_the_width_are_not_compared():
    macro = tcam.Tcam(2, width=4)
    for entry in range(4):
        macro.access(write=(entry, 0xF0 | entry))
        macro.access(write=(entry, 0), plane=rec.PLANE_MASK)
    assert macro.access(read=2) == 0x2
    assert macro.access(search=0xA2) == (True, False, 2)
    assert macro.access(search=0x1F0) == (True, False, 0)


def test_encoder_fault_shows_on_a_miss():
    # the index of a miss is passed on as the macro gives it
    macro = tcam.Tcam(3, width=4)
    macro.inject(tcam.encoder(1, 1))
    for entry in range(8):
        macro.access(write=(entry, 0xF))
        macro.access(write=(entry, 0), plane=rec.PLANE_MASK)
    assert macro.access(search=0) == (False, False, 2)
    macro.access(write=(4, 0))
    assert macro.access(search=0) == (True, False, 6)


def fault_reference(data, masks, faults, key, width):
    """Search result with faults, written from the fault definitions alone."""
    lines = {fault.address: fault.value for fault in faults if fault.kind == tcam.MATCH_LINE}
    forced = {fault.cell: fault.value for fault in faults if fault.kind == tcam.COMPARATOR}
    deaf = {fault.cell for fault in faults if fault.kind == tcam.MASK_NO_EFFECT}
    hits = []
    for entry in range(len(data)):
        if entry in lines:
            match = bool(lines[entry])
        else:
            match = True
            for bit in range(width):
                if (entry, bit) in forced:
                    match &= bool(forced[(entry, bit)])
                elif masks[entry] >> bit & 1 and (entry, bit) not in deaf:
                    continue
                else:
                    match &= (data[entry] >> bit & 1) == (key >> bit & 1)
        if match:
            hits.append(entry)
    index = hits[0] if hits else 0
    multi = len(hits) > 1
    for fault in faults:
        if fault.kind == tcam.ENCODER:
            index = index & ~(1 << fault.bit) | fault.value << fault.bit
        elif fault.kind == tcam.MULTI_HIT:
            multi = bool(fault.value)
    return bool(hits), multi, index


def random_faults(rng, address_bits, width):
    entries = 1 << address_bits
    makers = [
        lambda: tcam.stuck_cell(rng.randrange(entries), rng.randrange(width), rng.randrange(2), rng.randrange(2)),
        lambda: tcam.comparator(rng.randrange(entries), rng.randrange(width), rng.random() < 0.5),
        lambda: tcam.match_line(rng.randrange(entries), rng.random() < 0.5),
        lambda: tcam.mask_no_effect(rng.randrange(entries), rng.randrange(width)),
        lambda: tcam.encoder(rng.randrange(address_bits), rng.randrange(2)),
        lambda: tcam.multi_hit(rng.randrange(2)),
    ]
    # one fault a site, so that no two faults disagree on one cell, line or output bit
    faults = {}
    for _ in range(rng.randrange(1, 5)):
        fault = rng.choice(makers)()
        faults.setdefault((fault.kind, fault.cell, fault.address, fault.bit, fault.plane), fault)
    return list(faults.values())


def test_faulty_search_against_the_fault_definitions():
    # stuck cells are followed through the writes here, so the index of the model is checked too
    rng = random.Random(23)
    width = 5
    for trial in range(60):
        faults = random_faults(rng, 4, width)
        macro = tcam.Tcam(4, width=width, seed=trial)
        macro.inject(*faults)
        stuck = {(fault.plane, *fault.cell): fault.value for fault in faults if fault.kind == tcam.TCAM_STUCK}
        planes = [list(macro.planes[0]), list(macro.planes[1])]
        for _ in range(150):
            entry = rng.randrange(16)
            plane = rng.randrange(2)
            value = rng.choice([0, 0x1F, rng.getrandbits(width), 1 << rng.randrange(width)])
            if plane and rng.random() < 0.5:
                value = 0
            macro.access(write=(entry, value), plane=plane)
            for bit in range(width):
                if (plane, entry, bit) in stuck:
                    value = value & ~(1 << bit) | stuck[(plane, entry, bit)] << bit
            planes[plane][entry] = value
            assert macro.access(read=entry, plane=plane) == value
            key = rng.choice([rng.getrandbits(width), planes[0][rng.randrange(16)]])
            expected = fault_reference(planes[0], planes[1], faults, key, width)
            assert macro.access(search=key) == expected, (faults, key)
            assert macro.search_slow(key) == expected


@pytest.mark.parametrize("fault", [tcam.stuck_cell(4, 0, 1), tcam.comparator(1, 4, True), tcam.match_line(-1, False),
                                   tcam.encoder(12, 1), tcam.decoder_both(3, 4)], ids=str)
def test_fault_off_the_macro_is_refused(fault):
    macro = tcam.Tcam(2, width=4)
    with pytest.raises(ValueError):
        macro.inject(fault)


def test_catalogue_fits_every_size():
    for address_bits in range(1, 13):
        for width in (1, 3, 144):
            for faults in tcam.fault_catalogue(address_bits, width).values():
                tcam.Tcam(address_bits, width=width).inject(*faults)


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


def every_placement(address_bits=3, width=4):
    entries = 1 << address_bits
    faults = [tcam.multi_hit(0), tcam.multi_hit(1)]
    faults += [tcam.encoder(bit, value) for bit in range(address_bits) for value in (0, 1)]
    for entry in range(entries):
        faults += [tcam.match_line(entry, True), tcam.match_line(entry, False)]
        for bit in range(width):
            faults += [tcam.stuck_cell(entry, bit, value, plane) for value in (0, 1)
                       for plane in (rec.PLANE_DATA, rec.PLANE_MASK)]
            faults += [tcam.comparator(entry, bit, True), tcam.comparator(entry, bit, False),
                       tcam.mask_no_effect(entry, bit)]
        for other in range(entries):
            if other != entry:
                faults += [tcam.decoder_other(entry, other), tcam.decoder_both(entry, other)]
    return faults


@pytest.mark.parametrize("fast_row", [False, True])
@pytest.mark.parametrize("background", BACKGROUNDS)
def test_builtin_program_finds_every_placement(background, fast_row):
    faults = every_placement()
    assert len(faults) == 360
    options = dict(background=background, address_bits=3, width=4, fast_row=fast_row, column_bits=1)
    assert not detected([], **options)
    missed = [fault for fault in faults if not detected([fault], **options)]
    assert not missed, missed[:4]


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


@pytest.mark.parametrize("background", BACKGROUNDS)
@pytest.mark.parametrize("address_bits", [1, 2, 3, 6])
def test_every_encoder_bit_found_at_every_size(address_bits, background):
    for bit in range(address_bits):
        for value in (0, 1):
            assert detected([tcam.encoder(bit, value)], address_bits=address_bits, background=background), (bit, value)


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
    for background in (rec.BG_CHECKERBOARD, rec.BG_ROW_STRIPE, rec.BG_COLUMN_STRIPE):
        assert detected([], rejected, background=background), background
        assert not detected([], background=background), background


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
