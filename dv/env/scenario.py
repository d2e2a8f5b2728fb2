from dataclasses import dataclass, field

from model import bira, image, lbist, march, trim
from model import records as rec


def record_status(first_status, retry, second_status=None):
    """Status and runs of a record from the slot results of its runs."""
    if first_status == rec.DONE_PASS:
        return rec.STATUS_PASS, 1
    if not retry:
        return rec.STATUS_FAIL, 1
    if second_status == rec.DONE_PASS:
        return rec.STATUS_RETRIED, 2
    return rec.STATUS_FAIL, 2


def osc_detail_check(count, count_name, source, fields):
    """Check of a trace record's detail: the count within 1.5 of the count that source gives,
    and the codes and window count exactly as fields."""

    def check(record):
        detail = record.detail_fields()
        problems = []
        if abs(detail["count"] - count) > 1.5:
            problems.append(f"{count_name} {detail['count']}, {source} gives {count:.1f}")
        seen = (detail["coarse"], detail["fine"], detail["temp"], detail["windows"])
        if seen != fields:
            problems.append(f"codes and windows {seen}, expected {fields}")
        if record.detail >> 44:
            problems.append("detail bits above the window count are set")
        return problems

    return ("detail",), check


# Partition models and signatures depend only on the entry, and tests that repeat a schedule
# would otherwise build them again, so both are kept for the whole simulation.
MODEL_CACHE = {}


@dataclass
class LbistEntry:
    partition: int
    seed: int = 0x9E37_79B9_7F4A_7C15
    patterns: int = 24
    length: int = 8
    interval_log: int = 3
    sig_base: int = 0
    capture_first: int = 0
    capture_count: int = 0
    at_speed: bool = False
    retry: bool = False
    weight: int = 1
    watchdog: int = 64
    offline: bool = True
    online: bool = False
    faults: tuple = ()
    transitions: tuple = ()
    capture_seed: int = None
    kind = rec.KIND_LBIST

    @property
    def target(self):
        return self.partition

    def desc(self):
        return rec.pack_desc(
            rec.KIND_LBIST,
            target=self.partition,
            offline=int(self.offline),
            online=int(self.online),
            retry=int(self.retry),
            weight=self.weight,
            watchdog=self.watchdog,
            seed=self.seed,
            patterns=self.patterns,
            chain_length=self.length,
            interval_log=self.interval_log,
            sig_base=self.sig_base,
            at_speed=int(self.at_speed),
            capture_first=self.capture_first,
            capture_count=self.capture_count,
        )

    def test(self, scenario):
        return lbist.LbistTest.from_desc(
            self.desc(),
            scenario.xmasks.get(self.partition, 0),
            [word for _, word in sorted(scenario.ranges.items())],
            scenario.procedures,
        )

    def procedures(self, scenario):
        """Capture procedure of every pattern."""
        return [self.test(scenario).procedure(pattern) for pattern in range(self.patterns)]

    def partition_model(self, faulty=True):
        seed = self.capture_seed if self.capture_seed is not None else self.partition + 1
        faults = tuple(self.faults) if faulty else ()
        transitions = tuple(self.transitions) if faulty else ()
        key = ("partition", self.length, seed, faults, transitions)
        if key not in MODEL_CACHE:
            model = lbist.Partition(self.length, seed=seed)
            for chain, flop, value in faults:
                model.inject(chain, flop, value)
            for chain, flop, rising in transitions:
                model.inject_transition(chain, flop, rising)
            MODEL_CACHE[key] = model
        return MODEL_CACHE[key].copy()

    def signatures(self, scenario):
        test = self.test(scenario)
        key = ("signatures", self.desc(), self.capture_seed, test.xmask, tuple(test.range_masks), test.capture_table)
        if key not in MODEL_CACHE:
            MODEL_CACHE[key] = tuple(lbist.signatures_for(self.partition_model(faulty=False), test))
        return list(MODEL_CACHE[key])

    def records(self, scenario):
        return image.signature_records(self.sig_base, self.signatures(scenario))

    def configure(self, bench):
        bench.scan.configure(self.partition, self.partition_model(), at_speed=self.at_speed)

    def outcome(self, scenario):
        """(status, cause, detail) of one run in the model."""
        test = self.test(scenario)
        key = ("outcome", self.desc(), self.capture_seed, tuple(self.faults), tuple(self.transitions), test.xmask,
               tuple(test.range_masks), test.capture_table)
        if key not in MODEL_CACHE:
            MODEL_CACHE[key] = lbist.lbist_outcome(self.partition_model(), test, self.signatures(scenario))
        return MODEL_CACHE[key]

    def expect(self, entry, scenario):
        status, cause, detail = self.outcome(scenario)
        status, runs = record_status(status, self.retry, status)
        return rec.ResultRecord(entry, rec.KIND_LBIST, self.partition, status, runs, cause, 0, detail)


@dataclass
class MbistEntry:
    group: int
    first_macro: int = 0
    last_macro: int = 1
    address_bits: int = 6
    column_bits: int = 2
    fast_row: bool = False
    background: int = rec.BG_SOLID
    data_width: int = rec.MEM_DATA_WIDTH
    latency: int = 1
    repair: bool = False
    retry: bool = False
    builtin: bool = True
    elements: tuple = march.MARCH_C_MINUS
    program_start: int = 0
    weight: int = 1
    watchdog: int = 64
    offline: bool = True
    online: bool = False
    faults: dict = field(default_factory=dict)
    memory_seed: int = None
    kind = rec.KIND_MBIST

    @property
    def target(self):
        return self.group

    @property
    def seed(self):
        return self.memory_seed if self.memory_seed is not None else 100 + self.group

    def march_test(self):
        return march.MarchTest(
            first_macro=self.first_macro,
            last_macro=self.last_macro,
            address_bits=self.address_bits,
            column_bits=self.column_bits,
            fast_row=self.fast_row,
            background=self.background,
            data_width=self.data_width,
            elements=march.MARCH_C_MINUS if self.builtin else tuple(self.elements),
            read_latency=self.latency,
            repair_enable=self.repair,
            builtin=self.builtin,
        )

    def desc(self):
        return self.march_test().desc(
            self.group,
            None if self.builtin else self.program_start,
            offline=int(self.offline),
            online=int(self.online),
            retry=int(self.retry),
            weight=self.weight,
            watchdog=self.watchdog,
        )

    def program(self):
        return march.encode_program(self.elements)

    def records(self, scenario):
        if self.builtin:
            return []
        return image.microcode_records(self.program_start, self.program())

    def configure(self, bench):
        bench.memory.configure(self.group, self.address_bits, self.column_bits, self.latency, self.faults, self.seed,
                               self.data_width)

    @property
    def classes(self):
        return rec.group_classes(self.group)

    def macros(self, repairs, factories=None):
        """Macros of every position as the bench builds them, each of its class, with the repair
        words loaded from fuse. A macro named in factories is built by its factory, as
        FactoryMemoryBank builds it."""
        factories = factories or {}
        return march.build_macros(
            self.march_test(),
            self.classes,
            seed=self.seed,
            faults=self.faults,
            repairs=repairs,
            group=self.group,
            factories={number: factory for (group, number), factory in factories.items() if group == self.group},
        )

    def outcome(self, scenario, build, factories=None):
        microcode = {}
        for index, word in enumerate(self.program()):
            microcode[self.program_start + index] = word
        test = march.MarchTest.from_desc(self.desc(), microcode)
        repairs = bira.load_fuses(scenario.fuse_words).repairs if build.repair_en else {}
        return march.mbist_test(
            self.macros(repairs, factories),
            test,
            retry=self.retry,
            repair_built=build.repair_en,
            program_fuses=scenario.fuse_program,
            group=self.group,
            classes=self.classes,
        )

    def expect(self, entry, scenario, build=rec.DEFAULT_BUILD):
        result = self.outcome(scenario, build)
        return rec.ResultRecord(
            entry, rec.KIND_MBIST, self.group, result["status"], result["runs"], result["cause"], 0, result["detail"]
        )


@dataclass
class TrimEntry:
    target_count: int = 1000
    window: int = 256
    reciprocal: int = 2048
    tolerance: int = 6
    weight: int = 1
    watchdog: int = 256
    offline: bool = True
    online: bool = False
    retry: bool = False
    kind = rec.KIND_TRIM
    target = 0

    def desc(self):
        return rec.pack_desc(
            rec.KIND_TRIM,
            offline=int(self.offline),
            online=int(self.online),
            retry=int(self.retry),
            weight=self.weight,
            watchdog=self.watchdog,
            target_count=self.target_count,
            window=self.window,
            reciprocal=self.reciprocal,
            tolerance=self.tolerance,
        )

    def records(self, scenario):
        return []

    def configure(self, bench):
        bench.osc.window = self.window

    def prediction(self, oscillator, table, fuse_temp, offset=0):
        def count(coarse, fine, temp):
            return int(round(oscillator.expected_count(coarse, fine, temp))) + offset

        return trim.run_trim(count, self.target_count, self.reciprocal, self.tolerance, table, fuse_temp)

    def robust(self, oscillator, table, fuse_temp):
        """Whether a count error of up to two in every window leaves the codes unchanged."""
        base = self.prediction(oscillator, table, fuse_temp)
        for offset in (-2, -1, 1, 2):
            other = self.prediction(oscillator, table, fuse_temp, offset)
            if (other.passed, other.coarse, other.fine, other.temp) != (base.passed, base.coarse, base.fine, base.temp):
                return False
        return True

    def find_robust_target(self, oscillator, table, fuse_temp):
        """Moves the target up until the model trim is robust."""
        for _ in range(40):
            if self.robust(oscillator, table, fuse_temp):
                return
            self.target_count += 3
        raise AssertionError("no robust trim target found")

    def check(self, oscillator, table, fuse_temp):
        """The final median within two of the model's, and the codes and window count exactly."""
        prediction = self.prediction(oscillator, table, fuse_temp)

        def check(record):
            detail = record.detail_fields()
            problems = []
            if abs(detail["count"] - prediction.median) > 2:
                problems.append(f"final median {detail['count']}, model {prediction.median}")
            expected = (prediction.coarse, prediction.fine, prediction.temp, prediction.windows)
            seen = (detail["coarse"], detail["fine"], detail["temp"], detail["windows"])
            if seen != expected:
                problems.append(f"codes and windows {seen}, model {expected}")
            return problems

        return ("detail",), check

    def expect(self, entry, scenario, oscillator, fuse_codes):
        result = self.prediction(oscillator, scenario.trim_table, fuse_codes[2])
        status, runs = record_status(result.status(), self.retry, result.status())
        return rec.ResultRecord(entry, rec.KIND_TRIM, 0, status, runs, result.cause, 0, result.detail())


@dataclass
class TraceEntry:
    """Oscillator trace with limits wide enough to pass, on a noiseless oscillator. Its
    record is the trim codes in use, the PLL count of the clock ratio and 2 x samples
    windows, which is what the model's trace gives for these limits."""

    window: int = 256
    samples: int = 3
    osc_low: int = 0
    osc_high: int = 0xFFFFF
    pll_low: int = 0
    pll_high: int = 0xFFFFF
    weight: int = 1
    watchdog: int = 64
    offline: bool = True
    online: bool = False
    retry: bool = False
    kind = rec.KIND_TRACE
    target = 0

    def desc(self):
        return rec.pack_desc(
            rec.KIND_TRACE,
            offline=int(self.offline),
            online=int(self.online),
            retry=int(self.retry),
            weight=self.weight,
            watchdog=self.watchdog,
            window=self.window,
            samples=self.samples,
            osc_low=self.osc_low,
            osc_high=self.osc_high,
            pll_low=self.pll_low,
            pll_high=self.pll_high,
        )

    def records(self, scenario):
        return []

    def configure(self, bench):
        bench.osc.window = self.window

    def pll_count(self, pll_period_ps):
        return self.window * 10_000 / pll_period_ps

    def expect(self, entry, codes, pll_period_ps, runs=1):
        status = rec.STATUS_PASS if runs == 1 else rec.STATUS_RETRIED
        count = int(round(self.pll_count(pll_period_ps)))
        detail = rec.pack_osc_detail(*codes, count, 2 * self.samples)
        return rec.ResultRecord(entry, rec.KIND_TRACE, 0, status, runs, rec.CAUSE_NONE, 0, detail)

    def check(self, codes, pll_period_ps):
        """Fields compared loosely: the count may differ by one from the clock ratio."""
        fields = (*codes, 2 * self.samples)
        return osc_detail_check(self.pll_count(pll_period_ps), "trace count", "clock ratio", fields)


class Scenario:
    """A flash image with its schedule, tables and fuse words, and the records the model
    predicts for it."""

    def __init__(self, build=rec.DEFAULT_BUILD, **header):
        self.build = build
        self.header = dict(header)
        self.entries = []
        self.xmasks = {}
        self.ranges = {}
        self.trim_table = None
        self.capture_table = None
        self.fuse_words = []
        self.fuse_program = False
        self.fuse_codes = (4, 64, 8)

    def add(self, entry):
        self.entries.append(entry)
        return len(self.entries) - 1

    def share_faults(self):
        """Give every MBIST entry the faults of all MBIST entries of its group. The bench keeps one
        memory model per group, which each entry configures, so the entries of a group must test
        macros apart and share one geometry."""
        faults = {}
        for entry in self.entries:
            if entry.kind == rec.KIND_MBIST:
                faults.setdefault(entry.group, {}).update(entry.faults)
        for entry in self.entries:
            if entry.kind == rec.KIND_MBIST:
                entry.faults = dict(faults[entry.group])

    @property
    def procedures(self):
        """The capture table the tests use: the record's, or the reset table without one."""
        return tuple(self.capture_table) if self.capture_table is not None else rec.CAPTURE_TABLE_RESET

    @property
    def fuse_trim(self):
        coarse, fine, temp = self.fuse_codes
        return rec.TRIM_CODES_LAYOUT.pack(coarse=coarse, fine=fine, temp=temp)

    def table_records(self):
        units = []
        for entry in self.entries:
            units += entry.records(self)
        for partition, mask in sorted(self.xmasks.items()):
            units.append(image.xmask_record(partition, mask))
        indices = sorted(self.ranges)
        position = 0
        while position < len(indices):
            first = indices[position]
            words = [self.ranges[first]]
            position += 1
            while position < len(indices) and len(words) < 3 and indices[position] == first + len(words):
                words.append(self.ranges[indices[position]])
                position += 1
            units.append(image.range_record(first, words))
        if self.trim_table is not None:
            units.append(image.trim_table_record(self.trim_table))
        if self.capture_table is not None:
            units.append(image.capture_table_record(self.capture_table))
        return units

    def records(self):
        """Tables first, then the test records in schedule order."""
        return self.table_records() + [image.test_record(i, entry.desc()) for i, entry in enumerate(self.entries)]

    def image(self, records=None):
        return image.build_image(self.header, self.records() if records is None else records)

    def boot(self, data=None, **kwargs):
        return image.boot(self.image() if data is None else data, self.build, **kwargs)

    def configure(self, bench, data=None):
        for entry in self.entries:
            entry.configure(bench)
        bench.fuses.words = list(self.fuse_words)
        bench.flash.load(self.image() if data is None else data)

    def expected(self, bench):
        result = {}
        for index, entry in enumerate(self.entries):
            if not entry.offline:
                continue
            if entry.kind == rec.KIND_LBIST:
                result[index] = entry.expect(index, self)
            elif entry.kind == rec.KIND_MBIST:
                result[index] = entry.expect(index, self, self.build)
            elif entry.kind == rec.KIND_TRIM:
                result[index] = entry.expect(index, self, bench.osc, self.fuse_codes)
        return result
