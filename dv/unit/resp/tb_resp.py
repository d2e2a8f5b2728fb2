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
          "i_range_write_data")


def value(signal):
    return int(signal.value)


class RespLane:
    """The sequencer side of one partition, driving absorbs and response ends as mbst_prpg does."""

    def __init__(self, partition, patterns, chain_length, interval_log, sig_base, xmask=0,
                 entries=(), gap=(1, 1), lead=2):
        self.partition = partition
        self.patterns = patterns
        self.chain_length = chain_length
        self.interval_log = interval_log
        self.sig_base = sig_base
        self.gap = gap
        self.lead = lead
        self.xmask = xmask
        self.test = response_test(partition, patterns, chain_length, interval_log, xmask, entries)
        self.responses = [[random.getrandbits(rec.NUM_CHAINS) for _ in range(chain_length)]
                          for _ in range(patterns)]
        self.expected = lbist.response_signatures(self.test, self.responses)
        self.stored = list(self.expected)
        self.driven = [list(words) for words in self.responses]
        self.events = {}
        self.verdicts = []
        self.start_cycle = None
        self.stop_cycle = None

    def check_against_galois(self):
        """The model's interval signatures are the GF(2) remainders of the compacted stream."""
        values = lbist.compacted_responses(self.test, self.responses)
        for end, signature in zip(self.test.interval_ends(), self.expected):
            assert lbist.misr_remainder(values[:(end + 1) * self.chain_length]) == signature

    def start_word(self):
        return unit_bench.lbist_start_word({
            "seed": random.getrandbits(64) or 1,
            "patterns": self.patterns,
            "chain_length": self.chain_length,
            "interval_log": self.interval_log,
            "sig_base": self.sig_base,
            "two_pulses": random.getrandbits(1),
            "at_speed": random.getrandbits(1),
        })

    def schedule(self, start):
        """Strobes every four cycles, a capture gap after each pass, response end after a pass."""
        self.start_cycle = start
        self.events = {}
        first = start + self.lead
        last = first + STROBE_PERIOD * (self.chain_length - 1)
        for words in self.driven:
            first = last + 3 + random.randint(*self.gap)
            for bit, word in enumerate(words):
                self.events[first + STROBE_PERIOD * bit] = ("absorb", word)
            last = first + STROBE_PERIOD * (self.chain_length - 1)
            self.events[last + 1] = ("end", None)

    def step(self, cycle, fail, passed, result):
        if fail or passed:
            self.verdicts.append(("fail" if fail else "pass", rec.LBIST_DETAIL.unpack(result)))
            self.events = {c: e for c, e in self.events.items() if c <= cycle}
            self.stop_cycle = cycle + 1
        return self.events.pop(cycle, None)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.lanes = []
        self.pending_starts = []
        self.blocked = set()
        self.stops = {}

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

        absorb = 0
        response_end = 0
        stop = 0
        scan_out = 0
        for lane in self.lanes:
            p = lane.partition
            event = lane.step(self.cycle, (fail >> p) & 1, (passed >> p) & 1,
                              (results >> (p * rec.DETAIL_W)) & ((1 << rec.DETAIL_W) - 1))
            if event and event[0] == "absorb":
                absorb |= 1 << p
                scan_out |= event[1] << (p * rec.NUM_CHAINS)
            elif event:
                response_end |= 1 << p
            if lane.stop_cycle == self.cycle:
                stop |= 1 << p
        if self.cycle in self.stops:
            stop |= 1 << self.stops[self.cycle]

        start_valid = 0
        if self.pending_starts and self.cycle % 2 == 0:
            lane = self.pending_starts.pop(0)
            lane.schedule(self.cycle)
            start_valid = 1 << lane.partition
            dut.i_start.value = lane.start_word()
        dut.i_start_valid.value = start_valid
        dut.i_absorb.value = absorb
        dut.i_response_end.value = response_end
        dut.i_channel_stop.value = stop
        dut.i_scan_out.value = scan_out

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


def response_test(partition, patterns, chain_length, interval_log, xmask=0, entries=()):
    # the seed plays no part in the response channel
    return lbist.LbistTest(seed=1, patterns=patterns, length=chain_length, interval_log=interval_log,
                           partition_index=partition, xmask=xmask, range_masks=tuple(entries))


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
