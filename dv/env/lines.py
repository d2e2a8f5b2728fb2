from cocotb.triggers import ValueChange

LINES = ("o_global_rst_req", "o_irq", "o_fault_rec", "o_fault_unrec", "o_pll_req", "o_clk_sel_req")


class LineMonitor:
    """Every change of the level outputs, as (cycle, value)."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.changes = {name: [] for name in LINES}

    def start(self):
        for name in LINES:
            self.bench.start_task(self._watch(name))

    async def _watch(self, name):
        signal = getattr(self.dut, name)
        while True:
            await ValueChange(signal)
            self.changes[name].append((self.bench.cycle, int(signal.value)))

    def level(self, name):
        return int(getattr(self.dut, name).value)

    def pulses(self, name, since=0):
        """(start, width) of every high pulse that began at or after a cycle."""
        result = []
        start = None
        for cycle, value in self.changes[name]:
            if value and start is None:
                start = cycle
            elif not value and start is not None:
                if start >= since:
                    result.append((start, cycle - start))
                start = None
        if start is not None and start >= since:
            result.append((start, None))
        return result

    def clear(self):
        for name in LINES:
            self.changes[name] = []
