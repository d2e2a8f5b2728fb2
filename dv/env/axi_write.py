import logging
import random
from dataclasses import dataclass, field

from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiWriteBus
from cocotbext.axi.axi_channels import AxiAWBus, AxiAWSink, AxiBBus, AxiBSource, AxiWBus, AxiWSink
from cocotbext.axi.axi_slave import AxiSlaveWrite
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.sparse_memory import SparseMemory

from .ports import reader

ADDRESS_SPACE = 1 << 32
BEAT_BYTES = 8
MAX_BEATS = 16
MAX_OUTSTANDING = 4
RESP_OKAY = 0
RESP_SLVERR = 2


class DumpAwBus(AxiAWBus):
    _signals = {
        "awid": "o_awid",
        "awaddr": "o_awaddr",
        "awlen": "o_awlen",
        "awsize": "o_awsize",
        "awburst": "o_awburst",
        "awvalid": "o_awvalid",
        "awready": "i_awready",
    }
    _optional_signals = {"awlock": "o_awlock", "awcache": "o_awcache", "awprot": "o_awprot"}


class DumpWBus(AxiWBus):
    _signals = {"wdata": "o_wdata", "wlast": "o_wlast", "wvalid": "o_wvalid", "wready": "i_wready"}
    _optional_signals = {"wstrb": "o_wstrb"}


class DumpBBus(AxiBBus):
    _signals = {"bid": "i_bid", "bvalid": "i_bvalid", "bready": "o_bready"}
    _optional_signals = {"bresp": "i_bresp"}


@dataclass
class Burst:
    """One write burst as the slave saw it. Cycles count rising edges of i_clk as Bench.cycle
    does, each the edge at which the handshake took place. beats holds (cycle, data, strobe,
    last) of every beat taken for the burst."""

    number: int
    address: int
    length: int
    aw_cycle: int
    fields: dict = field(default_factory=dict)
    beats: list = field(default_factory=list)
    last_cycle: int = None
    b_cycle: int = None
    resp: int = None
    abandoned: bool = False

    @property
    def data(self):
        return [beat[1] for beat in self.beats]

    @property
    def answered(self):
        return self.b_cycle is not None


class _Sink:
    """Mixin of the AW and W sinks: time-stamps each handshake and refuses beats once the slave
    hangs on the channel. _transaction_obj is called in the cycle of the handshake, just before
    the sink decides its next ready, so a refusal takes effect from the next beat on."""

    def __init__(self, slave, name, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.slave = slave
        self.name = name

    def _transaction_obj(self):
        obj = super()._transaction_obj()
        obj.cycle = self.slave.bench.cycle
        self.slave._handshake(self.name)
        return obj

    def full(self):
        return super().full() or self.slave._refuse(self.name)


class AwSink(_Sink, AxiAWSink):
    pass


class WSink(_Sink, AxiWSink):
    pass


class WriteSlave(AxiSlaveWrite):
    """cocotbext-axi write slave whose burst process follows the modes of DumpSlave. Protocol
    faults are reported to the bench instead of stopping the process."""

    def __init__(self, owner, bus, clock, reset):
        # AxiSlaveWrite.__init__ is not called, because it builds sinks of its own that would
        # drive the ready signals beside these.
        self.owner = owner
        self.bus = bus
        self.clock = clock
        self.reset = reset
        self.target = owner.memory
        self.log = logging.getLogger("cocotb.dump_slave")
        self.log.setLevel(logging.WARNING)
        self.aw_channel = AwSink(owner, "aw", bus.aw, clock, reset, False)
        self.aw_channel.queue_occupancy_limit = 2
        self.w_channel = WSink(owner, "w", bus.w, clock, reset, False)
        self.w_channel.queue_occupancy_limit = 2
        self.b_channel = AxiBSource(bus.b, clock, reset, False)
        self.b_channel.queue_occupancy_limit = MAX_OUTSTANDING
        for channel in (self.aw_channel, self.w_channel, self.b_channel):
            channel.log.setLevel(logging.WARNING)
        self.byte_lanes = BEAT_BYTES
        self._process_write_cr = None
        self._init_reset(reset, False)

    async def _process_write(self):
        owner = self.owner
        while True:
            aw = await self.aw_channel.recv()
            burst = owner._open_burst(aw)
            for index in range(burst.length):
                w = await self.w_channel.recv()
                burst.beats.append((w.cycle, int(w.wdata), int(getattr(w, "wstrb", 0xFF)), int(w.wlast)))
                if int(w.wlast) != (index == burst.length - 1):
                    owner.bench.error(f"AXI write burst {burst.number} at {burst.address:#x}: WLAST "
                                      f"{int(w.wlast)} on beat {index} of {burst.length}")
            burst.last_cycle = burst.beats[-1][0]
            error = owner._wants_error(burst)
            if not error:
                for index, (_, data, strobe, _) in enumerate(burst.beats):
                    address = burst.address + BEAT_BYTES * index
                    if address + BEAT_BYTES <= ADDRESS_SPACE:
                        owner._store(address, data, strobe)
            burst.resp = RESP_SLVERR if error else RESP_OKAY
            if owner._silent(burst, "b"):
                await Event().wait()
            if owner.response_delay:
                await owner.bench.cycles(owner.response_delay)
            b = self.b_channel._transaction_obj()
            b.bid = int(burst.fields.get("awid", 0))
            b.bresp = AxiResp.SLVERR if error else AxiResp.OKAY
            owner.responses_due.append(burst)
            await self.b_channel.send(b)


class DumpSlave:
    """System memory on the AXI write channels of mbst_top, with a log of every burst.

    Default: every address, beat and response accepted or given at once. Modes, each set before
    power-on or during a test:
      backpressure(aw, w, b)  random pauses with these probabilities per cycle
      slow(n)                 one data beat every n cycles, in place of the pauses on W
      error_bursts, error_addresses   SLVERR for bursts by number or start address
      hang(burst, channel)    from burst number burst on, stop the channel: "aw" never takes the
                              address, "w" takes the address but no beat, "b" never answers
      response_delay          cycles between the last beat and the response
    Burst numbers count address handshakes from power-on, across core resets. The slave and
    its channels are reset with i_rst_n, and bursts in flight at a reset are marked
    abandoned."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.memory = SparseMemory(ADDRESS_SPACE)
        self.write_if = None
        self.rng = random.Random(f"dump slave {bench.seed}")
        self.bursts = []
        self.responses_due = []
        self.resets = []
        self.error_bursts = set()
        self.error_addresses = set()
        self.hang_burst = None
        self.hang_channel = None
        self.response_delay = 0
        self.pause_rates = (0.0, 0.0, 0.0)
        self.slow_every = 1
        self.aw_count = 0
        self.w_count = 0
        self.aw_lengths = []

    @property
    def present(self):
        return hasattr(self.dut, "o_awvalid")

    def start(self):
        if not self.present:
            return
        dut = self.dut
        bus = AxiWriteBus.from_channels(DumpAwBus(dut), DumpWBus(dut), DumpBBus(dut))
        self._awlen = reader(dut.o_awlen)
        self.write_if = WriteSlave(self, bus, dut.i_clk, dut.i_rst_n)
        self._apply_pauses()
        self.bench.start_task(self._watch_responses())

    # modes
    def _pauses(self, rate):
        while True:
            yield self.rng.random() < rate

    def backpressure(self, aw=0.0, w=0.0, b=0.0):
        """Random pauses on each channel; 0 removes them."""
        self.pause_rates = (aw, w, b)
        self._apply_pauses()

    def slow(self, every):
        """Take one data beat every `every` cycles (1 removes the limit)."""
        self.slow_every = every
        self._apply_pauses()

    def _apply_pauses(self):
        if self.write_if is None:
            return
        aw, w, b = self.pause_rates
        every = self.slow_every

        def slow():
            while True:
                yield from [True] * (every - 1) + [False]

        channels = ((self.write_if.aw_channel, self._pauses(aw) if aw else None),
                    (self.write_if.w_channel, slow() if every > 1 else self._pauses(w) if w else None),
                    (self.write_if.b_channel, self._pauses(b) if b else None))
        for channel, pauses in channels:
            if pauses is None:
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(pauses)

    def hang(self, burst, channel="aw"):
        """Stop answering from burst number burst on, on one channel."""
        if channel not in ("aw", "w", "b"):
            raise ValueError(f"unknown channel {channel}")
        self.hang_burst = burst
        self.hang_channel = channel
        self._wake_sinks()

    def release(self):
        """End a hang of the aw or w channel; a response withheld by a hang of b is never sent."""
        self.hang_burst = None
        self.hang_channel = None
        self._wake_sinks()

    def _wake_sinks(self):
        if self.write_if is not None:
            self.write_if.aw_channel.wake_event.set()
            self.write_if.w_channel.wake_event.set()

    # hooks of the channels
    def _handshake(self, channel):
        if channel == "aw":
            self.aw_count += 1
            self.aw_lengths.append(self._awlen() + 1)
            self.write_if.w_channel.wake_event.set()
        else:
            self.w_count += 1

    def _refuse(self, channel):
        if self.hang_burst is None or channel != self.hang_channel:
            return False
        if channel == "aw":
            return self.aw_count >= self.hang_burst
        # W refuses the first beat of the hung burst once the lengths of all bursts before it are known
        if len(self.aw_lengths) < self.hang_burst:
            return False
        return self.w_count >= sum(self.aw_lengths[: self.hang_burst])

    def _silent(self, burst, channel):
        return self.hang_channel == channel and self.hang_burst is not None and burst.number >= self.hang_burst

    def _wants_error(self, burst):
        return burst.number in self.error_bursts or burst.address in self.error_addresses

    def _open_burst(self, aw):
        fields = {name: int(getattr(aw, name, 0)) for name in ("awid", "awsize", "awburst", "awlock", "awcache",
                                                                 "awprot")}
        burst = Burst(len(self.bursts), int(aw.awaddr), int(aw.awlen) + 1, aw.cycle, fields)
        self.bursts.append(burst)
        self._check_address(burst)
        return burst

    def _store(self, address, data, strobe):
        raw = data.to_bytes(BEAT_BYTES, "little")
        for lane in range(BEAT_BYTES):
            if strobe >> lane & 1:
                self.memory.write(address + lane, raw[lane : lane + 1])

    def _check_address(self, burst):
        error = self.bench.error
        name = f"AXI write burst {burst.number} at {burst.address:#x}"
        expected = {"awid": 0, "awsize": 3, "awburst": 1, "awlock": 0, "awcache": 0, "awprot": 0}
        for signal, value in expected.items():
            if burst.fields[signal] != value:
                error(f"{name}: {signal} {burst.fields[signal]}, fixed value {value}")
        if burst.length > MAX_BEATS:
            error(f"{name}: {burst.length} beats")
        span = BEAT_BYTES * (1 << (burst.length - 1).bit_length())
        if burst.address % span:
            error(f"{name}: not aligned to its {span}-byte span")
        if self.outstanding() > MAX_OUTSTANDING:
            error(f"{name}: {self.outstanding()} bursts outstanding")

    async def _watch_responses(self):
        """Cycle of every response handshake; o_bready must be high with i_bvalid."""
        dut = self.dut
        bvalid = reader(dut.i_bvalid)
        bready = reader(dut.o_bready)
        edge = RisingEdge(dut.i_clk)
        while True:
            await RisingEdge(dut.i_bvalid)
            while True:
                await edge
                if not bvalid():
                    break
                if not bready():
                    self.bench.error("o_bready low with i_bvalid high")
                    continue
                if self.responses_due:
                    self.responses_due.pop(0).b_cycle = self.bench.cycle
                await FallingEdge(dut.i_clk)
                if not bvalid():
                    break

    def on_reset(self):
        """A core reset abandons every burst not yet answered."""
        self.resets.append(self.bench.cycle)
        for burst in self.bursts:
            if not burst.answered:
                burst.abandoned = True
        self.responses_due = []

    # views for the tests
    def outstanding(self):
        return sum(1 for burst in self.bursts if not burst.answered and not burst.abandoned)

    def since(self, cycle):
        """Bursts addressed at or after a cycle."""
        return [burst for burst in self.bursts if burst.aw_cycle >= cycle]

    def last_response(self):
        cycles = [burst.b_cycle for burst in self.bursts if burst.b_cycle is not None]
        return max(cycles) if cycles else None

    def read(self, address, length):
        return self.memory.read(address, length)

    def write(self, address, data):
        """Preload memory, for example stale data in a buffer."""
        self.memory.write(address, bytes(data))

    def beats(self, address, count):
        data = self.memory.read(address, BEAT_BYTES * count)
        return [int.from_bytes(data[BEAT_BYTES * i : BEAT_BYTES * (i + 1)], "little") for i in range(count)]
