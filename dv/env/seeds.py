from dataclasses import dataclass

from model import image, lbist
from model import records as rec

from .scenario import MODEL_CACHE, LbistEntry, Scenario

SEED_DEPTH = rec.SEED_DEPTH
MAX_SEED_PERIOD_LOG = rec.MAX_SEED_PERIOD_LOG
MIN_SEED_SHIFTS = rec.MIN_SEED_SHIFTS


def random_seeds(rng, count):
    """Nonzero 64-bit seeds for a seed table."""
    return [rng.getrandbits(64) or 1 for _ in range(count)]


@dataclass
class SeededLbistEntry(LbistEntry):
    """An LBIST entry with top-up patterns from the seed table. patterns is N, and
    total_patterns is T = N + S * P."""

    seed_base: int = 0
    seed_count: int = 0
    seed_period_log: int = 0

    @property
    def period(self):
        return 1 << self.seed_period_log

    @property
    def total_patterns(self):
        return self.patterns + self.seed_count * self.period

    @property
    def intervals(self):
        return -(-self.total_patterns >> self.interval_log)

    def desc(self):
        return rec.COMMON_LAYOUT.pack(super().desc(), seed_base=self.seed_base, seed_count=self.seed_count,
                                      seed_period_log=self.seed_period_log)

    def seed_table(self, scenario):
        return tuple(getattr(scenario, "seed_table", ()))

    def used_seeds(self, scenario):
        table = self.seed_table(scenario)
        return tuple(table[self.seed_base : self.seed_base + self.seed_count])

    def test(self, scenario):
        return lbist.LbistTest.from_desc(
            self.desc(),
            scenario.xmasks.get(self.partition, 0),
            [word for _, word in sorted(scenario.ranges.items())],
            scenario.procedures,
            seed_table=list(self.seed_table(scenario)),
        )

    def procedures(self, scenario):
        test = self.test(scenario)
        return [test.procedure(pattern) for pattern in range(self.total_patterns)]

    def reloads(self, scenario):
        """Shift index of every reload and the seed it loads."""
        first = self.patterns * self.length
        step = self.period * self.length
        return {first + step * number: seed for number, seed in enumerate(self.used_seeds(scenario))}

    # the seed table is not in the descriptor, so it joins the cache keys
    def _key(self, name, scenario, faulty):
        test = self.test(scenario)
        faults = (tuple(self.faults), tuple(self.transitions)) if faulty else ()
        return (name, self.desc(), self.capture_seed, faults, test.xmask, tuple(test.range_masks),
                test.capture_table, self.used_seeds(scenario))

    def signatures(self, scenario):
        key = self._key("seeded signatures", scenario, False)
        if key not in MODEL_CACHE:
            MODEL_CACHE[key] = tuple(lbist.signatures_for(self.partition_model(faulty=False), self.test(scenario)))
        return list(MODEL_CACHE[key])

    def outcome(self, scenario):
        key = self._key("seeded outcome", scenario, True)
        if key not in MODEL_CACHE:
            MODEL_CACHE[key] = lbist.lbist_outcome(self.partition_model(), self.test(scenario),
                                                   self.signatures(scenario))
        return MODEL_CACHE[key]

    def faulty_run(self, scenario):
        """The model's run on the faulty partition against the stored signatures."""
        return lbist.run_lbist(self.partition_model(), self.test(scenario), expected=self.signatures(scenario))


class SeedScenario(Scenario):
    """A Scenario whose image carries a seed table after the records."""

    def __init__(self, build=rec.DEFAULT_BUILD, seeds=(), **header):
        super().__init__(build, **header)
        self.seed_table = list(seeds)

    def image(self, records=None):
        head = dict(self.header)
        head.setdefault("seed_count", len(self.seed_table))
        records = self.records() if records is None else records
        return image.build_image(head, records, seed_blocks=image.seed_blocks(self.seed_table))


def draw_seed_fields(rng, length, table_size, patterns_limit=8):
    """Seed base, seed count and patterns-per-seed log of a legal reseeded test on a chain of
    the given length, with at most patterns_limit top-up patterns, or None when the table is
    empty."""
    if not table_size:
        return None
    logs = [log for log in range(MAX_SEED_PERIOD_LOG + 1)
            if length << log >= MIN_SEED_SHIFTS and 1 << log <= patterns_limit]
    if not logs:
        return None
    period_log = rng.choice(logs)
    count = rng.randint(1, max(1, min(table_size, patterns_limit >> period_log)))
    base = rng.randint(0, table_size - count)
    return base, count, period_log


def seeded_copy(entry, **fields):
    """A SeededLbistEntry with the fields of an LbistEntry."""
    values = {name: getattr(entry, name) for name in LbistEntry.__dataclass_fields__}
    values.update(fields)
    return SeededLbistEntry(**values)

