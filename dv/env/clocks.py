from cocotb.clock import Clock
from cocotb.triggers import First, RisingEdge, Timer, ValueChange

from model import trim

REF_PERIOD_PS = 10_000


class Pll:
    """PLL lock after o_pll_req and the clock-select acknowledge. Modes: normal, chatter
    (lock toggles before it settles), never (no lock), lose_after_select (lock falls right
    after the clock-select acknowledge rises)."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.mode = "normal"
        self.lock_delay = (100, 300)
        self.select_delay = (4, 16)
        self.lock = 0
        self.selected = False
        self.requests = []
        self.select_requests = []
        self.lock_changes = []
        self._lock_task = None
        self._select_task = None

    def start(self):
        self.bench.start_task(self._watch_request())
        self.bench.start_task(self._watch_select())

    def _set_lock(self, value):
        self.lock = value
        self.dut.i_pll_lock.value = value
        self.lock_changes.append((self.bench.cycle, value))

    async def _watch_request(self):
        dut = self.dut
        while True:
            await ValueChange(dut.o_pll_req)
            value = int(dut.o_pll_req.value)
            self.requests.append((self.bench.cycle, value))
            if self._lock_task is not None:
                self._lock_task.cancel()
                self._lock_task = None
            if value:
                self._lock_task = self.bench.start_task(self._acquire())
            elif self.lock:
                self._set_lock(0)

    async def _acquire(self):
        rng = self.bench.rng
        await self.bench.cycles(rng.randint(*self.lock_delay))
        if self.mode == "never":
            return
        if self.mode == "chatter":
            for _ in range(4):
                self._set_lock(1)
                await self.bench.cycles(rng.randint(20, 600))
                self._set_lock(0)
                await self.bench.cycles(rng.randint(1, 8))
        self._set_lock(1)

    async def _watch_select(self):
        dut = self.dut
        while True:
            await ValueChange(dut.o_clk_sel_req)
            value = int(dut.o_clk_sel_req.value)
            self.select_requests.append((self.bench.cycle, value))
            if self._select_task is not None:
                self._select_task.cancel()
            self._select_task = self.bench.start_task(self._acknowledge(value))

    async def _acknowledge(self, value):
        await self.bench.cycles(self.bench.rng.randint(*self.select_delay))
        self.dut.i_clk_sel_ack.value = value
        self.selected = bool(value)
        if value and self.mode == "lose_after_select":
            await RisingEdge(self.dut.i_clk)
            self._set_lock(0)


class Oscillator:
    """i_osc_clk at the frequency that gives model(coarse, fine, temp) counts in a window of
    `window` reference cycles, retuned whenever the trim outputs change, with seeded jitter."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.model = trim.Oscillator(base=640.0, coarse_step=24.0, fine_step=6.0, temp_step=6.0)
        self.window = 256
        self.jitter = 0.0
        self.jitter_interval_ns = 400
        self.clock = None
        self.codes = None
        self.period = None
        self.history = []

    def period_of(self, coarse, fine, temp):
        counts = max(1.0, self.model.ideal(coarse, fine, temp))
        return max(400, int(round(self.window * REF_PERIOD_PS / counts)))

    def expected_count(self, coarse, fine, temp):
        return self.window * REF_PERIOD_PS / self.period_of(coarse, fine, temp)

    def start(self):
        self._retune(0, 64, 8)
        self.bench.start_task(self._watch())
        self.bench.start_task(self._jitter())

    def _read_codes(self):
        dut = self.dut
        return (
            dut.o_trim_coarse.value.to_unsigned(),
            dut.o_trim_fine.value.to_unsigned(),
            dut.o_trim_temp.value.to_unsigned(),
        )

    def _retune(self, coarse, fine, temp, jitter=0.0):
        period = self.period_of(coarse, fine, temp)
        if jitter:
            period = max(400, int(round(period * (1 + jitter))))
        if period == self.period and self.clock is not None:
            return
        if self.clock is not None:
            self.clock.stop()
        self.period = period
        self.codes = (coarse, fine, temp)
        self.clock = Clock(self.dut.i_osc_clk, period, unit="ps", period_high=period // 2)
        self.clock.start(start_high=False)

    async def _watch(self):
        dut = self.dut
        while True:
            await First(ValueChange(dut.o_trim_coarse), ValueChange(dut.o_trim_fine), ValueChange(dut.o_trim_temp))
            codes = self._read_codes()
            self.history.append((self.bench.cycle, codes))
            self._retune(*codes)

    async def _jitter(self):
        rng = self.bench.rng
        while True:
            await Timer(self.jitter_interval_ns, "ns")
            if self.jitter and self.codes is not None:
                self._retune(*self.codes, jitter=rng.uniform(-self.jitter, self.jitter))
