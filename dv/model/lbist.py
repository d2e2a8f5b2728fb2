import random
from dataclasses import dataclass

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


def prpg_step(state):
    return ((state << 1) & MASK64) ^ (PRPG_FEEDBACK if state >> 63 else 0)


def prpg_states(seed, count):
    state = seed
    for _ in range(count):
        yield state
        state = prpg_step(state)


def phase_shift(state, chains=rec.NUM_CHAINS):
    """Scan-in bits of every chain for one PRPG state, bit c for chain c."""
    word = 0
    for c in range(chains):
        word |= (bin(state & PHASE_MASKS[c]).count("1") & 1) << c
    return word


def scan_in_stream(seed, strobes, chains=rec.NUM_CHAINS):
    """Scan-in words of strobes 0 to strobes-1 of a test."""
    return [phase_shift(state, chains) for state in prpg_states(seed, strobes)]


def prpg_patterns(seed, patterns, length, chains=rec.NUM_CHAINS):
    """Loaded scan state of each pattern as an array [pattern, chain, flop], flop 0 nearest scan-in."""
    stream = scan_in_stream(seed, patterns * length, chains)
    bits = np.zeros((patterns, chains, length), dtype=np.uint8)
    for p in range(patterns):
        for k in range(length):
            word = stream[p * length + k]
            # the bit entered at strobe k ends at flop length-1-k after the last strobe
            bits[p, :, length - 1 - k] = [(word >> c) & 1 for c in range(chains)]
    return bits


def compact(response):
    """128 response bits (int, bit c for chain c) to 64: bit i is chain 2i XOR chain 2i+1."""
    even = 0
    odd = 0
    for i in range(rec.NUM_CHAINS // 2):
        even |= ((response >> (2 * i)) & 1) << i
        odd |= ((response >> (2 * i + 1)) & 1) << i
    return even ^ odd


def misr_step(misr, value):
    return ((misr << 1) & MASK64) ^ (MISR_FEEDBACK if misr >> 63 else 0) ^ value


def misr_of(values, misr=0):
    for value in values:
        misr = misr_step(misr, value)
    return misr


class Partition:
    """Scan partition with chains of programmable length and a seeded capture function.

    Each flop captures its own value XOR one other flop XOR the AND of two more, all taken from
    the state before the capture. Stuck-at faults force a flop's output after every shift and
    capture."""

    def __init__(self, length, chains=rec.NUM_CHAINS, lengths=None, seed=1):
        self.chains = chains
        self.lengths = np.array(lengths if lengths is not None else [length] * chains, dtype=np.int64)
        self.depth = int(self.lengths.max())
        self.state = np.zeros((chains, self.depth), dtype=np.uint8)
        self.faults = {}
        rng = random.Random(seed)
        flops = [(c, i) for c in range(chains) for i in range(int(self.lengths[c]))]
        flat = [c * self.depth + i for c, i in flops]
        self.flops = np.array(flat, dtype=np.int64)
        self.inputs = np.array([[rng.choice(flat) for _ in range(3)] for _ in flat], dtype=np.int64)

    def copy(self):
        other = object.__new__(Partition)
        other.__dict__.update(self.__dict__)
        other.state = self.state.copy()
        other.faults = dict(self.faults)
        return other

    def inject(self, chain, flop, value):
        self.faults[(chain, flop)] = value
        self._force()

    def clear_faults(self):
        self.faults = {}

    def _force(self):
        for (chain, flop), value in self.faults.items():
            self.state[chain, flop] = value

    def shift(self, scan_in):
        """One shift strobe; returns the scan-out word sampled before the shift."""
        rows = np.arange(self.chains)
        out = self.state[rows, self.lengths - 1]
        self.state[:, 1:] = self.state[:, :-1]
        self.state[:, 0] = [(scan_in >> c) & 1 for c in range(self.chains)]
        self._force()
        return _pack(out)

    def capture(self, pulses=1):
        for _ in range(pulses):
            flat = self.state.reshape(-1)
            a, b, c = self.inputs[:, 0], self.inputs[:, 1], self.inputs[:, 2]
            new = flat[self.flops] ^ flat[a] ^ (flat[b] & flat[c])
            flat[self.flops] = new
            self._force()


def _pack(bits):
    return int.from_bytes(np.packbits(bits.astype(np.uint8), bitorder="little").tobytes(), "little")


@dataclass
class LbistTest:
    seed: int
    patterns: int
    length: int
    interval_log: int
    partition_index: int = 0
    xmask: int = 0
    range_masks: tuple = ()
    two_pulses: bool = False
    sig_base: int = 0

    @classmethod
    def from_desc(cls, desc, xmask=0, range_masks=()):
        f = rec.unpack_desc(desc)
        return cls(
            seed=f["seed"],
            patterns=f["patterns"],
            length=f["chain_length"],
            interval_log=f["interval_log"],
            partition_index=f["target"],
            xmask=xmask,
            range_masks=tuple(range_masks),
            two_pulses=bool(f["two_pulses"]),
            sig_base=f["sig_base"],
        )

    @property
    def intervals(self):
        return -(-self.patterns >> self.interval_log)

    def interval_ends(self):
        """Response index (0-based pattern) after which each interval is compared."""
        size = 1 << self.interval_log
        return [min((i + 1) * size, self.patterns) - 1 for i in range(self.intervals)]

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

    def detail(self):
        return rec.pack_lbist_detail(self.misr, self.interval)


def run_lbist(partition, test, expected=None, keep_vectors=False):
    """Runs a test on a partition (changed in place).

    Without expected signatures every interval signature is returned. With them the run stops at
    the first mismatch, as the response channel does."""
    stream = prpg_states(test.seed, (test.patterns + 1) * test.length)
    ends = set(test.interval_ends())
    misr = 0
    signatures = []
    vectors = []
    strobes = 0
    pulses = 2 if test.two_pulses else 1
    for pattern in range(test.patterns + 1):
        mask = ~test.response_mask(pattern - 1) & ((1 << partition.chains) - 1)
        for _ in range(test.length):
            out = partition.shift(phase_shift(next(stream), partition.chains))
            strobes += 1
            if pattern > 0:
                vector = compact(out & mask)
                misr = misr_step(misr, vector)
                if keep_vectors:
                    vectors.append(vector)
        if pattern > 0 and pattern - 1 in ends:
            interval = len(signatures)
            signatures.append(misr)
            if expected is not None and expected[interval] != misr:
                return LbistRun(False, interval, misr, signatures, vectors, strobes)
        if pattern < test.patterns:
            partition.capture(pulses)
    return LbistRun(True, len(signatures), misr, signatures, vectors, strobes)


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
