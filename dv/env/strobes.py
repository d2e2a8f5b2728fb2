from collections import Counter


class StrobeLog:
    """Strobes of every macro as the memory bank counted them: the cycle of the first strobe, the
    cycle of the last result (read data or search result, at the group's latency) and the
    number of strobes, a paired register file cycle counting two. The counts run from the
    bench's start, so the log must be made before the first strobe."""

    def __init__(self, bench):
        self.memory = bench.memory
        if self.memory.macro_first:
            raise RuntimeError("strobe log made after the first strobe, its counts would include earlier tests")

    @property
    def strobes(self):
        return self.memory.macro_strobes

    @property
    def group_strobes(self):
        counts = Counter()
        for (group, _), count in self.memory.macro_strobes.items():
            counts[group] += count
        return counts

    @property
    def most_groups(self):
        return self.memory.most_groups

    def span(self, group, macro):
        """Cycles from the first strobe on a macro to its last result, both counted."""
        key = (group, macro)
        first = self.memory.macro_first.get(key)
        last = self.memory.macro_last_result.get(key)
        if first is None or last is None:
            return None
        return last - first + 1

    def tested(self, group):
        return sorted(macro for g, macro in self.memory.macro_first if g == group)
