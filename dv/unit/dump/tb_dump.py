import logging
import random

import cocotb
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiWriteBus
from cocotbext.axi.axi_channels import AxiAWBus, AxiBBus, AxiWBus
from cocotbext.axi.axi_ram import AxiRamWrite

from env import unit_bench
from model import dump as expect
from model import lbist
from model import records as rec

INPUTS = ("i_config", "i_ptr_reset", "i_arm_valid", "i_arm_partition", "i_arm_interval", "i_start_valid",
          "i_start", "i_end_request", "i_held", "i_channel_stop", "i_raw_valid", "i_raw_word")
NUM_PARTITIONS = 16
FAULT_DUMP = 17
STROBE_PERIOD = 4
# cycles from a sequencer start to its first strobe
LEAD = 2
# cycles from the last response word to the verdict that stops the run
VERDICT = 3
CYCLE_LIMIT = 200_000
# cycles from a start to the reservation of the region
RESERVE_CYCLES = 16
BASE = 0x0004_0000
# the 96 bytes of a header slot after the header, never written
SLOT_FILL = bytes(range(0xA0, 0x100))


class DumpAwBus(AxiAWBus):
    _signals = {"awid": "o_awid", "awaddr": "o_awaddr", "awlen": "o_awlen", "awsize": "o_awsize",
                "awburst": "o_awburst", "awvalid": "o_awvalid", "awready": "i_awready"}
    _optional_signals = {"awlock": "o_awlock", "awcache": "o_awcache", "awprot": "o_awprot"}


class DumpWBus(AxiWBus):
    _signals = {"wdata": "o_wdata", "wlast": "o_wlast", "wvalid": "o_wvalid", "wready": "i_wready"}
    _optional_signals = {"wstrb": "o_wstrb"}


class DumpBBus(AxiBBus):
    _signals = {"bid": "i_bid", "bvalid": "i_bvalid", "bready": "o_bready"}
    _optional_signals = {"bresp": "i_bresp"}


class DumpRam(AxiRamWrite):
    """System memory; a write to a beat address in error_addresses answers SLVERR for its burst."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_addresses = set()

    async def _write(self, address, data):
        if address in self.error_addresses:
            self.error_addresses.discard(address)
            raise OSError(f"injected error at {address:#x}")
        await super()._write(address, data)


class Lane:
    """The sequencer and response channel of one partition during a run: a strobe every four
    cycles, a capture gap between patterns and, with launch-on-shift, the launch shift one cycle
    after the last strobe of a pattern. A strobe or launch that falls due while the partition is
    held waits, and its word reaches the raw path two cycles after it is given (two to four for a
    launch). The run stops after its final unload, or right after delivered word stop_word."""

    def __init__(self, rng, partition, patterns, chain_length, interval_log, entry=0, los=False, gap=(6, 12),
                 stop_word=None):
        self.rng = rng
        self.partition = partition
        self.patterns = patterns
        self.chain_length = chain_length
        self.interval_log = interval_log
        self.entry = entry
        self.gap = gap
        self.stop_word = stop_word
        self.responses = [[rng.getrandbits(128) for _ in range(chain_length)] for _ in range(patterns)]
        self.shifts = []
        for pattern in range(patterns + 1):
            for index in range(chain_length):
                word = self.responses[pattern - 1][index] if pattern else None
                launch = los and pattern < patterns and index == chain_length - 1
                self.shifts.append((word, launch, index == 0))
        self.position = 0
        self.start_cycle = None
        self.due = None
        self.arrivals = {}
        self.delivered = []
        self.delivery_cycles = []
        self.stop_cycle = None
        self.held_cycles = 0
        self.longest_hold = 0
        self.hold_run = 0

    @property
    def done(self):
        return self.stop_cycle is not None

    def begin(self, cycle):
        self.start_cycle = cycle
        self.due = cycle + LEAD

    def tick(self, cycle, hold):
        """One cycle: returns (raw word or None, held, stop)."""
        if self.due is None or (self.stop_cycle is not None and cycle > self.stop_cycle):
            return None, False, False
        stop = cycle == self.stop_cycle
        word = self.arrivals.pop(cycle, None)
        if word is not None:
            self.delivered.append(word)
            self.delivery_cycles.append(cycle)
            if self.stop_word is not None and len(self.delivered) == self.stop_word + 1:
                self.stop_cycle = cycle + 1
                self.arrivals = {}
        held = False
        if self.stop_cycle is None and self.position < len(self.shifts) and cycle >= self.due:
            if hold:
                held = True
            else:
                shift_word, launch, _ = self.shifts[self.position]
                if shift_word is not None:
                    self.arrivals[cycle + (self.rng.randint(2, 4) if launch else 2)] = shift_word
                self.position += 1
                if self.position == len(self.shifts):
                    self.stop_cycle = max(self.arrivals, default=cycle) + VERDICT
                else:
                    _, next_launch, new_pattern = self.shifts[self.position]
                    if new_pattern:
                        self.due = cycle + self.rng.randint(*self.gap)
                    elif next_launch:
                        self.due = cycle + 1
                    else:
                        self.due = cycle + STROBE_PERIOD
        self.held_cycles += held
        self.hold_run = self.hold_run + 1 if held else 0
        self.longest_hold = max(self.longest_hold, self.hold_run)
        return word, held, stop

    def plan(self, config, ptr, interval, seq):
        test = lbist.LbistTest(seed=1, patterns=self.patterns, length=self.chain_length,
                               interval_log=self.interval_log, partition_index=self.partition)
        return expect.plan_dump(config, ptr, test, interval, seq, self.entry, self.partition)

    def dump_words(self, plan):
        """The words a dump of this run takes when nothing stops it."""
        raw = dict(enumerate(self.responses))
        return expect.dump_words(raw, plan.first, plan.count)[:plan.words_taken]

    def start_word(self, run=1, dump=1):
        desc = rec.KIND_LAYOUTS[rec.KIND_LBIST].pack(
            self.rng.getrandbits(40), kind=rec.KIND_LBIST, target=self.partition, retry=1, dump=dump,
            seed=self.rng.getrandbits(64) | 1, patterns=self.patterns, chain_length=self.chain_length,
            interval_log=self.interval_log, sig_base=0, seed_base=0, seed_count=0, seed_period_log=0)
        return rec.START_LAYOUT.pack(desc=desc, entry=self.entry, run=run, online=self.rng.getrandbits(1))


class Bench:
    def __init__(self, dut, seed_name):
        self.dut = dut
        self.rng = random.Random(f"{seed_name} {cocotb.RANDOM_SEED}")
        self.cycle = 0
        self.lanes = {}
        self.pulses = {}
        self.end_request = 0
        self.end_wait = 0
        self.aw = []
        self.w = []
        self.b = []
        self.aw_presented = 0
        self.aw_starts = []
        self.aw_taken = True
        self.fault_cycles = []
        self.end_clear_errors = []
        self.max_outstanding = 0
        self.timeout = 0x400
        self.ram = None

    async def reset(self):
        await unit_bench.reset(self.dut, INPUTS)
        bus = AxiWriteBus.from_channels(DumpAwBus(self.dut), DumpWBus(self.dut), DumpBBus(self.dut))
        self.ram = DumpRam(bus, self.dut.i_clk, self.dut.i_rst_n, reset_active_level=False, size=1 << 32)
        for log in (self.ram.log, self.ram.aw_channel.log, self.ram.w_channel.log, self.ram.b_channel.log):
            log.setLevel(logging.WARNING)
        cocotb.start_soon(self._run())

    def configure(self, base=BASE, size=1 << 16, limit=1 << 20, timeout=0x400):
        self.timeout = timeout
        self.dut.i_config.value = (base << 69) | (size << 37) | (limit << 16) | timeout

    # backpressure
    def backpressure(self, aw=0.0, w=0.0, b=0.0):
        for channel, rate in ((self.ram.aw_channel, aw), (self.ram.w_channel, w), (self.ram.b_channel, b)):
            if rate:
                channel.set_pause_generator(self._pauses(rate))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def _pauses(self, rate):
        while True:
            yield self.rng.random() < rate

    def pulse(self, name, value, extra=()):
        """Drives an input for the next cycle only, with further inputs for that cycle."""
        self.pulses.setdefault(self.cycle + 1, []).append((name, value, extra))

    def arm(self, partition, interval):
        self.pulse("i_arm_valid", 1, (("i_arm_partition", partition), ("i_arm_interval", interval)))

    def start(self, lane, run=1, dump=1):
        self.pulse("i_start_valid", 1 << lane.partition, (("i_start", lane.start_word(run, dump)),))
        self.lanes[lane.partition] = lane
        lane.begin(self.cycle + 1)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    async def until(self, condition, limit=20_000, message="condition"):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.i_clk)
        raise AssertionError(f"cycle {self.cycle}: no {message} within {limit} cycles")

    def value(self, name):
        return int(getattr(self.dut, name).value)

    def result(self, partition):
        word = (self.value("o_result") >> (8 * partition)) & 0xFF
        return word & 0x7, word >> 3

    def outstanding(self):
        return self.aw_presented - len(self.b)

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            cycle = self.cycle

            # channel handshakes of this cycle, with the bursts outstanding as the unit counts them
            if self.value("o_awvalid") and self.aw_taken:
                self.aw_presented += 1
                self.aw_starts.append((cycle, self.value("o_awaddr"), self.value("o_awlen")))
            outstanding = self.outstanding()
            self.aw_taken = False
            if self.value("o_awvalid") and self.value("i_awready"):
                self.aw.append((cycle, self.value("o_awaddr"), self.value("o_awlen")))
                self.aw_taken = True
            if not self.value("o_awvalid"):
                self.aw_taken = True
            self.max_outstanding = max(self.max_outstanding, outstanding)
            if self.value("o_wvalid") and self.value("i_wready"):
                self.w.append((cycle, self.value("o_wdata"), self.value("o_wlast")))
            if self.value("i_bvalid") and self.value("o_bready"):
                self.b.append((cycle, self.value("i_bresp")))
            if (self.value("o_fault_events") >> FAULT_DUMP) & 1:
                self.fault_cycles.append(cycle)
            if self.end_request and self.value("o_end_clear") != int(outstanding == 0) \
                    and not self.end_timed_out():
                self.end_clear_errors.append(cycle)

            # inputs of this cycle
            for name in ("i_arm_valid", "i_start_valid", "i_ptr_reset"):
                getattr(dut, name).value = 0
            for name, value, extra in self.pulses.pop(cycle, []):
                getattr(dut, name).value = value
                for other, other_value in extra:
                    getattr(dut, other).value = other_value
            hold = self.value("o_hold")
            select = self.value("o_raw_select")
            raw_valid = held = stop = 0
            raw_word = self.rng.getrandbits(128)
            for partition, lane in self.lanes.items():
                word, lane_held, lane_stop = lane.tick(cycle, (hold >> partition) & 1)
                if word is not None:
                    raw_valid |= 1 << partition
                    if partition == select:
                        raw_word = word
                held |= lane_held << partition
                stop |= lane_stop << partition
            dut.i_raw_valid.value = raw_valid
            dut.i_raw_word.value = raw_word
            dut.i_held.value = held
            dut.i_channel_stop.value = stop
            dut.i_end_request.value = self.end_request
            if self.end_request:
                self.end_wait += outstanding != 0
            else:
                self.end_wait = 0
            assert cycle < CYCLE_LIMIT

    def end_timed_out(self):
        return self.end_wait >= self.timeout

    def fill_slot(self, plan):
        if not plan.full:
            self.ram.write(plan.address + expect.BEAT_BYTES * expect.HEADER_BEATS, SLOT_FILL)

    # checks
    async def dump(self, lane, interval, ptr, seq, config, arm=True, stop_check=True):
        """Arms the partition, starts the dump run and waits for the run and its dump to end.
        Returns the plan and the channel records of the dump."""
        aw_mark, w_mark, b_mark = len(self.aw), len(self.w), len(self.b)
        if arm:
            self.arm(lane.partition, interval)
            await self.cycles(2)
        plan = lane.plan(config, ptr, interval, seq)
        self.fill_slot(plan)
        self.start(lane)
        await self.until(lambda: lane.start_cycle is not None and self.cycle >= lane.start_cycle + RESERVE_CYCLES,
                         message="start")
        assert self.value("o_ptr") == plan.next_ptr, "DUMP_PTR not moved past the region in time"
        if stop_check:
            limit = 2 * (lane.patterns + 1) * (STROBE_PERIOD * lane.chain_length + lane.gap[1]) + 5000
            await self.until(lambda: lane.done and not self.value("o_pending") >> lane.partition & 1
                             and self.cycle > lane.stop_cycle, limit=limit, message="end of the dump")
        return plan, aw_mark, w_mark, b_mark

    def check_order(self, plan, lane, aw_mark, count, open_only):
        """A data burst is presented only after the open header is answered and once all its
        words have reached the unit, and the final header only after every data response."""
        starts = self.aw_starts[aw_mark:aw_mark + count]
        responses = [cycle for cycle, _ in self.b if cycle >= starts[0][0]][:count]
        first_word = plan.first * lane.chain_length
        data = starts[1:] if open_only else starts[1:-1]
        for index, (cycle, address, length) in enumerate(data):
            assert cycle > responses[0], f"data burst {index} presented before the open header's response"
            words = (address - plan.address - expect.HEADER_SLOT) // expect.WORD_BYTES + (length + 1) // 2
            arrived = lane.delivery_cycles[first_word + words - 1]
            assert arrived < cycle, f"data burst {index} presented before its last word arrived"
        if not open_only:
            assert starts[-1][0] > responses[-2], "final header before the last data response"

    def check_dump(self, plan, lane, status, marks, words_written=None, open_only=False):
        """The result, the bursts, the open and final header and the words in memory."""
        aw_mark, w_mark, _ = marks
        got_status, got_seq = self.result(lane.partition)
        assert (got_status, got_seq) == (status, plan.seq % 32), \
            f"result {got_status}/{got_seq}, expected {status}/{plan.seq % 32}"
        if plan.full:
            assert len(self.aw) == aw_mark, "a full buffer took bursts"
            return
        words = lane.dump_words(plan)
        if words_written is None:
            words_written = len(words)
        assert lane.delivered[plan.first * lane.chain_length:][:words_written] == words[:words_written], \
            "bench: the words delivered are not the responses of the run"
        bursts = [(address, length) for _, address, length in self.aw[aw_mark:]]
        expected_bursts = [(address, beats - 1) for address, beats in plan.bursts(words_written, final=not open_only)]
        assert bursts == expected_bursts, f"bursts {bursts}, expected {expected_bursts}"
        self.check_order(plan, lane, aw_mark, len(expected_bursts), open_only)

        # the open header as sent, then the region in memory
        assert self.ram.read(plan.address + expect.BEAT_BYTES * expect.HEADER_BEATS, len(SLOT_FILL)) == SLOT_FILL, \
            "header slot written past the header"
        beats = [data for _, data, _ in self.w[w_mark:w_mark + expect.HEADER_BEATS]]
        assert beats == plan.header(), "open header"
        image = plan.image(words, expect.HEADER_OPEN if open_only else status, words_written)
        for address, beat in sorted(image.items()):
            got = self.ram.read_qwords(address, 1)[0]
            assert got == beat, f"beat at {address:#x} is {got:#x}, expected {beat:#x}"
        return words_written


async def start_bench(dut, name, **config):
    bench = Bench(dut, name)
    await bench.reset()
    bench.configure(**config)
    await bench.cycles(2)
    return bench


def config_of(base=BASE, size=1 << 16, limit=1 << 20, timeout=0x400):
    return {"base": base, "size": size, "limit": limit, "timeout": timeout}


@cocotb.test()
async def complete_dumps(dut):
    """Dumps of every interval position, one after another, with a fast slave: each region
    starts where the last one ended and no sequencer is ever held."""
    config = config_of()
    bench = await start_bench(dut, "complete", **config)
    ptr = 0
    cases = [(5, 4, 2, 0), (12, 3, 2, 2), (40, 7, 4, 1), (9, 1, 3, 1), (3, 16, 0, 2), (64, 2, 5, 1), (2, 512, 0, 1),
             (3, 511, 1, 1)]
    for seq, (patterns, length, interval_log, interval) in enumerate(cases):
        lane = Lane(bench.rng, seq % NUM_PARTITIONS, patterns, length, interval_log, entry=seq + 10)
        plan, *marks = await bench.dump(lane, interval, ptr, seq, config)
        bench.check_dump(plan, lane, expect.DUMP_COMPLETE, marks)
        assert plan.words_taken == plan.count * length
        ptr = plan.next_ptr
        assert bench.value("o_ptr") == ptr
        assert bench.value("o_next_seq") == seq + 1
        assert bench.value("o_busy") == 0
        assert lane.held_cycles == 0, f"case {seq}: {lane.held_cycles} held cycles with a fast slave"
    assert bench.max_outstanding <= 4
    assert not bench.fault_cycles


@cocotb.test()
async def long_dump_rate(dut):
    """A dump of 2,048 words, launch-on-shift, keeps pace with a slave that takes a beat a
    cycle: no held cycle, four bursts at most."""
    config = config_of()
    bench = await start_bench(dut, "rate", **config)
    lane = Lane(bench.rng, 7, 40, 64, 5, los=True, gap=(6, 8))
    plan, *marks = await bench.dump(lane, 0, 0, 0, config)
    assert plan.words_taken == 2048
    bench.check_dump(plan, lane, expect.DUMP_COMPLETE, marks)
    assert lane.held_cycles == 0
    assert bench.max_outstanding <= 4


@cocotb.test()
async def truncation(dut):
    """The pattern limit cuts one dump, the end of the buffer clips the next, and the buffer is
    then full, also after DUMP_SIZE is lowered below the pointer. A pointer reset reuses the
    buffer, and a reset in the cycle of a start is seen by that start's decision."""
    config = config_of(size=1024, limit=3)
    bench = await start_bench(dut, "truncation", **config)
    lane = Lane(bench.rng, 2, 20, 5, 3)
    plan, *marks = await bench.dump(lane, 1, 0, 0, config)
    assert plan.count == 3 and plan.truncated
    bench.check_dump(plan, lane, expect.DUMP_TRUNCATED, marks)
    ptr = plan.next_ptr

    config = config_of(size=1024, limit=1 << 20)
    bench.configure(**config)
    lane = Lane(bench.rng, 3, 30, 9, 4)
    plan, *marks = await bench.dump(lane, 0, ptr, 1, config)
    assert plan.capacity < plan.words_covered and plan.next_ptr == 1024
    bench.check_dump(plan, lane, expect.DUMP_TRUNCATED, marks)
    assert bench.value("o_ptr") == 1024

    lane = Lane(bench.rng, 4, 8, 4, 2)
    plan, *marks = await bench.dump(lane, 1, 1024, 2, config)
    assert plan.full
    bench.check_dump(plan, lane, expect.DUMP_TRUNCATED, marks)
    assert bench.value("o_ptr") == 1024 and bench.value("o_next_seq") == 3
    assert not (bench.value("o_pending") >> 4) & 1

    # DUMP_SIZE lowered below DUMP_PTR: still full
    config = config_of(size=512)
    bench.configure(**config)
    lane = Lane(bench.rng, 5, 8, 4, 2)
    plan, *marks = await bench.dump(lane, 0, 1024, 3, config)
    assert plan.full
    bench.check_dump(plan, lane, expect.DUMP_TRUNCATED, marks)
    assert bench.value("o_ptr") == 1024

    config = config_of(size=1024)
    bench.configure(**config)
    bench.pulse("i_ptr_reset", 1)
    await bench.cycles(2)
    assert bench.value("o_ptr") == 0
    lane = Lane(bench.rng, 4, 8, 4, 2)
    plan, *marks = await bench.dump(lane, 1, 0, 4, config)
    bench.check_dump(plan, lane, expect.DUMP_COMPLETE, marks)

    # a pointer reset in the cycle of the start is seen by the decision
    lane = Lane(bench.rng, 6, 8, 4, 2)
    bench.arm(6, 0)
    await bench.cycles(2)
    plan = lane.plan(config, 0, 0, 5)
    bench.fill_slot(plan)
    aw_mark, w_mark = len(bench.aw), len(bench.w)
    bench.pulse("i_start_valid", 1 << 6, (("i_start", lane.start_word()), ("i_ptr_reset", 1)))
    bench.lanes[6] = lane
    lane.begin(bench.cycle + 1)
    await bench.until(lambda: lane.done and not bench.value("o_pending") and bench.cycle > lane.stop_cycle,
                      message="end of the dump")
    bench.check_dump(plan, lane, expect.DUMP_COMPLETE, (aw_mark, w_mark, 0))
    assert bench.value("o_ptr") == plan.next_ptr


@cocotb.test()
async def refusals(dut):
    """A dump due while another runs is busy, an arm in the cycle of the start counts, a start
    without the arm, the dump flag or the second run takes none, and DUMP_SIZE 0 takes none."""
    config = config_of()
    bench = await start_bench(dut, "refusals", **config)
    first = Lane(bench.rng, 1, 40, 6, 5)
    plan, *marks = await bench.dump(first, 0, 0, 0, config, stop_check=False)
    first_plan = plan
    assert bench.value("o_busy") == 1 and bench.value("o_pending") == 1 << 1
    second = Lane(bench.rng, 9, 10, 2, 2)
    bench.arm(9, 0)
    await bench.cycles(2)
    bench.start(second)
    await bench.cycles(2)
    assert bench.result(9) == (expect.DUMP_BUSY, 0)
    assert bench.value("o_pending") >> 9 & 1 == 0
    await bench.until(lambda: first.done and not bench.value("o_pending"), message="end of the first dump")
    bench.check_dump(plan, first, expect.DUMP_COMPLETE, marks)
    assert bench.value("o_next_seq") == 1

    # no arm, no dump flag, first run: none, and no sequence number taken
    for arm, dump, run in ((False, 1, 1), (True, 0, 1), (True, 1, 0)):
        lane = Lane(bench.rng, 5, 4, 2, 1)
        if arm:
            bench.arm(5, 1)
            await bench.cycles(2)
        bench.start(lane, run=run, dump=dump)
        await bench.cycles(2)
        assert bench.result(5) == (expect.DUMP_NONE, 0)
        assert bench.value("o_busy") == 0 and bench.value("o_pending") == 0
        await bench.until(lambda: lane.done, message="end of the run")
        await bench.cycles(4)
    assert bench.value("o_next_seq") == 1

    # an arm in the cycle of the start counts for it
    lane = Lane(bench.rng, 7, 8, 2, 2)
    plan = lane.plan(config, first_plan.next_ptr, 1, 1)
    bench.fill_slot(plan)
    aw_mark, w_mark = len(bench.aw), len(bench.w)
    bench.pulse("i_start_valid", 1 << 7, (("i_start", lane.start_word()), ("i_arm_valid", 1), ("i_arm_partition", 7),
                                          ("i_arm_interval", 1)))
    bench.lanes[7] = lane
    lane.begin(bench.cycle + 1)
    await bench.until(lambda: lane.done and not bench.value("o_pending") and bench.cycle > lane.stop_cycle,
                      message="end of the dump")
    bench.check_dump(plan, lane, expect.DUMP_COMPLETE, (aw_mark, w_mark, 0))
    assert bench.value("o_next_seq") == 2

    # an arm is cleared by the next start of its partition
    bench.arm(5, 1)
    await bench.cycles(2)
    lane = Lane(bench.rng, 5, 4, 2, 1)
    bench.start(lane, run=0)
    await bench.until(lambda: lane.done, message="end of the run")
    lane = Lane(bench.rng, 5, 4, 2, 1)
    bench.start(lane, run=1)
    await bench.cycles(2)
    assert bench.result(5) == (expect.DUMP_NONE, 0) and bench.value("o_busy") == 0

    # DUMP_SIZE 0
    config = config_of(size=0)
    bench.configure(**config)
    await bench.until(lambda: lane.done, message="end of the run")
    lane = Lane(bench.rng, 6, 4, 2, 1)
    bursts_before = len(bench.aw)
    bench.arm(6, 0)
    await bench.cycles(2)
    bench.start(lane)
    await bench.cycles(2)
    assert bench.result(6) == (expect.DUMP_NONE, 0) and bench.value("o_busy") == 0
    assert bench.value("o_next_seq") == 2
    await bench.until(lambda: lane.done, message="end of the run")
    assert len(bench.aw) == bursts_before


@cocotb.test()
async def bus_errors(dut):
    """An error response on the second data burst ends the dump with bus error: no burst is
    addressed after it, the final header is still written, and the fault is raised. An error on
    the open header stops the dump before any data."""
    config = config_of()
    bench = await start_bench(dut, "errors", **config)
    lane = Lane(bench.rng, 0, 40, 8, 5)
    plan = lane.plan(config, 0, 0, 0)
    bench.ram.error_addresses = {plan.address + expect.HEADER_SLOT + 128}
    plan, *marks = await bench.dump(lane, 0, 0, 0, config)
    words = len(bench.w[marks[1] + 4:-4]) // 2
    assert words % 8 == 0 and 16 <= words < plan.words_taken
    status, _ = bench.result(0)
    assert status == expect.DUMP_BUS_ERROR
    final = bench.ram.read_qwords(plan.address, 4)
    assert final == plan.header(expect.DUMP_BUS_ERROR, words)
    data = bench.ram.read_qwords(plan.address + expect.HEADER_SLOT, 2 * words)
    dumped = lane.delivered[plan.first * lane.chain_length:]
    for index in range(words):
        if 8 <= index < 16:
            continue
        assert data[2 * index] | data[2 * index + 1] << 64 == dumped[index], f"word {index}"
    assert len(bench.fault_cycles) == 1
    assert bench.value("o_busy") == 0

    ptr = plan.next_ptr
    lane = Lane(bench.rng, 3, 12, 4, 3)
    plan = lane.plan(config, ptr, 1, 1)
    bench.ram.error_addresses = {plan.address}
    plan, *marks = await bench.dump(lane, 1, ptr, 1, config)
    bursts = [(address, length) for _, address, length in bench.aw[marks[0]:]]
    assert bursts == [(plan.address, 3), (plan.address, 3)]
    assert bench.result(3) == (expect.DUMP_BUS_ERROR, 1)
    assert bench.ram.read_qwords(plan.address, 4) == plan.header(expect.DUMP_BUS_ERROR, 0)
    assert len(bench.fault_cycles) == 2


@cocotb.test()
async def slave_wait_timeout(dut):
    """Responses stop: the wait expires after DUMP_TIMEOUT cycles, the dump ends at once with
    incomplete and an open header, the unit is hung and refuses the next dump, the session end
    wait gives up after DUMP_TIMEOUT cycles, and the late responses clear the hung state."""
    config = config_of(timeout=40)
    bench = await start_bench(dut, "slave wait", **config)
    lane = Lane(bench.rng, 4, 40, 8, 5)
    plan = lane.plan(config, 0, 0, 0)
    bench.ram.b_channel.pause = True
    plan, *marks = await bench.dump(lane, 0, 0, 0, config, stop_check=False)
    await bench.until(lambda: bench.value("o_hung"), message="hung state")
    await bench.cycles(1)
    assert bench.result(4) == (expect.DUMP_INCOMPLETE, 0)
    assert bench.value("o_pending") == 0 and bench.value("o_busy") == 1
    assert len(bench.fault_cycles) == 1
    assert bench.fault_cycles[0] - bench.aw[0][0] >= 40
    hung_cycle = bench.cycle

    # a dump due now is refused with hung
    other = Lane(bench.rng, 8, 6, 2, 1)
    bench.arm(8, 0)
    await bench.cycles(2)
    bench.start(other)
    await bench.cycles(2)
    assert bench.result(8) == (expect.DUMP_HUNG, 0)

    # the session end waits DUMP_TIMEOUT cycles and no more
    bench.end_request = 1
    await bench.cycles(2)
    assert bench.value("o_end_clear") == 0
    await bench.until(lambda: bench.value("o_end_clear"), limit=60, message="end clear")
    assert bench.end_wait >= 40
    assert not bench.end_clear_errors
    bench.end_request = 0

    await bench.until(lambda: lane.done and bench.cycle > lane.stop_cycle, message="end of the run")
    await bench.cycles(50)
    assert bench.value("o_hung") == 1 and bench.cycle - hung_cycle > 50
    bench.ram.b_channel.pause = False
    await bench.until(lambda: not bench.value("o_hung"), message="end of the hung state")
    assert bench.value("o_busy") == 0
    assert bench.ram.read_qwords(plan.address, 4) == plan.header(expect.HEADER_OPEN, 0)
    bursts = [(address, length) for _, address, length in bench.aw[marks[0]:]]
    assert bursts == [(plan.address, 3)]
    assert len(bench.fault_cycles) == 1

    # the unit takes the next dump
    lane = Lane(bench.rng, 8, 6, 2, 1)
    plan, *marks = await bench.dump(lane, 0, plan.next_ptr, 1, config)
    bench.check_dump(plan, lane, expect.DUMP_COMPLETE, marks)


@cocotb.test()
async def hold_timeout(dut):
    """A slave that takes a beat every sixteenth cycle fills the FIFO, so the sequencer is held. The
    hold expires after DUMP_TIMEOUT held cycles, the sequencer runs on, and the dump ends with
    the words it took and status incomplete."""
    config = config_of(timeout=24)
    bench = await start_bench(dut, "hold", **config)
    bench.ram.w_channel.set_pause_generator(_every(16))
    lane = Lane(bench.rng, 11, 40, 8, 5, los=True)
    plan, *marks = await bench.dump(lane, 0, 0, 0, config)
    assert lane.held_cycles > 0
    assert lane.longest_hold == 25, f"longest hold {lane.longest_hold}"
    assert len(bench.fault_cycles) == 1
    sent = len(bench.w[marks[1] + 4:-4]) // 2
    assert 32 <= sent < plan.words_taken
    bench.check_dump(plan, lane, expect.DUMP_INCOMPLETE, marks, words_written=sent)


def _every(period):
    while True:
        for index in range(period):
            yield index != 0


@cocotb.test()
async def run_stop(dut):
    """The run ends in the middle of the dump: the words taken so far are written and the status
    is incomplete. A run that ends before F takes no word at all."""
    config = config_of()
    bench = await start_bench(dut, "stop", **config)
    lane = Lane(bench.rng, 13, 40, 6, 4, stop_word=16 * 6 + 29)
    plan, *marks = await bench.dump(lane, 1, 0, 0, config)
    taken = len(lane.delivered) - 16 * 6
    assert taken == 30
    bench.check_dump(plan, lane, expect.DUMP_INCOMPLETE, marks, words_written=taken)

    lane = Lane(bench.rng, 13, 40, 6, 4, stop_word=10)
    plan, *marks = await bench.dump(lane, 2, plan.next_ptr, 1, config)
    bench.check_dump(plan, lane, expect.DUMP_INCOMPLETE, marks, words_written=0)
    assert not bench.fault_cycles


@cocotb.test()
async def session_end_wait(dut):
    """The session end request sees o_end_clear low exactly while a burst is outstanding."""
    config = config_of()
    bench = await start_bench(dut, "end wait", **config)
    bench.backpressure(b=0.5)
    bench.end_request = 1
    await bench.cycles(4)
    assert bench.value("o_end_clear") == 1
    lane = Lane(bench.rng, 15, 20, 8, 4)
    plan, *marks = await bench.dump(lane, 1, 0, 0, config)
    bench.check_dump(plan, lane, expect.DUMP_COMPLETE, marks)
    assert not bench.end_clear_errors, f"o_end_clear wrong in cycles {bench.end_clear_errors[:8]}"
    assert bench.value("o_end_clear") == 1


@cocotb.test()
async def random_backpressure(dut):
    """Random dumps under random pauses on the address, data and response channels."""
    config = config_of(size=1 << 20)
    bench = await start_bench(dut, "backpressure", **config)
    bench.backpressure(aw=0.5, w=0.4, b=0.6)
    ptr = 0
    for seq in range(12):
        length = bench.rng.choice((1, 2, 3, 8, 17, 64))
        interval_log = bench.rng.randint(0, 5)
        while (length << interval_log) < 8:
            interval_log += 1
        patterns = bench.rng.randint(1, 3 * (1 << interval_log))
        interval = bench.rng.randint(0, (patterns - 1) >> interval_log)
        limit = bench.rng.choice((1 << 20, bench.rng.randint(0, 1 << interval_log)))
        config = config_of(size=1 << 20, limit=limit)
        bench.configure(**config)
        lane = Lane(bench.rng, bench.rng.randrange(NUM_PARTITIONS), patterns, length, interval_log,
                    entry=bench.rng.randrange(128), los=bench.rng.random() < 0.5)
        plan, *marks = await bench.dump(lane, interval, ptr, seq, config)
        bench.check_dump(plan, lane, expect.DUMP_TRUNCATED if plan.truncated else expect.DUMP_COMPLETE, marks)
        ptr = plan.next_ptr
    assert bench.max_outstanding <= 4
    assert not bench.fault_cycles


@cocotb.test()
async def zero_timeout(dut):
    """With DUMP_TIMEOUT 0 the first cycle that waits for the response of the open header ends
    the dump, and the session end never waits."""
    config = config_of(timeout=0)
    bench = await start_bench(dut, "zero", **config)
    bench.end_request = 1
    lane = Lane(bench.rng, 6, 20, 4, 3)
    plan, *marks = await bench.dump(lane, 1, 0, 0, config, stop_check=False)
    await bench.until(lambda: bench.value("o_hung") or not bench.value("o_busy"), message="end of the dump")
    await bench.cycles(1)
    assert bench.result(6) == (expect.DUMP_INCOMPLETE, 0)
    assert len(bench.fault_cycles) == 1
    await bench.until(lambda: not bench.value("o_busy"), message="end of the hung state")
    await bench.until(lambda: lane.done and bench.cycle > lane.stop_cycle, message="end of the run")
    bursts = [(address, length) for _, address, length in bench.aw[marks[0]:]]
    assert bursts == [(plan.address, 3)]
    assert bench.ram.read_qwords(plan.address, 4) == plan.header(expect.HEADER_OPEN, 0)
    assert bench.value("o_end_clear") == 1
    assert lane.held_cycles == 0


@cocotb.test()
async def sequence_wrap(dut):
    """The sequence number counts every dump taken, the full-buffer ones included, modulo 256,
    and the result carries its bits 4:0."""
    config = config_of(size=128)
    bench = await start_bench(dut, "wrap", **config)
    lane = Lane(bench.rng, 0, 8, 2, 2)
    plan, *marks = await bench.dump(lane, 1, 0, 0, config)
    assert plan.capacity == 0 and plan.truncated
    bench.check_dump(plan, lane, expect.DUMP_TRUNCATED, marks, words_written=0)
    for seq in range(1, 260):
        partition = seq % NUM_PARTITIONS
        lane = Lane(bench.rng, partition, 1, 8, 0)
        bench.arm(partition, 0)
        await bench.cycles(1)
        bench.start(lane)
        await bench.cycles(2)
        assert bench.result(partition) == (expect.DUMP_TRUNCATED, seq % 32)
        assert bench.value("o_next_seq") == (seq + 1) % 256
        assert bench.value("o_busy") == 0 and bench.value("o_pending") == 0
    assert bench.value("o_ptr") == 128
    assert len(bench.aw) == 2


@cocotb.test()
async def slow_slave_holds(dut):
    """A slave that takes a beat every fifth cycle, with launch-on-shift patterns of two shifts:
    the sequencer is held again and again, often between a strobe and the launch right behind
    it, and the dump still completes with every word."""
    config = config_of()
    bench = await start_bench(dut, "slow", **config)
    bench.ram.w_channel.set_pause_generator(_every(5))
    lane = Lane(bench.rng, 12, 300, 2, 8, los=True, gap=(6, 9))
    plan, *marks = await bench.dump(lane, 0, 0, 0, config)
    bench.check_dump(plan, lane, expect.DUMP_COMPLETE, marks)
    assert lane.held_cycles > 100
    assert lane.longest_hold <= config["timeout"] + 1
    assert not bench.fault_cycles
