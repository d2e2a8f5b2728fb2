import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge, ValueChange, with_timeout

from model import records as rec
from model import trace, trim

CORE_PERIOD_PS = 2_500
PLL_MHZ = 312.5
WINDOW = 256
FUSE_CODES = {"coarse": 9, "fine": 40, "temp": 6}
FUSE = (FUSE_CODES["coarse"], FUSE_CODES["fine"], FUSE_CODES["temp"])
PLL_COUNT = trim.window_count(PLL_MHZ, WINDOW)
RESULTS = Path(os.environ.get("OSC_RESULTS", "osc_results.txt"))


def codes_word(codes):
    return rec.TRIM_CODES_LAYOUT.pack(**codes)


def codes_tuple(word):
    codes = rec.TRIM_CODES_LAYOUT.unpack(word)
    return codes["coarse"], codes["fine"], codes["temp"]


def default_table():
    # a mild temperature correction that depends on the coarse code
    return [(8 + (coarse % 5) - 2) for coarse in range(rec.TRIM_TABLE_ENTRIES)]


def start_word(kind, **fields):
    desc = rec.pack_desc(kind, offline=1, weight=1, watchdog=0xFFFF, **fields)
    return rec.START_LAYOUT.pack(desc=desc)


def trim_start(target_count, reciprocal, tolerance, window):
    return start_word(
        rec.KIND_TRIM, target_count=target_count, reciprocal=reciprocal, tolerance=tolerance, window=window
    )


def trace_start(samples, window, osc_low, osc_high, pll_low, pll_high):
    return start_word(
        rec.KIND_TRACE,
        samples=samples,
        window=window,
        osc_low=osc_low,
        osc_high=osc_high,
        pll_low=pll_low,
        pll_high=pll_high,
    )


class Window:
    def __init__(self, source, codes, length, period):
        self.source = source
        self.codes = codes
        self.length = length
        self.period = period
        self.expected = trim.count_of_period(period, length)
        self.count = None
        self.ok = None
        self.delivered = None


class VariableClock:
    """A clock whose period is set again for every window."""

    def __init__(self, signal, period):
        self.signal = signal
        self.clock = None
        self.period = None
        self.set(period)

    def set(self, period):
        if self.clock is not None:
            self.clock.stop()
        self.period = period
        self.clock = Clock(self.signal, period, unit="ps", impl="gpi", period_high=period // 2)
        self.clock.start(start_high=False)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.osc = dut.g_osc
        self.seed = seed
        self.noise = trim.WindowNoise(seed)
        self.pll_noise = trim.WindowNoise(seed + 7, spread=2, outlier_rate=0.0)
        self.offsets = {}
        self.windows = []
        self.pending = deque()
        self.table = default_table()
        self.pll_ready_delay = 300
        self.pll_auto = True
        self.pll_ready_rises = []
        self.starts = 0
        self.completions = 0

    # clocks, resets and monitors
    async def setup(self):
        dut = self.dut
        Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps", impl="gpi").start(start_high=False)
        Clock(dut.i_ref_clk, trim.REF_PERIOD_PS, unit="ps", impl="gpi").start(start_high=False)
        self.osc_clock = VariableClock(dut.i_osc_clk, trim.period_ps(trim.osc_mhz(16, 64, 8)))
        self.pll_clock = VariableClock(dut.i_pll_obs_clk, trim.period_ps(PLL_MHZ))
        dut.i_rst_n.value = 0
        dut.i_ref_rst_n.value = 0
        dut.i_osc_rst_n.value = 0
        dut.i_pll_obs_rst_n.value = 0
        dut.i_start_valid.value = 0
        dut.i_start.value = 0
        dut.i_abort.value = 0
        dut.i_done_ready.value = 0
        dut.i_trim_table_write.value = 0
        dut.i_trim_table_data.value = 0
        dut.i_fuse_trim.value = codes_word(FUSE_CODES)
        dut.i_fuse_load_done.value = 1
        dut.i_pll_ready.value = 0
        dut.i_lock_timeout.value = 0
        dut.i_lock_lost.value = 0
        for _ in range(8):
            await RisingEdge(dut.i_ref_clk)
        dut.i_rst_n.value = 1
        dut.i_ref_rst_n.value = 1
        dut.i_osc_rst_n.value = 1
        dut.i_pll_obs_rst_n.value = 1
        cocotb.start_soon(self.watch_issue())
        cocotb.start_soon(self.watch_result())
        cocotb.start_soon(self.watch_completions())
        cocotb.start_soon(self.pll_model())
        await self.write_table(self.table)

    async def write_table(self, table):
        self.table = list(table)
        await RisingEdge(self.dut.i_clk)
        self.dut.i_trim_table_data.value = rec.pack_trim_table(table)
        self.dut.i_trim_table_write.value = 1
        await RisingEdge(self.dut.i_clk)
        self.dut.i_trim_table_write.value = 0

    def offset_for(self, index, source):
        if index in self.offsets:
            return self.offsets.pop(index)
        return self.noise.offset() if source == 0 else self.pll_noise.offset()

    async def watch_issue(self):
        """At every request the oscillator (or pll) takes the frequency of the
        window: the model frequency of the codes, moved by the window offset."""
        handshake = self.osc.u_handshake
        while True:
            await RisingEdge(handshake.request_r)
            source = int(handshake.cmd_source_r.value)
            length = int(handshake.cmd_length_r.value)
            codes = codes_tuple(int(self.dut.o_trim_codes.value))
            mhz = trim.osc_mhz(*codes) if source == 0 else PLL_MHZ
            offset = self.offset_for(len(self.windows), source)
            mhz *= 1.0 + offset / trim.window_count(mhz, length)
            period = trim.period_ps(mhz)
            window = Window(source, codes, length, period)
            (self.osc_clock if source == 0 else self.pll_clock).set(period)
            self.windows.append(window)
            self.pending.append(window)

    async def watch_result(self):
        handshake = self.osc.u_handshake
        while True:
            await FallingEdge(handshake.request_r)
            await ReadOnly()
            window = self.pending.popleft()
            window.delivered = bool(self.osc.rsp_valid.value)
            window.count = int(self.osc.rsp_count.value)
            window.ok = bool(self.osc.result_ok.value)
            if not int(self.dut.i_rst_n.value):
                window.delivered = False

    async def watch_completions(self):
        dut = self.dut
        while True:
            # a transfer needs i_done_ready, and only the bench raises it
            if not int(dut.i_done_ready.value):
                await RisingEdge(dut.i_done_ready)
            await RisingEdge(dut.i_clk)
            if int(dut.o_done_valid.value) and int(dut.i_done_ready.value):
                self.completions += 1
                assert self.completions <= self.starts, "completion without a start"

    async def pll_model(self):
        dut = self.dut
        while True:
            # At rest until the unit asks or the test drives ready itself. The edge after the
            # wake is the first one that samples the new level, as when every edge is polled.
            if self.pll_auto and not int(dut.o_pll_need.value) and not int(dut.i_pll_ready.value):
                await First(RisingEdge(dut.o_pll_need), ValueChange(dut.i_pll_ready))
            await RisingEdge(dut.i_clk)
            if not self.pll_auto:
                continue
            if int(dut.o_pll_need.value) and not int(dut.i_pll_ready.value):
                for _ in range(self.pll_ready_delay):
                    await RisingEdge(dut.i_clk)
                if int(dut.o_pll_need.value):
                    dut.i_pll_ready.value = 1
                    self.pll_ready_rises.append(len(self.windows))
            elif not int(dut.o_pll_need.value) and int(dut.i_pll_ready.value):
                dut.i_pll_ready.value = 0

    # runs
    async def start(self, word):
        dut = self.dut
        self.run_first = len(self.windows)
        dut.i_start.value = word
        dut.i_start_valid.value = 1
        self.starts += 1
        await RisingEdge(dut.i_clk)
        dut.i_start_valid.value = 0

    async def wait_done(self, timeout_us=400):
        dut = self.dut
        if not int(dut.o_done_valid.value):
            await with_timeout(RisingEdge(dut.o_done_valid), timeout_us, "us")
        await ReadOnly()
        done = rec.DONE_LAYOUT.unpack(int(dut.o_done.value))
        held = int(dut.o_done.value)
        await RisingEdge(dut.i_clk)
        for _ in range(random.randint(0, 3)):
            assert int(dut.o_done_valid.value) == 1, "done_valid dropped before ready"
            assert int(dut.o_done.value) == held, "done payload changed before ready"
            await RisingEdge(dut.i_clk)
        dut.i_done_ready.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_done_ready.value = 0
        await ReadOnly()
        assert int(dut.o_done_valid.value) == 0, "done_valid stayed up after the transfer"
        await RisingEdge(dut.i_clk)
        detail = rec.OSC_DETAIL.unpack(done["detail"])
        done.update(detail)
        return done

    def run_windows(self):
        return self.windows[self.run_first :]

    async def trim(self, target, tolerance=None, reciprocal=None, window=WINDOW):
        if tolerance is None:
            tolerance = int(0.005 * target)
        if reciprocal is None:
            reciprocal = trim.reciprocal_for(target)
        self.trim_args = (target, reciprocal, tolerance)
        await self.start(trim_start(target, reciprocal, tolerance, window))
        return await self.wait_done()

    def check_windows(self, windows):
        """Every delivered valid count must be the count of the clock period
        the model set for that window."""
        for index, window in enumerate(windows):
            if window.delivered and window.ok:
                assert abs(window.count - window.expected) <= 1.0, (
                    f"window {index}: count {window.count}, clock gives {window.expected:.2f}"
                )

    def check_trim(self, done, fuse_temp=FUSE_CODES["temp"]):
        """Replay the model search on the counts the unit measured and compare
        codes of every window and the completion."""
        target, reciprocal, tolerance = self.trim_args
        windows = [window for window in self.run_windows() if window.delivered]
        queue = list(windows)

        def count(*codes):
            assert queue, "the model wants more windows than the unit measured"
            window = queue.pop(0)
            assert window.codes == codes, f"window measured at {window.codes}, model search is at {codes}"
            return window.count if window.ok else None

        result = trim.run_trim(count, target, reciprocal, tolerance, self.table, fuse_temp)
        assert not queue, f"the unit measured {len(queue)} windows more than the model search"
        self.check_windows(windows)
        expected = {
            "status": result.status(),
            "cause": result.cause,
            "coarse": result.coarse,
            "fine": result.fine,
            "temp": result.temp,
            "count": result.median,
            "windows": result.windows,
        }
        for name, value in expected.items():
            assert done[name] == value, f"{name}: unit {done[name]}, model {value}"
        return expected

    async def check_codes_after(self, done):
        await RisingEdge(self.dut.i_clk)
        await ReadOnly()
        codes = codes_tuple(int(self.dut.o_trim_codes.value))
        if done["status"] == rec.DONE_PASS:
            assert codes == (done["coarse"], done["fine"], done["temp"]), f"trim outputs {codes} after a pass"
        else:
            assert codes == FUSE, f"trim outputs {codes}, fuse codes {FUSE}"
        await RisingEdge(self.dut.i_clk)

    async def trace(self, samples, osc_limits, pll_limits, window=WINDOW):
        self.trace_args = (samples, osc_limits, pll_limits)
        await self.start(trace_start(samples, window, *osc_limits, *pll_limits))
        return await self.wait_done()

    def check_trace(self, done):
        samples, osc_limits, pll_limits = self.trace_args
        windows = [window for window in self.run_windows() if window.delivered]
        queue = list(windows)

        def count(source, index):
            assert queue, "the trace ended before the model expected it to"
            window = queue.pop(0)
            assert window.source == source, f"window measured source {window.source}, the model {source}"
            return window.count if window.ok else None

        result = trace.run_trace(count, samples, osc_limits, pll_limits)
        assert not queue, f"the unit measured {len(windows)} windows, the model {result.windows}"
        self.check_windows(windows)
        codes = codes_tuple(int(self.dut.o_trim_codes.value))
        assert (done["coarse"], done["fine"], done["temp"]) == codes
        expected = {"status": result.status(), "cause": result.cause, "count": result.count, "windows": result.windows}
        for name, value in expected.items():
            assert done[name] == value, f"{name}: unit {done[name]}, model {value}"
        return expected

    async def lock_loss(self):
        """The clock unit at a loss of lock: PLL ready falls with a one-cycle
        lock-lost pulse and stays low while the unit waits for the need to go.
        Returns with the pulse just sampled."""
        dut = self.dut
        self.pll_auto = False
        await FallingEdge(dut.i_clk)
        dut.i_pll_ready.value = 0
        dut.i_lock_lost.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_lock_lost.value = 0

    def expect_lock_loss(self, done, lost_at):
        """A trace ended by a loss of lock is a fail with cause lock loss. Its
        detail has the codes in use, the last filtered count of the windows
        that returned before the loss (median of a source's last three, 0 if
        none) and the number of those windows."""
        samples, osc_limits, pll_limits = self.trace_args
        windows = self.run_windows()
        returned = [window for window in windows if window.delivered]
        assert len(windows) == lost_at + 1 or len(windows) == lost_at, (
            f"{len(windows)} windows requested, the loss came at window {lost_at}"
        )
        assert len(returned) == lost_at, f"{len(returned)} results taken, {lost_at} windows returned before the loss"
        assert all(window.ok for window in returned)
        self.check_windows(returned)
        count = 0
        for source, (low, high) in ((0, osc_limits), (1, pll_limits)):
            history = [window.count for window in returned if window.source == source]
            for end in range(trim.TRACE_MIN_SAMPLES, len(history) + 1):
                count = trim.median(history[end - 3 : end])
                assert low <= count <= high, "the setup must keep the filtered counts within the limits"
        codes = codes_tuple(int(self.dut.o_trim_codes.value))
        expected = {
            "status": rec.DONE_FAIL,
            "cause": rec.CAUSE_LOCK_LOSS,
            "coarse": codes[0],
            "fine": codes[1],
            "temp": codes[2],
            "count": count,
            "windows": lost_at,
        }
        for name, value in expected.items():
            assert done[name] == value, f"{name}: unit {done[name]}, expected {value}"

    # domain resets
    async def pulse_reset(self, signal, clock, cycles):
        await RisingEdge(clock)
        signal.value = 0
        for _ in range(cycles):
            await RisingEdge(clock)
        signal.value = 1
        # the first edge that samples the reset released
        await RisingEdge(clock)

    async def wait_window_open(self, index, ref_cycles=100):
        """Wait until window index (of the whole test) has been counting for
        ref_cycles reference cycles."""
        while len(self.windows) <= index:
            await RisingEdge(self.dut.i_clk)
        window_unit = self.osc.u_window
        while int(window_unit.state_r.value) != 2:
            await RisingEdge(self.dut.i_ref_clk)
        for _ in range(ref_cycles):
            await RisingEdge(self.dut.i_ref_clk)
        assert int(window_unit.state_r.value) == 2, "window closed early"


def fuse_limits(margin):
    count = trim.window_count(trim.osc_mhz(*FUSE), WINDOW)
    return round(count - margin), round(count + margin)


def true_error(done, target):
    count = trim.window_count(trim.osc_mhz(done["coarse"], done["fine"], done["temp"]), WINDOW)
    return (count - target) / target


async def new_bench(dut, seed):
    random.seed(seed)
    bench = Bench(dut, seed)
    await bench.setup()
    for _ in range(40):
        await RisingEdge(dut.i_clk)
    return bench


@cocotb.test()
async def trim_matches_model(dut):
    """Trims with noisy and outlier windows follow the model search exactly."""
    bench = await new_bench(dut, 11)
    for target in (1010, 1100, 930):
        done = await bench.trim(target)
        bench.check_trim(done)
        assert done["windows"] == 30
        assert done["status"] == rec.DONE_PASS, f"target {target}: {done}"
        await bench.check_codes_after(done)

    # out of reach: the fine code clamps and the tolerance check fails
    done = await bench.trim(3000, tolerance=5)
    bench.check_trim(done)
    assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_TOLERANCE
    assert done["fine"] == 127
    await bench.check_codes_after(done)

    # a pass after a fail, then a zero tolerance that noise cannot meet
    done = await bench.trim(1024)
    bench.check_trim(done)
    await bench.check_codes_after(done)
    bench.noise.spread = 6
    done = await bench.trim(1024, tolerance=0)
    bench.check_trim(done)
    await bench.check_codes_after(done)
    assert bench.completions == bench.starts


@cocotb.test()
async def trim_target_run(dut):
    """40 seeded trims at about 1,024 counts, +-3 counts of noise and 2% outliers."""
    bench = await new_bench(dut, 2024)
    rng = random.Random(99)
    good = 0
    lines = []
    for run in range(40):
        bench.noise = trim.WindowNoise(1000 + run)
        target = rng.randint(980, 1070)
        done = await bench.trim(target)
        bench.check_trim(done)
        await bench.check_codes_after(done)
        error = true_error(done, target)
        within = done["status"] == rec.DONE_PASS and abs(error) <= 0.005 and done["windows"] <= 32
        good += within
        lines.append(
            f"run {run:2d} target {target} status {done['status']} codes "
            f"{done['coarse']}/{done['fine']}/{done['temp']} median {done['count']} "
            f"error {100 * error:+.3f}% windows {done['windows']} outliers {bench.noise.outliers}"
        )
    summary = f"{good} of 40 trims within +-0.5% of target in at most 32 windows"
    RESULTS.write_text("\n".join(lines + [summary]) + "\n")
    dut._log.info(summary)
    assert good >= 38, summary


@cocotb.test()
async def temperature_code(dut):
    """The table's temperature code is applied after the coarse search and the
    fine search compensates for the shift it causes."""
    bench = await new_bench(dut, 5)
    table = [13 if coarse % 2 else 3 for coarse in range(rec.TRIM_TABLE_ENTRIES)]
    await bench.write_table(table)
    target = 1040
    done = await bench.trim(target)
    bench.check_trim(done)
    assert done["status"] == rec.DONE_PASS, done
    assert done["temp"] == table[done["coarse"]]
    windows = bench.run_windows()
    assert all(window.codes[2] == FUSE_CODES["temp"] for window in windows[:15])
    assert all(window.codes[2] == table[done["coarse"]] for window in windows[15:])
    assert abs(true_error(done, target)) <= 0.005
    # the shift is far larger than the tolerance, so ignoring it would fail
    unshifted = trim.window_count(trim.osc_mhz(done["coarse"], done["fine"], FUSE_CODES["temp"]), WINDOW)
    assert abs(unshifted - target) > 4 * int(0.005 * target), unshifted
    await bench.check_codes_after(done)


async def reset_mid_window(bench, signal, clock, index):
    """Reset one domain inside window index of the run just started."""
    await bench.wait_window_open(index)
    await bench.pulse_reset(signal, clock, 6)


@cocotb.test()
async def osc_reset(dut):
    """An oscillator reset in mid-window gives an invalid window, and a trim
    started in the first cycle after the reset ends passes."""
    bench = await new_bench(dut, 31)
    target = 1024
    reciprocal = trim.reciprocal_for(target)
    await bench.start(trim_start(target, reciprocal, 5, WINDOW))
    bench.trim_args = (target, reciprocal, 5)
    first = bench.run_first
    await reset_mid_window(bench, dut.i_osc_rst_n, dut.i_osc_clk, first + 17)
    done = await bench.wait_done()
    bench.check_trim(done)
    assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_INVALID_WINDOW, done
    assert done["windows"] == 18
    assert not bench.windows[first + 17].ok
    await bench.check_codes_after(done)

    # a reset while idle, then a start in the first cycle after it
    await bench.pulse_reset(dut.i_osc_rst_n, dut.i_osc_clk, 20)
    await bench.start(trim_start(target, reciprocal, 5, WINDOW))
    done = await bench.wait_done()
    bench.check_trim(done)
    assert done["status"] == rec.DONE_PASS, done
    assert all(window.ok for window in bench.run_windows())


@cocotb.test()
async def ref_reset(dut):
    """A ref reset in mid-window gives an invalid window, and a trim started in
    the first cycle after the reset ends passes."""
    bench = await new_bench(dut, 32)
    target = 1000
    reciprocal = trim.reciprocal_for(target)
    await bench.start(trim_start(target, reciprocal, 5, WINDOW))
    bench.trim_args = (target, reciprocal, 5)
    first = bench.run_first
    await reset_mid_window(bench, dut.i_ref_rst_n, dut.i_ref_clk, first + 4)
    done = await bench.wait_done()
    bench.check_trim(done)
    assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_INVALID_WINDOW, done
    assert done["windows"] == 5
    assert bench.windows[first + 4].count == 0
    await bench.check_codes_after(done)

    await bench.pulse_reset(dut.i_ref_rst_n, dut.i_ref_clk, 20)
    await bench.start(trim_start(target, reciprocal, 5, WINDOW))
    done = await bench.wait_done()
    bench.check_trim(done)
    assert done["status"] == rec.DONE_PASS, done
    assert all(window.ok for window in bench.run_windows())


@cocotb.test()
async def pll_reset(dut):
    """A pll reset in mid-window gives an invalid window, and a trace started in
    the first cycle after the reset ends passes."""
    bench = await new_bench(dut, 33)
    samples = 4
    limits = (fuse_limits(40), (round(PLL_COUNT) - 40, round(PLL_COUNT) + 40))
    bench.trace_args = (samples, *limits)
    await bench.start(trace_start(samples, WINDOW, *limits[0], *limits[1]))
    first = bench.run_first
    await reset_mid_window(bench, dut.i_pll_obs_rst_n, dut.i_pll_obs_clk, first + samples + 1)
    done = await bench.wait_done()
    bench.check_trace(done)
    assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_INVALID_WINDOW, done
    assert done["windows"] == samples + 2

    await bench.pulse_reset(dut.i_pll_obs_rst_n, dut.i_pll_obs_clk, 20)
    await bench.start(trace_start(samples, WINDOW, *limits[0], *limits[1]))
    done = await bench.wait_done()
    bench.check_trace(done)
    assert done["status"] == rec.DONE_PASS, done
    assert all(window.ok for window in bench.run_windows())


@cocotb.test()
async def core_reset(dut):
    """A core reset in mid-window leaves the crossing clean for the next trim."""
    bench = await new_bench(dut, 34)
    target = 1024
    reciprocal = trim.reciprocal_for(target)
    await bench.start(trim_start(target, reciprocal, 5, WINDOW))
    await bench.wait_window_open(bench.run_first + 2)
    await bench.pulse_reset(dut.i_rst_n, dut.i_clk, 3)
    # a core reset ends the run without a completion
    bench.starts -= 1
    await ReadOnly()
    assert int(dut.o_done_valid.value) == 0
    assert codes_tuple(int(dut.o_trim_codes.value)) == FUSE
    await RisingEdge(dut.i_clk)
    await bench.write_table(bench.table)
    done = await bench.trim(target)
    bench.check_trim(done)
    assert done["status"] == rec.DONE_PASS, done


@cocotb.test()
async def abort_mid_trim(dut):
    """An abort ends the trim at once and the outputs return to the fuse codes,
    also after an earlier pass. The next trim is not disturbed by the window
    that was in flight."""
    bench = await new_bench(dut, 41)
    done = await bench.trim(1060)
    assert done["status"] == rec.DONE_PASS
    await bench.check_codes_after(done)

    # an abort when idle is ignored
    dut.i_abort.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_abort.value = 0
    for _ in range(200):
        await RisingEdge(dut.i_clk)
        assert int(dut.o_done_valid.value) == 0

    target = 990
    reciprocal = trim.reciprocal_for(target)
    await bench.start(trim_start(target, reciprocal, 5, WINDOW))
    await bench.wait_window_open(bench.run_first + 20)
    assert codes_tuple(int(dut.o_trim_codes.value)) != FUSE
    await RisingEdge(dut.i_clk)
    dut.i_abort.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_abort.value = 0
    for _ in range(4):
        if int(dut.o_done_valid.value):
            break
        await RisingEdge(dut.i_clk)
    assert int(dut.o_done_valid.value), "no completion within 4 cycles of the abort"
    done = await bench.wait_done()
    assert done["status"] == rec.DONE_ABORTED and done["cause"] == rec.CAUSE_NONE, done
    assert done["windows"] == 20
    await bench.check_codes_after(done)

    # the window in flight is dropped, the next trim measures its own
    done = await bench.trim(1030)
    bench.check_trim(done)
    assert done["status"] == rec.DONE_PASS, done
    await bench.check_codes_after(done)
    assert bench.completions == bench.starts


@cocotb.test()
async def trace_runs(dut):
    """Trace passes, filters single outliers, fails on limits and on a pll
    ready drop, and asks for the pll only for its pll windows."""
    bench = await new_bench(dut, 51)
    bench.noise.outlier_rate = 0.0
    samples = 5
    osc_limits = fuse_limits(20)
    pll_limits = (round(PLL_COUNT) - 20, round(PLL_COUNT) + 20)
    done = await bench.trace(samples, osc_limits, pll_limits)
    bench.check_trace(done)
    assert done["status"] == rec.DONE_PASS, done
    windows = bench.run_windows()
    assert [window.source for window in windows] == [0] * samples + [1] * samples
    assert bench.pll_ready_rises[-1] == bench.run_first + samples
    assert int(dut.o_pll_need.value) == 0

    # one outlier in each source is filtered out
    first = len(bench.windows)
    bench.offsets = {first + 2: 300, first + samples + 3: -200}
    done = await bench.trace(samples, osc_limits, pll_limits)
    bench.check_trace(done)
    assert done["status"] == rec.DONE_PASS, done

    # two outliers in a row pass the filter and fail the limit
    first = len(bench.windows)
    bench.offsets = {first + 1: 300, first + 2: 280}
    done = await bench.trace(samples, osc_limits, pll_limits)
    bench.check_trace(done)
    assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_LIMIT, done
    assert done["windows"] == 3

    first = len(bench.windows)
    bench.offsets = {first + samples + 2: -150, first + samples + 3: -140}
    done = await bench.trace(samples, osc_limits, pll_limits)
    bench.check_trace(done)
    assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_LIMIT, done
    assert done["windows"] == samples + 4

    # fewer than three samples still measure three windows of each
    done = await bench.trace(1, osc_limits, pll_limits)
    bench.check_trace(done)
    assert done["windows"] == 6

    # pll ready drops in mid-window
    bench.offsets = {}
    await bench.start(trace_start(samples, WINDOW, *osc_limits, *pll_limits))
    bench.trace_args = (samples, osc_limits, pll_limits)
    await bench.wait_window_open(bench.run_first + samples + 1, 50)
    bench.pll_auto = False
    dut.i_pll_ready.value = 0
    await RisingEdge(dut.i_clk)
    dut.i_pll_ready.value = 1
    done = await bench.wait_done()
    bench.pll_auto = True
    bench.check_trace(done)
    assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_INVALID_WINDOW, done
    assert done["windows"] == samples + 2
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    assert int(dut.o_pll_need.value) == 0
    assert bench.completions == bench.starts


async def pulse_lock_timeout(dut):
    await FallingEdge(dut.i_clk)
    dut.i_lock_timeout.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_lock_timeout.value = 0


@cocotb.test()
async def trace_lock_timeout(dut):
    """A lock timeout while the trace waits for the pll ends it at once as
    skipped, and the outputs keep the codes of an earlier trim. A lock timeout
    in the oscillator windows of a trace or during a trim changes nothing."""
    bench = await new_bench(dut, 61)
    bench.noise.outlier_rate = 0.0
    samples = 4
    osc_limits = (0, (1 << 20) - 1)
    pll_limits = (round(PLL_COUNT) - 20, round(PLL_COUNT) + 20)

    # ignored during a trim
    target = 1040
    reciprocal = trim.reciprocal_for(target)
    bench.trim_args = (target, reciprocal, int(0.005 * target))
    await bench.start(trim_start(target, reciprocal, int(0.005 * target), WINDOW))
    await bench.wait_window_open(bench.run_first + 4)
    await pulse_lock_timeout(dut)
    done = await bench.wait_done()
    bench.check_trim(done)
    assert done["status"] == rec.DONE_PASS, done
    await bench.check_codes_after(done)
    trimmed = (done["coarse"], done["fine"], done["temp"])
    assert trimmed != FUSE

    # ignored in the oscillator windows of a trace
    bench.trace_args = (samples, osc_limits, pll_limits)
    await bench.start(trace_start(samples, WINDOW, *osc_limits, *pll_limits))
    await bench.wait_window_open(bench.run_first + 1)
    await pulse_lock_timeout(dut)
    done = await bench.wait_done()
    bench.check_trace(done)
    assert done["status"] == rec.DONE_PASS, done
    assert codes_tuple(int(dut.o_trim_codes.value)) == trimmed

    # pll never ready, then the lock timeout
    bench.pll_auto = False
    bench.trace_args = (samples, osc_limits, pll_limits)
    await bench.start(trace_start(samples, WINDOW, *osc_limits, *pll_limits))
    while not int(dut.o_pll_need.value):
        await RisingEdge(dut.i_clk)
    for _ in range(500):
        await RisingEdge(dut.i_clk)
    assert not int(dut.o_done_valid.value), "the trace ended without the pll"
    await pulse_lock_timeout(dut)
    await ReadOnly()
    assert int(dut.o_pll_need.value) == 0, "pll still needed after the lock timeout"
    await RisingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_done_valid.value), "no completion two cycles after the lock timeout"
    await RisingEdge(dut.i_clk)
    done = await bench.wait_done()
    windows = [window for window in bench.run_windows() if window.delivered]
    assert [window.source for window in windows] == [0] * samples
    bench.check_windows(windows)
    assert done["status"] == rec.DONE_SKIPPED and done["cause"] == rec.CAUSE_LOCK_TIMEOUT, done
    assert done["windows"] == samples
    assert done["count"] == trim.median([window.count for window in windows[-3:]])
    assert (done["coarse"], done["fine"], done["temp"]) == trimmed
    for _ in range(4):
        await ReadOnly()
        assert codes_tuple(int(dut.o_trim_codes.value)) == trimmed, "a lock timeout moved the trim outputs"
        await RisingEdge(dut.i_clk)

    # the next trace gets the pll and passes
    bench.pll_auto = True
    done = await bench.trace(samples, osc_limits, pll_limits)
    bench.check_trace(done)
    assert done["status"] == rec.DONE_PASS, done
    assert (done["coarse"], done["fine"], done["temp"]) == trimmed
    assert bench.completions == bench.starts


async def finish_after_loss(bench, lost_at, cycles):
    """The pll need is down in the cycle after the pulse, the completion comes
    within cycles, and no window is requested after the loss."""
    dut = bench.dut
    await ReadOnly()
    assert int(dut.o_pll_need.value) == 0, "pll still needed in the cycle after the loss"
    requested = len(bench.windows)
    for _ in range(cycles):
        if int(dut.o_done_valid.value):
            break
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert int(dut.o_pll_need.value) == 0, "pll need raised again after the loss"
    assert int(dut.o_done_valid.value), f"no completion within {cycles} cycles of the loss"
    await RisingEdge(dut.i_clk)
    done = await bench.wait_done()
    assert len(bench.windows) == requested, "a window was requested after the loss"
    bench.expect_lock_loss(done, lost_at)
    # the crossing drains, and a dropped window gives no result later
    for _ in range(4000):
        if not int(bench.osc.u_handshake.request_r.value):
            break
        await RisingEdge(dut.i_clk)
        assert int(dut.o_done_valid.value) == 0
        assert int(dut.o_pll_need.value) == 0
    for _ in range(40):
        await RisingEdge(dut.i_clk)
        assert int(dut.o_done_valid.value) == 0
        assert int(dut.o_pll_need.value) == 0
    assert int(bench.osc.u_handshake.request_r.value) == 0, "the window in flight never returned"
    assert len(bench.windows) == requested
    return done


@cocotb.test()
async def trace_lock_loss_in_window(dut):
    """A loss of lock during a pll window ends the trace at once as a fail with
    cause lock loss, drops the window and lets go of the pll. The trim outputs
    keep the codes of an earlier trim, and the next trace passes."""
    bench = await new_bench(dut, 71)
    bench.noise.outlier_rate = 0.0
    samples = 5
    osc_limits = (0, (1 << 20) - 1)
    pll_limits = (0, (1 << 20) - 1)
    bench.trace_args = (samples, osc_limits, pll_limits)

    done = await bench.trim(1050)
    assert done["status"] == rec.DONE_PASS, done
    trimmed = (done["coarse"], done["fine"], done["temp"])
    assert trimmed != FUSE

    # the first pll window (osc filtered count only), then a later one
    for lost_at in (samples, samples + 3):
        bench.pll_auto = True
        await bench.start(trace_start(samples, WINDOW, *osc_limits, *pll_limits))
        await bench.wait_window_open(bench.run_first + lost_at, 60)
        assert int(bench.osc.u_handshake.request_r.value), "no window in flight"
        await bench.lock_loss()
        await finish_after_loss(bench, lost_at, 1)
        assert not bench.windows[bench.run_first + lost_at].delivered, "the window in flight was delivered"
        assert codes_tuple(int(dut.o_trim_codes.value)) == trimmed, "the loss moved the trim outputs"

    bench.pll_auto = True
    done = await bench.trace(samples, osc_limits, pll_limits)
    bench.check_trace(done)
    assert done["status"] == rec.DONE_PASS, done
    assert (done["coarse"], done["fine"], done["temp"]) == trimmed
    assert bench.completions == bench.starts


@cocotb.test()
async def trace_lock_loss_between_windows(dut):
    """A loss of lock after a pll window has returned and before the next one
    starts ends the trace as a fail with cause lock loss. The pll need falls in
    the cycle after the loss, so the clock unit is not left waiting. A loss
    reported in the cycle the need rises came before the need and is not the
    trace's."""
    bench = await new_bench(dut, 72)
    bench.noise.outlier_rate = 0.0
    samples = 4
    osc_limits = (0, (1 << 20) - 1)
    pll_limits = (0, (1 << 20) - 1)
    bench.trace_args = (samples, osc_limits, pll_limits)
    handshake = bench.osc.u_handshake

    # One to eight cycles after the result of pll window last, through the
    # filter steps and the wait for the crossing. The first filtered pll count
    # is due with window samples + 2.
    for last, delay in ((samples, 1), (samples + 2, 1), (samples + 2, 2), (samples + 2, 3), (samples + 3, 4),
                        (samples + 1, 8)):
        bench.pll_auto = True
        await bench.start(trace_start(samples, WINDOW, *osc_limits, *pll_limits))
        while len(bench.windows) < bench.run_first + last + 1:
            await RisingEdge(dut.i_clk)
        await FallingEdge(handshake.request_r)
        for _ in range(delay):
            await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert len(bench.windows) == bench.run_first + last + 1
        assert bench.windows[-1].delivered and bench.windows[-1].ok
        assert int(handshake.request_r.value) == 0, "the next window already started"
        assert int(dut.i_pll_ready.value) == 1
        await bench.lock_loss()
        await finish_after_loss(bench, last + 1, 5)

    # a loss reported as the need rises leaves the trace running
    bench.pll_auto = True
    await bench.start(trace_start(samples, WINDOW, *osc_limits, *pll_limits))
    await RisingEdge(dut.o_pll_need)
    await FallingEdge(dut.i_clk)
    dut.i_lock_lost.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_lock_lost.value = 0
    done = await bench.wait_done()
    bench.check_trace(done)
    assert done["status"] == rec.DONE_PASS, done
    assert bench.completions == bench.starts


@cocotb.test()
async def trace_invalid_window_detail(dut):
    """A trace that ends on an invalid window reports the last filtered count
    before it, of either source, or 0 without one, and counts the windows up to
    and including the invalid one."""
    bench = await new_bench(dut, 73)
    bench.noise.outlier_rate = 0.0
    samples = 4
    osc_limits = (0, (1 << 20) - 1)
    pll_limits = (0, (1 << 20) - 1)
    bench.trace_args = (samples, osc_limits, pll_limits)
    for invalid_at in (0, 2, 3, samples, samples + 2, samples + 3):
        bench.pll_auto = True
        await bench.start(trace_start(samples, WINDOW, *osc_limits, *pll_limits))
        if invalid_at < samples:
            await reset_mid_window(bench, dut.i_osc_rst_n, dut.i_osc_clk, bench.run_first + invalid_at)
        else:
            await reset_mid_window(bench, dut.i_pll_obs_rst_n, dut.i_pll_obs_clk, bench.run_first + invalid_at)
        done = await bench.wait_done()
        returned = [window for window in bench.run_windows() if window.delivered]
        assert len(returned) == invalid_at + 1
        assert not returned[-1].ok and all(window.ok for window in returned[:-1])
        count = 0
        for source in (0, 1):
            history = [window.count for window in returned[:-1] if window.source == source]
            if len(history) >= trim.TRACE_MIN_SAMPLES:
                count = trim.median(history[-3:])
        if invalid_at < 3:
            assert count == 0
        assert done["status"] == rec.DONE_FAIL and done["cause"] == rec.CAUSE_INVALID_WINDOW, done
        assert done["count"] == count, f"invalid window {invalid_at}: count {done['count']}, expected {count}"
        assert done["windows"] == invalid_at + 1, f"invalid window {invalid_at}: windows {done['windows']}"
        bench.check_trace(done)
        for _ in range(40):
            await RisingEdge(dut.i_clk)
    assert bench.completions == bench.starts


@cocotb.test()
async def osc_disabled(dut):
    """With OSC_EN = 0 the trim outputs are the fuse codes and a start gives no
    completion."""
    Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps", impl="gpi").start(start_high=False)
    dut.i_rst_n.value = 0
    dut.i_start_valid.value = 0
    dut.i_abort.value = 0
    dut.i_done_ready.value = 1
    dut.i_pll_ready.value = 1
    dut.i_lock_lost.value = 0
    dut.i_fuse_load_done.value = 1
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for codes in ({"coarse": 3, "fine": 100, "temp": 9}, {"coarse": 30, "fine": 1, "temp": 15}):
        dut.i_fuse_trim.value = codes_word(codes)
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert int(dut.o_trim_codes.value) == codes_word(codes)
        await RisingEdge(dut.i_clk)
    dut.i_start.value = trim_start(1024, 3333, 5, WINDOW)
    dut.i_start_valid.value = 1
    await RisingEdge(dut.i_clk)
    dut.i_start_valid.value = 0
    for _ in range(2000):
        await RisingEdge(dut.i_clk)
        assert int(dut.o_done_valid.value) == 0
        assert int(dut.o_pll_need.value) == 0
        assert int(dut.o_fault_events.value) == 0
