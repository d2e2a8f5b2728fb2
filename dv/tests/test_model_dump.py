import random
import struct

import galois
import pytest

from model import debug as dbg
from model import dump, image, lbist
from model import records as rec

MISR_POLY = galois.Poly.Degrees(list(lbist.MISR_DEGREES))
CHAINS = (1 << rec.NUM_CHAINS) - 1


def spec_header(seq, status, entry, partition, length, chain_length, interval_log, first, patterns_written, interval,
                words_written):
    """The header table written out beat by beat."""
    return [
        0x4D424450 | seq << 32 | status << 40 | entry << 48 | partition << 56,
        length | chain_length << 32 | interval_log << 42,
        first | patterns_written << 24,
        interval | words_written << 32,
    ]


def random_header_fields(rng):
    return {
        "seq": rng.randrange(256),
        "status": rng.randrange(8),
        "entry": rng.randrange(128),
        "partition": rng.randrange(16),
        "length": rng.randrange(1 << 32),
        "chain_length": rng.randrange(1, 513),
        "interval_log": rng.randrange(21),
        "first": rng.randrange(1 << 20),
        "patterns_written": rng.randrange(1 << 21),
        "interval": rng.randrange(1 << 20),
        "words_written": rng.randrange(1 << 32),
    }


def test_header_beats_follow_the_table():
    rng = random.Random(1)
    for _ in range(500):
        fields = random_header_fields(rng)
        assert dump.header_beats(**fields) == spec_header(**fields)
        parsed = dump.parse_header(spec_header(**fields))
        assert parsed.pop("unused") == 0
        assert parsed.pop("magic") == 0x4D424450
        assert parsed == fields


def test_header_bits_outside_the_table_stay_zero():
    widest = {"seq": 255, "status": 7, "entry": 127, "partition": 15, "length": (1 << 32) - 1, "chain_length": 1023,
              "interval_log": 31, "first": (1 << 24) - 1, "patterns_written": (1 << 24) - 1,
              "interval": (1 << 24) - 1, "words_written": (1 << 32) - 1}
    beats = dump.header_beats(**widest)
    free = [
        sum(1 << bit for bit in (*range(43, 48), 55, *range(60, 64))),
        sum(1 << bit for bit in range(47, 64)),
        sum(1 << bit for bit in range(48, 64)),
        sum(1 << bit for bit in range(24, 32)),
    ]
    magic = [~0x4D424450 & 0xFFFFFFFF, 0, 0, 0]
    for beat, unused, zeros in zip(beats, free, magic):
        assert beat & unused == 0
        assert beat | unused | zeros == (1 << 64) - 1
    assert dump.parse_header([beat | unused for beat, unused in zip(beats, free)])["unused"] != 0


def test_header_of_a_plan_open_and_final():
    plan = dump.DumpPlan(base=0x8000, size=0x2000, ptr=0x180, limit=5, total=40, length=12, interval_log=3,
                         interval=2, seq=300, entry=9, partition=6)
    assert (plan.first, plan.count, plan.words_covered) == (16, 5, 60)
    opened = dump.parse_header(plan.header())
    assert opened["status"] == dump.HEADER_OPEN and opened["seq"] == 300 % 256
    assert opened["words_written"] == 0 and opened["patterns_written"] == 0
    assert opened["length"] == 128 + 128 * 8 and opened["first"] == 16 and opened["interval"] == 2
    closed = dump.parse_header(plan.header(dump.DUMP_TRUNCATED, 59))
    assert closed["words_written"] == 59 and closed["patterns_written"] == 59 // 12
    assert closed["status"] == dump.DUMP_TRUNCATED
    assert plan.status() == dump.DUMP_TRUNCATED


def words_that_fit(room):
    """Words a region of at most room bytes holds, counted one word at a time."""
    words = 0
    while 128 + 128 * -(-(words + 1) // 8) <= room:
        words += 1
    return words


@pytest.mark.parametrize("case", range(40))
def test_plan_against_counted_words(case):
    rng = random.Random(case)
    length = rng.choice([1, 2, 3, 7, 8, 13])
    interval_log = rng.randrange(max(0, 3 - length.bit_length() + 1), 5)
    while (length << interval_log) < 8:
        interval_log += 1
    patterns = rng.randrange(1, 40)
    partition = lbist.Partition(length, seed=case + 1)
    test = lbist.LbistTest(seed=rng.getrandbits(64) | 1, patterns=patterns, length=length, interval_log=interval_log)
    raw = lbist.raw_responses(partition, test)
    interval = rng.randrange(test.intervals)
    limit = rng.choice([0, 1, 2, 5, 1 << 20])
    size = 128 * rng.randrange(1, 12)
    ptr = 128 * rng.randrange(0, size // 128 + 1)
    plan = dump.plan_dump({"base": 0x4000, "size": size, "limit": limit}, ptr, test, interval)

    # words of the interval's patterns counted from the raw responses
    first = interval << interval_log
    in_interval = [pattern for pattern in raw if first <= pattern < first + (1 << interval_log)]
    covered = in_interval[:limit]
    words = sum(len(raw[pattern]) for pattern in covered)
    assert plan.first == first and plan.count == len(covered) and plan.words_covered == words

    room = size - ptr
    if room <= 0:
        assert plan.full and plan.region_length == 0 and plan.next_ptr == ptr and plan.bursts() == []
        assert plan.status() == dump.DUMP_TRUNCATED
        return
    fit = words_that_fit(room)
    taken = min(words, fit)
    assert plan.words_taken == taken
    length_bytes = min(128 + 128 * -(-words // 8), room)
    assert plan.region_length == length_bytes and plan.next_ptr == ptr + length_bytes
    assert plan.capacity == (length_bytes - 128) // 16
    cut = taken < sum(len(raw[pattern]) for pattern in in_interval)
    assert plan.status() == (dump.DUMP_TRUNCATED if cut else dump.DUMP_COMPLETE)
    assert len(dump.dump_words(raw, plan.first, plan.count)[: plan.words_taken]) == taken


def test_bursts_of_a_plan():
    plan = dump.DumpPlan(base=0x10000, size=0x10000, ptr=0x80, limit=100, total=64, length=9, interval_log=2,
                         interval=3, seq=1)
    bursts = plan.bursts()
    assert bursts[0] == (plan.address, 4) and bursts[-1] == (plan.address, 4)
    data = bursts[1:-1]
    assert sum(beats for _, beats in data) == 2 * plan.words_taken == 72
    assert [address for address, _ in data] == [plan.address + 128 * (n + 1) for n in range(len(data))]
    assert [beats for _, beats in data] == [16, 16, 16, 16, 8]
    for address, beats in bursts:
        span = 8 * (1 << (beats - 1).bit_length())
        assert address % span == 0 and (address & 0xFFF) + 8 * beats <= 0x1000
    assert plan.bursts(words_sent=3, final=False) == [(plan.address, 4), (plan.address + 128, 6)]


def test_memory_image_and_reader():
    plan = dump.DumpPlan(base=0x2000, size=0x800, ptr=0x100, limit=2, total=8, length=3, interval_log=1, interval=1,
                         seq=4, entry=2, partition=7)
    words = [random.Random(w).getrandbits(128) for w in range(6)]
    memory = plan.image(words)
    address = 0x2100
    for w, word in enumerate(words):
        assert memory[address + 128 + 16 * w] == word & ((1 << 64) - 1)
        assert memory[address + 128 + 16 * w + 8] == word >> 64
    header = dump.parse_header([memory[address + 8 * b] for b in range(4)])
    assert header["status"] == dump.DUMP_COMPLETE and header["words_written"] == 6 and header["patterns_written"] == 2
    assert len(memory) == 4 + 12
    read = dump.image_reader(memory)
    assert dump.read_words(read, address + 128, 6) == words
    raw = read(address + 128 + 3, 10)
    assert raw == (words[0] & ((1 << 128) - 1)).to_bytes(16, "little")[3:13]


def hand_region(buffer, offset, seq, status, length, words_written, words):
    """A region written with struct, independent of the model's packing."""
    beats = spec_header(seq, status, 1, 2, length, 4, 2, 8, words_written // 4, 2, words_written)
    buffer[offset : offset + 32] = struct.pack("<4Q", *beats)
    for w, word in enumerate(words):
        buffer[offset + 128 + 16 * w : offset + 144 + 16 * w] = struct.pack("<2Q", word & (2**64 - 1), word >> 64)


def test_walker_over_a_hand_built_buffer():
    buffer = bytearray(b"\xa5" * 4096)
    hand_region(buffer, 0, 0, dump.DUMP_COMPLETE, 384, 16, [w * 0x1111 for w in range(16)])
    hand_region(buffer, 384, 1, dump.DUMP_TRUNCATED, 256, 8, [w << 100 for w in range(8)])
    hand_region(buffer, 640, 2, dump.HEADER_OPEN, 1152, 0, [])
    hand_region(buffer, 1792, 3, dump.DUMP_COMPLETE, 128, 0, [])

    def read(address, length):
        return bytes(buffer[address - 0x9000 : address - 0x9000 + length])

    regions = dump.walk_buffer(read, 0x9000, 1920)
    assert [offset for offset, _ in regions] == [0, 384, 640, 1792]
    assert [fields["seq"] for _, fields in regions] == [0, 1, 2, 3]
    assert regions[2][1]["status"] == dump.HEADER_OPEN
    assert dump.region_words(read, 0x9000, 0, regions[0][1]) == [w * 0x1111 for w in range(16)]
    assert dump.region_words(read, 0x9000, 384, regions[1][1]) == [w << 100 for w in range(8)]
    # the pointer ends the walk, and stale bytes after it are not a header
    assert len(dump.walk_buffer(read, 0x9000, 1792)) == 3
    assert len(dump.walk_buffer(read, 0x9000, 4096)) == 4
    # a region that runs past the end is returned and stops the walk
    hand_region(buffer, 1920, 4, dump.DUMP_COMPLETE, 4096, 0, [])
    assert [offset for offset, _ in dump.walk_buffer(read, 0x9000, 4096)] == [0, 384, 640, 1792, 1920]
    # a length that is no multiple of 128 ends the walk at its region
    hand_region(buffer, 1792, 3, dump.DUMP_COMPLETE, 0, 0, [])
    assert [offset for offset, _ in dump.walk_buffer(read, 0x9000, 4096)] == [0, 384, 640, 1792]
    hand_region(buffer, 1792, 3, dump.DUMP_COMPLETE, 200, 0, [])
    assert [offset for offset, _ in dump.walk_buffer(read, 0x9000, 4096)] == [0, 384, 640, 1792]


def los_test(length=5, patterns=9, interval_log=2):
    table = (rec.CaptureProc(0b0001, True), rec.CaptureProc(0b0011)) + (rec.CaptureProc(0b0001),) * 6
    return lbist.LbistTest(seed=0x1234_5678_9ABC_DEF1, patterns=patterns, length=length, interval_log=interval_log,
                           at_speed=True, capture_count=1, capture_table=table)


def manual_raw(partition, test):
    """Raw responses by shifting the partition step by step: pattern j loads with L shifts (the
    last a launch shift for launch-on-shift), and every shift after pattern 0 moves out a word of
    response j - 1; the final unload gives the last response."""
    stream = lbist.scan_in_stream(test.seed, (test.total_patterns + 1) * test.length)
    responses = {}
    shift = 0
    for pattern in range(test.total_patterns + 1):
        procedure = test.procedure(pattern) if pattern < test.total_patterns else None
        for position in range(test.length):
            launch = procedure is not None and procedure.los and position == test.length - 1
            word = partition.launch_shift(stream[shift]) if launch else partition.shift(stream[shift])
            shift += 1
            if pattern:
                responses.setdefault(pattern - 1, []).append(word)
        if procedure is not None:
            partition.capture_window(procedure.mask, procedure.los, test.at_speed)
    return responses


@pytest.mark.parametrize("maker", [lambda: lbist.LbistTest(seed=77, patterns=11, length=6, interval_log=2), los_test])
def test_raw_words_against_a_manual_replay(maker):
    test = maker()
    test.xmask = CHAINS ^ 1
    test.range_masks = (rec.pack_range(first=0, last=3, chain=0, partition=0),)
    partition = lbist.Partition(test.length, seed=9)
    partition.inject(3, 1, 1)
    partition.inject_transition(10, 2, True)
    assert lbist.raw_responses(partition, test) == manual_raw(partition.copy(), test)


def test_raw_words_give_the_signatures():
    """Masks, compactor and MISR applied to the raw words with galois reproduce the model's
    signatures, and keep_raw changes no result."""
    test = los_test(length=4, patterns=13, interval_log=2)
    test.xmask = 1 << 5 | 1 << 90
    test.range_masks = (rec.pack_range(first=2, last=6, chain=17, partition=0),)
    partition = lbist.Partition(4, seed=3)
    partition.inject(17, 0, 0)
    plain = lbist.run_lbist(partition.copy(), test)
    kept = lbist.run_lbist(partition.copy(), test, keep_raw=True)
    assert (plain.signatures, plain.misr, plain.strobes, plain.launches) == \
        (kept.signatures, kept.misr, kept.strobes, kept.launches)
    values = []
    signatures = []
    ends = set(test.interval_ends())
    for pattern, words in enumerate(kept.raw):
        assert len(words) == test.length
        keep = ~test.response_mask(pattern) & CHAINS
        for word in words:
            masked = word & keep
            values.append(sum((((masked >> (2 * i)) ^ (masked >> (2 * i + 1))) & 1) << i for i in range(64)))
        if pattern in ends:
            total = 0
            for value in values:
                total = total << 1 ^ value
            signatures.append(int(galois.Poly.Int(total) % MISR_POLY) if total else 0)
    assert signatures == kept.signatures
    assert any(word >> 5 & 1 for words in kept.raw for word in words)


def test_retry_runs_replay_and_stop_at_the_mismatch():
    test = lbist.LbistTest(seed=0xACE1, patterns=30, length=8, interval_log=2)
    good = lbist.Partition(8, seed=5)
    signatures = lbist.signatures_for(good, test)
    faulty = good.copy()
    faulty.inject(40, 6, 1)
    first, second = lbist.retry_runs(faulty, test, signatures)
    assert not first.passed and not second.passed and first.interval == second.interval
    assert first.raw == second.raw
    # the run stops at the end of the failing interval, whose last response is complete
    assert len(first.raw) == min((first.interval + 1) << 2, test.total_patterns)
    assert all(len(words) == 8 for words in first.raw)
    whole = lbist.raw_responses(faulty, test)
    assert lbist.raw_responses(faulty, test, patterns=range(4, 8)) == {j: whole[j] for j in range(4, 8)}
    limited = lbist.raw_responses(faulty, test, expected=signatures)
    assert sorted(limited) == list(range(len(first.raw)))
    words = dump.dump_words(limited, first.interval << 2, 4)
    assert words == [word for pattern in range(first.interval << 2, (first.interval + 1) << 2)
                     for word in whole[pattern]]
    differing = dump.failing_words(whole, lbist.raw_responses(good, test), 0, test.total_patterns)
    assert differing and any(chains >> 40 & 1 for _, chains in differing)


def test_trigger_rules():
    assert dump.dump_due(1, 1, rec.DONE_FAIL, rec.CAUSE_MISMATCH)
    assert not dump.dump_due(1, 0, rec.DONE_FAIL, rec.CAUSE_MISMATCH)
    assert not dump.dump_due(0, 1, rec.DONE_FAIL, rec.CAUSE_MISMATCH)
    assert not dump.dump_due(1, 1, rec.DONE_PASS, rec.CAUSE_NONE)
    assert not dump.dump_due(1, 1, rec.DONE_FAIL, rec.CAUSE_CAPTURE_TIMEOUT)
    assert not dump.dump_due(1, 1, rec.DONE_ABORTED, rec.CAUSE_LOCK_LOSS)
    assert not dump.dump_due(1, 1, rec.DONE_FAIL, rec.CAUSE_MISMATCH, retry_starts=False)
    for size in (0, 128):
        for hung in (False, True):
            for busy in (False, True):
                want = dump.DUMP_NONE if not size else dump.DUMP_HUNG if hung else dump.DUMP_BUSY if busy else None
                assert dump.trigger_status(size, hung, busy) == want


def test_final_status_priority():
    flags = ("slave_timeout", "bus_error", "incomplete", "truncated")
    order = [dump.DUMP_INCOMPLETE, dump.DUMP_BUS_ERROR, dump.DUMP_INCOMPLETE, dump.DUMP_TRUNCATED]
    for mask in range(16):
        kwargs = {name: bool(mask >> bit & 1) for bit, name in enumerate(flags)}
        first = next((order[bit] for bit in range(4) if mask >> bit & 1), dump.DUMP_COMPLETE)
        assert dump.final_status(**kwargs) == first
    assert [dump.status_name(code) for code in range(8)] == [
        "none", "complete", "truncated", "busy", "bus error", "incomplete", "hung", "open"]


def test_record_dump_fields_in_the_record():
    rng = random.Random(4)
    for _ in range(200):
        status = rng.randrange(7)
        seq = rng.randrange(256)
        misr = rng.getrandbits(64)
        interval = rng.randrange(1 << 24)
        record = rec.ResultRecord(3, rec.KIND_LBIST, 5, rec.STATUS_FAIL, 2, rec.CAUSE_MISMATCH, 0,
                                  rec.pack_lbist_detail(misr, interval))
        word = dump.with_dump(record, status, seq).pack()
        taken = status in (1, 2, 4, 5)
        assert word >> 120 & 7 == status
        assert word >> 123 & 0x1F == (seq & 0x1F if taken else 0)
        assert word >> 32 & (1 << 64) - 1 == misr and word >> 96 & (1 << 24) - 1 == interval
        assert rec.ResultRecord.unpack(word).detail == rec.pack_lbist_detail(misr, interval, *dump.record_dump_fields(
            status, seq))
    assert rec.pack_lbist_detail(5, 6) == rec.LBIST_DETAIL.pack(misr=5, interval=6)


def small_test(interval_log=2, patterns=10, length=4):
    return lbist.LbistTest(seed=1, patterns=patterns, length=length, interval_log=interval_log)


def test_unit_sequence_and_pointer():
    unit = dump.DumpUnit({"base": 0x1000, "size": 1024, "limit": 4, "timeout": 10})
    test = small_test()
    status, plan = unit.start(test, 0)
    assert status is None and plan.seq == 0 and plan.ptr == 0 and plan.region_length == 128 + 256
    assert unit.ptr == 384 and unit.next_seq == 1 and unit.busy
    assert unit.start(test, 1) == (dump.DUMP_BUSY, None) and unit.next_seq == 1
    assert not unit.write_ptr(0)
    unit.end()
    status, plan = unit.start(test, 2)
    assert plan.seq == 1 and plan.ptr == 384 and plan.count == 2 and plan.region_length == 256
    unit.end(hung=True)
    assert unit.status_register() == rec.DUMP_STATUS_LAYOUT.pack(busy=1, hung=1, next_seq=2)
    assert unit.start(test, 0) == (dump.DUMP_HUNG, None)
    unit.answered()
    # the rest of the buffer clips the region, then the full buffer keeps a sequence number
    status, plan = unit.start(test, 0)
    assert plan.region_length == 1024 - 640 and plan.capacity == 16 and not plan.truncated
    unit.end()
    status, plan = unit.start(test, 0)
    assert plan.full and plan.seq == 3 and unit.ptr == 1024 and plan.status() == dump.DUMP_TRUNCATED
    assert not unit.busy and unit.next_seq == 4
    assert not unit.write_ptr(128) and unit.write_ptr(0) and unit.ptr == 0
    unit.config["size"] = 0
    assert unit.start(test, 0) == (dump.DUMP_NONE, None) and unit.next_seq == 4


def test_sequence_wraps_and_cold_reset():
    unit = dump.DumpUnit({"base": 0, "size": 128, "limit": 1, "timeout": 0})
    test = small_test()
    seqs = []
    for _ in range(260):
        seqs.append(unit.start(test, 0)[1].seq)
        unit.end()
    assert seqs == [n % 256 for n in range(260)]
    unit.cold_reset()
    assert (unit.ptr, unit.next_seq, unit.busy, unit.hung) == (0, 0, False, False)


def test_limit_zero_takes_a_header_only():
    plan = dump.plan_dump({"base": 0, "size": 4096, "limit": 0}, 0, small_test(), 1)
    assert plan.count == 0 and plan.region_length == 128 and plan.status() == dump.DUMP_TRUNCATED
    assert plan.bursts() == [(0, 4), (0, 4)]


def test_partial_last_interval():
    plan = dump.plan_dump({"base": 0, "size": 1 << 16, "limit": 100}, 0, small_test(3, 13, 5), 1)
    assert (plan.first, plan.interval_patterns, plan.count, plan.words_covered) == (8, 5, 5, 25)
    assert plan.region_length == 128 + 128 * 4 and plan.status() == dump.DUMP_COMPLETE


# records and boot
def lbist_desc(**fields):
    values = dict(target=1, offline=1, retry=1, weight=1, watchdog=8, seed=5, patterns=8, chain_length=4,
                  interval_log=1, sig_base=0)
    values.update(fields)
    return rec.pack_desc(rec.KIND_LBIST, **values)


def boot_of(records):
    return image.boot(image.build_image({}, records))


def test_dump_record_payload_layout():
    payload = image.dump_buffer_payload(base=0x1234_5680, size=0x100, limit=77, timeout=0xBEEF)
    assert payload == 0x1234_5680 | 0x100 << 32 | 77 << 64 | 0xBEEF << 96
    unit = image.dump_buffer_record(0x1000, 0x2000, 3, 9)
    assert unit[0] == 0x09 and image.crc32(unit[:28]) == int.from_bytes(unit[28:], "little")


@pytest.mark.parametrize("change, good", [
    ({}, True),
    ({"base": 0x40}, False),
    ({"size": 0x81}, False),
    ({"base": (1 << 32) - 128, "size": 128}, True),
    ({"base": (1 << 32) - 128, "size": 256}, False),
    ({"limit": 1 << 20}, True),
    ({"limit": (1 << 20) + 1}, False),
    ({"reserved": 1}, False),
    ({"reserved": 1 << 79}, False),
    ({"index": 200, "count": 0}, True),
    ({"timeout": 0}, True),
])
def test_dump_record_range(change, good):
    fields = dict(base=0x8000, size=0x1000, limit=8, timeout=0x40)
    fields.update(change)
    result = boot_of([image.test_record(0, lbist_desc()), image.dump_buffer_record(**fields)])
    if good:
        assert result.valid
        loaded = {name: fields[name] for name in ("base", "size", "limit", "timeout")}
        assert result.dump == loaded
        assert result.dump_registers()[rec.REG_DUMP_PTR] == 0
    else:
        assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 1)
        assert result.dump == rec.DUMP_CONFIG_RESET


def test_dump_record_at_most_one_and_loaded_only_by_a_valid_image():
    first = image.dump_buffer_record(0x1000, 0x1000, 1, 1)
    result = boot_of([first, image.dump_buffer_record(0x4000, 0x1000, 1, 1)])
    assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 1)
    later = boot_of([first, image.test_record(0, lbist_desc(seed=0))])
    assert later.cause == rec.BOOT_CAUSE_RANGE and later.dump == rec.DUMP_CONFIG_RESET
    assert boot_of([image.test_record(0, lbist_desc())]).dump == rec.DUMP_CONFIG_RESET
    assert rec.DUMP_CONFIG_RESET == {"base": 0, "size": 0, "limit": 0, "timeout": 0x400}


@pytest.mark.parametrize("kind, fields, good", [
    (rec.KIND_LBIST, {"dump": 1, "retry": 1}, True),
    (rec.KIND_LBIST, {"dump": 1, "retry": 0}, False),
    (rec.KIND_MBIST, {"dump": 1, "retry": 1}, False),
    (rec.KIND_TRIM, {"dump": 1, "retry": 1}, False),
    (rec.KIND_TRACE, {"dump": 1, "retry": 1}, False),
    (rec.KIND_MBIST, {"retry": 1}, True),
])
def test_descriptor_dump_bit(kind, fields, good):
    bases = {
        rec.KIND_LBIST: dict(target=1, offline=1, weight=1, watchdog=8, seed=5, patterns=8, chain_length=4,
                             interval_log=1, sig_base=0),
        rec.KIND_MBIST: dict(target=1, offline=1, weight=1, watchdog=8, first_macro=0, last_macro=1, address_bits=4,
                             column_bits=1, data_width=8, read_latency=1, builtin=1),
        rec.KIND_TRIM: dict(offline=1, weight=1, watchdog=8, target_count=100, window=256),
        rec.KIND_TRACE: dict(offline=1, weight=1, watchdog=8, window=256, samples=3),
    }
    desc = rec.pack_desc(kind, **bases[kind], **fields)
    assert desc >> 9 & 1 == fields.get("dump", 0)
    result = boot_of([image.xmask_record(0, 0), image.test_record(0, desc)])
    assert result.valid == good
    if not good:
        assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 1)


def test_fault_source_and_registers():
    assert rec.FAULT_DUMP == 17 and rec.NUM_FAULT_SOURCES == 18
    assert rec.RECORD_DUMP_BUFFER == 0x09 and rec.RECORD_DUMP_BUFFER in rec.RECORD_TYPES
    addresses = [rec.REG_DUMP_BASE, rec.REG_DUMP_SIZE, rec.REG_DUMP_LIMIT, rec.REG_DUMP_TIMEOUT, rec.REG_DUMP_PTR,
                 rec.REG_DUMP_STATUS]
    assert addresses == [0x078, 0x07C, 0x080, 0x084, 0x088, 0x08C]
    assert [rec.REGISTER_RESET[address] for address in addresses] == [0, 0, 0, 0x400, 0, 0]
    assert rec.REGISTER_RESET[rec.REG_FAULT_CLASS1] == 0x5
    assert rec.DUMP_STATUS_LAYOUT.pack(busy=1, hung=1, next_seq=0xAB) == 0xAB03


def unlocked():
    registers = dbg.Registers()
    registers.write(rec.REG_KEY, rec.KEY_FIRST)
    registers.write(rec.REG_KEY, rec.KEY_SECOND)
    registers.session_state = rec.SESSION_IDLE
    return registers


@pytest.mark.parametrize("address, value, error", [
    (rec.REG_DUMP_BASE, 0x1000, False),
    (rec.REG_DUMP_BASE, 0x1040, True),
    (rec.REG_DUMP_SIZE, 0x80, False),
    (rec.REG_DUMP_SIZE, 0x7F, True),
    (rec.REG_DUMP_LIMIT, 1 << 20, False),
    (rec.REG_DUMP_LIMIT, (1 << 20) + 1, True),
    (rec.REG_DUMP_TIMEOUT, 0xFFFF, False),
    (rec.REG_DUMP_TIMEOUT, 0x10000, True),
    (rec.REG_DUMP_PTR, 0, False),
    (rec.REG_DUMP_PTR, 0x80, True),
    (rec.REG_DUMP_STATUS, 0, True),
])
def test_register_write_rules(address, value, error):
    registers = unlocked()
    before = registers.read(address)[1]
    assert registers.write(address, value)[0] == error
    after = registers.read(address)[1]
    assert after == (before if error else value)
    assert not registers.mismatch()


def test_register_rules_that_depend_on_state():
    registers = unlocked()
    assert not registers.write(rec.REG_DUMP_BASE, 0xFFFF_F000)[0]
    assert registers.write(rec.REG_DUMP_SIZE, 0x2000)[0]
    assert not registers.write(rec.REG_DUMP_SIZE, 0x1000)[0]
    registers.dump_busy = 1
    assert registers.write(rec.REG_DUMP_PTR, 0)[0]
    registers.dump_busy = 0
    registers.dump_ptr = 0x300
    error, _, _, pulses = registers.write_operations(rec.REG_DUMP_PTR, 0)
    assert not error and pulses == {"dump_ptr_reset": 1}
    registers.write(rec.REG_DUMP_PTR, 0)
    assert registers.read(rec.REG_DUMP_PTR) == (False, 0)
    registers.session_state = rec.SESSION_OFFLINE
    assert registers.write(rec.REG_DUMP_LIMIT, 1)[0]
    locked = dbg.Registers()
    locked.session_state = rec.SESSION_IDLE
    assert locked.write(rec.REG_DUMP_LIMIT, 1)[0]
    # the parity covers the four configuration registers and not the pointer
    registers = unlocked()
    registers.write(rec.REG_DUMP_LIMIT, 3)
    registers.dump["limit"] ^= 1
    assert registers.mismatch()
    registers = unlocked()
    registers.dump_ptr = 0x80
    assert not registers.mismatch()


def test_fault_helpers_break_exactly_their_rule():
    good = image.dump_buffer_record(0x1000, 0x1000, 8, 3)
    assert boot_of([good]).valid
    for fields in image.dump_buffer_faults():
        unit = image.record(rec.RECORD_DUMP_BUFFER, 0, 1, image.dump_buffer_payload(**fields))
        result = boot_of([image.xmask_record(0, 0), unit])
        assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 1), fields
    for kind, fields in ((rec.KIND_LBIST, dict(target=1, offline=1, retry=1, weight=1, watchdog=8, seed=5, patterns=8,
                                                chain_length=4, interval_log=1, sig_base=0)),
                         (rec.KIND_TRIM, dict(offline=1, weight=1, watchdog=8, target_count=100, window=256))):
        unit = image.test_record(0, rec.pack_desc(kind, **fields))
        assert boot_of([unit]).valid
        for change in image.dump_flag_faults(kind):
            result = boot_of([image.with_test_fields(unit, **change)])
            assert (result.cause, result.failed_record) == (rec.BOOT_CAUSE_RANGE, 0), change


def test_lowered_size_and_zero_detail():
    unit = dump.DumpUnit({"base": 0x1000, "size": 1024, "limit": 4, "timeout": 10})
    unit.ptr = 768
    unit.config["size"] = 512
    status, plan = unit.start(small_test(), 0)
    assert status is None and plan.full and plan.region_length == 0 and unit.ptr == 768
    assert plan.status() == dump.DUMP_TRUNCATED and plan.image([1, 2]) == {} and unit.next_seq == 1
    detail = dump.zero_detail(dump.DUMP_INCOMPLETE, 37)
    assert detail == (dump.DUMP_INCOMPLETE | (37 & 0x1F) << 3) << 88
    assert dump.zero_detail(dump.DUMP_BUSY, 37) == dump.DUMP_BUSY << 88
