from cocotb.triggers import FallingEdge, RisingEdge, ValueChange

from model import records as rec

# the load stores a word at most this many cycles after taking it
WORD_CYCLES = 7
STATUS_POLL_CYCLES = 50


class FuseController:
    """Streams repair words after every release of i_rst_n, then raises i_fuse_done, and
    answers fuse program requests after a random delay, or never while hold_ready is set.

    A request whose valid falls in a core reset before its ready is withdrawn and programs
    nothing. With burn set, every programmed word is added to the words of the next load, after
    the words already held, as a fuse array keeps them."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.words = []
        self.accepted = []
        self.done_at = None
        self.released_at = None
        self.hold_done = False
        self.gap = (0, 2)
        self.program_delay = (0, 6)
        self.hold_ready = False
        self.burn = False
        self.programs = []
        self.withdrawn = []
        self._load = None

    def start(self):
        self.bench.start_task(self._programs())

    def on_reset_release(self):
        if self._load is not None:
            self._load.cancel()
        self.accepted = []
        self.done_at = None
        self.released_at = self.bench.cycle
        self._load = self.bench.start_task(self._stream())

    async def wait_load(self, watchdog_cycles):
        """Poll FUSE_STATUS as firmware does until the load is done, and return its fields. The
        boot watchdog ends the load at the latest, so a load not done one word time after the
        watchdog fails the test."""
        bench = self.bench
        deadline = self.released_at + watchdog_cycles + WORD_CYCLES
        while True:
            polled = bench.cycle
            status = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
            if status["done"]:
                return status
            if polled > deadline:
                raise AssertionError(f"fuse load not done {polled - self.released_at} cycles after reset, "
                                     f"{len(self.accepted)} of {len(self.words)} words taken")
            await bench.cycles(STATUS_POLL_CYCLES)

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
            waited = 0
            withdrawn = False
            while waited < delay or self.hold_ready:
                await RisingEdge(dut.i_clk)
                await FallingEdge(dut.i_clk)
                waited += 1
                if not int(dut.o_fuse_prog_valid.value):
                    # after a one-cycle reset the fall shows in the first cycle out of reset
                    if self.bench.core_in_reset or self.bench.cycle - self.bench.last_reset_cycle <= 1:
                        self.withdrawn.append((self.bench.cycle, data))
                    else:
                        self.bench.error("o_fuse_prog_valid dropped before i_fuse_prog_ready")
                    withdrawn = True
                    break
                if dut.o_fuse_prog_data.value.to_unsigned() != data:
                    self.bench.error("o_fuse_prog_data changed while waiting for i_fuse_prog_ready")
            if withdrawn:
                continue
            await RisingEdge(dut.i_clk)
            dut.i_fuse_prog_ready.value = 1
            await FallingEdge(dut.i_clk)
            if int(dut.o_fuse_prog_valid.value):
                word = dut.o_fuse_prog_data.value.to_unsigned()
                self.programs.append((self.bench.cycle, word))
                if self.burn:
                    self.words.append(word)
            await RisingEdge(dut.i_clk)
            dut.i_fuse_prog_ready.value = 0
