import math
import random

from cocotb.clock import Clock
from cocotb.triggers import Event, First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from model import trim

# Counted clocks for trace and lock tests whose cases do not depend on the count size. The
# oscillator runs at about 160 MHz at a trim target of 400 and the PLL observation clock at
# 50 MHz, against about 400 MHz and 250 MHz by default, because every clock edge costs a full
# evaluation of the model.
SMALL_COUNT_OSCILLATOR = dict(base=240.0, coarse_step=10.0, fine_step=6.0, temp_step=6.0)
SMALL_COUNT_PLL_PERIOD_PS = 20_000


def small_counts(bench):
    """Slow both counted clocks of a bench to the small-count rates. Called before power_on."""
    bench.osc.model = trim.Oscillator(**SMALL_COUNT_OSCILLATOR)
    bench.pll_obs_period_ps = SMALL_COUNT_PLL_PERIOD_PS


class Pll:
    """PLL lock after o_pll_req and the clock-select acknowledge. Modes: normal, chatter
    (lock toggles before it settles), never (no lock), lose_after_select (lock falls right
    after the clock-select acknowledge rises)."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.mode = "normal"
        self.lock_delay = (100, 300)
        self.chatter_pulses = 4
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
            for _ in range(self.chatter_pulses):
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
        self.unmeasured_period = None

    def period_of(self, coarse, fine, temp):
        counts = max(1.0, self.model.ideal(coarse, fine, temp))
        return max(400, int(round(self.window * trim.REF_PERIOD_PS / counts)))

    def expected_count(self, coarse, fine, temp):
        assert not self.unmeasured_period, "a count expected from an oscillator at its unmeasured period"
        return self.window * trim.REF_PERIOD_PS / self.period_of(coarse, fine, temp)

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
        period = self.unmeasured_period or self.period_of(coarse, fine, temp)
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


class NoisyOscillator(Oscillator):
    """i_osc_clk following model(coarse, fine, temp) counts per window, with phase noise that
    moves a window count by up to +-noise, and seeded phase steps (outliers) at a given rate
    per window. The clock is retuned only at its own falling edges, so the edge times are
    known exactly and any window count can be recomputed from the segment list."""

    def __init__(self, bench, model, window, noise=3, outlier_rate=0.0, outlier_span=(30, 80), seed=1, signal="i_osc_clk"):
        super().__init__(bench)
        self.signal = getattr(bench.dut, signal)
        self.follow_codes = signal == "i_osc_clk"
        self.planned = []
        self.model = model
        self.window = window
        self.noise = noise
        self.outlier_rate = outlier_rate
        self.outlier_span = outlier_span
        self.segment_ps = (400_000, 800_000)
        self.burst_ps = 250_000
        self.rng = random.Random(seed)
        self.on_codes = None
        self.segments = []
        self.bursts = []
        self.changes = []
        self._changed = Event()
        self._cycles = 0
        self._phase = 0.0
        self._slip = 0
        self._next_burst = None

    def frequency(self, coarse, fine, temp):
        """Cycles per ps."""
        return max(1.0, self.model.ideal(coarse, fine, temp)) / (self.window * trim.REF_PERIOD_PS)

    def start(self):
        self.codes = (0, 64, 8)
        self._plan_burst(0)
        if self.follow_codes:
            self.bench.start_task(self._watch())
        self.bench.start_task(self._drive())

    def step_at(self, time, step):
        """A phase step of step cycles (an outlier) starting at time (ps)."""
        self.planned.append((time, step))
        self.planned.sort()

    def _plan_burst(self, now):
        if self.outlier_rate:
            mean = self.window * trim.REF_PERIOD_PS / self.outlier_rate
            self._next_burst = now + self.rng.expovariate(1.0 / mean)

    async def _watch(self):
        dut = self.dut
        while True:
            await First(ValueChange(dut.o_trim_coarse), ValueChange(dut.o_trim_fine), ValueChange(dut.o_trim_temp))
            try:
                codes = self._read_codes()
            except ValueError:
                continue
            now = int(get_sim_time("ps"))
            self.history.append((self.bench.cycle, codes))
            self.changes.append((now, codes))
            if self.on_codes is not None:
                self.on_codes(now, codes)
            self.codes = codes
            self._changed.set()

    async def _drive(self):
        codes = self.codes
        while True:
            now = int(get_sim_time("ps"))
            frequency = self.frequency(*codes)
            duration = self.rng.uniform(*self.segment_ps)
            step = None
            if self.planned and self.planned[0][0] <= now:
                step = self.planned.pop(0)[1]
            elif self.planned:
                duration = min(duration, max(self.planned[0][0] - now, 1_000))
            if step is None and self._next_burst is not None and now >= self._next_burst:
                low, high = self.outlier_span
                step = self.rng.choice((-1, 1)) * self.rng.randint(low, high)
                self._plan_burst(now + self.burst_ps)
            if step is not None:
                duration = self.burst_ps
                step = max(step, 4 - int(frequency * duration))
                self._slip += step
                self.bursts.append((now, duration, step))
            error = self.rng.uniform(-self.noise / 2, self.noise / 2)
            cycles = max(1, round(self._phase + frequency * duration + self._slip + error - self._cycles))
            period = max(2, round(duration / cycles))
            self._start_segment(now, period, cycles)

            self._changed.clear()
            await First(Timer(cycles * period, "ps"), self._changed.wait())
            elapsed = int(get_sim_time("ps")) - now
            if elapsed < cycles * period:
                # retune at the end of the period in flight
                done = math.ceil(elapsed / period)
                if done * period > elapsed:
                    await Timer(done * period - elapsed, "ps")
                self.segments[-1] = (now, period, self.segments[-1][2], done)
                cycles = done
            self._cycles += cycles
            self._phase += frequency * cycles * period
            codes = self.codes

    def _start_segment(self, now, period, cycles):
        if self.clock is not None:
            self.clock.stop()
        self.period = period
        self.segments.append((now, period, self._cycles, cycles))
        self.clock = Clock(self.signal, period, unit="ps", period_high=period // 2, impl="gpi")
        self.clock.start(start_high=False)

    def edges(self, time):
        """Rising edges of the clock up to and including time (ps)."""
        low, high = 0, len(self.segments)
        while high - low > 1:
            middle = (low + high) // 2
            if self.segments[middle][0] <= time:
                low = middle
            else:
                high = middle
        start, period, before, cycles = self.segments[low]
        if time < start:
            return before
        first = start + period - period // 2
        if time < first:
            return before
        return before + min(cycles, (time - first) // period + 1)

    def count(self, start, end):
        return self.edges(end) - self.edges(start)

    def ideal_count(self, coarse, fine, temp):
        return self.model.ideal(coarse, fine, temp)
