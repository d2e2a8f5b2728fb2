import logging
import random
from dataclasses import dataclass, field

import cocotb

from env import offline
from env.bench import Bench
from env.corner_session import empty_offline, fault_sources, run_online, start, with_online
from env.scenario import LbistEntry, Scenario
from env.scoreboard import compare
from model import dump, lbist
from model import records as rec

CYCLE_NS = 2.5
BASE = 0x0001_0000
SIZE = 0x8000
TIMEOUT = 0x400
CONFIG = {"base": BASE, "size": SIZE, "limit": rec.MAX_DUMP_LIMIT, "timeout": TIMEOUT}
DUMP_FAULT = 1 << rec.FAULT_DUMP
LOCK_LOSS_FAULT = 1 << rec.FAULT_LOCK_LOSS
OKAY = 0
SLVERR = 2
log = logging.getLogger("cocotb.dump_faults")


# stimulus


def dump_scenario(config=None, **header):
    scenario = Scenario(rec.DEFAULT_BUILD, **header)
    scenario.dump_buffer = dict(CONFIG if config is None else config)
    return scenario


def dump_entry(scenario, partition, name, interval=0, length=8, patterns=16, interval_log=2, **fields):
    """A retried LBIST with the dump flag and a stuck-at fault that the model finds first in the
    given interval. Entries of one partition share its model in the bench, so a later entry of
    a partition keeps the fault of the first and only its seed is drawn."""
    rng = random.Random(f"{name} {partition}")
    fields.setdefault("sig_base", sum(-(-entry.patterns >> entry.interval_log) for entry in scenario.entries))
    entry = LbistEntry(partition, patterns=patterns, length=length, interval_log=interval_log, retry=True, dump=True,
                       **fields)
    shared = next((other for other in scenario.entries if other.partition == partition), None)
    if shared is not None:
        assert shared.length == length, "entries of one partition need one chain length"
    for _ in range(200):
        entry.seed = rng.getrandbits(64) | 1
        if shared is not None:
            entry.faults = shared.faults
        else:
            entry.faults = ((rng.randrange(rec.NUM_CHAINS), rng.randrange(length), rng.randrange(2)),)
        status, _, detail = entry.outcome(scenario)
        if status == rec.DONE_FAIL and rec.LBIST_DETAIL.get(detail, "interval") == interval:
            scenario.add(entry)
            return entry
    raise AssertionError(f"no stuck-at fault of partition {partition} fails first in interval {interval}")


class Expected:
    """Model view of one dumping entry: the interval both runs fail in, the raw words of that
    interval and the record without its dump fields."""

    def __init__(self, scenario, index):
        self.index = index
        self.entry = scenario.entries[index]
        self.test = self.entry.test(scenario)
        _, _, detail = self.entry.outcome(scenario)
        self.interval = rec.LBIST_DETAIL.get(detail, "interval")
        self.raw = lbist.raw_responses(self.entry.partition_model(), self.test,
                                       expected=self.entry.signatures(scenario))
        self.record = self.entry.expect(index, scenario)

    @property
    def partition(self):
        return self.entry.partition

    def start(self, unit):
        """The dump decision at the start of run 2: (status, plan) of dump.DumpUnit.start."""
        return unit.start(self.test, self.interval, self.index)

    def words(self, plan):
        return dump.dump_words(self.raw, plan.first, plan.count)

    def run_strobes(self):
        """Strobes of a launch-on-capture run that stops at its mismatch."""
        end = min((self.interval + 1) << self.test.interval_log, self.test.total_patterns)
        return (end + 1) * self.test.length

    def with_dump(self, status, seq=0, record=None):
        return dump.with_dump(self.record if record is None else record, status, seq)


def aborted(model, cause, runs=2):
    """Record of a dumping test whose run 2 was aborted: status from the cause, detail 0."""
    status = rec.STATUS_FAIL if cause == rec.CAUSE_LOCK_LOSS else rec.STATUS_TIMEOUT
    return rec.ResultRecord(model.index, rec.KIND_LBIST, model.partition, status, runs, cause, 0, 0)


# write traffic


@dataclass
class Burst:
    address: int
    beats: int
    aw: int
    w: list = field(default_factory=list)
    data: list = field(default_factory=list)
    last: list = field(default_factory=list)
    b: int = None
    resp: int = None


def traffic(bench, since=0):
    """The slave's bursts addressed from a cycle on, in address-handshake order."""
    return [Burst(entry.address, entry.beats, entry.aw_cycle, list(entry.w_cycles), list(entry.data),
                  list(entry.last), entry.b_cycle, entry.resp)
            for entry in bench.axi_write.bursts if entry.aw_cycle >= since]


def memory_reader(bench):
    return bench.axi_write.read


def protocol_problems(bursts):
    """At most four bursts outstanding, WLAST on the last beat only, every burst within 16
    beats and aligned to its own length."""
    problems = []
    events = sorted([(burst.aw, 1) for burst in bursts] + [(burst.b, -1) for burst in bursts if burst.b is not None])
    outstanding = 0
    for cycle, step in events:
        outstanding += step
        if outstanding > dump.MAX_OUTSTANDING:
            problems.append(f"{outstanding} bursts outstanding at cycle {cycle}")
            break
    for burst in bursts:
        span = 1 << (8 * burst.beats - 1).bit_length()
        if burst.beats > dump.BURST_BEATS or burst.address % span:
            problems.append(f"burst of {burst.beats} beats at {burst.address:#x}")
        if len(burst.w) == burst.beats and burst.last != [0] * (burst.beats - 1) + [1]:
            problems.append(f"burst at {burst.address:#x}: WLAST {burst.last}")
    return problems


def data_beats(burst):
    return burst.beats if burst.address % dump.HEADER_SLOT else 0


def words_sent(bursts):
    return sum(len(burst.w) for burst in bursts if burst.address % dump.HEADER_SLOT) // 2


def region_bursts(bursts, plan):
    end = plan.address + max(plan.region_length, dump.HEADER_SLOT)
    return [burst for burst in bursts if plan.address <= burst.address < end]


def region_problems(bursts, read, plan, words, status, sent=None, final=True, name="region"):
    """The bursts of one region against the dump plan, and the region in memory: the open
    header first, the data bursts of the words sent after its response, the final header after
    every data response, and memory holding the final header and those words."""
    problems = []
    mine = region_bursts(bursts, plan)
    sent = plan.words_taken if sent is None else sent
    shape = [(burst.address, burst.beats) for burst in mine]
    want = plan.bursts(sent, final)
    if shape != want:
        return [f"{name}: bursts {[(hex(a), n) for a, n in shape]}, model {[(hex(a), n) for a, n in want]}"]

    beats = {}
    for offset, word in enumerate(words[:sent]):
        beats[2 * offset] = word & ((1 << 64) - 1)
        beats[2 * offset + 1] = word >> 64
    for number, burst in enumerate(mine):
        if len(burst.w) != burst.beats:
            problems.append(f"{name}: burst at {burst.address:#x} sent {len(burst.w)} of {burst.beats} beats")
            continue
        if burst.address == plan.address:
            header = plan.header() if number == 0 else plan.header(status, sent)
            if burst.data != header:
                seen = dump.parse_header(burst.data)
                problems.append(f"{name}: header burst {number} {seen}, model {dump.parse_header(header)}")
            continue
        first = (burst.address - plan.address - dump.HEADER_SLOT) // dump.BEAT_BYTES
        for beat, value in enumerate(burst.data):
            if value != beats.get(first + beat):
                problems.append(f"{name}: data beat {first + beat} is {value:#018x}, model "
                                f"{beats.get(first + beat, 0):#018x}")
                break

    # order of the three phases
    opened = mine[0].b
    data = [burst for burst in mine[1:] if burst.address != plan.address]
    if data and (opened is None or data[0].aw <= opened):
        problems.append(f"{name}: data burst addressed at {data[0].aw}, open header answered at {opened}")
    if final:
        responses = [burst.b for burst in data]
        if None in responses or (responses and mine[-1].aw <= max(responses)):
            problems.append(f"{name}: final header addressed at {mine[-1].aw}, data answered at {responses}")

    # memory
    header = dump.read_beats(read, plan.address, dump.HEADER_BEATS)
    wanted = plan.header(status, sent) if final else plan.header()
    if header != wanted:
        problems.append(f"{name}: header in memory {dump.parse_header(header)}, model {dump.parse_header(wanted)}")
    stored = dump.read_words(read, plan.word_address(0), sent)
    if stored != list(words[:sent]):
        wrong = next(index for index, (a, b) in enumerate(zip(stored, words)) if a != b)
        problems.append(f"{name}: word {wrong} in memory {stored[wrong]:#034x}, model {words[wrong]:#034x}")
    return problems


def walk_problems(read, expected):
    """The buffer walked from header to header up to DUMP_PTR against a list of (offset,
    header beats, words) of the model."""
    problems = []
    end = expected[-1][0] + dump.parse_header(expected[-1][1])["length"] if expected else 0
    regions = dump.walk_buffer(read, BASE, end)
    seen = [(offset, fields) for offset, fields in regions]
    want = [(offset, dump.parse_header(beats)) for offset, beats, _ in expected]
    if [offset for offset, _ in seen] != [offset for offset, _ in want]:
        return [f"walk finds regions at {[offset for offset, _ in seen]}, model {[offset for offset, _ in want]}"]
    for (offset, fields), (_, model_fields), (_, _, words) in zip(seen, want, expected):
        if fields != model_fields:
            problems.append(f"region at {offset:#x}: header {fields}, model {model_fields}")
        if dump.region_words(read, BASE, offset, fields) != list(words[: fields["words_written"]]):
            problems.append(f"region at {offset:#x}: words differ from the model")
    return problems


async def register_problems(bench, unit):
    problems = []
    pointer = await bench.apb.read(rec.REG_DUMP_PTR)
    status = await bench.apb.read(rec.REG_DUMP_STATUS)
    if pointer != unit.ptr:
        problems.append(f"DUMP_PTR {pointer:#x}, model {unit.ptr:#x}")
    if status != unit.status_register():
        problems.append(f"DUMP_STATUS {rec.DUMP_STATUS_LAYOUT.unpack(status)}, model "
                        f"{rec.DUMP_STATUS_LAYOUT.unpack(unit.status_register())}")
    return problems


def dump_bench(dut, seed):
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    return bench


async def offline_session(bench, scenario, limit=100_000):
    await start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    return await offline.wait_idle(bench, limit)


def strobes_between(bench, partition, first, last):
    cycles = bench.scan.shift_cycles[partition]
    return cycles[first], cycles[last]


# AXI errors


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(burst=["data", "open_header"])
async def bus_error(dut, burst):
    """SLVERR on the second data burst, or on the open header. The bursts already addressed
    are sent in full, no burst follows except the final header with status bus error, and the
    scan dump fault is raised. An error on the open header leaves the region without data."""
    bench = dump_bench(dut, seed=101 + (burst == "data"))
    scenario = dump_scenario()
    dump_entry(scenario, 5, "bus error")
    model = Expected(scenario, 0)
    unit = dump.DumpUnit(CONFIG)
    _, plan = model.start(unit)
    words = model.words(plan)
    target = plan.address + (2 * dump.HEADER_SLOT if burst == "data" else 0)
    bench.axi_write.error_once(target)

    await offline_session(bench, scenario)
    unit.end()
    bursts = traffic(bench)
    read = memory_reader(bench)
    sent = words_sent(bursts)
    problems = protocol_problems(bursts)
    errors = [item for item in bursts if item.resp == SLVERR]
    if [item.address for item in errors] != [target]:
        problems.append(f"SLVERR answered to {[hex(item.address) for item in errors]}, only {target:#x} expected")
    else:
        late = [item for item in bursts if item.aw > errors[0].b and item.address != plan.address]
        if late:
            problems.append(f"bursts {[hex(item.address) for item in late]} addressed after the error at {errors[0].b}")
    if burst == "open_header" and sent:
        problems.append(f"{sent} words sent after an error on the open header")
    if burst == "data" and sent < 16:
        problems.append(f"{sent} words sent, the two bursts before the error hold 16")
    problems += region_problems(bursts, read, plan, words, dump.DUMP_BUS_ERROR, sent)
    expected = {0: model.with_dump(dump.DUMP_BUS_ERROR, plan.seq)}
    _, found = await offline.finish_session(bench, scenario, expected, extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    log.info("error on %s: %d words sent of %d", burst, sent, len(words))
    offline.conclude(bench, problems)


# slave that never answers


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(mode=["no_response", "no_address"])
async def slave_never_answers(dut, mode):
    """The slave takes the open header and never answers it, or never takes its address. The
    dump times out with status incomplete and the scan dump fault, the header is not rewritten,
    and the unit stays busy and hung. The next test of the partition fails its first run, and its
    retry gets status hung, takes no region and is not held. The session end waits DUMP_TIMEOUT
    cycles for the unanswered burst, and a DUMP_PTR write is refused while the unit is busy."""
    timeout = 200
    config = dict(CONFIG, timeout=timeout)
    bench = dump_bench(dut, seed=103 + (mode == "no_address"))
    scenario = dump_scenario(config)
    partition = 9
    dump_entry(scenario, partition, "hung first")
    dump_entry(scenario, partition, "hung second")
    first, second = Expected(scenario, 0), Expected(scenario, 1)
    unit = dump.DumpUnit(config)
    _, plan = first.start(unit)
    unit.end(hung=True)
    status, _ = second.start(unit)
    assert status == dump.DUMP_HUNG
    bench.axi_write.mode = mode

    await offline_session(bench, scenario)
    bursts = traffic(bench)
    read = memory_reader(bench)
    problems = protocol_problems(bursts)
    if mode == "no_response":
        problems += region_problems(bursts, read, plan, first.words(plan), dump.HEADER_OPEN, 0, final=False)
        if any(item.b is not None for item in bursts):
            problems.append("a response arrived from a slave that never answers")
    else:
        if bursts:
            problems.append(f"{len(bursts)} bursts taken by a slave that never takes an address")
        address = bench.dut.o_awaddr.value.to_unsigned()
        if not int(bench.dut.o_awvalid.value) or address != plan.address:
            problems.append(f"AWVALID {bench.dut.o_awvalid.value} at {address:#x}, the open header must stay addressed")

    # the second test is not held
    cycles = bench.scan.shift_cycles[partition]
    strobes = second.run_strobes()
    runs = [cycles[-2 * strobes : -strobes], cycles[-strobes:]]
    lengths = [run[-1] - run[0] for run in runs]
    if abs(lengths[1] - lengths[0]) > 8:
        problems.append(f"second test runs last {lengths} cycles, its retry was held")

    # the session end waits the dump timeout
    release = next(cycle for cycle, value in reversed(bench.part_rst_history) if value != 0)
    release = next((cycle for cycle, value in bench.part_rst_history if cycle > release and value == 0), None)
    wait = None if release is None else release - cycles[-1]
    if wait is None or not timeout <= wait <= timeout + 64:
        problems.append(f"partitions released {wait} cycles after the last strobe, DUMP_TIMEOUT is {timeout}")

    await bench.apb.write(rec.REG_DUMP_PTR, 0, error=True)
    expected = {0: first.with_dump(dump.DUMP_INCOMPLETE, plan.seq), 1: second.with_dump(dump.DUMP_HUNG)}
    _, found = await offline.finish_session(bench, scenario, expected, extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    log.info("%s: session end %s cycles after the last strobe", mode, wait)
    offline.conclude(bench, problems)


# SD-1


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def slow_slave_held_cycles(dut):
    """SD-1: a slave that takes one beat every eight cycles holds the dumping run so long that
    it lasts past its watchdog count, which held cycles do not reach. The record is the
    signature failure with its detail and a complete dump, not a timeout."""
    watchdog = 1
    bench = dump_bench(dut, seed=105)
    bench.scan.cap_delay = [(1, 2)] * rec.NUM_PARTITIONS
    scenario = dump_scenario()
    dump_entry(scenario, 7, "slow slave", length=8, patterns=32, interval_log=4, watchdog=watchdog)
    model = Expected(scenario, 0)
    unit = dump.DumpUnit(CONFIG)
    _, plan = model.start(unit)
    unit.end()
    bench.axi_write.beat_gap = 8

    await offline_session(bench, scenario)
    bursts = traffic(bench)
    problems = protocol_problems(bursts)
    problems += region_problems(bursts, memory_reader(bench), plan, model.words(plan), dump.DUMP_COMPLETE)
    strobes = model.run_strobes()
    cycles = bench.scan.shift_cycles[model.partition]
    if len(cycles) != 2 * strobes:
        problems.append(f"{len(cycles)} strobes, two runs to the mismatch give {2 * strobes}")
    else:
        bound = watchdog * rec.WDOG_UNIT_CYCLES
        first, second = cycles[strobes - 1] - cycles[0], cycles[-1] - cycles[strobes]
        log.info("run 1 %d cycles, dumping run 2 %d cycles, watchdog %d", first, second, bound)
        assert first + 100 < bound < second - 100, f"runs of {first} and {second} cycles do not bracket {bound}"

    expected = {0: model.with_dump(dump.DUMP_COMPLETE, plan.seq)}
    _, found = await offline.finish_session(bench, scenario, expected)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# lock loss


async def lock_loss_at(bench, partition, strobes, delay):
    """Drop the PLL lock `delay` cycles after the given strobe count of a partition."""
    await bench.until(lambda: bench.scan.shifts[partition] >= strobes, 60_000, f"strobe {strobes}")
    strobe = bench.scan.shift_cycles[partition][strobes - 1]
    await bench.cycles(max(0, strobe + delay - bench.cycle))
    bench.pll._set_lock(0)
    log.info("lock dropped at cycle %d, strobe %d at %d", bench.cycle, strobes, strobe)
    return bench.cycle


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def lock_loss_after_first_mismatch(dut):
    """SD-5: the PLL lock falls in the cycle after the mismatch of run 1 of an at-speed test.
    Run 1 keeps its mismatch, so the retry starts once the lock is qualified again and dumps the
    failing interval."""
    bench = dump_bench(dut, seed=107)
    scenario = dump_scenario()
    dump_entry(scenario, 4, "lock after mismatch", at_speed=True, capture_first=1)
    model = Expected(scenario, 0)
    unit = dump.DumpUnit(CONFIG)
    _, plan = model.start(unit)
    unit.end()

    await start(bench, scenario)
    # the compare sees the last word two cycles after its strobe, the lock one cycle after that
    # through the synchronizer
    dropped = cocotb.start_soon(lock_loss_at(bench, model.partition, model.run_strobes(), 1))
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    await dropped
    bursts = traffic(bench)
    problems = protocol_problems(bursts)
    problems += region_problems(bursts, memory_reader(bench), plan, model.words(plan), dump.DUMP_COMPLETE)
    expected = {0: model.with_dump(dump.DUMP_COMPLETE, plan.seq)}
    _, found = await offline.finish_session(bench, scenario, expected, extra_sources=LOCK_LOSS_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(when=["during_dump", "before_words"])
async def lock_loss_in_dumping_run(dut, when):
    """The PLL lock falls while the dump of run 2 drains after the run's mismatch, which keeps
    the verdict and a complete dump, or in mid run 2, which aborts the run before the dump has
    its words: the dump sends what it took, writes its final header with status incomplete, and
    the record carries the lock loss."""
    bench = dump_bench(dut, seed=109 + (when == "during_dump"))
    scenario = dump_scenario()
    dump_entry(scenario, 11, f"lock {when}", at_speed=True, capture_first=1)
    model = Expected(scenario, 0)
    unit = dump.DumpUnit(CONFIG)
    _, plan = model.start(unit)
    unit.end()
    words = model.words(plan)
    strobes = model.run_strobes()
    bench.axi_write.beat_gap = 6
    if when == "during_dump":
        dropped = cocotb.start_soon(lock_loss_at(bench, model.partition, 2 * strobes, 24))
    else:
        dropped = cocotb.start_soon(lock_loss_at(bench, model.partition, strobes + 2 * model.test.length + 3, 1))

    await start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    drop = await dropped
    bursts = traffic(bench)
    read = memory_reader(bench)
    problems = protocol_problems(bursts)
    if when == "during_dump":
        mine = region_bursts(bursts, plan)
        if not mine or mine[-1].aw <= drop:
            problems.append(f"final header addressed at {mine[-1].aw if mine else None}, before the lock fell at {drop}")
        problems += region_problems(bursts, read, plan, words, dump.DUMP_COMPLETE)
        expected = {0: model.with_dump(dump.DUMP_COMPLETE, plan.seq)}
    else:
        sent = words_sent(bursts)
        if not 0 < sent < len(words):
            problems.append(f"{sent} of {len(words)} words sent by a run aborted in mid dump")
        problems += region_problems(bursts, read, plan, words, dump.DUMP_INCOMPLETE, sent)
        expected = {0: model.with_dump(dump.DUMP_INCOMPLETE, plan.seq, aborted(model, rec.CAUSE_LOCK_LOSS))}
    _, found = await offline.finish_session(bench, scenario, expected, extra_sources=LOCK_LOSS_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# one dump at a time


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def second_failing_test_busy(dut):
    """A second test's retry starts while the first test's dump runs: its dump status is busy,
    it takes no region and no sequence number."""
    bench = dump_bench(dut, seed=111)
    scenario = dump_scenario()
    dump_entry(scenario, 1, "busy first", interval_log=2)
    dump_entry(scenario, 2, "busy second", interval_log=3)
    first, second = Expected(scenario, 0), Expected(scenario, 1)
    unit = dump.DumpUnit(CONFIG)
    _, plan = first.start(unit)
    status, _ = second.start(unit)
    assert status == dump.DUMP_BUSY
    unit.end()
    bench.axi_write.beat_gap = 8

    await offline_session(bench, scenario)
    bursts = traffic(bench)
    problems = protocol_problems(bursts)
    problems += region_problems(bursts, memory_reader(bench), plan, first.words(plan), dump.DUMP_COMPLETE)
    if len(region_bursts(bursts, plan)) != len(bursts):
        problems.append(f"{len(bursts)} bursts, the one region has {len(region_bursts(bursts, plan))}")
    mine = region_bursts(bursts, plan)
    retry = bench.scan.shift_cycles[second.partition][second.run_strobes()]
    if mine and not mine[0].aw < retry < (mine[-1].b or 0):
        log.warning("second retry's first strobe at %d, dump from %d to %s", retry, mine[0].aw, mine[-1].b)
        problems.append(f"the second retry started at {retry}, outside the dump ({mine[0].aw} to {mine[-1].b})")
    expected = {0: first.with_dump(dump.DUMP_COMPLETE, plan.seq), 1: second.with_dump(dump.DUMP_BUSY)}
    _, found = await offline.finish_session(bench, scenario, expected)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def sixteen_partitions_failing(dut):
    """Every partition fails with the dump flag, with failing intervals of 4, 8 and 16
    patterns so that the retries start apart. One dump runs at a time, each other retry is busy
    or dumps later, and the buffer walked from header to header holds the dumps in sequence
    order, each with the words of its own partition."""
    bench = dump_bench(dut, seed=113)
    scenario = dump_scenario()
    for partition in range(rec.NUM_PARTITIONS):
        log2 = 2 + partition % 3
        dump_entry(scenario, partition, "sixteen", length=2, patterns=1 << (log2 + 1), interval_log=log2)
    models = [Expected(scenario, index) for index in range(len(scenario.entries))]

    await offline_session(bench, scenario, limit=200_000)
    bursts = traffic(bench)
    read = memory_reader(bench)
    problems = protocol_problems(bursts)
    records = await bench.apb.drain()

    # dumps in sequence order, as the records name them
    unit = dump.DumpUnit(CONFIG)
    dumped = {}
    expected = {}
    for record in records:
        fields = rec.LBIST_DETAIL.unpack(record.detail)
        if fields["dump_status"] == dump.DUMP_COMPLETE:
            dumped[fields["dump_seq"]] = record.entry
    order = [dumped[seq] for seq in sorted(dumped)]
    if sorted(dumped) != list(range(len(dumped))) or not dumped:
        problems.append(f"dump sequence bits {sorted(dumped)}")
    regions = []
    for index in order:
        _, plan = models[index].start(unit)
        unit.end()
        words = models[index].words(plan)
        problems += region_problems(bursts, read, plan, words, dump.DUMP_COMPLETE, name=f"entry {index}")
        regions.append((plan, words))
    for index, model in enumerate(models):
        seq = order.index(index) if index in order else 0
        expected[index] = model.with_dump(dump.DUMP_COMPLETE if index in order else dump.DUMP_BUSY, seq)
    problems += compare(records, expected)
    problems += walk_problems(read, [(plan.ptr, plan.header(dump.DUMP_COMPLETE, len(words)), words)
                                     for plan, words in regions])

    # one at a time, and each busy retry started while a dump ran
    spans = [(region_bursts(bursts, plan)[0].aw, region_bursts(bursts, plan)[-1].b) for plan, _ in regions
             if region_bursts(bursts, plan)]
    for (_, end), (begin, _) in zip(spans, spans[1:]):
        if end is None or begin <= end:
            problems.append(f"dumps overlap: one ends at {end}, the next starts at {begin}")
    for index, model in enumerate(models):
        if index in order:
            continue
        retry = bench.scan.shift_cycles[model.partition][model.run_strobes()]
        if not any(begin - 16 <= retry <= (end or retry) + 16 for begin, end in spans):
            problems.append(f"entry {index}: busy, but its retry started at {retry} with no dump running")
    log.info("dumps in order of entries %s, busy %s", order, sorted(set(range(len(models))) - set(order)))

    sources = offline.record_sources(records)
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# core reset


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_during_dump(dut):
    """A core reset while data bursts are in flight resets the block and the slave together.
    DUMP_PTR and the sequence number return to 0, and the rerun session dumps again into the
    same region with sequence number 0."""
    bench = dump_bench(dut, seed=115)
    scenario = dump_scenario()
    dump_entry(scenario, 3, "core reset")
    model = Expected(scenario, 0)
    unit = dump.DumpUnit(CONFIG)
    _, plan = model.start(unit)
    unit.end()
    bench.axi_write.beat_gap = 6

    await start(bench, scenario)
    await bench.until(lambda: len([item for item in bench.axi_write.bursts if item.address != plan.address]) >= 2,
                      60_000, "two data bursts")
    await bench.core_reset(6)
    unit.cold_reset()
    since = bench.cycle
    problems = await register_problems(bench, unit)
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    _, plan = model.start(unit)
    unit.end()
    bursts = traffic(bench, since)
    problems += protocol_problems(bursts)
    problems += region_problems(bursts, memory_reader(bench), plan, model.words(plan), dump.DUMP_COMPLETE)
    expected = {0: model.with_dump(dump.DUMP_COMPLETE, plan.seq)}
    _, found = await offline.finish_session(bench, scenario, expected)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# SD-2


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def buffer_reused_after_error(dut):
    """SD-2: the off-line dump ends with a bus error, firmware resets DUMP_PTR to 0, and two
    on-line dumps overwrite the start of the old region. The buffer walked from header to
    header up to DUMP_PTR shows only the two new regions, in sequence."""
    bench = dump_bench(dut, seed=117)
    scenario = dump_scenario(quiesce_debounce=8, quiesce_timeout=4)
    dump_entry(scenario, 2, "reuse off-line", interval_log=3)
    dump_entry(scenario, 6, "reuse on-line 1", interval_log=1, offline=False, online=True)
    dump_entry(scenario, 6, "reuse on-line 2", interval_log=1, offline=False, online=True)
    models = [Expected(scenario, index) for index in range(3)]
    unit = dump.DumpUnit(CONFIG)
    _, old = models[0].start(unit)
    unit.end()
    bench.axi_write.error_once(old.address + 2 * dump.HEADER_SLOT)

    await start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    read = memory_reader(bench)
    bursts = traffic(bench)
    sent = words_sent(bursts)
    problems = protocol_problems(bursts)
    problems += region_problems(bursts, read, old, models[0].words(old), dump.DUMP_BUS_ERROR, sent, name="off-line")
    _, found = await offline.finish_session(bench, scenario, {0: models[0].with_dump(dump.DUMP_BUS_ERROR, old.seq)},
                                            extra_sources=DUMP_FAULT)
    problems += found
    problems += await register_problems(bench, unit)

    # register rules between the sessions
    for address, value in ((rec.REG_DUMP_PTR, 0x80), (rec.REG_DUMP_BASE, BASE | 0x40), (rec.REG_DUMP_SIZE, 0x10),
                           (rec.REG_DUMP_SIZE, (1 << 32) - BASE + 0x80), (rec.REG_DUMP_LIMIT, rec.MAX_DUMP_LIMIT + 1),
                           (rec.REG_DUMP_TIMEOUT, 1 << 16)):
        await bench.apb.write(address, value, error=True)
    problems += await register_problems(bench, unit)
    await bench.apb.write(rec.REG_DUMP_PTR, 0)
    assert unit.write_ptr(0)
    problems += await register_problems(bench, unit)

    since = bench.cycle
    await run_online(bench, 6, 100_000)
    plans = []
    for model in models[1:]:
        _, plan = model.start(unit)
        unit.end()
        plans.append(plan)
    bursts = traffic(bench, since)
    problems += protocol_problems(bursts)
    for number, (model, plan) in enumerate(zip(models[1:], plans)):
        problems += region_problems(bursts, read, plan, model.words(plan), dump.DUMP_COMPLETE, name=f"on-line {number}")
    problems += walk_problems(read, [(plan.ptr, plan.header(dump.DUMP_COMPLETE, plan.words_taken), model.words(plan))
                                     for model, plan in zip(models[1:], plans)])
    records = await bench.apb.drain()
    problems += compare(records, with_online({index: models[index].with_dump(dump.DUMP_COMPLETE, plan.seq)
                                              for index, plan in zip((1, 2), plans)}))
    sources = await fault_sources(bench)
    if sources != 1 << rec.FAULT_LBIST_FAIL:
        problems.append(f"FAULT_STATUS sources {sources:#x} after the on-line session, expected the LBIST fail only")
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)


# SD-4


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def session_end_after_last_response(dut):
    """SD-4: a lock loss aborts the dumping retry of an off-line test while data bursts wait
    for their responses. Session-done and the global reset request come only after the last
    write response in the slave's log."""
    partition = 13
    bench = dump_bench(dut, seed=119)
    scenario = dump_scenario(reset_policy=rec.POLICY_ALWAYS << (2 * partition))
    dump_entry(scenario, partition, "session end", at_speed=True, capture_first=1)
    model = Expected(scenario, 0)
    unit = dump.DumpUnit(CONFIG)
    _, plan = model.start(unit)
    unit.end()
    words = model.words(plan)
    bench.axi_write.response_delay = 120

    await start(bench, scenario)
    await offline.wait_boot(bench, 20_000)

    def waiting():
        return any(item.address != plan.address and item.b is None and len(item.w) == item.beats
                   for item in bench.axi_write.bursts)

    await bench.until(waiting, 60_000, "a data burst waiting for its response")
    drop = bench.cycle
    bench.pll._set_lock(0)
    await offline.wait_idle(bench, 100_000)
    bursts = traffic(bench)
    read = memory_reader(bench)
    sent = words_sent(bursts)
    problems = protocol_problems(bursts)
    problems += region_problems(bursts, read, plan, words, dump.DUMP_INCOMPLETE, sent)
    last = max((item.b for item in bursts if item.b is not None), default=None)
    if last is None or last <= drop:
        problems.append(f"last response at {last}, the lock fell at {drop}")
    done = [cycle for cycle, value in bench.lines.changes["o_irq"] if value]
    resets = bench.lines.pulses("o_global_rst_req")
    for name, cycle in (("session-done", done[0] if done else None), ("global reset", resets[0][0] if resets else None)):
        if cycle is None or last is None or not last < cycle <= last + 100:
            problems.append(f"{name} at {cycle}, last write response at {last}")
    log.info("lock fell at %d, last response %s, session-done %s, global reset %s", drop, last, done[:1], resets[:1])
    expected = {0: model.with_dump(dump.DUMP_INCOMPLETE, plan.seq, aborted(model, rec.CAUSE_LOCK_LOSS))}
    _, found = await offline.finish_session(bench, scenario, expected, extra_sources=LOCK_LOSS_FAULT)
    problems += found
    problems += await register_problems(bench, unit)
    offline.conclude(bench, problems)
