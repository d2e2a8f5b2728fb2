import logging
import random

from cocotb.triggers import Event, FallingEdge, First, RisingEdge
from cocotbext.axi import AxiReadBus
from cocotbext.axi.axi_channels import AxiARBus, AxiRBus
from cocotbext.axi.axi_ram import AxiRamRead

from .ports import reader


class FlashArBus(AxiARBus):
    _signals = {
        "arid": "o_arid",
        "araddr": "o_araddr",
        "arlen": "o_arlen",
        "arsize": "o_arsize",
        "arburst": "o_arburst",
        "arvalid": "o_arvalid",
        "arready": "i_arready",
    }
    _optional_signals = {"arlock": "o_arlock", "arcache": "o_arcache", "arprot": "o_arprot"}


class FlashRBus(AxiRBus):
    _signals = {"rid": "i_rid", "rdata": "i_rdata", "rlast": "i_rlast", "rvalid": "i_rvalid", "rready": "o_rready"}
    _optional_signals = {"rresp": "i_rresp"}


class FlashError(Exception):
    pass


class FlashRead(AxiRamRead):
    """AxiRam read side with fault modes. A beat is named by its flash address divided by 8:
    error_beat answers SLVERR on that beat, stall_beat holds that beat (forever, or for
    stall_cycles before it and every later beat is sent)."""

    def __init__(self, flash, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.flash = flash

    async def _read(self, address, length):
        flash = self.flash
        beat = address // 8
        if flash.stall_beat is not None and beat == flash.stall_beat:
            if flash.stall_cycles is None:
                await Event().wait()
            await flash.bench.cycles(flash.stall_cycles)
            flash.late_beats_sent = True
        if flash.error_beat is not None and beat == flash.error_beat:
            raise FlashError(f"error beat {beat}")
        return await super()._read(address, length)


class Flash:
    """Boot flash as a cocotbext-axi RAM behind the AXI read manager."""

    def __init__(self, bench, size=1 << 16):
        self.bench = bench
        self.dut = bench.dut
        self.size = size
        self.image = b""
        self.read_if = None
        self.error_beat = None
        self.stall_beat = None
        self.stall_cycles = None
        self.late_beats_sent = False
        self.backpressure = True
        self.rng = random.Random(f"flash {bench.seed}")
        self.outstanding = 0

    def start(self):
        bus = AxiReadBus.from_channels(FlashArBus(self.dut), FlashRBus(self.dut))
        self.read_if = FlashRead(self, bus, self.dut.i_clk, self.dut.i_rst_n, reset_active_level=False, size=self.size)
        self.read_if.log.setLevel(logging.WARNING)
        self.read_if.ar_channel.log.setLevel(logging.WARNING)
        self.read_if.r_channel.log.setLevel(logging.WARNING)
        self.load(self.image)
        self.bench.start_task(self._check_requests())

    def _pauses(self, rate):
        while True:
            yield self.rng.random() < rate

    # The pause generators run a process at every clock edge, so backpressure is applied only
    # from the first request of a fetch until its last beat has been taken.
    def _pause(self, on):
        for channel, rate in ((self.read_if.ar_channel, 0.4), (self.read_if.r_channel, 0.3)):
            if on:
                channel.set_pause_generator(self._pauses(rate))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def on_reset(self):
        self.outstanding = 0

    def load(self, image, fill=0xFF):
        """Image at FLASH_BASE 0, erased flash after it."""
        self.image = bytes(image)
        if self.read_if is not None:
            self.read_if.write(0, bytes([fill]) * self.size)
            self.read_if.write(0, self.image)

    async def _check_requests(self):
        dut = self.dut
        arvalid = reader(dut.o_arvalid)
        arready = reader(dut.i_arready)
        rvalid = reader(dut.i_rvalid)
        rready = reader(dut.o_rready)
        rlast = reader(dut.i_rlast)
        while True:
            await FallingEdge(dut.i_clk)
            if rvalid() and rready() and rlast() and self.outstanding:
                self.outstanding -= 1
            if not arvalid():
                if not self.outstanding:
                    if self.backpressure:
                        self._pause(False)
                    await RisingEdge(dut.o_arvalid)
                    if self.backpressure:
                        self._pause(True)
                elif not rvalid():
                    await First(RisingEdge(dut.i_rvalid), RisingEdge(dut.o_arvalid))
                continue
            if not arready():
                continue
            self.outstanding += 1
            address = dut.o_araddr.value.to_unsigned()
            length = dut.o_arlen.value.to_unsigned()
            fixed = {
                "arid": dut.o_arid.value.to_unsigned(),
                "arsize": dut.o_arsize.value.to_unsigned() ^ 3,
                "arburst": dut.o_arburst.value.to_unsigned() ^ 1,
                "arlock": int(dut.o_arlock.value),
                "arcache": dut.o_arcache.value.to_unsigned(),
                "arprot": dut.o_arprot.value.to_unsigned(),
            }
            for name, value in fixed.items():
                if value:
                    self.bench.error(f"AXI {name} is not its fixed value in the burst at {address:#x}")
            if address % 8:
                self.bench.error(f"AXI burst address {address:#x} is not 8-byte aligned")
            if length > 15:
                self.bench.error(f"AXI burst at {address:#x} has arlen {length}")
            if (address & 0xFFF) + 8 * (length + 1) > 0x1000:
                self.bench.error(f"AXI burst at {address:#x} crosses a 4 KB boundary")
