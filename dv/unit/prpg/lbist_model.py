import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.phase_taps import PHASE_TAPS  # noqa: E402

NUM_CHAINS = 128

PRPG_DEGREES = (64, 63, 61, 60, 0)
PRPG_FEEDBACK = 0xB000_0000_0000_0001
MISR_DEGREES = (64, 4, 3, 1, 0)
MISR_FEEDBACK = 0x1B
WORD_MASK = (1 << 64) - 1

DONE_PASS, DONE_FAIL, DONE_ABORTED, DONE_SKIPPED = range(4)
CAUSE_NONE = 0
CAUSE_MISMATCH = 1
CAUSE_CAPTURE_TIMEOUT = 14

SLOT_DONE_W = 96 + 1 + 4 + 2
DETAIL_W = 96


# prpg and phase shifter


def prpg_step(state):
    carry = state >> 63
    state = (state << 1) & WORD_MASK
    return state ^ PRPG_FEEDBACK if carry else state


def phase_shift(state, taps=PHASE_TAPS):
    out = 0
    for chain, bits in enumerate(taps):
        value = 0
        for bit in bits:
            value ^= (state >> bit) & 1
        out |= value << chain
    return out


def scan_in_stream(seed, strobes):
    """Scan-in word of every shift strobe of a test, final unload included."""
    state = seed
    words = []
    for _ in range(strobes):
        words.append(phase_shift(state))
        state = prpg_step(state)
    return words


# response side


def compact(chains):
    out = 0
    for i in range(NUM_CHAINS // 2):
        out |= (((chains >> (2 * i)) ^ (chains >> (2 * i + 1))) & 1) << i
    return out


def misr_step(misr, value):
    carry = misr >> 63
    misr = (misr << 1) & WORD_MASK
    if carry:
        misr ^= MISR_FEEDBACK
    return misr ^ value


def range_mask(entries, partition, response):
    mask = 0
    for entry in entries:
        if (entry["valid"] and entry["partition"] == partition
                and entry["first"] <= response <= entry["last"]):
            mask |= 1 << entry["chain"]
    return mask


def interval_ends(patterns, interval_log):
    """Index of the response that closes each interval."""
    size = 1 << interval_log
    return [min((i + 1) * size, patterns) - 1 for i in range((patterns + size - 1) // size)]


class ResponseModel:
    """One response channel: masks, compactor and MISR over the responses of a test."""

    def __init__(self, partition, patterns, interval_log, xmask=0, entries=()):
        self.partition = partition
        self.patterns = patterns
        self.interval_log = interval_log
        self.xmask = xmask
        self.entries = list(entries)

    def masked(self, response, word):
        return word & ~(self.xmask | range_mask(self.entries, self.partition, response))

    def compacted(self, responses):
        """MISR input of every absorbed strobe, in order."""
        return [compact(self.masked(index, word))
                for index, words in enumerate(responses) for word in words]

    def signatures(self, responses):
        """MISR value at the end of every interval."""
        ends = set(interval_ends(self.patterns, self.interval_log))
        misr = 0
        result = []
        for index, words in enumerate(responses):
            for word in words:
                misr = misr_step(misr, compact(self.masked(index, word)))
            if index in ends:
                result.append(misr)
        return result


# port packing, fields MSB first as declared in the package


def pack_lbist_fields(seed, patterns, chain_length, interval_log=0, sig_base=0, two_pulses=0,
                      at_speed=0):
    return (seed | patterns << 64 | chain_length << 88 | interval_log << 98 | sig_base << 103
            | two_pulses << 111 | at_speed << 112)


def pack_start(fields, entry=0, run=0, online=0, common=0):
    """slot_start_t: entry, run, online, then the descriptor (kind fields, common)."""
    return entry << 194 | run << 193 | online << 192 | fields << 64 | common


def pack_range_entry(valid, partition, chain, first, last):
    return valid << 63 | partition << 55 | chain << 48 | last << 24 | first


def unpack_done(word):
    return {
        "status": word & 0x3,
        "cause": (word >> 2) & 0xF,
        "new_repair": (word >> 6) & 1,
        "detail": word >> 7,
    }


def unpack_detail(detail):
    return {"interval": (detail >> 64) & 0xFFFFFF, "misr": detail & WORD_MASK}
