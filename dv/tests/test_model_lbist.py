import random

import galois

from model import lbist
from model import records as rec
from model.phase_taps import PHASE_TAPS


def test_polynomials_are_primitive():
    assert lbist.polynomials_primitive() == (True, True)
    assert galois.Poly.Int(lbist.PRPG_FEEDBACK | 1 << 64) == galois.Poly.Degrees(list(lbist.PRPG_DEGREES))
    assert galois.Poly.Int(lbist.MISR_FEEDBACK | 1 << 64) == galois.Poly.Degrees(list(lbist.MISR_DEGREES))


def test_prpg_is_multiplication_by_x():
    rng = random.Random(1)
    for _ in range(20):
        seed = rng.getrandbits(64) | 1
        steps = rng.randint(1, 3000)
        *_, state = lbist.prpg_states(seed, steps + 1)
        assert state == lbist.prpg_state_galois(seed, steps)


def test_phase_shifter_table():
    assert len(PHASE_TAPS) == rec.NUM_CHAINS
    assert len(set(PHASE_TAPS)) == rec.NUM_CHAINS
    state = 0x8000_0000_0000_0001
    word = lbist.phase_shift(state)
    for chain, taps in enumerate(PHASE_TAPS):
        assert word >> chain & 1 == sum(state >> tap & 1 for tap in taps) % 2


def test_scan_in_stream_starts_from_the_seed():
    seed = 0x0123_4567_89AB_CDEF
    stream = lbist.scan_in_stream(seed, 3)
    assert stream[0] == lbist.phase_shift(seed)
    assert stream[2] == lbist.phase_shift(lbist.prpg_step(lbist.prpg_step(seed)))


def test_compactor():
    assert lbist.compact(0b11) == 0
    assert lbist.compact(0b10) == 1
    assert lbist.compact(1 << 127) == 1 << 63
    rng = random.Random(2)
    for _ in range(50):
        value = rng.getrandbits(128)
        expected = sum((((value >> (2 * i)) ^ (value >> (2 * i + 1))) & 1) << i for i in range(64))
        assert lbist.compact(value) == expected


def test_misr_equals_gf2_remainder():
    rng = random.Random(3)
    for count in (1, 2, 63, 64, 65, 500):
        vectors = [rng.getrandbits(64) for _ in range(count)]
        assert lbist.misr_of(vectors) == lbist.misr_remainder(vectors)


def make_test(**fields):
    values = dict(seed=0xACE1_0000_0000_1234, patterns=21, length=6, interval_log=2, partition_index=4)
    values.update(fields)
    return lbist.LbistTest(**values)


def test_run_signatures_match_galois():
    partition = lbist.Partition(6, seed=9)
    test = make_test()
    run = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
    assert run.passed
    assert run.strobes == (test.patterns + 1) * test.length
    assert len(run.vectors) == test.patterns * test.length
    assert len(run.signatures) == test.intervals == 6
    for end, signature in zip(test.interval_ends(), run.signatures):
        absorbed = (end + 1) * test.length
        assert signature == lbist.misr_remainder(run.vectors[:absorbed])
    assert run.signatures[-1] == run.misr


def test_interval_ends():
    assert make_test(patterns=21, interval_log=2).interval_ends() == [3, 7, 11, 15, 19, 20]
    assert make_test(patterns=3, interval_log=4).interval_ends() == [2]
    assert make_test(patterns=16, interval_log=4).interval_ends() == [15]


def test_stuck_flop_fails_at_its_interval():
    partition = lbist.Partition(6, seed=9)
    test = make_test()
    signatures = lbist.signatures_for(partition, test)
    detected = 0
    rng = random.Random(4)
    for _ in range(40):
        faulty = partition.copy()
        chain, flop, value = rng.randrange(128), rng.randrange(6), rng.randint(0, 1)
        faulty.inject(chain, flop, value)
        run = lbist.run_lbist(faulty.copy(), test, expected=signatures)
        if run.passed:
            continue
        detected += 1
        assert run.signatures[:-1] == signatures[: run.interval]
        assert run.misr != signatures[run.interval]
        status, cause, detail = lbist.lbist_outcome(faulty, test, signatures)
        assert (status, cause) == (rec.DONE_FAIL, rec.CAUSE_MISMATCH)
        assert rec.LBIST_DETAIL.unpack(detail) == {"misr": run.misr, "interval": run.interval}
    assert detected >= 35


def test_masks_hide_a_chain():
    partition = lbist.Partition(6, seed=9)
    faulty = partition.copy()
    faulty.inject(10, 5, 1)
    faulty.inject(11, 0, 0)
    quiet = make_test(xmask=1 << 10 | 1 << 11)
    ranged = make_test(range_masks=(rec.pack_range(0, 20, 10, 4), rec.pack_range(0, 20, 11, 4)))
    other = make_test(range_masks=(rec.pack_range(0, 20, 10, 5), rec.pack_range(0, 20, 11, 5)))
    faulty.capture_window = lambda mask, los=False, at_speed=False: []
    partition.capture_window = lambda mask, los=False, at_speed=False: []
    # with capture disabled the faults stay on their own chains, so masking both chains hides them
    assert lbist.signatures_for(partition, quiet) == lbist.signatures_for(faulty, quiet)
    assert lbist.signatures_for(partition, ranged) == lbist.signatures_for(faulty, ranged)
    assert lbist.signatures_for(partition, other) != lbist.signatures_for(faulty, other)


def test_all_chains_masked_gives_zero():
    partition = lbist.Partition(4, seed=1)
    test = make_test(length=4, xmask=(1 << 128) - 1)
    assert set(lbist.signatures_for(partition, test)) == {0}


def test_two_pulses_differ():
    partition = lbist.Partition(6, seed=9)
    assert lbist.signatures_for(partition, make_test()) != lbist.signatures_for(partition, make_test(capture_first=1))


def test_response_signatures_match_a_run():
    partition = lbist.Partition(6, seed=9)
    test = make_test(xmask=1 << 3, range_masks=(rec.pack_range(2, 9, 40, 4),))
    run = lbist.run_lbist(partition.copy(), test, keep_vectors=True)

    # the scan-out words of the same run, captured from an identical partition
    copy = partition.copy()
    stream = lbist.prpg_states(test.seed, (test.patterns + 1) * test.length)
    responses = []
    for pattern in range(test.patterns + 1):
        words = [copy.shift(lbist.phase_shift(next(stream))) for _ in range(test.length)]
        if pattern:
            responses.append(words)
        if pattern < test.patterns:
            copy.capture()
    assert lbist.compacted_responses(test, responses) == run.vectors
    assert lbist.response_signatures(test, responses) == run.signatures
