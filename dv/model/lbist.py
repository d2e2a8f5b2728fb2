import random
from collections import namedtuple
from dataclasses import dataclass, field

import numpy as np

from . import records as rec
from .phase_taps import PHASE_TAPS

WIDTH = 64
MASK64 = (1 << WIDTH) - 1
PRPG_DEGREES = (64, 63, 61, 60, 0)
MISR_DEGREES = (64, 4, 3, 1, 0)
PRPG_FEEDBACK = 0xB000000000000001
MISR_FEEDBACK = 0x1B
PHASE_MASKS = tuple(sum(1 << tap for tap in taps) for taps in PHASE_TAPS)


def _phase_tables():
    """Scan-in word of each value of each state byte, so that a phase shift is eight lookups."""
    columns = [sum(1 << chain for chain, mask in enumerate(PHASE_MASKS) if mask >> bit & 1) for bit in range(WIDTH)]
    tables = []
    for byte in range(WIDTH // 8):
        table = [0] * 256
        for value in range(1, 256):
            low = value & -value
            table[value] = table[value ^ low] ^ columns[8 * byte + low.bit_length() - 1]
        tables.append(tuple(table))
    return tuple(tables)


PHASE_TABLES = _phase_tables()
# even bits of a 128-bit word gathered into the low 64, one stage per line
COMPACT_STAGES = (
    (1, 0x3333_3333_3333_3333_3333_3333_3333_3333),
    (2, 0x0F0F_0F0F_0F0F_0F0F_0F0F_0F0F_0F0F_0F0F),
    (4, 0x00FF_00FF_00FF_00FF_00FF_00FF_00FF_00FF),
    (8, 0x0000_FFFF_0000_FFFF_0000_FFFF_0000_FFFF),
    (16, 0x0000_0000_FFFF_FFFF_0000_0000_FFFF_FFFF),
    (32, MASK64),
)
EVEN_BITS = 0x5555_5555_5555_5555_5555_5555_5555_5555


def prpg_step(state):
    return ((state << 1) & MASK64) ^ (PRPG_FEEDBACK if state >> 63 else 0)


def prpg_states(seed, count, reloads=None):
    """S_0 to S_count-1; reloads maps a shift index k to the seed that S_k takes instead of a step."""
    reloads = reloads or {}
    state = seed
    for k in range(count):
        state = reloads.get(k, state)
        yield state
        state = prpg_step(state)


def phase_shift(state, chains=rec.NUM_CHAINS):
    """Scan-in bits of every chain for one PRPG state, bit c for chain c."""
    t = PHASE_TABLES
    word = (t[0][state & 0xFF] ^ t[1][state >> 8 & 0xFF] ^ t[2][state >> 16 & 0xFF] ^ t[3][state >> 24 & 0xFF]
            ^ t[4][state >> 32 & 0xFF] ^ t[5][state >> 40 & 0xFF] ^ t[6][state >> 48 & 0xFF] ^ t[7][state >> 56 & 0xFF])
    return word if chains == len(PHASE_MASKS) else word & (1 << chains) - 1


def scan_in_stream(seed, strobes, chains=rec.NUM_CHAINS, reloads=None):
    """Scan-in words of shifts 0 to strobes-1 of a test, launch shifts included."""
    return [phase_shift(state, chains) for state in prpg_states(seed, strobes, reloads)]


def prpg_patterns(seed, patterns, length, chains=rec.NUM_CHAINS, reloads=None):
    """Loaded scan state of each pattern as an array [pattern, chain, flop], flop 0 nearest scan-in."""
    stream = scan_in_stream(seed, patterns * length, chains, reloads)
    bits = np.zeros((patterns, chains, length), dtype=np.uint8)
    for p in range(patterns):
        for k in range(length):
            word = stream[p * length + k]
            # the bit entered at strobe k ends at flop length-1-k after the last strobe
            bits[p, :, length - 1 - k] = [(word >> c) & 1 for c in range(chains)]
    return bits


def compact(response):
    """128 response bits (int, bit c for chain c) to 64: bit i is chain 2i XOR chain 2i+1."""
    word = (response ^ response >> 1) & EVEN_BITS
    for shift, mask in COMPACT_STAGES:
        word = (word | word >> shift) & mask
    return word


def misr_step(misr, value):
    return ((misr << 1) & MASK64) ^ (MISR_FEEDBACK if misr >> 63 else 0) ^ value


def misr_of(values, misr=0):
    for value in values:
        misr = misr_step(misr, value)
    return misr


def window_pulses(mask, los=False, at_speed=False):
    """Pulses of a capture window as (cycle, at speed) pairs, with the rule of Partition."""
    if not 0 < mask < 1 << rec.PULSE_MASK_W:
        raise ValueError(f"capture mask {mask:#x}")
    previous = -1 if los else None
    pulses = []
    for cycle in range(rec.PULSE_MASK_W):
        if mask >> cycle & 1:
            pulses.append((cycle, bool(at_speed) and previous == cycle - 1))
            previous = cycle
    return pulses


class Partition:
    """Scan partition with chains of programmable length and a seeded capture function.

    The next-state value of each flop (the value its D net presents to a capture pulse) is its
    own value XOR one other flop XOR the AND of two more, all taken from the state before the
    pulse. Stuck-at faults force a flop's output after every shift and capture.

    Transition faults sit on next-state nets and are judged in capture-clock cycles. A capture
    window places the pulse of mask bit i at cycle i. A launch-on-shift window has its launch
    shift at cycle -1, and in a launch-on-capture window the first pulse has no earlier edge.
    A pulse is at speed when the test is at speed and the previous edge of its window (the
    launch shift or the previous pulse) was at the cycle before. At an at-speed pulse, flop f
    with a slow-to-rise fault captures 0 when its next-state value from the current state is 1
    and its next-state value from the state before the previous edge (before the launch shift
    for the first pulse of launch-on-shift) was 0, and slow-to-fall is the same with 0 and 1
    exchanged. Every other pulse captures the next-state value, so LOC
    0001, gapped masks and tests not at speed never show a transition fault. The states used
    are those the faulty partition really held.

    The chains keep their content from one run to the next. Nothing but strobes, launch shifts
    and capture pulses changes them, so tests of other kinds, partition resets and core resets
    leave them as they were, and the first launch-on-shift pattern of a run launches from the
    content that the previous run left. run_lbist and replay_run change a partition in place
    for that reason."""

    def __init__(self, length, chains=rec.NUM_CHAINS, lengths=None, seed=1):
        self.chains = chains
        self.lengths = np.array(lengths if lengths is not None else [length] * chains, dtype=np.int64)
        self.depth = int(self.lengths.max())
        self.state = np.zeros((chains, self.depth), dtype=np.uint8)
        self.faults = {}
        self.transitions = {}
        self.before_launch = None
        self.flops, self.inputs = _wiring(tuple(int(length) for length in self.lengths), seed)

    def copy(self):
        other = object.__new__(Partition)
        other.__dict__.update(self.__dict__)
        other.state = self.state.copy()
        other.faults = dict(self.faults)
        other.transitions = dict(self.transitions)
        if self.before_launch is not None:
            other.before_launch = self.before_launch.copy()
        return other

    def inject(self, chain, flop, value):
        """Stuck-at value on the output of a flop."""
        self.faults[(chain, flop)] = value
        self._force()

    def inject_transition(self, chain, flop, rising):
        """Slow-to-rise (rising true) or slow-to-fall fault on the next-state net of a flop."""
        self.transitions[(chain, flop)] = int(bool(rising))

    def clear_faults(self):
        self.faults = {}
        self.transitions = {}

    def _force(self):
        for (chain, flop), value in self.faults.items():
            self.state[chain, flop] = value

    def next_state(self, state=None):
        """Next-state values of every flop for a state (the current one by default)."""
        state = self.state if state is None else state
        flat = state.reshape(-1)
        a, b, c = self.inputs[:, 0], self.inputs[:, 1], self.inputs[:, 2]
        new = flat.copy()
        new[self.flops] = flat[self.flops] ^ flat[a] ^ (flat[b] & flat[c])
        return new.reshape(state.shape)

    def shift(self, scan_in):
        """One shift strobe; returns the scan-out word sampled before the shift."""
        self.before_launch = None
        rows = np.arange(self.chains)
        out = self.state[rows, self.lengths - 1]
        self.state[:, 1:] = self.state[:, :-1]
        self.state[:, 0] = _unpack(scan_in, self.chains)
        self._force()
        return _pack(out)

    def launch_shift(self, scan_in):
        """The launch shift of a launch-on-shift window. Returns the scan-out word sampled before
        it, which is the last word of the previous pattern's response."""
        before = self.state.copy()
        out = self.shift(scan_in)
        self.before_launch = before
        return out

    def capture_window(self, mask, los=False, at_speed=False):
        """The pulses of one capture window, after launch_shift for launch-on-shift. Returns the
        pulses as (cycle, at speed) pairs."""
        pulses = window_pulses(mask, los, at_speed)
        if los and self.before_launch is None:
            raise RuntimeError("launch-on-shift window without its launch shift")
        before = self.before_launch
        self.before_launch = None
        for _, fast in pulses:
            new = self.next_state()
            if fast and self.transitions:
                old = self.next_state(before)
                for (chain, flop), slow in self.transitions.items():
                    if new[chain, flop] == slow and old[chain, flop] != slow:
                        new[chain, flop] = old[chain, flop]
            before = self.state.copy()
            self.state[:, :] = new
            self._force()
        return pulses

    def capture(self, pulses=1, at_speed=False):
        """Launch-on-capture with adjacent pulses, as in release 1.0."""
        return self.capture_window((1 << pulses) - 1, False, at_speed)


_WIRINGS = {}


def _wiring(lengths, seed):
    """Flat index of every flop and the three flops its next-state value reads, the same draws
    as three random.choice calls per flop. Shared by every partition of the same lengths and seed."""
    key = (lengths, seed)
    if key not in _WIRINGS:
        depth = max(lengths)
        flat = [c * depth + i for c, length in enumerate(lengths) for i in range(length)]
        # random.choice(flat) is flat[r] with r drawn by rejection from getrandbits
        count = len(flat)
        bits = count.bit_length()
        draw = random.Random(seed).getrandbits
        picks = []
        for _ in range(3 * count):
            r = draw(bits)
            while r >= count:
                r = draw(bits)
            picks.append(r)
        flops = np.array(flat, dtype=np.int64)
        _WIRINGS[key] = (flops, flops[np.array(picks, dtype=np.int64)].reshape(count, 3))
    return _WIRINGS[key]


def _unpack(word, count):
    raw = np.frombuffer((word & (1 << count) - 1).to_bytes((count + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count]


def _pack(bits):
    return int.from_bytes(np.packbits(bits.astype(np.uint8), bitorder="little").tobytes(), "little")


@dataclass
class LbistTest:
    """capture_count is the descriptor field, entries used minus one. seeds holds the S seed
    values in reload order, seed base b to b + S - 1 of the seed RAM."""

    seed: int
    patterns: int
    length: int
    interval_log: int
    partition_index: int = 0
    xmask: int = 0
    range_masks: tuple = ()
    sig_base: int = 0
    at_speed: bool = False
    capture_first: int = 0
    capture_count: int = 0
    capture_table: tuple = rec.CAPTURE_TABLE_RESET
    seed_base: int = 0
    seed_period_log: int = 0
    seeds: tuple = ()

    @classmethod
    def from_desc(cls, desc, xmask=0, range_masks=(), capture_table=rec.CAPTURE_TABLE_RESET, seed_table=()):
        """seed_table is the seed RAM contents, indexed by seed address."""
        f = rec.unpack_desc(desc)
        base, count = f["seed_base"], f["seed_count"]
        if base + count > len(seed_table) and count:
            raise ValueError(f"seeds {base} to {base + count - 1} lie outside a seed table of {len(seed_table)}")
        return cls(
            seed=f["seed"],
            patterns=f["patterns"],
            length=f["chain_length"],
            interval_log=f["interval_log"],
            partition_index=f["target"],
            xmask=xmask,
            range_masks=tuple(range_masks),
            sig_base=f["sig_base"],
            at_speed=bool(f["at_speed"]),
            capture_first=f["capture_first"],
            capture_count=f["capture_count"],
            capture_table=tuple(capture_table),
            seed_base=base if count else 0,
            seed_period_log=f["seed_period_log"] if count else 0,
            seeds=tuple(seed_table[base : base + count]),
        )

    @property
    def seed_count(self):
        return len(self.seeds)

    @property
    def seed_period(self):
        """Patterns per seed, P."""
        return 1 << self.seed_period_log

    @property
    def total_patterns(self):
        """T = N + S * P, the patterns that pattern numbers, intervals and range masks count."""
        return self.patterns + self.seed_count * self.seed_period

    def reload_shifts(self):
        """Shift k = (N + iP) * L at which seed i replaces the PRPG step, as a dict k: seed."""
        return {(self.patterns + i * self.seed_period) * self.length: seed for i, seed in enumerate(self.seeds)}

    @property
    def capture_entries(self):
        """Table entries used, n = 1 to 4."""
        return self.capture_count + 1

    def procedure(self, pattern):
        """Capture procedure of a pattern, entry first + (pattern mod n)."""
        return self.capture_table[self.capture_first + pattern % self.capture_entries]

    @property
    def intervals(self):
        return -(-self.total_patterns >> self.interval_log)

    def interval_ends(self):
        """Response index (0-based pattern) after which each interval is compared."""
        size = 1 << self.interval_log
        return [min((i + 1) * size, self.total_patterns) - 1 for i in range(self.intervals)]

    def response_mask(self, pattern):
        """Chains forced to 0 in the response of one pattern."""
        mask = self.xmask
        for word in self.range_masks:
            entry = rec.unpack_range(word) if isinstance(word, int) else word
            if entry["valid"] and entry["partition"] == self.partition_index and entry["first"] <= pattern <= entry["last"]:
                mask |= 1 << entry["chain"]
        return mask


def compact_unload(test, pattern, words):
    """MISR inputs of the scan-out words that unload one pattern."""
    mask = ~test.response_mask(pattern) & ((1 << rec.NUM_CHAINS) - 1)
    return [compact(word & mask) for word in words]


def compacted_responses(test, responses):
    """MISR input of every absorbed strobe; responses[p] holds the scan-out words that unload pattern p."""
    return [value for pattern, words in enumerate(responses) for value in compact_unload(test, pattern, words)]


def response_signatures(test, responses):
    """Interval signatures of the given responses."""
    ends = set(test.interval_ends())
    misr = 0
    signatures = []
    for pattern, words in enumerate(responses):
        misr = misr_of(compact_unload(test, pattern, words), misr)
        if pattern in ends:
            signatures.append(misr)
    return signatures


@dataclass
class LbistRun:
    passed: bool
    interval: int
    misr: int
    signatures: list
    vectors: list
    strobes: int
    launches: int = 0
    raw: list = field(default=None, repr=False)

    def detail(self):
        return rec.pack_lbist_detail(self.misr, self.interval)


Step = namedtuple("Step", "kind index response procedure")


def lbist_steps(test):
    """The shifts and captures of a test in order, as Step tuples.

    A "strobe" or "launch" step has index k, the shift that presents phase_shift(S_k), and
    response, the pattern whose response the sampled word belongs to (None when it is not
    absorbed). A "capture" step has the pattern index and its procedure. Pattern j gives L
    strobes for launch-on-capture, or L - 1 strobes and its launch shift for launch-on-shift,
    and the final unload gives L strobes. Every response is L words, and a launch shift ends
    the response of the pattern before it. Pattern j starts at shift j * L in both modes."""
    shift = 0
    total = test.total_patterns
    for pattern in range(total + 1):
        response = pattern - 1 if pattern else None
        procedure = test.procedure(pattern) if pattern < total else None
        launch = procedure is not None and procedure.los
        for _ in range(test.length - 1 if launch else test.length):
            yield Step("strobe", shift, response, None)
            shift += 1
        if launch:
            yield Step("launch", shift, response, None)
            shift += 1
        if procedure is not None:
            yield Step("capture", pattern, None, procedure)


def run_lbist(partition, test, expected=None, keep_vectors=False, keep_raw=False):
    """Runs a test on a partition (changed in place).

    Without expected signatures every interval signature is returned. With them the run stops at
    the first mismatch, as the response channel does. strobes counts shift strobes and launches
    the launch shifts. keep_raw keeps in raw[j] the L scan-out words absorbed for response j, as
    sampled and before any mask or the compactor, for every response absorbed before the run
    stopped."""
    stream = prpg_states(test.seed, (test.total_patterns + 1) * test.length, test.reload_shifts())
    ends = set(test.interval_ends())
    full = (1 << partition.chains) - 1
    misr = 0
    signatures = []
    vectors = []
    strobes = 0
    launches = 0
    absorbed = 0
    keep = {}
    raw = [] if keep_raw else None
    for step in lbist_steps(test):
        if step.kind == "capture":
            partition.capture_window(step.procedure.mask, step.procedure.los, test.at_speed)
            continue
        word = phase_shift(next(stream), partition.chains)
        if step.kind == "launch":
            out = partition.launch_shift(word)
            launches += 1
        else:
            out = partition.shift(word)
            strobes += 1
        if step.response is None:
            continue
        if keep_raw:
            if absorbed % test.length == 0:
                raw.append([])
            raw[-1].append(out)
        if step.response not in keep:
            keep = {step.response: ~test.response_mask(step.response) & full}
        vector = compact(out & keep[step.response])
        misr = misr_step(misr, vector)
        if keep_vectors:
            vectors.append(vector)
        absorbed += 1
        if absorbed % test.length == 0 and step.response in ends:
            interval = len(signatures)
            signatures.append(misr)
            if expected is not None and expected[interval] != misr:
                return LbistRun(False, interval, misr, signatures, vectors, strobes, launches, raw)
    return LbistRun(True, len(signatures), misr, signatures, vectors, strobes, launches, raw)


def raw_responses(partition, test, patterns=None, expected=None):
    """Raw words of the responses of a run on a copy of the partition, as {pattern: [L words]}
    in absorption order, so the word a launch shift moves out ends the previous response. With
    expected signatures the run stops at the first mismatch, and only the responses absorbed by
    then are returned. patterns (a range or any iterable) selects the responses kept."""
    run = run_lbist(partition.copy(), test, expected, keep_raw=True)
    chosen = range(len(run.raw)) if patterns is None else patterns
    return {pattern: list(run.raw[pattern]) for pattern in chosen if 0 <= pattern < len(run.raw)}


def replay_run(partition, test, strobes, captures):
    """Gives a partition (changed in place) the first strobes shift strobes and captures capture
    windows of a run of test, in the order of lbist_steps, and returns it. A launch shift goes
    with its capture request. This is the chain content that a run leaves when it stops after
    that much activity at the ports, whatever ended it, so strobes given after a mismatch, an
    abort in mid pattern and a handshake finished after an abort are all covered."""
    stream = prpg_states(test.seed, (test.total_patterns + 1) * test.length, test.reload_shifts())
    for step in lbist_steps(test):
        if step.kind == "strobe":
            if not strobes:
                break
            strobes -= 1
            partition.shift(phase_shift(next(stream), partition.chains))
        elif step.kind == "launch":
            if not captures:
                break
            partition.launch_shift(phase_shift(next(stream), partition.chains))
        else:
            if not captures:
                break
            captures -= 1
            partition.capture_window(step.procedure.mask, step.procedure.los, test.at_speed)
    return partition


def launch_depends(partition, test):
    """Whether a run's verdict depends on the chain content it starts from. Only the launch of a
    first pattern in launch-on-shift mode sees it, because every other pattern loads all L flops
    of each chain first, and only a transition fault at speed can tell."""
    return bool(partition.transitions) and test.at_speed and test.procedure(0).los


def retry_runs(partition, test, expected, first_activity=None):
    """Run 1 and the retry of a test against its stored signatures, each with its raw words.

    Run 1 starts from the chain content of the partition. The retry starts from what run 1 left
    in the chains. The model stops run 1 at its mismatch, but the sequencer may strobe or capture
    a little longer before the verdict stops it, so first_activity, the (strobes, captures) of
    run 1 at the ports, replays run 1 from the partition for the retry's start instead."""
    model = partition.copy()
    first = run_lbist(model, test, expected, keep_raw=True)
    if first_activity is not None:
        model = replay_run(partition.copy(), test, *first_activity)
    second = run_lbist(model, test, expected, keep_raw=True)
    return first, second


def signatures_for(partition, test):
    """Interval signatures of a fault-free copy of the partition."""
    return run_lbist(partition.copy(), test).signatures


def lbist_outcome(partition, test, signatures):
    """Status, cause and detail of a run against stored signatures."""
    run = run_lbist(partition.copy(), test, expected=signatures)
    if run.passed:
        return rec.DONE_PASS, rec.CAUSE_NONE, run.detail()
    return rec.DONE_FAIL, rec.CAUSE_MISMATCH, run.detail()


def misr_remainder(vectors):
    """The MISR after vectors, as the GF(2) remainder of sum v_i x^(n-1-i) modulo Q, with galois."""
    import galois

    modulus = galois.Poly.Degrees(list(MISR_DEGREES))
    total = 0
    n = len(vectors)
    for i, value in enumerate(vectors):
        total ^= value << (n - 1 - i)
    return int(galois.Poly.Int(total) % modulus)


def polynomials_primitive():
    import galois

    return (
        galois.Poly.Degrees(list(PRPG_DEGREES)).is_primitive(),
        galois.Poly.Degrees(list(MISR_DEGREES)).is_primitive(),
    )


def prpg_state_galois(seed, steps):
    """State after steps, as seed times x^steps modulo P, with galois."""
    import galois

    modulus = galois.Poly.Degrees(list(PRPG_DEGREES))
    return int((galois.Poly.Int(seed) * pow(galois.Poly.Degrees([1]), steps, modulus)) % modulus)


_GALOIS = {}


def _galois_prpg():
    """The PRPG field with x^0 to x^(n - 1) kept for the longest run asked for so far."""
    if not _GALOIS:
        import galois

        field = galois.GF(2**WIDTH, irreducible_poly=galois.Poly.Degrees(list(PRPG_DEGREES)), primitive_element=2,
                          verify=False)
        _GALOIS["field"] = field
        _GALOIS["powers"] = field([1])
        taps = np.zeros((WIDTH, len(PHASE_TAPS)), dtype=np.uint8)
        for chain, chain_taps in enumerate(PHASE_TAPS):
            taps[list(chain_taps), chain] = 1
        _GALOIS["taps"] = taps
    return _GALOIS


def scan_in_galois(starts, count, chains=rec.NUM_CHAINS):
    """Scan-in words of shifts 0 to count - 1 with galois: the state at a shift is the seed of
    its segment times x^k in GF(2^64), and each chain takes the parity of its tapped bits.
    starts maps the first shift of each segment, 0 among them, to its seed."""
    ref = _galois_prpg()
    field = ref["field"]
    while len(ref["powers"]) < count:
        powers = ref["powers"]
        ref["powers"] = np.concatenate([powers, powers * field(2) ** len(powers)])
    marks = sorted(shift for shift in starts if shift < count) + [count]
    segments = [(field(starts[begin]) * ref["powers"][: end - begin]).view(np.ndarray)
                for begin, end in zip(marks, marks[1:])]
    if not segments:
        return []
    states = np.concatenate(segments).astype(np.uint64)
    bits = (states[:, None] >> np.arange(WIDTH, dtype=np.uint64) & np.uint64(1)).astype(np.uint8)
    words = np.packbits((bits @ ref["taps"][:, :chains]) & 1, axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in words]
