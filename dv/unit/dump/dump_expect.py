"""Regions, bursts and headers of scan dumps as the interface specification defines them
(section Scan dumps)."""

from dataclasses import dataclass

SLOT = 128
WORD_BYTES = 16
BURST_BEATS = 16
HEADER_BEATS = 4
MAGIC = 0x4D424450

NONE = 0
COMPLETE = 1
TRUNCATED = 2
BUSY = 3
BUS_ERROR = 4
INCOMPLETE = 5
HUNG = 6
OPEN = 7


@dataclass(frozen=True)
class Plan:
    base: int
    size: int
    ptr: int
    limit: int
    patterns: int
    chain_length: int
    interval_log: int
    interval: int
    seq: int
    entry: int
    partition: int

    @property
    def first(self):
        return self.interval << self.interval_log

    @property
    def natural(self):
        return max(0, min(1 << self.interval_log, self.patterns - self.first))

    @property
    def count(self):
        return min(self.natural, self.limit)

    @property
    def full(self):
        return self.ptr >= self.size

    @property
    def length(self):
        words = self.count * self.chain_length
        return min(SLOT + SLOT * -(-words // (SLOT // WORD_BYTES)), self.size - self.ptr)

    @property
    def capacity(self):
        return (self.length - SLOT) // WORD_BYTES

    @property
    def taken(self):
        return min(self.count * self.chain_length, self.capacity)

    @property
    def clipped(self):
        return self.capacity < self.count * self.chain_length

    @property
    def truncated(self):
        return self.full or self.count < self.natural or self.clipped

    @property
    def address(self):
        return self.base + self.ptr

    @property
    def next_ptr(self):
        return self.ptr if self.full else self.ptr + self.length


def plan(config, ptr, patterns, chain_length, interval_log, interval, seq, entry, partition):
    return Plan(config["base"], config["size"], ptr, config["limit"], patterns, chain_length, interval_log,
                interval, seq, entry, partition)


def bursts(region, words_written, final=True):
    """(address, AWLEN) of the open header, the data bursts and the final header."""
    result = [(region.address, HEADER_BEATS - 1)]
    beats = 2 * words_written
    for offset in range(0, beats, BURST_BEATS):
        result.append((region.address + SLOT + 8 * offset, min(BURST_BEATS, beats - offset) - 1))
    if final:
        result.append((region.address, HEADER_BEATS - 1))
    return result


def header(region, status, words_written):
    """The four header beats; an open header carries zero counts."""
    if status == OPEN:
        words_written = 0
    patterns_written = words_written // region.chain_length
    return [
        MAGIC | (region.seq % 256) << 32 | status << 40 | region.entry << 48 | region.partition << 56,
        region.length | region.chain_length << 32 | region.interval_log << 42,
        region.first | patterns_written << 24,
        region.interval | words_written << 32,
    ]
