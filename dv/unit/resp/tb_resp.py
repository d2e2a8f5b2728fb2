import random

import cocotb
from cocotb.triggers import FallingEdge

from env import unit_bench
from model import lbist
from model import records as rec

STROBE_PERIOD = 4
SPARE_ADDRESS = 255
# a test still running after this many cycles has lost a verdict
CYCLE_LIMIT = 50_000
INPUTS = ("i_start_valid", "i_start", "i_scan_out", "i_absorb", "i_response_end", "i_channel_stop",
          "i_sig_write", "i_sig_write_addr", "i_sig_write_data", "i_xmask_write",
          "i_xmask_write_partition", "i_xmask_write_data", "i_range_write", "i_range_write_index",
          "i_range_write_data", "i_launch_sample", "i_launch_absorb", "i_raw_select")
# launch modes of the mixed tests, with launch-on-shift first so that pattern 0 launches as well
TABLE_MIXED = (rec.CaptureProc(0b0001, True), rec.CaptureProc(0b0011), rec.CaptureProc(0b0101, True),
               rec.CaptureProc(0b1010), rec.CaptureProc(0b0001, True)) + (rec.CaptureProc(0b0001),) * 3
# capture handshake, from the request to the next pattern, in cycles
HANDSHAKE = (4, 9)
# the shortest of the sequencer with the capture channel and its synchronizer
FASTEST_HANDSHAKE = (8, 12)
SEED_DEPTH = 512
# common descriptor bits below the seed fields
COMMON_LOW_W = 40
# dump status and sequence bits of the LBIST detail, filled in by the scheduler
DETAIL_DUMP_LSB = 88


def value(signal):
    return int(signal.value)


class RespLane:
    """The sequencer side of one partition, driving absorbs and response ends as mbst_prpg does."""

    def __init__(self, partition, patterns, chain_length, interval_log, sig_base, xmask=0,
                 entries=(), gap=(1, 1), lead=2, first=0, count=1, table=rec.CAPTURE_TABLE_RESET,
                 handshake=HANDSHAKE, seeding=None):
        self.partition = partition
        self.patterns = patterns
        self.chain_length = chain_length
        self.interval_log = interval_log
        self.sig_base = sig_base
        self.gap = gap
        self.handshake = handshake
        self.lead = lead
        self.xmask = xmask
        self.seeding = dict(seeding or {})
        self.test = response_test(partition, patterns, chain_length, interval_log, xmask, entries,
                                  self.seeding)
        self.test.capture_first = first
        self.test.capture_count = count - 1
        self.test.capture_table = tuple(table)
        self.responses = [[random.getrandbits(rec.NUM_CHAINS) for _ in range(chain_length)]
                          for _ in range(self.test.total_patterns)]
        self.expected = lbist.response_signatures(self.test, self.responses)
        self.stored = list(self.expected)
        self.driven = [list(words) for words in self.responses]
        self.events = {}
        self.window = set()
        self.verdicts = []
        self.start_cycle = None
        self.stop_cycle = None

    def check_against_galois(self):
        """The model's interval signatures are the GF(2) remainders of the compacted stream."""
        values = lbist.compacted_responses(self.test, self.responses)
        for end, signature in zip(self.test.interval_ends(), self.expected):
            assert lbist.misr_remainder(values[:(end + 1) * self.chain_length]) == signature

    def start_word(self):
        """Start word with the test's fields, the seed fields zero unless given, and random bits in
        the other common fields."""
        fields = {
            "seed": random.getrandbits(64) or 1,
            "patterns": self.patterns,
            "chain_length": self.chain_length,
            "interval_log": self.interval_log,
            "sig_base": self.sig_base,
            "at_speed": random.getrandbits(1),
            "capture_first": self.test.capture_first,
            "capture_count": self.test.capture_count,
        }
        desc = rec.KIND_LAYOUTS[rec.KIND_LBIST].pack(random.getrandbits(COMMON_LOW_W), kind=rec.KIND_LBIST,
                                                     **fields, **self.seeding)
        return rec.START_LAYOUT.pack(desc=desc, entry=random.getrandbits(7), run=random.getrandbits(1),
                                     online=random.getrandbits(1))

    def schedule(self, start):
        """The model's steps of the test in time: strobes every four cycles with a response end
        after the one that ends a response, and for a launch-on-shift pattern the launch sample
        within the launch absorb window of its request."""
        self.start_cycle = start
        self.events = {}
        self.window = set()
        steps = list(lbist.lbist_steps(self.test))
        words = [iter(response) for response in self.driven]
        strobe = start + self.lead
        request = strobe
        for position, step in enumerate(steps):
            word = next(words[step.response]) if step.response is not None else None
            if step.kind == "strobe":
                if word is not None:
                    self.events[strobe] = ("absorb", word)
                following = [s for s in steps[position + 1:] if s.kind != "capture"]
                if word is not None and (not following or following[0].response != step.response):
                    self.events[strobe + 1] = ("end", None)
                request = strobe + 1
                strobe += STROBE_PERIOD
            elif step.kind == "launch":
                # the sample is on the edge that raises the request, which may come a little late
                sample = request + random.randint(0, 2)
                self.events[sample] = ("launch", word)
                done = sample + random.randint(*self.handshake)
                if word is not None:
                    self.window.update(range(request, done + 1))
                strobe = request = done + 1 + random.randint(*self.gap)
            elif steps[position - 1].kind != "launch":
                strobe = request = request + random.randint(*self.handshake) + random.randint(*self.gap)

    def step(self, cycle, fail, passed, result):
        if fail or passed:
            assert result >> DETAIL_DUMP_LSB == 0, f"partition {self.partition}: dump bits set in the result"
            self.verdicts.append(("fail" if fail else "pass", rec.LBIST_DETAIL.unpack(result)))
            self.events = {c: e for c, e in self.events.items() if c <= cycle}
            self.window = {c for c in self.window if c <= cycle}
            self.stop_cycle = cycle + 1
        return self.events.pop(cycle, None)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.lanes = []
        self.pending_starts = []
        self.start_period = 2
        self.blocked = set()
        self.stops = {}
        # raw words: the select driven in the last step, and per partition every raw valid with
        # the word when that partition was selected, else None
        self.select = 0
        self.raw = {}

    async def reset(self):
        await unit_bench.reset(self.dut, INPUTS)
        await FallingEdge(self.dut.i_clk)

    async def load(self, lanes, entries=()):
        """Boot writes: signatures, x-masks and range entries, one a cycle."""
        dut = self.dut
        for lane in lanes:
            for i, signature in enumerate(lane.stored):
                dut.i_sig_write.value = 1
                dut.i_sig_write_addr.value = lane.sig_base + i
                dut.i_sig_write_data.value = signature
                await FallingEdge(dut.i_clk)
            dut.i_sig_write.value = 0
            if lane.xmask:
                dut.i_xmask_write.value = 1
                dut.i_xmask_write_partition.value = lane.partition
                dut.i_xmask_write_data.value = lane.xmask
                await FallingEdge(dut.i_clk)
                dut.i_xmask_write.value = 0
        for index, entry in enumerate(entries):
            dut.i_range_write.value = 1
            dut.i_range_write_index.value = index
            dut.i_range_write_data.value = rec.pack_range(entry["first"], entry["last"], entry["chain"],
                                                          entry["partition"], entry["valid"])
            await FallingEdge(dut.i_clk)
        dut.i_range_write.value = 0

    def start(self, lane):
        self.lanes.append(lane)
        self.pending_starts.append(lane)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle <= CYCLE_LIMIT, f"no end after {CYCLE_LIMIT} cycles"
        fail = value(dut.o_resp_fail)
        passed = value(dut.o_resp_pass)
        results = value(dut.o_resp_result)
        raw_valid = value(dut.o_raw_valid)
        raw_word = value(dut.o_raw_word)
        for p in range(rec.NUM_PARTITIONS):
            if (raw_valid >> p) & 1:
                self.raw.setdefault(p, []).append((self.cycle, raw_word if p == self.select else None))

        absorb = 0
        response_end = 0
        launch_sample = 0
        launch_absorb = 0
        stop = 0
        scan_out = 0
        for lane in self.lanes:
            p = lane.partition
            event = lane.step(self.cycle, (fail >> p) & 1, (passed >> p) & 1,
                              (results >> (p * rec.DETAIL_W)) & ((1 << rec.DETAIL_W) - 1))
            # scan-out is random whenever it is not sampled
            word = random.getrandbits(rec.NUM_CHAINS)
            if event and event[0] == "absorb":
                absorb |= 1 << p
                word = event[1]
            elif event and event[0] == "launch":
                launch_sample |= 1 << p
                if event[1] is not None:
                    word = event[1]
            elif event:
                response_end |= 1 << p
            if self.cycle in lane.window:
                launch_absorb |= 1 << p
            scan_out |= word << (p * rec.NUM_CHAINS)
            if lane.stop_cycle == self.cycle:
                stop |= 1 << p
        if self.cycle in self.stops:
            stop |= 1 << self.stops[self.cycle]

        start_valid = 0
        if self.pending_starts and self.cycle % self.start_period == 0:
            lane = self.pending_starts.pop(0)
            lane.schedule(self.cycle)
            start_valid = 1 << lane.partition
            dut.i_start.value = lane.start_word()
        dut.i_start_valid.value = start_valid
        dut.i_absorb.value = absorb
        dut.i_response_end.value = response_end
        dut.i_channel_stop.value = stop
        dut.i_scan_out.value = scan_out
        dut.i_launch_sample.value = launch_sample
        dut.i_launch_absorb.value = launch_absorb
        if self.lanes:
            self.select = random.choice(self.lanes).partition
        dut.i_raw_select.value = self.select

        # boot writes to a spare address take the signature port from the channels
        blocked = self.cycle in self.blocked
        dut.i_sig_write.value = int(blocked)
        dut.i_sig_write_addr.value = SPARE_ADDRESS
        dut.i_sig_write_data.value = random.getrandbits(64)

    async def run(self, limit=20000):
        for _ in range(limit):
            await self.step()
            if not self.pending_starts and all(lane.verdicts for lane in self.lanes):
                for _ in range(20):
                    await self.step()
                return
        raise AssertionError("runs did not end with a verdict")


def check_raw(bench, lane, words=None):
    """Raw valids of a run against the model's responses in absorb order, each word compared in the
    cycles its partition was selected, and none after the stop."""
    expected = [word for response in lane.driven for word in response]
    if words is not None:
        expected = expected[:words]
    seen = bench.raw.get(lane.partition, [])
    assert len(seen) == len(expected), \
        f"partition {lane.partition}: {len(seen)} raw words, expected {len(expected)}"
    compared = 0
    for index, ((cycle, word), model) in enumerate(zip(seen, expected)):
        if word is not None:
            assert word == model, f"partition {lane.partition}: raw word {index} at cycle {cycle}"
            compared += 1
    assert compared > 0, f"partition {lane.partition}: no raw word compared"
    if lane.stop_cycle is not None and seen:
        assert seen[-1][0] <= lane.stop_cycle, f"partition {lane.partition}: raw word after the stop"


def check_pass(lane):
    intervals = len(lane.expected)
    assert lane.verdicts == [("pass", {"interval": intervals, "misr": lane.expected[-1]})], \
        f"partition {lane.partition}: {lane.verdicts}, expected a pass over {intervals} intervals"


def check_fail(lane, interval, misr):
    assert lane.verdicts == [("fail", {"interval": interval, "misr": misr})], \
        f"partition {lane.partition}: {lane.verdicts}, expected a fail in interval {interval}"


def legal_interval_log(chain_length):
    log = 0
    while (chain_length << log) < rec.MIN_INTERVAL_SHIFTS:
        log += 1
    return log


def response_test(partition, patterns, chain_length, interval_log, xmask=0, entries=(), seeding=None):
    # the seeds play no part in the response channel, only their count and period
    if not seeding:
        return lbist.LbistTest(seed=1, patterns=patterns, length=chain_length, interval_log=interval_log,
                               partition_index=partition, xmask=xmask, range_masks=tuple(entries))
    desc = rec.pack_desc(rec.KIND_LBIST, target=partition, seed=1, patterns=patterns,
                         chain_length=chain_length, interval_log=interval_log, **seeding)
    seed_table = [random.getrandbits(64) or 1 for _ in range(SEED_DEPTH)]
    return lbist.LbistTest.from_desc(desc, xmask=xmask, range_masks=entries, seed_table=seed_table)


def random_masks(count, exclude=()):
    mask = 0
    for chain in random.sample(sorted(set(range(rec.NUM_CHAINS)) - set(exclude)), count):
        mask |= 1 << chain
    return mask


@cocotb.test()
async def misr_matches_galois(dut):
    """All 16 partitions at once at the shortest legal intervals, every interval compared."""
    bench = Bench(dut)
    await bench.reset()
    lanes = []
    base = 0
    for p in range(rec.NUM_PARTITIONS):
        chain_length = random.choice([1, 2, 3, 5, 8, 13])
        interval_log = legal_interval_log(chain_length) + random.choice([0, 0, 1])
        patterns = random.randint(3, 6 << interval_log)
        if p % 4 == 0:
            # a last interval of one response, the shortest wait for its signature
            chain_length = 1
            interval_log = 3
            patterns = (random.randint(1, 4) << interval_log) + 1
        lane = RespLane(p, patterns, chain_length, interval_log, base)
        base += len(lane.expected)
        lane.check_against_galois()
        lanes.append(lane)
    assert base <= SPARE_ADDRESS
    await bench.load(lanes)
    for lane in lanes:
        bench.start(lane)
    await bench.run()
    for lane in lanes:
        check_pass(lane)
        values = lbist.compacted_responses(lane.test, lane.responses)
        assert lane.verdicts[0][1]["misr"] == lbist.misr_remainder(values)


@cocotb.test()
async def x_and_range_masks(dut):
    """Masked chains carry random data; other partitions' and invalid entries mask nothing."""
    bench = Bench(dut)
    await bench.reset()
    patterns = 10
    entries = [
        {"valid": 1, "partition": 4, "chain": 17, "first": 1, "last": 3},
        {"valid": 1, "partition": 4, "chain": 90, "first": 0, "last": 0},
        {"valid": 1, "partition": 9, "chain": 33, "first": 0, "last": patterns},
        {"valid": 0, "partition": 4, "chain": 33, "first": 0, "last": patterns},
        {"valid": 1, "partition": 4, "chain": 127, "first": patterns - 1, "last": patterns - 1},
        {"valid": 1, "partition": 4, "chain": 64, "first": 4, "last": 4},
        {"valid": 1, "partition": 9, "chain": 2, "first": 2, "last": 5},
    ]
    named = [entry["chain"] for entry in entries]
    short = RespLane(4, patterns, 1, 3, 0, xmask=random_masks(20, named), entries=entries)
    longer = RespLane(9, patterns, 5, 1, 40, xmask=random_masks(5, named), entries=entries,
                      gap=(1, 3))
    for lane in (short, longer):
        lane.check_against_galois()
        plain = response_test(lane.partition, patterns, lane.chain_length, lane.interval_log)
        assert lbist.response_signatures(plain, lane.responses) != lane.expected, "masks without effect"
    # chain 33 of partition 4 is not masked, so a flip there must change the signature
    flipped = [list(words) for words in short.responses]
    flipped[5][0] ^= 1 << 33
    assert lbist.response_signatures(short.test, flipped) != short.expected
    await bench.load([short, longer], entries)
    bench.start(short)
    bench.start(longer)
    await bench.run()
    check_pass(short)
    check_pass(longer)


@cocotb.test()
async def fail_in_middle_interval(dut):
    bench = Bench(dut)
    await bench.reset()
    lane = RespLane(6, 12, 2, 2, 10)
    lane.stored[1] ^= 1 << random.randrange(64)
    await bench.load([lane])
    bench.start(lane)
    await bench.run()
    check_fail(lane, 1, lane.expected[1])


@cocotb.test()
async def fault_in_partial_last_interval(dut):
    """A fault seen only after the last full interval must fail (N not a multiple of 2^k)."""
    bench = Bench(dut)
    await bench.reset()
    faulty = RespLane(1, 10, 2, 2, 0)
    single = RespLane(2, 3, 4, 2, 8)
    clean = RespLane(3, 10, 2, 2, 16)
    for lane in (faulty, single):
        lane.driven[-1][-1] ^= 1 << random.randrange(rec.NUM_CHAINS)
    await bench.load([faulty, single, clean])
    for lane in (faulty, single, clean):
        bench.start(lane)
    await bench.run()

    assert len(faulty.expected) == 3 and len(single.expected) == 1
    check_fail(faulty, 2, lbist.response_signatures(faulty.test, faulty.driven)[2])
    check_fail(single, 0, lbist.response_signatures(single.test, single.driven)[0])
    check_pass(clean)


@cocotb.test()
async def compare_waits_for_signature(dut):
    """A late signature holds the compare, which then gives the right verdict."""
    bench = Bench(dut)
    await bench.reset()
    # 2^k times the chain length is 4 here, below the legal minimum, so a wait is allowed
    lane = RespLane(12, 12, 1, 2, 100)
    await bench.load([lane])
    bench.start(lane)
    while lane.start_cycle is None:
        await bench.step()

    # boot writes hold the port from the first signature read until after the second interval
    ends = sorted(c for c, event in lane.events.items() if event[0] == "end")
    bench.blocked = set(range(lane.start_cycle + 3, ends[7] + 6))
    channel = dut.g_channel[12].u_channel
    waited = 0
    while not lane.verdicts:
        await bench.step()
        if value(channel.cmp_pending_r) and not value(channel.sig_count_r):
            waited += 1
    assert waited >= 3, f"compare waited {waited} cycles"
    check_pass(lane)


@cocotb.test()
async def stop_and_restart(dut):
    """A read in flight at a stop or restart is dropped, and the next run starts clean."""
    bench = Bench(dut)
    await bench.reset()
    first = RespLane(5, 8, 8, 0, 20)
    second = RespLane(5, 6, 4, 1, 40)
    third = RespLane(5, 9, 3, 2, 60)
    await bench.load([first, second, third])
    channel = dut.g_channel[5].u_channel

    # stop in the cycle of the first grant, restart before the stale word returns
    bench.start(first)
    while first.start_cycle is None:
        await bench.step()
    bench.stops[first.start_cycle + 1] = 5
    first.events = {}
    bench.lanes.remove(first)
    bench.start(second)
    discarded = False
    while second.start_cycle is None or value(channel.sig_inflight_r):
        await bench.step()
        discarded |= bool(value(channel.sig_discard_r))
    assert discarded, "no read was dropped"
    await bench.run()
    check_pass(second)

    # stop in the middle of a run, then run another test to the end
    bench.lanes = []
    bench.start(first)
    while first.start_cycle is None:
        await bench.step()
    for _ in range(random.randint(20, 60)):
        await bench.step()
    bench.stops[bench.cycle + 1] = 5
    await bench.step()
    bench.lanes.remove(first)
    bench.start(third)
    await bench.run()
    assert first.verdicts == []
    check_pass(third)


@cocotb.test()
async def launch_on_shift_responses(dut):
    """Responses whose last word is a launch sample, in tests of one mode and of mixed modes, with
    a launch of pattern 0 that absorbs nothing and random scan-out in every other cycle."""
    bench = Bench(dut)
    await bench.reset()
    entries = [
        {"valid": 1, "partition": 2, "chain": 40, "first": 1, "last": 2},
        {"valid": 1, "partition": 7, "chain": 3, "first": 4, "last": 4},
    ]
    lanes = [
        RespLane(0, 9, 1, 3, 0, first=0, count=1, table=TABLE_MIXED),
        RespLane(2, 8, 2, 2, 10, first=0, count=4, table=TABLE_MIXED, entries=entries,
                 xmask=random_masks(9, [40])),
        RespLane(4, 7, 5, 1, 20, first=2, count=2, table=TABLE_MIXED, gap=(1, 4)),
        RespLane(7, 6, 3, 2, 30, first=1, count=3, table=TABLE_MIXED, entries=entries),
        RespLane(9, 5, 4, 1, 40, first=4, count=1, table=TABLE_MIXED),
        RespLane(11, 12, 1, 3, 50, first=0, count=2, table=TABLE_MIXED),
    ]
    for lane in lanes:
        lane.check_against_galois()
    # the range entry of partition 2 covers responses whose last word is a launch sample
    assert lanes[1].test.procedure(2).los and lanes[1].test.procedure(3).los is False
    await bench.load(lanes, entries)
    for lane in lanes:
        bench.start(lane)
    await bench.run()
    for lane in lanes:
        check_pass(lane)


@cocotb.test()
async def launch_word_counts(dut):
    """A fault seen only in the launch sample of the last launch-on-shift pattern fails its
    interval, and one in the launch of pattern 0, which is not absorbed, does not."""
    bench = Bench(dut)
    await bench.reset()
    faulty = RespLane(3, 6, 3, 1, 0, first=0, count=1, table=TABLE_MIXED)
    faulty.driven[-2][-1] ^= 1 << random.randrange(rec.NUM_CHAINS)
    clean = RespLane(5, 6, 3, 1, 8, first=0, count=1, table=TABLE_MIXED)
    await bench.load([faulty, clean])
    for lane in (faulty, clean):
        bench.start(lane)
    await bench.run()
    signatures = lbist.response_signatures(faulty.test, faulty.driven)
    check_fail(faulty, 2, signatures[2])
    check_pass(clean)


@cocotb.test()
async def first_signature_in_time(dut):
    """Sixteen channels started back to back, most with many short intervals that keep the
    signature port busy, and four with one pattern of one flop (N = 1, L = 1, k = 3), whose only
    interval ends 12 to 20 cycles after the start: no compare of a legal run waits."""
    bench = Bench(dut)
    await bench.reset()
    bench.start_period = 1
    lanes = []
    base = 0
    for p in range(rec.NUM_PARTITIONS):
        if p % 4 == 3:
            # the sequencer's unload strobe of one pattern at its fastest, launch-on-shift or not
            first = random.choice([0, 1])
            lane = RespLane(p, 1, 1, 3, base, first=first, table=TABLE_MIXED, gap=(0, 0),
                            handshake=FASTEST_HANDSHAKE)
        else:
            lane = RespLane(p, random.randint(40, 64), 1, 3, base, lead=1, gap=(0, 1))
        base += len(lane.expected)
        lanes.append(lane)
    assert base <= SPARE_ADDRESS
    await bench.load(lanes)
    # the short runs start last, when the others still fetch their first two words
    for lane in sorted(lanes, key=lambda lane: lane.patterns == 1):
        bench.start(lane)

    waited = dict.fromkeys(range(rec.NUM_PARTITIONS), 0)
    ends = {}
    while not all(lane.verdicts for lane in lanes):
        await bench.step()
        for lane in lanes:
            channel = dut.g_channel[lane.partition].u_channel
            if value(channel.cmp_pending_r):
                ends.setdefault(lane.partition, bench.cycle - lane.start_cycle)
                if not value(channel.sig_count_r):
                    waited[lane.partition] += 1
    for lane in lanes:
        check_pass(lane)
    short = [lane.partition for lane in lanes if lane.patterns == 1]
    dut._log.info("single-interval compares %s cycles after their starts",
                  [ends[p] for p in short])
    assert all(12 <= ends[p] <= 20 for p in short), "single interval not at its shortest"
    assert not any(waited.values()), f"compares waited for their signature: {waited}"


@cocotb.test()
async def seeded_pattern_counts(dut):
    """Intervals and the final compare count all N + S * P patterns: a partial last interval
    after the top-up patterns, P = 256 after one pattern, and faults seen only in the last
    top-up response or only in the last pseudo-random one."""
    bench = Bench(dut)
    await bench.reset()
    mixed = RespLane(0, 3, 2, 2, 0, first=0, count=4, table=TABLE_MIXED,
                     seeding={"seed_base": 7, "seed_count": 5, "seed_period_log": 2})
    longest = RespLane(3, 1, 1, 3, 10, gap=(0, 1),
                       seeding={"seed_base": 510, "seed_count": 2, "seed_period_log": 8})
    per_pattern = RespLane(6, 8, 1, 3, 80, seeding={"seed_base": 0, "seed_count": 9, "seed_period_log": 0})
    late = RespLane(9, 4, 3, 2, 90, seeding={"seed_base": 30, "seed_count": 3, "seed_period_log": 1})
    early = RespLane(12, 4, 3, 2, 110, seeding={"seed_base": 30, "seed_count": 3, "seed_period_log": 1})
    late.driven[-1][0] ^= 1 << random.randrange(rec.NUM_CHAINS)
    early.driven[3][1] ^= 1 << random.randrange(rec.NUM_CHAINS)
    lanes = [mixed, longest, per_pattern, late, early]

    assert [lane.test.total_patterns for lane in lanes] == [23, 513, 17, 10, 10]
    assert len(mixed.expected) == 6 and len(longest.expected) == 65
    for lane in lanes:
        lane.check_against_galois()
    await bench.load(lanes)
    for lane in lanes:
        bench.start(lane)
    await bench.run(limit=40000)

    for lane in (mixed, longest, per_pattern):
        check_pass(lane)
    check_fail(late, 2, lbist.response_signatures(late.test, late.driven)[2])
    check_fail(early, 0, lbist.response_signatures(early.test, early.driven)[0])


@cocotb.test()
async def raw_words(dut):
    """The raw word of the selected channel and the raw valids of every channel follow the absorbed
    scan-out, launch samples included, before any mask, and stop with the verdict."""
    bench = Bench(dut)
    await bench.reset()
    entries = [{"valid": 1, "partition": 3, "chain": 21, "first": 0, "last": 3}]
    plain = RespLane(1, 10, 3, 2, 0)
    masked = RespLane(3, 9, 2, 2, 10, xmask=random_masks(30, [21]), entries=entries)
    launch = RespLane(8, 8, 2, 2, 20, first=0, count=4, table=TABLE_MIXED, gap=(1, 3))
    failing = RespLane(12, 12, 2, 2, 30)
    failing.stored[1] ^= 1 << random.randrange(64)
    lanes = [plain, masked, launch, failing]
    await bench.load(lanes, entries)
    for lane in lanes:
        bench.start(lane)
    await bench.run()
    for lane in (plain, masked, launch):
        check_pass(lane)
        check_raw(bench, lane)
    check_fail(failing, 1, failing.expected[1])
    # the compare of interval 1 ends the run after the responses of intervals 0 and 1 and at most
    # part of the next, so the raw words stop with it
    absorbed = len(bench.raw[failing.partition])
    covered = 2 * (1 << failing.interval_log) * failing.chain_length
    assert covered <= absorbed < len(failing.driven) * failing.chain_length
    check_raw(bench, failing, absorbed)
    assert set(bench.raw) == {lane.partition for lane in lanes}, "raw valid of an idle channel"
