from collections import Counter

from .ports import reader
from .scan import bits


class StrobeLog:
    """Strobes of every macro as the group ports show them: the cycle of the first strobe, the
    cycle of the last result (read data or search result, at the group's latency) and the
    number of strobes, a paired register file cycle counting two."""

    def __init__(self, bench):
        self.bench = bench
        self.select = reader(bench.dut.o_mem_sel)
        self.write = reader(bench.dut.o_mem_we)
        self.first = {}
        self.last_strobe = {}
        self.last_result = {}
        self.strobes = Counter()
        self.group_strobes = Counter()
        self.most_groups = 0
        memory = bench.memory
        sample = memory.sample

        # the bank's own sample runs after the log, so a read's latency is the one it uses
        def logged(s):
            if not s.in_reset and s.mem_en | s.mem_rd | s.mem_search:
                self._log(s)
            sample(s)

        memory.sample = logged

    def _log(self, s):
        select = self.select()
        write = self.write()
        latency = self.bench.memory.latency
        active = list(bits(s.mem_en | s.mem_rd | s.mem_search))
        self.most_groups = max(self.most_groups, len(active))
        for group in active:
            key = (group, (select >> (4 * group)) & 0xF)
            enable = s.mem_en >> group & 1
            read_port = s.mem_rd >> group & 1
            search = s.mem_search >> group & 1
            count = enable + read_port + search
            self.strobes[key] += count
            self.group_strobes[group] += count
            self.first.setdefault(key, s.cycle)
            self.last_strobe[key] = s.cycle
            if enable and not write >> group & 1 or read_port or search:
                self.last_result[key] = s.cycle + latency[group]

    def span(self, group, macro):
        """Cycles from the first strobe on a macro to its last result, both counted."""
        key = (group, macro)
        if key not in self.first or key not in self.last_result:
            return None
        return self.last_result[key] - self.first[key] + 1

    def tested(self, group):
        return sorted(macro for g, macro in self.first if g == group)

