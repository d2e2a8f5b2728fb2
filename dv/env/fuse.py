from cocotb.triggers import FallingEdge, RisingEdge, ValueChange


class FuseController:
    """Streams repair words after every release of i_rst_n, then raises i_fuse_done, and
    answers fuse program requests after a random delay."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.words = []
        self.accepted = []
        self.done_at = None
        self.hold_done = False
        self.gap = (0, 2)
        self.program_delay = (0, 6)
        self.programs = []
        self._load = None

    def start(self):
        self.bench.start_task(self._programs())

    def on_reset_release(self):
        if self._load is not None:
            self._load.cancel()
        self.accepted = []
        self.done_at = None
        self._load = self.bench.start_task(self._stream())

    async def _stream(self):
        dut = self.dut
        rng = self.bench.rng
        dut.i_fuse_valid.value = 0
        dut.i_fuse_done.value = 0
        for word in self.words:
            for _ in range(rng.randint(*self.gap)):
                await RisingEdge(dut.i_clk)
            dut.i_fuse_data.value = word
            dut.i_fuse_valid.value = 1
            while True:
                await FallingEdge(dut.i_clk)
                if self.bench.core_in_reset:
                    return
                if int(dut.o_fuse_ready.value):
                    break
            await RisingEdge(dut.i_clk)
            self.accepted.append(word)
            dut.i_fuse_valid.value = 0
            dut.i_fuse_data.value = rng.getrandbits(128)
        if self.hold_done:
            return
        await RisingEdge(dut.i_clk)
        dut.i_fuse_done.value = 1
        self.done_at = self.bench.cycle

    async def _programs(self):
        dut = self.dut
        rng = self.bench.rng
        while True:
            await FallingEdge(dut.i_clk)
            if not int(dut.o_fuse_prog_valid.value):
                await ValueChange(dut.o_fuse_prog_valid)
                continue
            data = dut.o_fuse_prog_data.value.to_unsigned()
            delay = rng.randint(*self.program_delay)
            for _ in range(delay):
                await RisingEdge(dut.i_clk)
                await FallingEdge(dut.i_clk)
                if not int(dut.o_fuse_prog_valid.value):
                    self.bench.error("o_fuse_prog_valid dropped before i_fuse_prog_ready")
                    break
                if dut.o_fuse_prog_data.value.to_unsigned() != data:
                    self.bench.error("o_fuse_prog_data changed while waiting for i_fuse_prog_ready")
            await RisingEdge(dut.i_clk)
            dut.i_fuse_prog_ready.value = 1
            await FallingEdge(dut.i_clk)
            if int(dut.o_fuse_prog_valid.value):
                self.programs.append((self.bench.cycle, dut.o_fuse_prog_data.value.to_unsigned()))
            await RisingEdge(dut.i_clk)
            dut.i_fuse_prog_ready.value = 0
