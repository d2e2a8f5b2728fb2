from cocotb.triggers import Timer

from model import tap as tapmodel


class JtagDriver:
    """Drives the TAP pins as a debugger does. TMS and TDI change at the falling edge of
    TCK and TDO is sampled just before the rising edge. The driver tracks the TAP state
    with the model, and every scan checks that o_tdo_en is high exactly in the shift states."""

    def __init__(self, dut, period_ns=20.0):
        self.dut = dut
        self.period_ns = period_ns
        self.tap = tapmodel.Tap()
        self.edges = 0
        self.tdo_en_errors = []

    @property
    def state(self):
        return self.tap.state

    def idle_pins(self):
        dut = self.dut
        dut.i_tck.value = 0
        dut.i_tms.value = 1
        dut.i_tdi.value = 0

    async def clock(self, tms, tdi=0):
        """One TCK cycle, low half then high half; returns TDO as sampled before the rise."""
        dut = self.dut
        half = self.period_ns / 2
        dut.i_tms.value = tms
        dut.i_tdi.value = tdi
        await Timer(half, "ns")
        tdo = int(dut.o_tdo.value)
        enable = int(dut.o_tdo_en.value)
        expected = self.tap.state in tapmodel.SHIFT_STATES
        if enable != expected:
            self.tdo_en_errors.append((self.edges, self.tap.state, enable))
        dut.i_tck.value = 1
        self.tap.step(tms, tdi)
        self.edges += 1
        await Timer(half, "ns")
        dut.i_tck.value = 0
        return tdo

    async def trst(self, low_ns=50.0):
        """TRST pulse with TCK stopped low and TMS high."""
        dut = self.dut
        dut.i_tck.value = 0
        dut.i_tms.value = 1
        dut.i_trst_n.value = 0
        await Timer(low_ns, "ns")
        dut.i_trst_n.value = 1
        self.tap.reset()

    async def tms_reset(self):
        for _ in range(5):
            await self.clock(1)
        assert self.tap.state == tapmodel.RESET

    async def goto(self, state):
        for tms in tapmodel.path(self.tap.state, state):
            await self.clock(tms)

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
