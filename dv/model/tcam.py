import heapq
import random

from . import records as rec
from .march import CollarError, Fault
from .regfile import check_placement

TCAM_STUCK = "tcam_stuck"
COMPARATOR = "comparator"
MATCH_LINE = "match_line"
ENCODER = "encoder"
MULTI_HIT = "multi_hit"
MASK_NO_EFFECT = "mask_no_effect"
DECODER_OTHER = "tcam_decoder_other"
DECODER_BOTH = "tcam_decoder_both"


def stuck_cell(entry, bit, value, plane=rec.PLANE_DATA):
    """A cell of the data or mask plane stuck at value."""
    return Fault(TCAM_STUCK, cell=(entry, bit), value=value, plane=plane)


def comparator(entry, bit, match):
    """The compare of bit in entry always says match (True) or mismatch (False), mask or not."""
    return Fault(COMPARATOR, cell=(entry, bit), value=int(match))


def match_line(entry, hit):
    """The match line of entry stuck at hit (True) or at miss (False)."""
    return Fault(MATCH_LINE, address=entry, value=int(hit))


def encoder(bit, value):
    """Output bit of the priority encoder stuck at value, on hits and misses alike."""
    return Fault(ENCODER, bit=bit, value=value)


def multi_hit(value):
    """The multiple-hit flag stuck at value."""
    return Fault(MULTI_HIT, value=value)


def mask_no_effect(entry, bit):
    """Mask bit of entry stored and read correctly, but its don't care does not reach the compare."""
    return Fault(MASK_NO_EFFECT, cell=(entry, bit))


def decoder_other(address, other):
    """Reads and writes of address reach the entry of other instead, in both planes."""
    return Fault(DECODER_OTHER, address=address, other=other)


def decoder_both(address, other):
    """Reads and writes of address reach its own entry and other's, and reads return the AND."""
    return Fault(DECODER_BOTH, address=address, other=other)


class Tcam:
    """TCAM of 2^address_bits entries, each a data word and a mask word, width being the key width.

    An entry matches a key when every bit is either masked (mask 1) or equal to the key bit. A
    search returns hit, multiple hit and the lowest matching entry (0 on a miss), with the faults
    of the encoder and the flag applied. Fault-free entries with no mask bit set are kept in an
    index by data word, so a search costs little however many entries hold the same word."""

    def __init__(self, address_bits, width=rec.MEM_DATA_WIDTH, column_bits=0, repair=None, seed=0):
        self.address_bits = address_bits
        self.words = 1 << address_bits
        self.width = width
        self.mask = (1 << width) - 1
        self.column_bits = column_bits
        self.repair = repair.copy() if repair is not None else rec.Repair.empty()
        rng = random.Random(seed)
        self.planes = (
            [rng.getrandbits(width) for _ in range(self.words)],
            [rng.getrandbits(width) for _ in range(self.words)],
        )
        self.faults = []
        self._index()

    def inject(self, *faults):
        self.faults.extend(faults)
        self._index()

    def apply_repair(self, repair):
        # no spares, the word is only kept
        self.repair = repair.copy()

    def _index(self):
        self.stuck = ({}, {})
        self.compare_forced = {}
        self.no_effect = {}
        self.lines = {}
        self.encoder_set = 0
        self.encoder_clear = 0
        self.multi_stuck = None
        self.decoder = {}
        for fault in self.faults:
            if fault.kind == ENCODER:
                check_placement(fault, self.words, rec.MEM_ADDR_WIDTH)
            else:
                check_placement(fault, self.words, self.width)
            if fault.kind == TCAM_STUCK:
                entry, bit = fault.cell
                self.stuck[fault.plane].setdefault(entry, {})[bit] = fault.value
            elif fault.kind == COMPARATOR:
                entry, bit = fault.cell
                match, mismatch = self.compare_forced.get(entry, (0, 0))
                if fault.value:
                    match |= 1 << bit
                else:
                    mismatch |= 1 << bit
                self.compare_forced[entry] = (match, mismatch)
            elif fault.kind == MATCH_LINE:
                self.lines[fault.address] = fault.value
            elif fault.kind == ENCODER:
                if fault.value:
                    self.encoder_set |= 1 << fault.bit
                else:
                    self.encoder_clear |= 1 << fault.bit
            elif fault.kind == MULTI_HIT:
                self.multi_stuck = fault.value
            elif fault.kind == DECODER_OTHER:
                self.decoder[fault.address] = (fault.other,)
            elif fault.kind == DECODER_BOTH:
                self.decoder[fault.address] = (fault.address, fault.other)
            elif fault.kind == MASK_NO_EFFECT:
                entry, bit = fault.cell
                self.no_effect[entry] = self.no_effect.get(entry, 0) | (1 << bit)
            else:
                raise ValueError(f"fault {fault.kind} does not apply to a TCAM")
        self.special = set(self.compare_forced) | set(self.no_effect) | set(self.lines)
        for plane in (rec.PLANE_DATA, rec.PLANE_MASK):
            for entry in self.stuck[plane]:
                self.planes[plane][entry] = self._force(plane, entry, self.planes[plane][entry])
        self.buckets = {}
        self.heaps = {}
        self.slow = set()
        self.home = [None] * self.words
        for entry in range(self.words):
            self._place(entry)

    def _force(self, plane, entry, value):
        for bit, stuck in self.stuck[plane].get(entry, {}).items():
            value = (value & ~(1 << bit)) | (stuck << bit)
        return value

    def _place(self, entry):
        """Files the entry under its data word, or among the entries every search checks."""
        home = self.home[entry]
        if home is not None:
            if home == "slow":
                self.slow.discard(entry)
            else:
                bucket = self.buckets[home]
                bucket.discard(entry)
                if not bucket:
                    del self.buckets[home]
                    del self.heaps[home]
        if entry in self.special or self.planes[rec.PLANE_MASK][entry] & self.mask:
            self.slow.add(entry)
            self.home[entry] = "slow"
            return
        key = self.planes[rec.PLANE_DATA][entry] & self.mask
        self.buckets.setdefault(key, set()).add(entry)
        heapq.heappush(self.heaps.setdefault(key, []), entry)
        self.home[entry] = key

    def write(self, address, data, plane=rec.PLANE_DATA):
        for target in self.decoder.get(address, (address,)):
            self.planes[plane][target] = self._force(plane, target, data & self.mask)
            self._place(target)

    def read(self, address, plane=rec.PLANE_DATA):
        data = self.mask
        for target in self.decoder.get(address, (address,)):
            data &= self.planes[plane][target]
        return data

    def matches(self, entry, key):
        """Whether an entry matches a key, every fault of the entry applied."""
        if entry in self.lines:
            return bool(self.lines[entry])
        care = ~self.planes[rec.PLANE_MASK][entry] | self.no_effect.get(entry, 0)
        differ = (self.planes[rec.PLANE_DATA][entry] ^ key) & care & self.mask
        match, mismatch = self.compare_forced.get(entry, (0, 0))
        return not (differ & ~match) and not mismatch

    def search(self, key):
        """(hit, multiple hit, index) for a key."""
        key &= self.mask
        count = 0
        lowest = None
        bucket = self.buckets.get(key)
        if bucket:
            heap = self.heaps[key]
            while heap[0] not in bucket:
                heapq.heappop(heap)
            lowest = heap[0]
            count = len(bucket)
        for entry in self.slow:
            if self.matches(entry, key):
                count += 1
                if lowest is None or entry < lowest:
                    lowest = entry
        index = (lowest or 0) & ~self.encoder_clear | self.encoder_set
        multi = count > 1 if self.multi_stuck is None else bool(self.multi_stuck)
        return count > 0, multi, index & ((1 << rec.MEM_ADDR_WIDTH) - 1)

    def search_slow(self, key):
        """The same search by a scan of every entry, as a cross-check of the index."""
        key &= self.mask
        hits = [entry for entry in range(self.words) if self.matches(entry, key)]
        index = (hits[0] if hits else 0) & ~self.encoder_clear | self.encoder_set
        multi = len(hits) > 1 if self.multi_stuck is None else bool(self.multi_stuck)
        return bool(hits), multi, index & ((1 << rec.MEM_ADDR_WIDTH) - 1)

    def access(self, write=None, read=None, search=None, plane=rec.PLANE_DATA):
        """One cycle: at most one of a write (address, data), a read and a search, the plane
        selecting where a read or write goes."""
        if (write is not None) + (read is not None) + (search is not None) > 1:
            raise CollarError("more than one strobe to a TCAM in one cycle")
        if search is not None:
            if plane:
                raise CollarError("plane select with a search")
            return self.search(search)
        if write is not None:
            self.write(write[0], write[1], plane)
            return None
        return self.read(read, plane)


def fault_catalogue(address_bits, width=rec.MEM_DATA_WIDTH):
    """Faults of every class of the TCAM model by class name: cells of both planes, comparator
    bits, match lines, every encoder output bit and the multiple-hit flag."""
    entries = 1 << address_bits
    entry = entries // 2 + (1 if entries > 4 else 0)
    bit = min(width - 1, 2)
    low = 0 if entry == 1 else 1
    catalogue = {
        "data stuck-at 0": [stuck_cell(entry, bit, 0), stuck_cell(0, 0, 0)],
        "data stuck-at 1": [stuck_cell(entry, bit, 1), stuck_cell(entries - 1, width - 1, 1)],
        "mask stuck-at 0": [stuck_cell(entry, bit, 0, rec.PLANE_MASK)],
        "mask stuck-at 1": [stuck_cell(entry, bit, 1, rec.PLANE_MASK), stuck_cell(0, 0, 1, rec.PLANE_MASK)],
        "comparator at match": [comparator(entry, bit, True), comparator(entries - 1, 0, True)],
        "comparator at mismatch": [comparator(entry, bit, False), comparator(0, width - 1, False)],
        "match line at hit": [match_line(entry, True), match_line(0, True), match_line(entries - 1, True)],
        "match line at miss": [match_line(entry, False), match_line(0, False), match_line(entries - 1, False)],
        "multiple hit at 0": [multi_hit(0)],
        "multiple hit at 1": [multi_hit(1)],
        "mask without effect": [mask_no_effect(entry, bit), mask_no_effect(entries - 1, width - 1)],
        "decoder other": [decoder_other(entry, low), decoder_other(low, entry)],
        "decoder both": [decoder_both(entry, low), decoder_both(low, entry)],
    }
    for output in range(address_bits):
        catalogue[f"encoder bit {output} at 0"] = [encoder(output, 0)]
        catalogue[f"encoder bit {output} at 1"] = [encoder(output, 1)]
    return catalogue
