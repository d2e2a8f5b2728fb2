from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from model import tap as tapmodel


class JtagDriver:
    """Drives the TAP pins as a debugger does. TMS and TDI change at the falling edge of
    TCK and TDO is sampled just before the rising edge. The driver tracks the TAP state
    with the model, and every cycle checks that o_tdo_en is high exactly in the shift states,
    that o_tdo and o_tdo_en hold through the high half of TCK, that o_tdo is 0 outside the
    shift states, and that every TDO bit the model knows is right. Mismatches are collected
    in errors."""

    def __init__(self, dut, period_ns=20.0, idcode=tapmodel.IDCODE_DEFAULT):
        self.dut = dut
        self.period_ns = period_ns
        self.tap = tapmodel.Tap(idcode)
        self.edges = 0
        self.falls = 0
        self.rise_time = None
        self.reset_entry_time = None
        self.tdo_en_errors = []
        self.errors = []
        self.trst_asserted = False
        self.trst_time = None
        self._trst_since_fall = False
        self._before_trst = None
        self._sampled = None
        self._high = False

    @property
    def state(self):
        return self.tap.state

    def idle_pins(self):
        dut = self.dut
        dut.i_tck.value = 0
        dut.i_tms.value = 1
        dut.i_tdi.value = 0

    def _outputs(self):
        return int(self.dut.o_tdo_en.value), int(self.dut.o_tdo.value)

    def _error(self, text):
        self.errors.append(f"{get_sim_time('ns'):.3f} ns, edge {self.edges}, {self.tap.state}: {text}")

    def _check_low(self, enable, tdo):
        # after a TRST without a falling edge since, the outputs may still hold their values
        expected_enable, expected_tdo = self.tap.outputs()
        if self._trst_since_fall and (enable, tdo) in (self._before_trst, (0, 0)):
            return
        if enable != expected_enable:
            self.tdo_en_errors.append((self.edges, self.tap.state, enable))
            self._error(f"o_tdo_en is {enable}")
        elif not enable and tdo:
            self._error("o_tdo is 1 outside the shift states")
        elif expected_tdo is not None and tdo != expected_tdo:
            self._error(f"o_tdo is {tdo}, expected {expected_tdo}")

    async def rise(self, tms, tdi=0, low_ns=None):
        """Low half of a TCK cycle (low_ns long if given) and the rising edge; returns TDO as
        sampled before it."""
        dut = self.dut
        if self.trst_asserted:
            tms = 1
        dut.i_tms.value = tms
        dut.i_tdi.value = tdi
        await Timer(self.period_ns / 2 if low_ns is None else low_ns, "ns", round_mode="round")
        enable, tdo = self._outputs()
        self._check_low(enable, tdo)
        self._sampled = (enable, tdo)
        dut.i_tck.value = 1
        self._high = True
        self.rise_time = get_sim_time("ps")
        before = self.tap.state
        self.tap.step(tms, tdi)
        if self.trst_asserted:
            self.tap.reset()
        elif self.tap.state == tapmodel.RESET and before != tapmodel.RESET:
            self.reset_entry_time = self.rise_time
        self.edges += 1
        return tdo

    async def fall(self, high_ns=None):
        """High half of a TCK cycle (high_ns long if given) and the falling edge."""
        await Timer(self.period_ns / 2 if high_ns is None else high_ns, "ns", round_mode="round")
        outputs = self._outputs()
        if outputs != self._sampled and not (self._trst_since_fall and outputs == (0, 0)):
            self._error(f"o_tdo_en, o_tdo changed from {self._sampled} to {outputs} while TCK was high")
        self.dut.i_tck.value = 0
        self._high = False
        self.falls += 1
        self._trst_since_fall = False

    async def clock(self, tms, tdi=0):
        """One TCK cycle, low half then high half; returns TDO as sampled before the rise."""
        tdo = await self.rise(tms, tdi)
        await self.fall()
        return tdo

    def assert_trst(self):
        """TRST low at once, whatever TCK is doing; TMS goes high at the next falling edge."""
        if not self.trst_asserted:
            self._before_trst = self._sampled if self._high else self._outputs()
        self.dut.i_trst_n.value = 0
        self.trst_asserted = True
        self.trst_time = get_sim_time("ps")
        self._trst_since_fall = True
        self.tap.reset()

    def release_trst(self):
        if int(self.dut.i_tms.value) != 1:
            raise RuntimeError("TRST released with TMS low")
        self.dut.i_trst_n.value = 1
        self.trst_asserted = False

    async def trst(self, low_ns=50.0):
        """TRST pulse with TCK stopped low and TMS high."""
        dut = self.dut
        dut.i_tck.value = 0
        dut.i_tms.value = 1
        self.assert_trst()
        await Timer(low_ns, "ns", round_mode="round")
        self.release_trst()

    async def stop(self, ns):
        """TCK held at its present level."""
        await Timer(ns, "ns", round_mode="round")

    async def tms_reset(self):
        for _ in range(5):
            await self.clock(1)
        assert self.tap.state == tapmodel.RESET

    async def goto(self, state):
        for tms in tapmodel.path(self.tap.state, state):
            await self.clock(tms)

    async def run(self, tms_bits, tdi_bits=None):
        """A TMS sequence, with TDI 0 unless given; returns TDO as sampled at every edge."""
        tdi_bits = tdi_bits or [0] * len(tms_bits)
        return [await self.clock(tms, tdi) for tms, tdi in zip(tms_bits, tdi_bits)]

    async def idle(self, edges):
        """Edges with TMS low, entering or staying in Run-Test/Idle."""
        for _ in range(edges):
            await self.clock(0)

    async def _shift(self, value, length, shift_state):
        await self.goto(shift_state)
        captured = 0
        for bit in range(length):
            last = bit == length - 1
            tdo = await self.clock(1 if last else 0, value >> bit & 1)
            captured |= tdo << bit
        return captured

    async def ir_scan(self, instruction, end=tapmodel.IDLE):
        """Instruction scan; returns the captured instruction register."""
        captured = await self._shift(instruction, tapmodel.IR_LENGTH, tapmodel.SHIFT_IR)
        await self.goto(tapmodel.UPDATE_IR)
        await self.goto(end)
        return captured

    async def dr_scan(self, value, length, end=tapmodel.IDLE):
        """Data scan of length bits; returns the captured register."""
        captured = await self._shift(value, length, tapmodel.SHIFT_DR)
        await self.goto(tapmodel.UPDATE_DR)
        await self.goto(end)
        return captured

    async def scan_after_update(self, value, length, idle_edges):
        """Data scan preceded by exactly idle_edges rising edges in Run-Test/Idle after the
        Update-DR that the TAP is in (0 goes straight to Select-DR-Scan)."""
        assert self.tap.state == tapmodel.UPDATE_DR, self.tap.state
        if idle_edges:
            await self.idle(idle_edges)
        return await self.dr_scan(value, length)
