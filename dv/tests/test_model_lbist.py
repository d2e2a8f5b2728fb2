import random

import galois
import pytest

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

    # the byte tables against the taps, for random states and fewer chains
    rng = random.Random(7)
    for state in [0, lbist.MASK64] + [rng.getrandbits(64) for _ in range(300)]:
        expected = sum((sum(state >> tap & 1 for tap in taps) % 2) << chain for chain, taps in enumerate(PHASE_TAPS))
        assert lbist.phase_shift(state) == expected
        assert lbist.phase_shift(state, 37) == expected & ((1 << 37) - 1)


def test_scan_in_stream_against_galois():
    rng = random.Random(11)
    seed = rng.getrandbits(64) | 1
    reloads = {40: rng.getrandbits(64) | 1, 41: rng.getrandbits(64) | 1, 300: rng.getrandbits(64) | 1}
    assert lbist.scan_in_galois({0: seed, **reloads}, 520) == lbist.scan_in_stream(seed, 520, reloads=reloads)
    assert lbist.scan_in_galois({0: seed}, 7, chains=20) == lbist.scan_in_stream(seed, 7, chains=20)
    assert lbist.scan_in_galois({0: seed}, 0) == []


def test_partition_wiring_draws():
    for length, lengths, seed in ((3, None, 1), (5, [1, 5, 2, 4], 77), (1, None, 9)):
        partition = lbist.Partition(length, chains=len(lengths) if lengths else 6, lengths=lengths, seed=seed)
        rng = random.Random(seed)
        flat = [c * partition.depth + i for c in range(partition.chains) for i in range(int(partition.lengths[c]))]
        assert partition.flops.tolist() == flat
        assert partition.inputs.tolist() == [[rng.choice(flat) for _ in range(3)] for _ in flat]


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


def loc(mask):
    return rec.CaptureProc(mask)


def los(mask):
    return rec.CaptureProc(mask, True)


TABLE = (loc(0b0001), loc(0b0011), los(0b0001), loc(0b0101), loc(0b1111), los(0b0011), loc(0b1000), los(0b0101))


def reference_run(partition, test):
    """Signatures, absorbed words, strobes and launch shifts of a run, computed again without the
    model's sequencing: the PRPG with galois, chains as lists and the transition rule of
    lbist.Partition written out per flop. Seed i replaces the PRPG state at the first shift of
    pattern N + iP."""
    modulus = galois.Poly.Degrees(list(lbist.PRPG_DEGREES))
    step = galois.Poly.Degrees([1])
    prpg = galois.Poly.Int(test.seed)
    chains, length = partition.chains, partition.depth
    period = 1 << test.seed_period_log
    total = test.patterns + len(test.seeds) * period
    reloads = {(test.patterns + i * period) * length: seed for i, seed in enumerate(test.seeds)}
    shifts = 0
    state = [[int(partition.state[c, i]) for i in range(length)] for c in range(chains)]
    sources = {
        divmod(int(flop), length): [divmod(int(source), length) for source in row]
        for flop, row in zip(partition.flops, partition.inputs)
    }

    def force():
        for (chain, flop), value in partition.faults.items():
            state[chain][flop] = value

    def next_values(values):
        result = {}
        for (chain, flop), ((ca, fa), (cb, fb), (cc, fc)) in sources.items():
            result[chain, flop] = values[chain][flop] ^ values[ca][fa] ^ (values[cb][fb] & values[cc][fc])
        return result

    def shift():
        nonlocal prpg, shifts
        if shifts in reloads:
            prpg = galois.Poly.Int(reloads[shifts])
        shifts += 1
        word = int(prpg)
        prpg = (prpg * step) % modulus
        out = [state[c][length - 1] for c in range(chains)]
        for c in range(chains):
            bit = sum(word >> tap & 1 for tap in PHASE_TAPS[c]) % 2
            state[c] = [bit] + state[c][:-1]
        force()
        return out

    responses = [[] for _ in range(total)]
    strobes = launches = 0
    for pattern in range(total):
        procedure = test.capture_table[test.capture_first + pattern % (test.capture_count + 1)]
        for _ in range(length - 1 if procedure.los else length):
            out = shift()
            strobes += 1
            if pattern:
                responses[pattern - 1].append(out)
        previous_cycle = previous_state = None
        if procedure.los:
            previous_cycle, previous_state = -1, [row[:] for row in state]
            out = shift()
            launches += 1
            if pattern:
                responses[pattern - 1].append(out)
        for cycle in range(4):
            if not procedure.mask >> cycle & 1:
                continue
            values = next_values(state)
            if test.at_speed and previous_cycle == cycle - 1:
                old = next_values(previous_state)
                for flop, slow in partition.transitions.items():
                    if values[flop] == slow and old[flop] != slow:
                        values[flop] = old[flop]
            previous_cycle, previous_state = cycle, [row[:] for row in state]
            for (chain, flop), value in values.items():
                state[chain][flop] = value
            force()
    for _ in range(length):
        responses[-1].append(shift())
        strobes += 1

    words = [out for response in responses for out in response]
    vectors = [sum((out[2 * i] ^ out[2 * i + 1]) << i for i in range(chains // 2)) for out in words]
    size = 1 << test.interval_log
    ends = [min(end, total) for end in range(size, total + size, size)]
    signatures = [lbist.misr_remainder(vectors[: end * length]) for end in ends]
    return signatures, vectors, strobes, launches


def faulty_partition(length, seed, rng, transitions=24, stuck=2):
    partition = lbist.Partition(length, seed=seed)
    partition.state[:, :] = [[rng.getrandbits(1) for _ in range(length)] for _ in range(partition.chains)]
    for _ in range(transitions):
        partition.inject_transition(rng.randrange(128), rng.randrange(length), rng.random() < 0.5)
    for _ in range(stuck):
        partition.inject(rng.randrange(128), rng.randrange(length), rng.getrandbits(1))
    return partition


REFERENCE_CASES = {
    "loc_one_pulse": dict(capture_first=0, at_speed=False),
    "loc_two_pulses": dict(capture_first=1, at_speed=True),
    "los": dict(capture_first=2, at_speed=True),
    "loc_gapped": dict(capture_first=3, at_speed=True),
    "los_gapped": dict(capture_first=7, at_speed=True),
    "mixed": dict(capture_first=1, capture_count=3, at_speed=True),
    "mixed_los_first": dict(capture_first=5, capture_count=2, at_speed=True, patterns=10),
    "los_length_one": dict(capture_first=5, capture_count=1, at_speed=True, length=1, interval_log=3, patterns=13),
}


@pytest.mark.parametrize("case", REFERENCE_CASES)
def test_signatures_match_an_independent_run(case):
    fields = dict(patterns=11, length=4, interval_log=1, capture_table=TABLE)
    fields.update(REFERENCE_CASES[case])
    test = make_test(**fields)
    partition = faulty_partition(test.length, 9, random.Random(case))
    signatures, vectors, strobes, launches = reference_run(partition.copy(), test)
    run = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
    assert run.vectors == vectors
    assert run.signatures == signatures and len(signatures) == test.intervals
    assert (run.strobes, run.launches) == (strobes, launches)
    procedures = [test.procedure(j) for j in range(test.patterns)]
    assert launches == sum(proc.los for proc in procedures)
    assert strobes + launches == (test.patterns + 1) * test.length
    assert len(vectors) == test.patterns * test.length


def test_pattern_procedures():
    test = make_test(capture_table=TABLE, capture_first=5, capture_count=2, patterns=7)
    assert [test.procedure(j) for j in range(7)] == [TABLE[5], TABLE[6], TABLE[7]] * 2 + [TABLE[5]]
    assert make_test().procedure(3) == loc(1) and make_test(capture_first=1).procedure(4) == loc(3)
    fields = dict(kind=rec.KIND_LBIST, target=4, seed=5, patterns=9, chain_length=7, interval_log=2, at_speed=1,
                  capture_first=2, capture_count=3)
    test = lbist.LbistTest.from_desc(rec.pack_desc(**fields), capture_table=TABLE)
    assert (test.capture_first, test.capture_count, test.capture_entries, test.at_speed) == (2, 3, 4, True)
    assert test.capture_table == TABLE and test.procedure(3) == TABLE[5]


def test_steps_of_a_mixed_test():
    test = make_test(capture_table=TABLE, capture_first=1, capture_count=1, patterns=3, length=3)
    steps = [(step.kind, step.index, step.response) for step in lbist.lbist_steps(test)]
    assert steps == [
        ("strobe", 0, None), ("strobe", 1, None), ("strobe", 2, None), ("capture", 0, None),
        ("strobe", 3, 0), ("strobe", 4, 0), ("launch", 5, 0), ("capture", 1, None),
        ("strobe", 6, 1), ("strobe", 7, 1), ("strobe", 8, 1), ("capture", 2, None),
        ("strobe", 9, 2), ("strobe", 10, 2), ("strobe", 11, 2),
    ]
    first = make_test(capture_table=TABLE, capture_first=2, patterns=1, length=2)
    assert [(step.kind, step.index, step.response) for step in lbist.lbist_steps(first)] == [
        ("strobe", 0, None), ("launch", 1, None), ("capture", 0, None), ("strobe", 2, 0), ("strobe", 3, 0),
    ]


def copy_network(partition, sources):
    """Next-state of flop (0, f) is flop (0, sources[f]) of the state before the pulse."""
    for f, source in sources.items():
        row = partition.flops.tolist().index(f)
        partition.inputs[row] = [f, source, source]


def test_transition_rule_on_one_flop():
    # flop 0 toggles (flop 3 stuck at 1, flop 2 stuck at 0) and flop 1 captures flop 0
    def partition(rising):
        model = lbist.Partition(4, chains=1)
        model.inputs[0] = [3, 2, 2]
        copy_network(model, {1: 0, 2: 2, 3: 3})
        model.inject(0, 3, 1)
        model.inject(0, 2, 0)
        if rising is not None:
            model.inject_transition(0, 1, rising)
        return model

    def window(rising, mask, launch, at_speed, state=(0, 0), scan_in=1):
        model = partition(rising)
        model.state[0, :2] = state
        if launch:
            model.launch_shift(scan_in)
        pulses = model.capture_window(mask, launch, at_speed)
        return int(model.state[0, 1]), pulses

    # launch-on-shift: the launch moves 1 into flop 0, and the pulse right after it is at speed
    assert window(None, 0b0001, True, True) == (1, [(0, True)])
    assert window(True, 0b0001, True, True) == (0, [(0, True)])
    assert window(True, 0b0001, True, False) == (1, [(0, False)])
    assert window(True, 0b0010, True, True) == (1, [(1, False)])
    assert window(False, 0b0001, True, True, state=(1, 1), scan_in=0) == (1, [(0, True)])
    assert window(None, 0b0001, True, True, state=(1, 1), scan_in=0) == (0, [(0, True)])

    # launch-on-capture: the first pulse toggles flop 0, the second captures it one cycle later
    assert window(None, 0b0011, False, True) == (1, [(0, False), (1, True)])
    assert window(True, 0b0011, False, True) == (0, [(0, False), (1, True)])
    assert window(True, 0b0101, False, True) == (1, [(0, False), (2, False)])
    assert window(True, 0b1001, False, True)[0] == 1
    assert window(True, 0b0011, False, False) == (1, [(0, False), (1, False)])
    assert window(True, 0b0001, False, True) == (0, [(0, False)])
    # a falling transition at the third pulse
    assert window(None, 0b0111, False, True)[0] == 0
    assert window(False, 0b0111, False, True) == (1, [(0, False), (1, True), (2, True)])
    assert window(True, 0b0111, False, True)[0] == 0


def test_window_pulses():
    assert lbist.window_pulses(0b0001, los=True, at_speed=True) == [(0, True)]
    assert lbist.window_pulses(0b0001, los=False, at_speed=True) == [(0, False)]
    assert lbist.window_pulses(0b1011, los=True, at_speed=True) == [(0, True), (1, True), (3, False)]
    assert lbist.window_pulses(0b1100, los=False, at_speed=True) == [(2, False), (3, True)]
    assert lbist.window_pulses(0b1111, los=True, at_speed=False) == [(c, False) for c in range(4)]
    with pytest.raises(ValueError):
        lbist.window_pulses(0x10)


def test_launch_on_shift_needs_its_launch():
    model = lbist.Partition(4, seed=2)
    with pytest.raises(RuntimeError):
        model.capture_window(0b0001, los=True, at_speed=True)
    model.launch_shift(5)
    model.shift(3)
    with pytest.raises(RuntimeError):
        model.capture_window(0b0001, los=True, at_speed=True)
    with pytest.raises(ValueError):
        model.capture_window(0)


def test_release_one_capture_is_unchanged():
    # capture(pulses) of release 1.0 is the launch-on-capture window of adjacent pulses
    rng = random.Random(6)
    partition = faulty_partition(5, 4, rng, transitions=0)
    for pulses in (1, 2):
        legacy = partition.copy()
        legacy.capture(pulses)
        window = partition.copy()
        window.capture_window((1 << pulses) - 1, False, True)
        assert (legacy.state == window.state).all()
    two = make_test(capture_first=1, length=5)
    gapped = make_test(capture_first=3, length=5, capture_table=TABLE, at_speed=True)
    assert lbist.signatures_for(partition, two) == lbist.signatures_for(partition, gapped)


def test_transition_faults_by_procedure():
    partition = lbist.Partition(5, seed=21)
    table = (los(0b0001), loc(0b0011), loc(0b0101), los(0b0010), loc(0b0001)) + (loc(0b0001),) * 3

    def test(entry, at_speed=True):
        return make_test(patterns=4, length=5, interval_log=1, capture_table=table, capture_first=entry,
                         at_speed=at_speed)

    good = {entry: lbist.signatures_for(partition, test(entry)) for entry in range(5)}
    slow = lbist.signatures_for(partition, test(1, at_speed=False))
    caught = {entry: set() for entry in range(5)}
    missed_slow = True
    for chain in range(0, 128, 8):
        for flop in range(5):
            for rising in (False, True):
                faulty = partition.copy()
                faulty.inject_transition(chain, flop, rising)
                for entry in range(5):
                    if lbist.signatures_for(faulty, test(entry)) != good[entry]:
                        caught[entry].add((chain, flop, rising))
                if lbist.signatures_for(faulty, test(1, at_speed=False)) != slow:
                    missed_slow = False
    on_shift, on_capture = caught[0], caught[1]
    assert on_shift - on_capture and on_capture - on_shift
    assert len(on_shift) > 60 and len(on_capture) > 60
    # no pulse of a gapped mask, a single launch-on-capture pulse or a slow test is at speed
    assert caught[2] == caught[3] == caught[4] == set()
    assert missed_slow


@pytest.mark.parametrize("entry", [0, 1, 2, 3, 5, 7])
def test_stuck_flops_with_every_procedure(entry):
    partition = lbist.Partition(6, seed=9)
    test = make_test(capture_table=TABLE, capture_first=entry, at_speed=True)
    signatures = lbist.signatures_for(partition, test)
    rng = random.Random(entry)
    detected = 0
    for _ in range(30):
        faulty = partition.copy()
        faulty.inject(rng.randrange(128), rng.randrange(6), rng.randint(0, 1))
        run = lbist.run_lbist(faulty.copy(), test, expected=signatures)
        if not run.passed:
            detected += 1
            assert run.signatures[:-1] == signatures[: run.interval]
    assert detected >= 25


def test_copy_keeps_faults_apart():
    partition = lbist.Partition(4, seed=2)
    partition.inject_transition(3, 1, True)
    partition.launch_shift(7)
    other = partition.copy()
    other.inject_transition(4, 2, False)
    other.capture_window(0b0001, los=True, at_speed=True)
    assert partition.transitions == {(3, 1): 1}
    assert partition.before_launch is not None and other.before_launch is None
    partition.clear_faults()
    assert partition.transitions == {} and other.transitions == {(3, 1): 1, (4, 2): 0}


def random_seeds(count, salt):
    rng = random.Random(f"seeds {salt}")
    return tuple(rng.getrandbits(64) | 1 << rng.randrange(64) for _ in range(count))


RESEED_CASES = {
    "loc": dict(patterns=3, length=4, seeds=3, period_log=1, capture_first=1, at_speed=True),
    "los": dict(patterns=2, length=4, seeds=2, period_log=2, capture_first=2, at_speed=True),
    "mixed": dict(patterns=5, length=3, seeds=4, period_log=2, capture_first=5, capture_count=2, at_speed=True),
    "length_one": dict(patterns=8, length=1, seeds=3, period_log=3, capture_first=5, capture_count=1, at_speed=True,
                       interval_log=3),
    "one_pattern_per_seed": dict(patterns=1, length=8, seeds=6, period_log=0, interval_log=2, capture_first=0),
}


@pytest.mark.parametrize("case", RESEED_CASES)
def test_reseeded_signatures_match_an_independent_run(case):
    fields = dict(interval_log=1, capture_table=TABLE)
    fields.update(RESEED_CASES[case])
    fields["seeds"] = random_seeds(fields["seeds"], case)
    fields["seed_period_log"] = fields.pop("period_log")
    test = make_test(**fields)
    total = test.patterns + len(test.seeds) * (1 << test.seed_period_log)
    assert test.total_patterns == total
    partition = faulty_partition(test.length, 9, random.Random(case))
    signatures, vectors, strobes, launches = reference_run(partition.copy(), test)
    run = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
    assert run.vectors == vectors and len(vectors) == total * test.length
    assert run.signatures == signatures and len(signatures) == test.intervals == -(-total >> test.interval_log)
    assert (run.strobes, run.launches) == (strobes, launches)
    assert strobes + launches == (total + 1) * test.length

    # the same number of patterns from the PRPG alone differs from the first reload on
    plain = make_test(**dict(fields, seeds=(), patterns=total))
    unseeded = lbist.signatures_for(partition, plain)
    for end, seeded, alone in zip(test.interval_ends(), signatures, unseeded):
        assert (seeded == alone) == (end < test.patterns), f"interval ending at pattern {end}"


def test_reloaded_prpg_state_is_the_seed_times_x():
    seeds = random_seeds(4, "galois")
    test = make_test(patterns=5, length=3, seeds=seeds, seed_period_log=1, capture_table=TABLE, capture_first=5,
                     capture_count=1, at_speed=True)
    shifts = (test.total_patterns + 1) * test.length
    starts = [(5 + 2 * i) * 3 for i in range(4)]
    assert test.reload_shifts() == dict(zip(starts, seeds))
    states = list(lbist.prpg_states(test.seed, shifts, test.reload_shifts()))
    bounds = [0] + starts + [shifts]

    # between reloads, the final unload included, S_k is the last loaded seed times x^(k - start) modulo P
    for origin, first, end in zip((test.seed,) + seeds, bounds, bounds[1:]):
        for k in range(first, end):
            assert states[k] == lbist.prpg_state_galois(origin, k - first), f"shift {k}"
    stream = lbist.scan_in_stream(test.seed, shifts, reloads=test.reload_shifts())
    assert stream == [lbist.phase_shift(state) for state in states]
    assert [stream[k] for k in starts] == [lbist.phase_shift(seed) for seed in seeds]

    # the shifts the run presents, launch shifts counted, follow the same states
    indices = [step.index for step in lbist.lbist_steps(test) if step.kind != "capture"]
    assert indices == list(range(shifts))
    assert [step.kind for step in lbist.lbist_steps(test) if step.index in starts and step.kind != "capture"] == [
        "strobe"] * 4


def no_seed_desc(**fields):
    values = dict(kind=rec.KIND_LBIST, target=4, offline=1, watchdog=1, seed=0xACE1_0000_0000_1234, patterns=21,
                  chain_length=6, interval_log=2, capture_first=1)
    values.update(fields)
    return rec.pack_desc(**values)


def test_no_seeds_is_release_one():
    partition = faulty_partition(6, 9, random.Random("release"), transitions=8)
    release = lbist.LbistTest.from_desc(no_seed_desc())
    assert (release.seeds, release.total_patterns, release.reload_shifts()) == ((), 21, {})

    # with S = 0 the seed base and the patterns per seed are ignored
    ignored = lbist.LbistTest.from_desc(no_seed_desc(seed_base=300, seed_period_log=15), seed_table=range(1, 513))
    assert (ignored.seeds, ignored.total_patterns, ignored.intervals) == ((), 21, 6)
    assert list(lbist.lbist_steps(ignored)) == list(lbist.lbist_steps(release))
    signatures, vectors, _, _ = reference_run(partition.copy(), release)
    for test in (release, ignored):
        run = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
        assert (run.signatures, run.vectors) == (signatures, vectors)
    assert lbist.scan_in_stream(5, 40) == lbist.scan_in_stream(5, 40, reloads={}) == [
        lbist.phase_shift(lbist.prpg_state_galois(5, k)) for k in range(40)]


def test_seed_table_lookup():
    table = random_seeds(12, "table")
    desc = no_seed_desc(seed_base=7, seed_count=5, seed_period_log=2)
    test = lbist.LbistTest.from_desc(desc, seed_table=table)
    assert test.seeds == table[7:12] and test.seed_count == 5 and test.seed_period == 4
    assert test.total_patterns == 21 + 5 * 4 == rec.total_patterns(rec.unpack_desc(desc))
    with pytest.raises(ValueError):
        lbist.LbistTest.from_desc(desc, seed_table=table[:11])
    with pytest.raises(ValueError):
        lbist.LbistTest.from_desc(desc)


def test_every_seed_with_one_pattern():
    table = random_seeds(rec.SEED_DEPTH, "full")
    desc = no_seed_desc(patterns=1, chain_length=8, interval_log=9, capture_first=0, seed_base=0,
                        seed_count=rec.SEED_DEPTH, seed_period_log=0)
    test = lbist.LbistTest.from_desc(desc, seed_table=table)
    assert (test.total_patterns, test.intervals, test.interval_ends()) == (513, 2, [511, 512])
    partition = lbist.Partition(8, seed=17)
    signatures, vectors, strobes, _ = reference_run(partition.copy(), test)
    run = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
    assert run.signatures == signatures and run.vectors == vectors and strobes == 514 * 8
    stream = lbist.scan_in_stream(test.seed, 514 * 8, reloads=test.reload_shifts())
    assert [stream[8 * j] for j in range(1, 513)] == [lbist.phase_shift(seed) for seed in table]


def test_two_seeds_of_256_patterns():
    seeds = random_seeds(2, "long")
    test = make_test(patterns=8, length=1, interval_log=7, seeds=seeds, seed_period_log=rec.MAX_SEED_PERIOD_LOG)
    assert (test.total_patterns, test.intervals) == (520, 5)
    assert test.reload_shifts() == {8: seeds[0], 264: seeds[1]}
    partition = faulty_partition(1, 3, random.Random("long"), transitions=0)
    signatures, vectors, _, _ = reference_run(partition.copy(), test)
    run = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
    assert run.signatures == signatures and run.vectors == vectors
    states = list(lbist.prpg_states(test.seed, 521, test.reload_shifts()))
    assert states[263] == lbist.prpg_state_galois(seeds[0], 255)
    assert states[520] == lbist.prpg_state_galois(seeds[1], 256)


def test_a_seed_finds_a_fault_the_random_patterns_miss():
    length = 8
    good = lbist.Partition(length, seed=5)
    plain = make_test(patterns=1, length=length, interval_log=0, capture_first=0)
    reference = lbist.signatures_for(good, plain)
    rng = random.Random(12)

    # a stuck-at flop that the one pseudo-random pattern does not detect
    faults = [(chain, flop, value) for chain in range(128) for flop in range(length) for value in (0, 1)]
    rng.shuffle(faults)
    for chain, flop, value in faults:
        faulty = good.copy()
        faulty.inject(chain, flop, value)
        if lbist.signatures_for(faulty, plain) == reference:
            break
    else:
        pytest.fail("the pseudo-random pattern detects every stuck-at flop")

    # a seed whose pattern detects it
    for _ in range(64):
        seeded = make_test(patterns=1, length=length, interval_log=0, capture_first=0,
                           seeds=(rng.getrandbits(64) | 1,))
        expected = lbist.signatures_for(good, seeded)
        status, cause, detail = lbist.lbist_outcome(faulty, seeded, expected)
        if status == rec.DONE_FAIL:
            break
    else:
        pytest.fail(f"no seed detects stuck-at {value} on chain {chain} flop {flop}")
    assert expected[0] == reference[0] and cause == rec.CAUSE_MISMATCH
    assert rec.LBIST_DETAIL.unpack(detail)["interval"] == 1
    assert reference_run(good.copy(), seeded)[0] == expected
    assert reference_run(faulty.copy(), seeded)[0][1] != expected[1]


def test_retry_starts_again_from_the_record_seed():
    seeds = random_seeds(3, "retry")
    test = make_test(patterns=4, length=4, interval_log=1, seeds=seeds, seed_period_log=1)
    partition = faulty_partition(4, 2, random.Random("retry"), transitions=0)
    first = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
    again = lbist.run_lbist(partition.copy(), test, keep_vectors=True)
    assert (first.signatures, first.vectors) == (again.signatures, again.vectors)


def test_range_masks_count_seeded_patterns():
    seeds = random_seeds(2, "ranges")
    partition = lbist.Partition(4, seed=9)
    faulty = partition.copy()
    faulty.inject(10, 3, 1)
    faulty.capture_window = lambda mask, los=False, at_speed=False: []
    partition.capture_window = lambda mask, los=False, at_speed=False: []
    fields = dict(patterns=2, length=4, interval_log=3, seeds=seeds, seed_period_log=2)
    assert make_test(**fields).total_patterns == 10

    # a range over every pattern of the seeded test hides the fault, one that stops at N does not
    whole = make_test(range_masks=(rec.pack_range(0, 9, 10, 4),), **fields)
    first = make_test(range_masks=(rec.pack_range(0, 1, 10, 4),), **fields)
    assert lbist.signatures_for(partition, whole) == lbist.signatures_for(faulty, whole)
    assert lbist.signatures_for(partition, first) != lbist.signatures_for(faulty, first)
