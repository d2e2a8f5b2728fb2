from dataclasses import dataclass

from model import dump, image, lbist
from model import records as rec

from .scenario import MODEL_CACHE
from .seeds import SeededLbistEntry, SeedScenario

DUMP_FAULT = 1 << rec.FAULT_DUMP


@dataclass
class DumpEntry(SeededLbistEntry):
    """An LBIST entry with the dump flag, which needs the retry flag."""

    retry: bool = True
    dump: bool = True

    def desc(self):
        return rec.COMMON_LAYOUT.pack(super().desc(), dump=int(self.dump))

    def runs(self, scenario, start=None, first_activity=None):
        """Run 1 and the retry in the model, each with its raw words (lbist.retry_runs). Run 1
        starts from the partition model start, or from the partition's own state without it, and
        first_activity is the (strobes, captures) of run 1 at the ports that the retry starts
        after. Only runs from the partition's own state are cached."""
        if start is not None or first_activity is not None:
            model = self.partition_model() if start is None else start
            return lbist.retry_runs(model, self.test(scenario), self.signatures(scenario), first_activity)
        key = self._key("dump runs", scenario, True)
        if key not in MODEL_CACHE:
            MODEL_CACHE[key] = lbist.retry_runs(self.partition_model(), self.test(scenario), self.signatures(scenario))
        return MODEL_CACHE[key]

    def good_responses(self, scenario):
        """Raw words of every response of the fault-free partition."""
        key = self._key("good raw", scenario, False)
        if key not in MODEL_CACHE:
            MODEL_CACHE[key] = lbist.raw_responses(self.partition_model(faulty=False), self.test(scenario))
        return MODEL_CACHE[key]


class DumpScenario(SeedScenario):
    """A scenario whose image can hold a dump buffer record, given as a dict of
    image.dump_buffer_record arguments (base, size, limit, timeout, index, count, reserved)."""

    def __init__(self, build=rec.DEFAULT_BUILD, seeds=(), dump_buffer=None, **header):
        super().__init__(build, seeds, **header)
        self.dump_buffer = dump_buffer

    def table_records(self):
        units = super().table_records()
        if self.dump_buffer is not None:
            units.append(image.dump_buffer_record(**self.dump_buffer))
        return units

    def dump_config(self):
        """DUMP_BASE, DUMP_SIZE, DUMP_LIMIT and DUMP_TIMEOUT after boot."""
        return dict(self.boot().dump)


@dataclass
class DumpExpectation:
    """What the model predicts for one dump entry: its record, the dump status and, for a
    dump taken, its plan, the words it covers and the memory image after it. The record is
    that of an off-line session (online 0)."""

    index: int
    entry: DumpEntry
    record: rec.ResultRecord
    status: int
    plan: dump.DumpPlan = None
    words: list = None
    good: list = None

    @property
    def taken(self):
        return self.plan is not None

    def image(self):
        if self.plan is None:
            return {}
        return self.plan.image(self.words, self.status)

    def failing_words(self):
        """(word index, chains that differ from the fault-free response) of the covered words."""
        return [(index, word ^ want) for index, (word, want) in enumerate(zip(self.words, self.good)) if word != want]


def record_of(index, entry, run, runs, status, dump_status, seq):
    detail = rec.pack_lbist_detail(run.misr, run.interval, *dump.record_dump_fields(dump_status, seq))
    cause = rec.CAUSE_NONE if run.passed else rec.CAUSE_MISMATCH
    return rec.ResultRecord(index, rec.KIND_LBIST, entry.partition, status, runs, cause, 0, detail)


def predict(index, entry, scenario, unit, slave_timeout=False, bus_error=False, incomplete=False, words_sent=None,
            start=None, first_activity=None):
    """Record and dump of an entry whose dump run starts with the unit in its present state
    (dump.DumpUnit, changed in place). The flags name ends that the test provokes; words_sent
    is then the words the test expects in memory. An error response to the final header is a
    bus error whose header stays open in memory (memory_problems(..., header=dump.HEADER_OPEN)).
    start and first_activity go to DumpEntry.runs. A test whose first launch-on-shift pattern
    sees a transition fault needs the chain content that earlier runs left as start, and run
    1's activity at the ports, so it is predicted after the session."""
    first, second = entry.runs(scenario, start, first_activity)
    if first.passed:
        return DumpExpectation(index, entry, record_of(index, entry, first, 1, rec.STATUS_PASS, dump.DUMP_NONE, 0),
                               dump.DUMP_NONE)
    if not entry.retry:
        return DumpExpectation(index, entry, record_of(index, entry, first, 1, rec.STATUS_FAIL, dump.DUMP_NONE, 0),
                               dump.DUMP_NONE)
    status = rec.STATUS_RETRIED if second.passed else rec.STATUS_FAIL
    if not dump.dump_due(entry.dump, entry.retry, rec.DONE_FAIL, rec.CAUSE_MISMATCH):
        return DumpExpectation(index, entry, record_of(index, entry, second, 2, status, dump.DUMP_NONE, 0),
                               dump.DUMP_NONE)
    refused, plan = unit.start(entry.test(scenario), first.interval, index)
    if plan is None:
        return DumpExpectation(index, entry, record_of(index, entry, second, 2, status, refused, 0), refused)
    raw = {pattern: words for pattern, words in enumerate(second.raw)}
    covered = dump.dump_words(raw, plan.first, plan.count)[: plan.words_taken]
    good = dump.dump_words(entry.good_responses(scenario), plan.first, plan.count)[: plan.words_taken]
    short = len(covered) < plan.words_taken
    final = plan.status(slave_timeout, bus_error, incomplete or short)
    if words_sent is not None:
        covered = covered[:words_sent]
        good = good[:words_sent]
    unit.end(hung=slave_timeout)
    return DumpExpectation(index, entry, record_of(index, entry, second, 2, status, final, plan.seq), final, plan,
                           covered, good)


# checks against the bench
def memory_problems(bench, expectation, open_header=False, header=None, words=None):
    """The region in the slave's memory against the model: every header field and every word
    bit for bit. open_header expects the header never rewritten and leaves the words
    unchecked. header is the status the header in memory shows otherwise (the dump status
    unless given, dump.HEADER_OPEN after an error response to the final header), and words
    says whether the words are checked."""
    plan = expectation.plan
    if plan is None or plan.full:
        return []
    name = f"dump {plan.seq} at {plan.address:#x}"
    read = bench.axi_write.read
    problems = []
    if open_header:
        header = dump.HEADER_OPEN
    status = expectation.status if header is None else header
    want = dump.parse_header(plan.header(status, len(expectation.words)))
    seen = dump.read_header(read, plan.address)
    for field, value in want.items():
        if seen[field] != value:
            problems.append(f"{name}: header {field} {seen[field]:#x}, model {value:#x}")
    if words is None:
        words = not open_header
    if not words:
        return problems
    stored = dump.read_words(read, plan.word_address(0), len(expectation.words))
    for index, (word, model) in enumerate(zip(stored, expectation.words)):
        if word != model:
            pattern, position = divmod(index, plan.length)
            problems.append(f"{name}: word {index} (pattern {plan.first + pattern}, word {position}) {word:#034x}, "
                            f"model {model:#034x}, chains {word ^ model:#x}")
            if len(problems) > 20:
                break
    return problems


def burst_problems(bench, expectation, bursts=None, final=True, since=0):
    """The bursts of a dump against its plan: addresses, lengths and order, the header beats,
    the data beats, no data burst addressed before the open header was answered, and the final
    header addressed only once every data burst was answered. Without bursts, those addressed
    into the region from cycle since on are taken from the log."""
    plan = expectation.plan
    if plan is None:
        return []
    name = f"dump {plan.seq} at {plan.address:#x}"
    slave = bench.axi_write
    if bursts is None:
        region = range(plan.address, plan.address + max(plan.region_length, 1))
        bursts = [burst for burst in slave.since(since) if burst.address in region]
    want = plan.bursts(len(expectation.words), final)
    seen = [(burst.address, burst.length) for burst in bursts]
    problems = []
    if seen != want:
        problems.append(f"{name}: bursts {[(hex(a), n) for a, n in seen]}, model {[(hex(a), n) for a, n in want]}")
        return problems
    if not bursts:
        return problems
    opening = bursts[0]
    if opening.data != plan.header():
        problems.append(f"{name}: open header beats {[hex(b) for b in opening.data]}, "
                        f"model {[hex(b) for b in plan.header()]}")
    data = [beat for burst in bursts[1 : len(bursts) - int(final)] for beat in burst.data]
    words = [data[2 * i] | data[2 * i + 1] << 64 for i in range(len(data) // 2)]
    if words != expectation.words[: len(words)]:
        problems.append(f"{name}: data beats differ from the model's words")
    for burst in bursts[1:]:
        if opening.b_cycle is None or burst.aw_cycle <= opening.b_cycle:
            problems.append(f"{name}: burst {burst.number} addressed at cycle {burst.aw_cycle}, before the open "
                            f"header was answered ({opening.b_cycle})")
    if final and len(bursts) > 1:
        closing = bursts[-1]
        final_beats = plan.header(expectation.status, len(expectation.words))
        if closing.data != final_beats:
            problems.append(f"{name}: final header beats {[hex(b) for b in closing.data]}, "
                            f"model {[hex(b) for b in final_beats]}")
        answers = [burst.b_cycle for burst in bursts[:-1]]
        if None in answers or closing.aw_cycle <= max(answers):
            problems.append(f"{name}: final header addressed at cycle {closing.aw_cycle} before every data "
                            f"burst was answered {answers}")
    for burst in bursts:
        if burst.resp is None or burst.b_cycle is None:
            problems.append(f"{name}: burst {burst.number} at {burst.address:#x} never answered")
    return problems


async def dump_registers(bench):
    """DUMP_* registers by name, DUMP_STATUS unpacked."""
    apb = bench.apb
    values = {
        "base": await apb.read(rec.REG_DUMP_BASE),
        "size": await apb.read(rec.REG_DUMP_SIZE),
        "limit": await apb.read(rec.REG_DUMP_LIMIT),
        "timeout": await apb.read(rec.REG_DUMP_TIMEOUT),
        "ptr": await apb.read(rec.REG_DUMP_PTR),
    }
    values.update(rec.DUMP_STATUS_LAYOUT.unpack(await apb.read(rec.REG_DUMP_STATUS)))
    return values


async def register_problems(bench, unit):
    """DUMP_PTR and DUMP_STATUS against a dump.DumpUnit, with the configuration it holds."""
    seen = await dump_registers(bench)
    want = dict(unit.config)
    want.update(ptr=unit.ptr, **rec.DUMP_STATUS_LAYOUT.unpack(unit.status_register()))
    return [f"dump register {name} {seen[name]:#x}, model {value:#x}" for name, value in want.items()
            if seen[name] != value]


def run_spans(bench, entry, scenario):
    """(first, end) indexes in bench.scan.words of every run of an entry. A run starts where the
    scan-in words start the test's stream from the record seed and lasts while they follow it,
    so a run that stops early ends where the next run or another test begins, or at the end
    of the log."""
    words = bench.scan.words[entry.partition] or []
    test = entry.test(scenario)
    stream = lbist.scan_in_stream(test.seed, (test.total_patterns + 1) * test.length, reloads=test.reload_shifts())
    spans = []
    index = 0
    while index < len(words):
        if words[index][1] != stream[0]:
            index += 1
            continue
        end = index + 1
        while end < len(words) and end - index < len(stream) and words[end][1] == stream[end - index]:
            end += 1
        spans.append((index, end))
        index = end
    return spans


def run_starts(bench, entry, scenario):
    """Index in bench.scan.words of the first shift of every run of an entry."""
    return [first for first, _ in run_spans(bench, entry, scenario)]


def held_overheads(bench, entry, scenario, run=-1):
    """Per-pattern overheads (ScanBank.pattern_overheads) of one run of a launch-on-capture
    entry whose words were recorded, each as (overhead, strobes, procedure)."""
    starts = run_starts(bench, entry, scenario)
    if not starts:
        return []
    shifts = bench.scan.shift_cycles[entry.partition]
    since = shifts[starts[run]]
    following = starts[starts.index(starts[run]) + 1 :]
    count = None
    if following:
        until = shifts[following[0]]
        count = sum(1 for cycle in bench.scan.captures[entry.partition] if since <= cycle < until)
    return bench.scan.pattern_overheads(entry.partition, since, count)


def port_responses(bench, entry, scenario, run=-1):
    """Raw responses of one run as the partition's ports carried them, {pattern: [words]},
    from the words that bench.scan.record_words keeps. Every response holds L words but the
    last one of a run that stopped in mid unload, which holds the words shifted out before
    the stop. The partition's words must be recorded from before the run."""
    spans = run_spans(bench, entry, scenario)
    if not spans:
        return {}
    begin, end = spans[run]
    words = bench.scan.words[entry.partition]
    length = entry.length
    responses = {}
    for position in range(begin + length, end):
        pattern = (position - begin - length) // length
        responses.setdefault(pattern, []).append(words[position][2])
    return responses


def port_word_problems(bench, expectation, scenario):
    """The words in memory against the scan-out words the partition's ports carried in the
    dumping run, the last run of the entry in the log, independent of the model's partition.
    A dump never holds a word that its run did not shift out, so the log must cover every
    word in memory, also when the run stopped early."""
    plan = expectation.plan
    if plan is None or plan.full:
        return []
    seen = port_responses(bench, expectation.entry, scenario)
    want = dump.dump_words(seen, plan.first, plan.count)[: len(expectation.words)]
    words = dump.read_words(bench.axi_write.read, plan.word_address(0), len(expectation.words))
    if len(want) < len(words):
        spans = run_spans(bench, expectation.entry, scenario)
        return [f"dump {plan.seq}: the port log holds {len(want)} of the {len(words)} words of the dumping run "
                f"(runs found at log spans {spans})"]
    wrong = [index for index, (word, port) in enumerate(zip(words, want)) if word != port]
    if wrong:
        first = wrong[0]
        return [f"dump {plan.seq}: words {wrong[:8]} in memory differ from the sampled scan-out words (word {first} "
                f"{words[first]:#034x}, port {want[first]:#034x})"]
    return []


def walk(bench, base, end):
    """Headers of the regions in the slave's memory, as dump.walk_buffer gives them."""
    return dump.walk_buffer(bench.axi_write.read, base, end)


def walk_problems(bench, unit, expectations):
    """The buffer walked from DUMP_BASE to DUMP_PTR names the taken dumps in order, each with its
    final header."""
    base = unit.config["base"]
    regions = walk(bench, base, unit.ptr)
    plans = [item for item in expectations if item.plan is not None and not item.plan.full]
    problems = []
    if [offset for offset, _ in regions] != [item.plan.ptr for item in plans]:
        problems.append(f"buffer walk finds regions at {[hex(offset) for offset, _ in regions]}, model "
                        f"{[hex(item.plan.ptr) for item in plans]}")
    for (offset, fields), item in zip(regions, plans):
        want = dump.parse_header(item.plan.header(item.status, len(item.words)))
        if fields != want:
            problems.append(f"region at {offset:#x}: header {fields}, model {want}")
    return problems


def session_end_problems(bench, since=0):
    """The session-done interrupt and the global reset request rise only after the last
    write response of the session."""
    last = bench.axi_write.last_response()
    problems = []
    if last is None or last < since:
        return problems
    for name in ("o_global_rst_req", "o_irq"):
        rises = [cycle for cycle, value in bench.lines.changes[name] if value and cycle >= since]
        if rises and rises[0] <= last:
            problems.append(f"{name} rose at cycle {rises[0]}, not after the last write response at cycle {last}")
    return problems


def dump_sources(expectations):
    """FAULT_STATUS bits that the dumps raise: the scan dump source for a bus error or an
    expired timeout. A run-end incomplete dump raises nothing, so a test that provokes an
    expiry adds the source itself."""
    return DUMP_FAULT if any(item.status == dump.DUMP_BUS_ERROR for item in expectations) else 0

