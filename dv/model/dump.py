from dataclasses import dataclass

from . import records as rec

MAGIC = 0x4D424450
HEADER_SLOT = 128
HEADER_BEATS = 4
BEAT_BYTES = 8
WORD_BYTES = 16
WORDS_PER_BLOCK = HEADER_SLOT // WORD_BYTES
BURST_BEATS = 16
FIFO_WORDS = 32
MAX_OUTSTANDING = 4
SEQ_MODULO = 256
RECORD_SEQ_BITS = 5

# dump status codes, and the header status of a region still open
DUMP_NONE = 0
DUMP_COMPLETE = 1
DUMP_TRUNCATED = 2
DUMP_BUSY = 3
DUMP_BUS_ERROR = 4
DUMP_INCOMPLETE = 5
DUMP_HUNG = 6
HEADER_OPEN = 7
STATUS_NAMES = {
    DUMP_NONE: "none",
    DUMP_COMPLETE: "complete",
    DUMP_TRUNCATED: "truncated",
    DUMP_BUSY: "busy",
    DUMP_BUS_ERROR: "bus error",
    DUMP_INCOMPLETE: "incomplete",
    DUMP_HUNG: "hung",
    HEADER_OPEN: "open",
}

# dump header, beat b at bits [64b+63:64b]
HEADER_LAYOUT = rec.Layout(
    HEADER_BEATS * 64,
    [
        ("magic", 0, 32),
        ("seq", 32, 8),
        ("status", 40, 3),
        ("entry", 48, 7),
        ("partition", 56, 4),
        ("length", 64, 32),
        ("chain_length", 96, 10),
        ("interval_log", 106, 5),
        ("first", 128, 24),
        ("patterns_written", 152, 24),
        ("interval", 192, 24),
        ("words_written", 224, 32),
    ],
)


def status_name(status):
    return STATUS_NAMES.get(status, str(status))


# trigger
def dump_due(dump_flag, retry, first_status, first_cause, retry_starts=True):
    """Whether the second run of a test is a dump run: the descriptor asks for a dump, and the
    first run was recorded as failed with cause mismatch and its retry starts. first_status is a
    slot completion status (rec.DONE_*)."""
    return bool(dump_flag and retry and retry_starts and first_status == rec.DONE_FAIL
                and first_cause == rec.CAUSE_MISMATCH)


def trigger_status(size, hung, busy):
    """Decision at the start of a dump run: the status of a dump not taken, or None when the dump
    is taken. The rules apply in this order."""
    if size == 0:
        return DUMP_NONE
    if hung:
        return DUMP_HUNG
    if busy:
        return DUMP_BUSY
    return None


def final_status(slave_timeout=False, bus_error=False, incomplete=False, truncated=False):
    """Status of a taken dump when several ends apply: a wait on the slave that expired (also
    while the final header is in flight), then a bus error (also on the final header), then a
    run end or hold expiry before every word came, then a cut by the limit or the buffer."""
    if slave_timeout:
        return DUMP_INCOMPLETE
    if bus_error:
        return DUMP_BUS_ERROR
    if incomplete:
        return DUMP_INCOMPLETE
    if truncated:
        return DUMP_TRUNCATED
    return DUMP_COMPLETE


# plan of one dump
def region_length(words, room):
    """Header slot plus 16 bytes a word rounded up to 128 bytes, clipped to the room left."""
    return min(HEADER_SLOT + HEADER_SLOT * -(-words // WORDS_PER_BLOCK), room)


@dataclass(frozen=True)
class DumpPlan:
    """The region and word counts of a taken dump. ptr is DUMP_PTR when the dump was taken, total
    the test's pattern count T, length its chain length L."""

    base: int
    size: int
    ptr: int
    limit: int
    total: int
    length: int
    interval_log: int
    interval: int
    seq: int = 0
    entry: int = 0
    partition: int = 0

    @property
    def first(self):
        """F, the first pattern covered."""
        return self.interval << self.interval_log

    @property
    def interval_patterns(self):
        """Patterns from F to the end of interval i."""
        return min(1 << self.interval_log, self.total - self.first)

    @property
    def count(self):
        """C, the patterns the dump covers."""
        return max(0, min(self.interval_patterns, self.limit))

    @property
    def words_covered(self):
        return self.count * self.length

    @property
    def full(self):
        """DUMP_PTR at or past the end of the buffer: no region, no writes."""
        return self.ptr >= self.size

    @property
    def region_length(self):
        if self.full:
            return 0
        return region_length(self.words_covered, self.size - self.ptr)

    @property
    def address(self):
        """A, the region's byte address."""
        return self.base + self.ptr

    @property
    def capacity(self):
        """Words the region holds."""
        return max(0, (self.region_length - HEADER_SLOT) // WORD_BYTES)

    @property
    def words_taken(self):
        """Words the dump takes when nothing stops it early."""
        return min(self.words_covered, self.capacity)

    @property
    def truncated(self):
        return self.full or self.words_taken < self.interval_patterns * self.length

    @property
    def next_ptr(self):
        return self.ptr + self.region_length

    def status(self, slave_timeout=False, bus_error=False, incomplete=False):
        """Final status; a full buffer ends at once with status truncated."""
        if self.full:
            return DUMP_TRUNCATED
        return final_status(slave_timeout, bus_error, incomplete, self.truncated)

    def word_address(self, word):
        return self.address + HEADER_SLOT + WORD_BYTES * word

    def header(self, status=HEADER_OPEN, words_written=0):
        """Header beats, open by default; words_written is ignored while open."""
        if status == HEADER_OPEN:
            words_written = 0
        return header_beats(
            seq=self.seq,
            status=status,
            entry=self.entry,
            partition=self.partition,
            length=self.region_length,
            chain_length=self.length,
            interval_log=self.interval_log,
            first=self.first,
            patterns_written=words_written // self.length,
            interval=self.interval,
            words_written=words_written,
        )

    def bursts(self, words_sent=None, final=True):
        """Write bursts as (address, beats) in order: the open header, the data and the final
        header. words_sent defaults to every word taken."""
        if self.full:
            return []
        words = self.words_taken if words_sent is None else words_sent
        bursts = [(self.address, HEADER_BEATS)]
        beats = 2 * words
        offset = 0
        while offset < beats:
            size = min(BURST_BEATS, beats - offset)
            bursts.append((self.address + HEADER_SLOT + BEAT_BYTES * offset, size))
            offset += size
        if final:
            bursts.append((self.address, HEADER_BEATS))
        return bursts

    def image(self, words, status=None, words_written=None):
        """Memory after the dump as {byte address: 64-bit beat}: the header (final unless status
        is HEADER_OPEN) and words_written of the given words."""
        if self.full:
            return {}
        written = len(words) if words_written is None else words_written
        if status is None:
            status = self.status()
        memory = header_image(self.address, self.header(status, written))
        memory.update(word_image(self.address + HEADER_SLOT, words[:written]))
        return memory


def plan_dump(config, ptr, test, interval, seq=0, entry=0, partition=None):
    """Plan of a dump taken with the dump registers in config (base, size, limit) and DUMP_PTR
    ptr, for an lbist.LbistTest that failed in an interval."""
    return DumpPlan(
        base=config["base"],
        size=config["size"],
        ptr=ptr,
        limit=config["limit"],
        total=test.total_patterns,
        length=test.length,
        interval_log=test.interval_log,
        interval=interval,
        seq=seq,
        entry=entry,
        partition=test.partition_index if partition is None else partition,
    )


# header beats
def header_beats(seq, status, entry, partition, length, chain_length, interval_log, first, patterns_written, interval,
                 words_written):
    word = HEADER_LAYOUT.pack(
        magic=MAGIC,
        seq=seq % SEQ_MODULO,
        status=status,
        entry=entry,
        partition=partition,
        length=length,
        chain_length=chain_length,
        interval_log=interval_log,
        first=first,
        patterns_written=patterns_written,
        interval=interval,
        words_written=words_written,
    )
    return [(word >> (64 * beat)) & ((1 << 64) - 1) for beat in range(HEADER_BEATS)]


def parse_header(beats):
    """Fields of four header beats, with the bits outside every field as "unused"."""
    word = sum(beat << (64 * index) for index, beat in enumerate(beats))
    fields = HEADER_LAYOUT.unpack(word)
    fields["unused"] = HEADER_LAYOUT.unused_bits(word)
    return fields


# memory images, {byte address: 64-bit beat}
def header_image(address, beats):
    return {address + BEAT_BYTES * index: beat for index, beat in enumerate(beats)}


def word_image(address, words):
    """128-bit words from an address, bits [63:0] first."""
    memory = {}
    for index, word in enumerate(words):
        memory[address + WORD_BYTES * index] = word & ((1 << 64) - 1)
        memory[address + WORD_BYTES * index + BEAT_BYTES] = word >> 64
    return memory


def image_reader(memory):
    """A read(address, length) over a beat image, as SparseMemory.read gives; beats not in the
    image read as zero."""

    def read(address, length):
        data = bytearray()
        for offset in range(address - address % BEAT_BYTES, address + length, BEAT_BYTES):
            data += memory.get(offset, 0).to_bytes(BEAT_BYTES, "little")
        start = address % BEAT_BYTES
        return bytes(data[start : start + length])

    return read


def read_beats(read, address, count):
    data = read(address, BEAT_BYTES * count)
    return [int.from_bytes(data[BEAT_BYTES * i : BEAT_BYTES * (i + 1)], "little") for i in range(count)]


def read_words(read, address, count):
    """count 128-bit words from an address."""
    beats = read_beats(read, address, 2 * count)
    return [beats[2 * i] | beats[2 * i + 1] << 64 for i in range(count)]


def read_header(read, address):
    return parse_header(read_beats(read, address, HEADER_BEATS))


def walk_buffer(read, base, end):
    """Headers of the regions from base to base + end (DUMP_PTR, or DUMP_SIZE to look past it),
    as (offset, fields) pairs. The walk stops at a slot without the magic, after a region whose
    length is not a nonzero multiple of 128 and at the end."""
    regions = []
    offset = 0
    while offset < end:
        fields = read_header(read, base + offset)
        if fields["magic"] != MAGIC:
            break
        regions.append((offset, fields))
        if fields["length"] == 0 or fields["length"] % HEADER_SLOT:
            break
        offset += fields["length"]
    return regions


def region_words(read, base, offset, fields):
    """The words written of a region, as its header counts them."""
    return read_words(read, base + offset + HEADER_SLOT, fields["words_written"])


# responses to words
def dump_words(raw, first, count):
    """Words of a dump of count patterns from first, with raw as lbist.raw_responses gives it.
    Stops at the first response missing from raw."""
    words = []
    for pattern in range(first, first + count):
        if pattern not in raw:
            break
        words += raw[pattern]
    return words


def failing_words(raw, good, first, count):
    """(word index, chain bits that differ) of every dump word that differs from the fault-free
    responses good."""
    words = dump_words(raw, first, count)
    reference = dump_words(good, first, count)
    return [(index, word ^ want) for index, (word, want) in enumerate(zip(words, reference)) if word != want]


# record fields
def zero_detail(status, seq):
    """LBIST detail of an aborted run or a capture timeout: 0 apart from the dump bits."""
    return rec.pack_lbist_detail(0, 0, *record_dump_fields(status, seq))


def record_dump_fields(status, seq):
    """Detail bits 90:88 and 95:91 of a run's record: the status and sequence bits 4:0, or 0 for
    the sequence of a run that took no dump."""
    taken = status in (DUMP_COMPLETE, DUMP_TRUNCATED, DUMP_BUS_ERROR, DUMP_INCOMPLETE)
    return status, (seq & ((1 << RECORD_SEQ_BITS) - 1)) if taken else 0


def with_dump(record, status, seq=0):
    """An LBIST result record with its dump fields set."""
    dump_status, dump_seq = record_dump_fields(status, seq)
    detail = rec.LBIST_DUMP_DETAIL.pack(record.detail, dump_status=dump_status, dump_seq=dump_seq)
    return rec.ResultRecord(record.entry, record.kind, record.target, record.status, record.runs, record.cause,
                            record.online, detail, record.reserved)


# the unit's registers across dumps
class DumpUnit:
    """DUMP_PTR, the sequence number and the busy and hung state, with the decision at each dump
    run start. A cold reset returns DUMP_PTR and the sequence number to 0."""

    def __init__(self, config=None):
        self.config = dict(rec.DUMP_CONFIG_RESET if config is None else config)
        self.cold_reset()

    def cold_reset(self):
        self.ptr = 0
        self.next_seq = 0
        self.busy = False
        self.hung = False

    def load(self, config):
        """Boot load or a register write of the configuration; a boot load also clears DUMP_PTR."""
        self.config = dict(config)
        self.ptr = 0

    def write_ptr(self, value):
        """A DUMP_PTR write: returns whether it is accepted (0 while not busy)."""
        if value != 0 or self.busy:
            return False
        self.ptr = 0
        return True

    def status_register(self):
        return rec.DUMP_STATUS_LAYOUT.pack(busy=int(self.busy or self.hung), hung=int(self.hung),
                                           next_seq=self.next_seq)

    def start(self, test, interval, entry=0):
        """A dump run starts: returns (status, plan). status is None and plan the region when the
        dump is taken, which reserves the region and takes the next sequence number; otherwise
        status is the record's dump status and plan is None."""
        status = trigger_status(self.config["size"], self.hung, self.busy)
        if status is not None:
            return status, None
        plan = plan_dump(self.config, self.ptr, test, interval, self.next_seq, entry)
        self.ptr = plan.next_ptr
        self.next_seq = (self.next_seq + 1) % SEQ_MODULO
        self.busy = not plan.full
        return None, plan

    def end(self, hung=False):
        """The dump in progress ended; hung when its wait on the slave expired with bursts still
        unanswered."""
        self.busy = hung
        self.hung = hung

    def answered(self):
        """The last outstanding response of a hung unit arrived."""
        self.busy = False
        self.hung = False
