import logging
import random

from cocotb.handle import Immediate

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_steps

from model import records as rec
from model.trim import REF_PERIOD_PS

from .apb import Apb
from .axi_write import DumpSlave
from .clocks import Oscillator, Pll
from .flash import Flash
from .fuse import FuseController
from .lines import LineMonitor
from .memory import MemoryBank
from .monitors import PortMonitors
from .ports import reader, sim_steps
from .scan import ScanBank

CORE_PERIOD_PS = 2_500
PLL_OBS_PERIOD_PS = 4_000
# Tests that measure neither clock run the oscillator at its nominal 25 MHz and the PLL
# observation clock at 50 MHz, because every edge of any clock costs a full evaluation.
UNMEASURED_OSC_PERIOD_PS = 40_000
UNMEASURED_PLL_OBS_PERIOD_PS = 20_000
ALL_PARTITIONS = (1 << rec.NUM_PARTITIONS) - 1

# inputs at their idle values before the first clock edge
IDLE_INPUTS = (
    "i_psel",
    "i_penable",
    "i_pwrite",
    "i_paddr",
    "i_pwdata",
    "i_pstrb",
    "i_pprot",
    "i_arready",
    "i_rvalid",
    "i_rid",
    "i_rdata",
    "i_rresp",
    "i_rlast",
    "i_scan_out",
    "i_cap_done",
    "i_quiesce_ack",
    "i_mem_rdata",
    "i_pll_lock",
    "i_clk_sel_ack",
    "i_fuse_valid",
    "i_fuse_data",
    "i_fuse_done",
    "i_fuse_prog_ready",
)

# write response inputs, absent from a netlist older than the scan dumps
WRITE_INPUTS = ("i_awready", "i_wready", "i_bvalid", "i_bid", "i_bresp")

# debug port at rest: TCK stopped low, TMS high, TRST following the cold reset, access disabled
JTAG_IDLE = {"i_tck": 0, "i_tms": 1, "i_tdi": 0, "i_dbg_en": 0}
JTAG_RESET = "i_trst_n"

RESETS = {
    "core": ("i_rst_n", "i_clk"),
    "ref": ("i_ref_rst_n", "i_ref_clk"),
    "osc": ("i_osc_rst_n", "i_osc_clk"),
    "pll": ("i_pll_obs_rst_n", "i_pll_obs_clk"),
}


# outputs whose change wakes the core loop when it sleeps
WATCHED = (
    "o_part_rst_req",
    "o_clamp",
    "o_scan_en",
    "o_shift",
    "o_cap_req",
    "o_cap_mask",
    "o_cap_los",
    "o_quiesce_req",
    "o_mem_en",
    "o_mem_rd",
    "o_mem_search",
    "o_mem_plane",
    "o_rep_shift",
    "o_rep_update",
)

# cycles after reset in which o_rready is checked every cycle
RREADY_CYCLES = 64


class Sample:
    """Outputs of one core cycle, read once at the falling edge."""

    __slots__ = (
        "cycle",
        "in_reset",
        "part_rst",
        "clamp",
        "scan_en",
        "shift",
        "cap_req",
        "cap_mask",
        "cap_los",
        "quiesce_req",
        "mem_en",
        "mem_rd",
        "mem_search",
        "mem_plane",
        "rep_shift",
        "rep_update",
    )


class Bench:
    """Top-level testbench of mbst_top: clocks, resets, bus agents, partition and memory models,
    and the protocol checks that run in every cycle."""

    def __init__(self, dut, seed=1, build=rec.DEFAULT_BUILD, debugger=False, dbg_en=0):
        self.dut = dut
        # With a debugger attached, the testbench sets the JTAG pins once at power-on and
        # leaves them to the test's driver, and the APB checks allow debug accesses between.
        # A netlist synthesized before the JTAG port has none of its pins.
        self.debugger = debugger
        self.jtag_levels = {**JTAG_IDLE, "i_dbg_en": dbg_en}
        self.jtag_pins = [name for name in (*JTAG_IDLE, JTAG_RESET) if hasattr(dut, name)]
        # Written before the first evaluation: a random clock of 1 at time 0 would be seen as
        # an edge, and the assertions would be checked against the random state before reset.
        for clock, reset in (("i_clk", "i_rst_n"), ("i_ref_clk", "i_ref_rst_n"),
                             ("i_osc_clk", "i_osc_rst_n"), ("i_pll_obs_clk", "i_pll_obs_rst_n")):
            getattr(dut, clock).value = Immediate(0)
            getattr(dut, reset).value = Immediate(0)
        if hasattr(dut, JTAG_RESET):
            getattr(dut, JTAG_RESET).value = Immediate(0)
            dut.i_tck.value = Immediate(0)
        self.seed = seed
        self.rng = random.Random(seed)
        self.build = build
        self.log = logging.getLogger("cocotb.bench")
        self.errors = []
        self.core_in_reset = True
        self.last_reset_cycle = 0
        self.part_rst_history = [(0, ALL_PARTITIONS)]
        self.online_mask = 0
        self.sample = None
        self.clocks = {}
        # a netlist from before the register file and TCAM ports has neither strobe
        self.ports = {name: reader(getattr(dut, name)) if hasattr(dut, name) else (lambda: 0) for name in WATCHED}
        self.watched = [name for name in WATCHED if hasattr(dut, name)]
        self._first_rise = None
        self._period = get_sim_steps(CORE_PERIOD_PS, "ps")
        self.pll_obs_period_ps = PLL_OBS_PERIOD_PS
        self._wake = Event()

        self.apb = Apb(self)
        self.flash = Flash(self)
        self.axi_write = DumpSlave(self)
        self.fuses = FuseController(self)
        self.scan = ScanBank(self)
        self.memory = MemoryBank(self)
        self.pll = Pll(self)
        self.osc = Oscillator(self)
        self.lines = LineMonitor(self)
        self.monitors = PortMonitors(self)

    # errors found by the checks, reported together at the end of a test
    def error(self, message):
        if len(self.errors) < 200:
            self.log.error("cycle %d: %s", self.cycle, message)
        self.errors.append(f"cycle {self.cycle}: {message}")

    def check(self):
        self.monitors.finish()
        assert not self.errors, f"{len(self.errors)} check failures, first: " + "; ".join(self.errors[:5])

    def unmeasured_counter_clocks(self, oscillator=True):
        """Slow the PLL observation clock, and with oscillator also the oscillator, in a test
        that counts neither of them. Called before power_on."""
        if oscillator:
            self.osc.unmeasured_period = UNMEASURED_OSC_PERIOD_PS
        self.pll_obs_period_ps = UNMEASURED_PLL_OBS_PERIOD_PS

    def counter_clocks(self, measured, pll_obs=None):
        """Run the oscillator, and the PLL observation clock unless pll_obs is given, at their
        measured or unmeasured periods, from one session to the next. Called with the session
        idle."""
        osc = self.osc
        osc.unmeasured_period = None if measured else UNMEASURED_OSC_PERIOD_PS
        if osc.clock is not None:
            osc._retune(*osc._read_codes())
        self.pll_obs_clock(measured if pll_obs is None else pll_obs)

    def pll_obs_clock(self, measured):
        """Run the PLL observation clock at its measured or unmeasured period. Called while no
        PLL window is open."""
        period = PLL_OBS_PERIOD_PS if measured else UNMEASURED_PLL_OBS_PERIOD_PS
        if "pll" not in self.clocks:
            self.pll_obs_period_ps = period
        elif period != self.pll_obs_period_ps:
            self.clocks["pll"].stop()
            self.clocks["pll"] = Clock(self.dut.i_pll_obs_clk, period, unit="ps")
            self.clocks["pll"].start(start_high=False)
            self.pll_obs_period_ps = period

    def start_task(self, coroutine):
        return cocotb.start_soon(coroutine)

    @property
    def cycle(self):
        """Rising edges of i_clk so far, counted from the clock's start."""
        if self._first_rise is None:
            return 0
        return max(0, (sim_steps() - self._first_rise) // self._period + 1)

    def sample_cycle(self):
        """The cycle whose falling edge is the next one to see the current values, or the
        current cycle at its own falling edge."""
        if self._first_rise is None:
            return 0
        elapsed = sim_steps() - self._first_rise
        return max(0, elapsed // self._period + 1 + (elapsed % self._period > self._period // 2))

    def wake(self):
        """Called by the models when they schedule input changes from outside the core loop."""
        self._wake.set()

    async def power_on(self, fuse_trim=0, reset_cycles=8):
        """Cold start of the testbench: every reset asserted, clocks started, then released."""
        await self.power_up(fuse_trim)
        await self.cycles(reset_cycles)
        await self.release_all()

    async def power_up(self, fuse_trim=0):
        """Every reset asserted, clocks and models started, nothing released."""
        dut = self.dut
        for name in ("i_clk", "i_ref_clk", "i_osc_clk", "i_pll_obs_clk") + tuple(r for r, _ in RESETS.values()):
            getattr(dut, name).value = 0
        for name in IDLE_INPUTS:
            getattr(dut, name).value = 0
        for name in WRITE_INPUTS:
            if hasattr(dut, name):
                getattr(dut, name).value = 0
        for name in self.jtag_pins:
            getattr(dut, name).value = self.jtag_levels.get(name, 0)
        dut.i_fuse_trim.value = fuse_trim
        await Timer(1, "ns")

        # The simulator applies the TAP's asynchronous reset only at a falling edge of TRST,
        # so TRST is pulsed once with TCK stopped, where no TAP assertion is sampled.
        if JTAG_RESET in self.jtag_pins:
            getattr(dut, JTAG_RESET).value = 1
            await Timer(1, "ns")
            getattr(dut, JTAG_RESET).value = 0
            await Timer(1, "ns")

        self.clocks["core"] = Clock(dut.i_clk, CORE_PERIOD_PS, unit="ps")
        self.clocks["ref"] = Clock(dut.i_ref_clk, REF_PERIOD_PS, unit="ps")
        self.clocks["pll"] = Clock(dut.i_pll_obs_clk, self.pll_obs_period_ps, unit="ps")
        for clock in self.clocks.values():
            clock.start(start_high=False)
        self._first_rise = sim_steps() + self._period // 2
        self.osc.start()

        self.apb.start()
        self.scan.start()
        self.flash.start()
        self.axi_write.start()
        self.fuses.start()
        self.pll.start()
        self.lines.start()
        self.monitors.start()
        self.start_task(self._core_loop())

    async def release_all(self):
        for domain in ("ref", "osc", "pll"):
            reset, clock = RESETS[domain]
            await RisingEdge(getattr(self.dut, clock))
            getattr(self.dut, reset).value = 1
        await RisingEdge(self.dut.i_clk)
        if JTAG_RESET in self.jtag_pins:
            getattr(self.dut, JTAG_RESET).value = 1
        self._set_core_reset(1)

    def _set_core_reset(self, value):
        self.dut.i_rst_n.value = value
        self.core_in_reset = not value
        if value:
            self.fuses.on_reset_release()
        else:
            self.flash.on_reset()
            self.axi_write.on_reset()
        self.wake()

    async def core_reset(self, cycles=4):
        """Pulse i_rst_n alone; returns at the rising edge that ends the reset."""
        await RisingEdge(self.dut.i_clk)
        self._set_core_reset(0)
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        self._set_core_reset(1)

    async def assert_core_reset(self):
        await RisingEdge(self.dut.i_clk)
        self._set_core_reset(0)

    async def domain_reset(self, domain, cycles=4):
        """Pulse the reset of the ref, osc or pll domain alone, for cycles of its own clock."""
        reset, clock = RESETS[domain]
        clock = getattr(self.dut, clock)
        await RisingEdge(clock)
        getattr(self.dut, reset).value = 0
        for _ in range(cycles):
            await RisingEdge(clock)
        getattr(self.dut, reset).value = 1

    async def cycles(self, count):
        """Return at the count-th rising edge of i_clk from now."""
        if count <= 2 or self._first_rise is None:
            for _ in range(count):
                await RisingEdge(self.dut.i_clk)
            return
        # sleep until just before the last edge, then take that edge as a trigger
        now = sim_steps()
        since = (now - self._first_rise) % self._period
        last = now + (self._period - since if since else self._period) + (count - 1) * self._period
        await Timer(last - now - 1, "step")
        await RisingEdge(self.dut.i_clk)

    async def until(self, predicate, limit, what):
        """Wait, sampling at falling edges, until predicate() holds; fail after limit cycles."""
        for waited in range(limit):
            await FallingEdge(self.dut.i_clk)
            if predicate():
                return waited
        raise AssertionError(f"{what} not seen within {limit} cycles (cycle {self.cycle})")

    def _busy(self, sample):
        if sample.in_reset or sample.cycle - self.last_reset_cycle <= RREADY_CYCLES:
            return True
        strobes = sample.mem_en | sample.mem_rd | sample.mem_search
        return bool(strobes | sample.rep_shift | sample.rep_update | sample.scan_en | sample.shift)

    def _next_drive(self):
        """First cycle in which the scan or memory model changes an input, None if none is due."""
        due = [cycle for cycle in (self.scan.next_drive(), self.memory.next_drive()) if cycle is not None]
        return min(due) if due else None

    async def _idle(self):
        """Sleep until a watched output changes, a model has an input due, or wake() is called.
        Returns at a falling edge."""
        dut = self.dut
        self._wake.clear()
        triggers = [ValueChange(getattr(dut, name)) for name in self.watched] + [self._wake.wait()]
        due = self._next_drive()
        if due is not None:
            edge = self._first_rise + (due - 1) * self._period + self._period // 2
            steps = edge - sim_steps() - 1
            if steps <= 0:
                await FallingEdge(dut.i_clk)
                return
            triggers.append(Timer(steps, "step"))
        await First(*triggers)
        await FallingEdge(dut.i_clk)

    async def _core_loop(self):
        # Inputs are driven at the falling edge, before the simulator evaluates it, as Immediate
        # writes. The design samples them at the next rising edge just as if they had been
        # written after the rising edge, and no extra evaluation of the model is needed.
        dut = self.dut
        ports = self.ports
        falling = FallingEdge(dut.i_clk)
        rready = reader(dut.o_rready)
        bready = reader(dut.o_bready) if self.axi_write.present else (lambda: 1)
        previous_reset = True
        busy = True
        while True:
            if busy:
                await falling
            else:
                await self._idle()
            self.scan.drive()
            self.memory.drive()

            sample = Sample()
            sample.cycle = self.cycle
            sample.in_reset = self.core_in_reset
            sample.part_rst = ports["o_part_rst_req"]()
            sample.clamp = ports["o_clamp"]()
            sample.scan_en = ports["o_scan_en"]()
            sample.shift = ports["o_shift"]()
            sample.cap_req = ports["o_cap_req"]()
            sample.cap_mask = ports["o_cap_mask"]()
            sample.cap_los = ports["o_cap_los"]()
            sample.quiesce_req = ports["o_quiesce_req"]()
            sample.mem_en = ports["o_mem_en"]()
            sample.mem_rd = ports["o_mem_rd"]()
            sample.mem_search = ports["o_mem_search"]()
            sample.mem_plane = ports["o_mem_plane"]()
            sample.rep_shift = ports["o_rep_shift"]()
            sample.rep_update = ports["o_rep_update"]()
            self.sample = sample
            if sample.part_rst != self.part_rst_history[-1][1]:
                self.part_rst_history.append((sample.cycle, sample.part_rst))

            # a synchronous reset shows at the outputs from the second cycle
            if sample.in_reset and previous_reset:
                self._check_in_reset(sample)
            if sample.in_reset:
                self.last_reset_cycle = sample.cycle
            elif 2 <= sample.cycle - self.last_reset_cycle <= RREADY_CYCLES:
                if rready() != 1:
                    self.error("o_rready low after reset ended")
                if bready() != 1:
                    self.error("o_bready low after reset ended")
            previous_reset = sample.in_reset

            self.scan.sample(sample)
            self.memory.sample(sample)
            busy = self._busy(sample)

    def _check_in_reset(self, sample):
        dut = self.dut
        quiet = {
            "o_pready": int(dut.o_pready.value),
            "o_arvalid": int(dut.o_arvalid.value),
            "o_rready": int(dut.o_rready.value),
            "o_fuse_ready": int(dut.o_fuse_ready.value),
            **{name: int(getattr(dut, name).value) for name in ("o_awvalid", "o_wvalid", "o_bready")
               if self.axi_write.present},
            "o_mem_en": sample.mem_en,
            "o_mem_rd": sample.mem_rd,
            "o_mem_search": sample.mem_search,
            "o_shift": sample.shift,
            "o_rep_shift": sample.rep_shift,
            "o_rep_update": sample.rep_update,
            "o_scan_en": sample.scan_en,
            "o_cap_req": sample.cap_req,
            "o_cap_mask": sample.cap_mask,
            "o_cap_los": sample.cap_los,
            "o_clamp": sample.clamp,
            "o_quiesce_req": sample.quiesce_req,
        }
        for name, value in quiet.items():
            if value:
                self.error(f"{name} = {value:#x} while i_rst_n is low")
        if sample.part_rst != ALL_PARTITIONS:
            self.error(f"o_part_rst_req = {sample.part_rst:#06x} while i_rst_n is low")
