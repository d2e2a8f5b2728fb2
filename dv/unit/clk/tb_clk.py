import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from env.unit_bench import bit_edges, edges, lowest, word_changes
from model.bira import set_bits
from model import records as rec
from model.records import (CAPTURE_TIMEOUT_CYCLES, FAULT_CAPTURE_TIMEOUT, FAULT_CLKSEL_TIMEOUT,
                           FAULT_LOCK_LOSS, FAULT_LOCK_TIMEOUT, LOCK_STABLE_CYCLES, NUM_PARTITIONS)

TIMEOUT_UNIT = 1024
SYNC_STAGES = 2

CLK_FAULTS = {
    FAULT_LOCK_TIMEOUT: "lock_timeout",
    FAULT_LOCK_LOSS: "lock_lost",
    FAULT_CLKSEL_TIMEOUT: "clksel_timeout",
    FAULT_CAPTURE_TIMEOUT: "capture_timeout",
}

# A model output edge may trail or lead the RTL by this many cycles, because the contract
# fixes the order of steps and the synchronizer depth but not the register stages between.
LAG = range(-2, 3)

PLL_SIGNALS = ["pll_req", "pll_ready", "clk_sel_req", "clock_ready", "lock_lost", "lock_timeout",
               "clksel_timeout"]
CAPTURE_SIGNALS = ["cap_req", "capture_ack", "capture_busy", "capture_stuck"]
INPUT_PORTS = {
    "rst_n": "i_rst_n",
    "at_speed": "i_at_speed",
    "osc_need": "i_osc_pll_need",
    "pll_lock": "i_pll_lock",
    "clk_sel_ack": "i_clk_sel_ack",
    "capture_req": "i_capture_req",
    "capture_mask": "i_capture_mask",
    "capture_los": "i_capture_los",
    "cap_done": "i_cap_done",
}
MASK_W = 4


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


def pack_config(**values):
    """Pack config_t, unused fields random so that the unit must ignore them."""
    return rec.pack_config(random, **values)


class CaptureModel:
    """One capture channel: four-phase request, done, drop, done low, acknowledge."""

    def __init__(self):
        self.phase = "idle"
        self.mask = 0
        self.los = 0
        self.elapsed = 0
        self.launch_sample = 0

    def step(self, request, mask, los, done):
        stuck_event = False
        self.launch_sample = 0
        if self.phase == "idle":
            if request:
                # a done still high from an earlier handshake has to fall first
                self.phase = "wait_low" if done else "request"
                self.mask = mask
                self.los = los
                self.elapsed = 0
                self.launch_sample = int(self.phase == "request" and los)
        elif self.phase == "ack":
            self.phase = "idle"
        elif self.phase in ("wait_low", "request", "drop"):
            self.elapsed += 1
            if self.phase == "wait_low" and not done:
                self.phase = "request"
                self.launch_sample = int(self.los and self.elapsed <= CAPTURE_TIMEOUT_CYCLES)
            elif self.phase == "request" and done:
                self.phase = "drop"
            elif self.phase == "drop" and not done:
                self.phase = "ack"
            if self.phase != "ack" and self.elapsed > CAPTURE_TIMEOUT_CYCLES:
                self.phase = "stuck"
                stuck_event = True
        return stuck_event

    def outputs(self):
        return {
            "cap_req": int(self.phase == "request"),
            "cap_mask": self.mask if self.phase == "request" else 0,
            "cap_los": self.los if self.phase == "request" else 0,
            "capture_ack": int(self.phase == "ack"),
            "capture_busy": int(self.phase != "idle"),
            "capture_stuck": int(self.phase == "stuck"),
        }


class ClockModel:
    """PLL request, lock qualification and clock-select handshake as the contract states them."""

    def __init__(self, lock_timeout, clksel_timeout):
        self.lock_limit = lock_timeout * TIMEOUT_UNIT
        self.select_limit = clksel_timeout
        self.reset()

    def reset(self):
        self.pll = "off"
        self.select = "off"
        self.select_held = 0
        self.held = 0
        self.stable = 0
        self.elapsed = 0
        self.select_elapsed = 0
        self.pulses = {"lock_lost": 0, "lock_timeout": 0, "clksel_timeout": 0, "capture_timeout": 0}
        # done is not trusted low before it has been sampled after the reset
        self.pipe = deque([(0, 0, (1 << NUM_PARTITIONS) - 1)] * SYNC_STAGES)
        self.channels = [CaptureModel() for _ in range(NUM_PARTITIONS)]

    def select_timer(self):
        self.select_elapsed += 1
        return self.select_elapsed > self.select_limit

    def step(self, inputs):
        if not inputs["rst_n"]:
            self.reset()
            return
        lock, ack, done = self.pipe.popleft()
        self.pipe.append((inputs["pll_lock"], inputs["clk_sel_ack"], inputs["cap_done"]))
        at_speed = inputs["at_speed"] != 0
        need = at_speed or bool(inputs["osc_need"])
        pulses = dict.fromkeys(self.pulses, 0)
        timed_out = False

        # requesters present at a lock event, each one cleared as it lets go
        requesters = inputs["at_speed"] | (inputs["osc_need"] << NUM_PARTITIONS)
        self.held &= requesters
        # at-speed requesters of a select timeout, each one cleared as it lets go
        self.select_held &= inputs["at_speed"]
        select_hold = self.select_held != 0

        if self.pll == "off":
            if need:
                self.pll = "locking"
                self.stable = 0
                self.elapsed = 0
        elif self.pll == "locking":
            if not need:
                self.pll = "off"
            else:
                self.stable = self.stable + 1 if lock else 0
                self.elapsed += 1
                if self.stable >= LOCK_STABLE_CYCLES:
                    self.pll = "locked"
                    self.select = "off"
                    self.select_elapsed = 0
                elif self.elapsed > self.lock_limit:
                    pulses["lock_timeout"] = 1
                    self.pll = "blocked"
                    self.held = requesters
        elif self.pll == "locked":
            if not lock:
                pulses["lock_lost"] = 1
                self.held = requesters
                self.pll = "blocked" if self.select == "off" else "restore"
                self.select = "off"
                self.select_elapsed = 0
            elif self.select == "off":
                if at_speed and not select_hold and not ack:
                    self.select = "request"
                    self.select_elapsed = 0
                elif at_speed and not select_hold:
                    # the acknowledge is still high, and the wait for its fall is timed
                    timed_out = self.select_timer()
                else:
                    self.select_elapsed = 0
                    if not need:
                        self.pll = "off"
            elif self.select == "request":
                if ack:
                    self.select = "on"
                elif not at_speed:
                    self.select = "release"
                    self.select_elapsed = 0
                elif self.select_timer():
                    timed_out = True
                    self.select = "off"
            elif self.select == "on":
                if not at_speed:
                    self.select = "release"
                    self.select_elapsed = 0
            elif self.select == "release":
                if not ack:
                    self.select = "off"
                elif self.select_timer():
                    timed_out = True
                    self.select = "off"
        elif self.pll == "restore":
            if not ack:
                self.pll = "blocked"
            elif self.select_timer():
                timed_out = True
                self.pll = "blocked"
        elif self.pll == "blocked":
            if not self.held:
                self.pll = "off"

        if timed_out:
            pulses["clksel_timeout"] = 1
            self.select_held = inputs["at_speed"]
            self.select_elapsed = 0

        for p, channel in enumerate(self.channels):
            if channel.step((inputs["capture_req"] >> p) & 1, field(inputs["capture_mask"], p, MASK_W),
                            (inputs["capture_los"] >> p) & 1, (done >> p) & 1):
                pulses["capture_timeout"] = 1
        self.pulses = pulses

    def outputs(self):
        out = {
            "pll_req": int(self.pll in ("locking", "locked", "restore")),
            "pll_ready": int(self.pll == "locked"),
            "clk_sel_req": int(self.pll == "locked" and self.select in ("request", "on")),
            "clock_ready": int(self.pll == "locked" and self.select == "on"),
        }
        out.update({name: self.pulses[name] for name in ("lock_lost", "lock_timeout", "clksel_timeout")})
        fault = 0
        for bit, name in CLK_FAULTS.items():
            fault |= self.pulses[name] << bit
        out["fault_events"] = fault
        channels = [channel.outputs() for channel in self.channels]
        for name in CAPTURE_SIGNALS + ["cap_los"]:
            out[name] = sum(values[name] << p for p, values in enumerate(channels))
        out["cap_mask"] = sum(values["cap_mask"] << (MASK_W * p) for p, values in enumerate(channels))
        return out

    def launch_samples(self):
        """Launch sample of every channel in the cycle of the last step."""
        return sum(channel.launch_sample << p for p, channel in enumerate(self.channels))


def expand(request):
    """The cap_mask bits of the partitions in request."""
    return sum(((1 << MASK_W) - 1) << (MASK_W * p) for p in set_bits(request))


def bit_counts(words):
    """How often each bit is set over a list of words."""
    counts = [0] * NUM_PARTITIONS
    for word in words:
        for bit in set_bits(word):
            counts[bit] += 1
    return counts


def compare_edges(label, expected, observed):
    assert len(expected) == len(observed), (
        f"{label}: model has {len(expected)} edges, RTL {len(observed)}\n"
        f"  model {expected[:12]}\n  rtl   {observed[:12]}")
    for (model_cycle, model_value), (rtl_cycle, rtl_value) in zip(expected, observed):
        assert model_value == rtl_value and rtl_cycle - model_cycle in LAG, (
            f"{label}: model edge {model_value} at {model_cycle}, RTL {rtl_value} at {rtl_cycle}")


class Bench:
    """Drives the unit once per cycle from agents and keeps the input and output traces."""

    def __init__(self, dut, lock_timeout=4, clksel_timeout=64):
        self.dut = dut
        self.lock_timeout = lock_timeout
        self.clksel_timeout = clksel_timeout
        self.inputs = {"rst_n": 0, "at_speed": 0, "osc_need": 0, "pll_lock": 0, "clk_sel_ack": 0,
                       "capture_req": 0, "capture_mask": 0, "capture_los": 0, "cap_done": 0}
        self.in_trace = []
        self.out_trace = []
        self.agents = []
        self.cycle = 0
        self.driven = {}
        self.started = False
        dut.i_config.value = pack_config(lock_timeout=lock_timeout, clksel_timeout=clksel_timeout)
        self.drive()
        Clock(dut.i_clk, 2500, unit="ps").start()

    def drive(self):
        for name, value in self.inputs.items():
            if self.driven.get(name) != value:
                getattr(self.dut, INPUT_PORTS[name]).value = value
                self.driven[name] = value

    def sample(self):
        dut = self.dut
        return {
            "pll_req": int(dut.o_pll_req.value),
            "pll_ready": int(dut.o_pll_ready.value),
            "clk_sel_req": int(dut.o_clk_sel_req.value),
            "clock_ready": int(dut.o_clock_ready.value),
            "lock_lost": int(dut.o_lock_lost.value),
            "lock_timeout": int(dut.o_lock_timeout.value),
            "clksel_timeout": int(dut.o_clksel_timeout.value),
            "fault_events": int(dut.o_fault_events.value),
            "cap_req": int(dut.o_cap_req.value),
            "cap_mask": int(dut.o_cap_mask.value),
            "cap_los": int(dut.o_cap_los.value),
            "launch_sample": int(dut.o_launch_sample.value),
            "capture_ack": int(dut.o_capture_ack.value),
            "capture_busy": int(dut.o_capture_busy.value),
            "capture_stuck": int(dut.o_capture_stuck.value),
        }

    async def run(self, cycles):
        # The outputs of a rising edge hold until the next one, so they are read at the falling
        # edge that follows it, before the inputs change.
        if not self.started and cycles:
            await RisingEdge(self.dut.i_clk)
            self.started = True
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            out = self.sample()
            self.out_trace.append(out)
            for agent in self.agents:
                agent.step(self, out)
            self.drive()
            # the launch sample depends on this cycle's request, so it is read after the drive
            await ReadOnly()
            out["launch_sample"] = int(self.dut.o_launch_sample.value)
            self.in_trace.append(dict(self.inputs))
            self.cycle += 1

    async def reset(self, cycles=4):
        # the change is driven at the next falling edge, so the trace stays exact
        self.inputs["rst_n"] = 0
        await self.run(cycles)
        self.inputs["rst_n"] = 1

    def set_field(self, key, index, width, value):
        clear = self.inputs[key] & ~(((1 << width) - 1) << (index * width))
        self.inputs[key] = clear | (value << (index * width))

    def set_bit(self, key, bit, value):
        if value:
            self.inputs[key] |= 1 << bit
        else:
            self.inputs[key] &= ~(1 << bit)

    def check(self):
        """Compare every output against the model run over the same input trace."""
        model = ClockModel(self.lock_timeout, self.clksel_timeout)
        expected = [model.outputs()]
        samples = []
        for inputs in self.in_trace[:-1]:
            model.step(inputs)
            samples.append(model.launch_samples())
            expected.append(model.outputs())
        keys = PLL_SIGNALS + CAPTURE_SIGNALS + ["fault_events"]
        model = {key: word_changes(expected, key) for key in keys}
        rtl = {key: word_changes(self.out_trace, key) for key in keys}
        for name in PLL_SIGNALS:
            compare_edges(name, bit_edges(model[name]), bit_edges(rtl[name]))
        for bit, name in CLK_FAULTS.items():
            compare_edges(f"fault {name}", bit_edges(model["fault_events"], bit), bit_edges(rtl["fault_events"], bit))
        other = ~sum(1 << bit for bit in CLK_FAULTS)
        assert all(value & other == 0 for _, value in rtl["fault_events"])
        model_samples = bit_counts(samples)
        rtl_samples = bit_counts(out["launch_sample"] for out, inputs in zip(self.out_trace, self.in_trace)
                                 if inputs["rst_n"])
        for p in range(NUM_PARTITIONS):
            for name in CAPTURE_SIGNALS:
                compare_edges(f"{name}[{p}]", bit_edges(model[name], p), bit_edges(rtl[name], p))
            model_fields = [(field(expected[c]["cap_mask"], p, MASK_W), (expected[c]["cap_los"] >> p) & 1)
                            for c, value in bit_edges(model["cap_req"], p) if value]
            rtl_fields = [(field(self.out_trace[c]["cap_mask"], p, MASK_W),
                           (self.out_trace[c]["cap_los"] >> p) & 1)
                          for c, value in bit_edges(rtl["cap_req"], p) if value]
            assert model_fields == rtl_fields, f"request fields[{p}]: model {model_fields}, RTL {rtl_fields}"
            # one launch sample per launch-on-shift request, as many as the model has
            assert model_samples[p] == rtl_samples[p], (
                f"launch samples[{p}]: model {model_samples[p]}, RTL {rtl_samples[p]}")
        self.check_invariants()

    def check_invariants(self):
        for cycle, out in enumerate(self.out_trace):
            # the first sample follows a reset edge, later ones follow the traced inputs
            in_reset = cycle == 0 or not self.in_trace[cycle - 1]["rst_n"]
            if in_reset:
                assert out["pll_req"] == 0 and out["cap_req"] == 0 and out["clk_sel_req"] == 0
            assert not out["clock_ready"] or (out["pll_ready"] and out["clk_sel_req"]), cycle
            assert not out["pll_ready"] or out["pll_req"], cycle
            assert out["cap_req"] & out["capture_stuck"] == 0, cycle
        # request fields held with the request and 0 without it, and the launch sample in the cycle
        # whose ending edge raises a launch-on-shift request, on every partition at once
        trace = self.out_trace
        for cycle, out in enumerate(trace):
            request = out["cap_req"]
            masks = out["cap_mask"]
            los = out["cap_los"]
            held = expand(request)
            assert masks & ~held == 0 and los & ~request == 0, (cycle, hex(masks), hex(los))
            before = trace[cycle - 1]
            for p in set_bits(request):
                mask = field(masks, p, MASK_W)
                assert mask != 0, (p, cycle)
                if (before["cap_req"] >> p) & 1:
                    assert (mask, (los >> p) & 1) == (field(before["cap_mask"], p, MASK_W), (before["cap_los"] >> p) & 1)
            if cycle + 1 < len(trace) and self.in_trace[cycle]["rst_n"]:
                after = trace[cycle + 1]
                wanted = after["cap_req"] & ~request & after["cap_los"]
                assert out["launch_sample"] == wanted, (lowest(out["launch_sample"] ^ wanted), cycle)
        # a request is raised only when the synchronized done is low
        changes = word_changes(trace, "cap_req")
        for p in range(NUM_PARTITIONS):
            for cycle, value in bit_edges(changes, p):
                if value and cycle >= 1 + SYNC_STAGES:
                    assert not (self.in_trace[cycle - 1 - SYNC_STAGES]["cap_done"] >> p) & 1, (p, cycle)

    def count(self, name, bit=None):
        return sum(1 for _, value in edges(self.out_trace, name, bit) if value == 1)


class Pll:
    """PLL that locks a fixed delay after its request, optionally chattering first."""

    def __init__(self, delay=100, pattern=(), never=False):
        self.delay = delay
        self.pattern = list(pattern)
        self.never = never
        self.since = None
        self.forced_low = False

    def level(self):
        if self.never or self.forced_low or self.since is None or self.since < self.delay:
            return 0
        t = self.since - self.delay
        for level, length in self.pattern:
            if t < length:
                return level
            t -= length
        return 1

    def step(self, bench, out):
        if out["pll_req"]:
            self.since = 0 if self.since is None else self.since + 1
        else:
            self.since = None
            self.forced_low = False
        bench.inputs["pll_lock"] = self.level()


class ClockSelect:
    """Clock-select acknowledge that follows the request, or never answers."""

    def __init__(self, delay=12, never=False, pll=None, lose_lock_after=None):
        self.delay = delay
        self.never = never
        self.stuck_high = False
        self.pll = pll
        self.lose_lock_after = lose_lock_after
        self.history = deque([0] * delay)
        self.raised_at = None

    def step(self, bench, out):
        self.history.append(out["clk_sel_req"])
        level = self.history.popleft()
        if self.never:
            level = 0
        if self.stuck_high:
            level = 1
        if level and not bench.inputs["clk_sel_ack"]:
            self.raised_at = bench.cycle
        if self.lose_lock_after is not None and self.raised_at is not None:
            if bench.cycle - self.raised_at == self.lose_lock_after:
                self.pll.forced_low = True
                bench.inputs["pll_lock"] = 0
        bench.inputs["clk_sel_ack"] = level


class ClockController:
    """Partition clock controller: raises done after the request, drops it after the drop."""

    def __init__(self, partition, rise=(3, 9), fall=(2, 8), never=False, stuck_high=False):
        self.partition = partition
        self.rise = rise
        self.fall = fall
        self.never = never
        self.stuck_high = stuck_high
        self.wait = None
        self.done = 0
        self.captures = []

    def step(self, bench, out):
        request = (out["cap_req"] >> self.partition) & 1
        if self.wait is not None:
            self.wait -= 1
            if self.wait == 0:
                self.wait = None
                if self.done:
                    self.done = 0
                else:
                    self.done = 1
                    self.captures.append((field(out["cap_mask"], self.partition, MASK_W),
                                          (out["cap_los"] >> self.partition) & 1))
        elif not self.done and request and not self.never:
            self.wait = random.randint(*self.rise)
        elif self.done and not request and not self.stuck_high:
            self.wait = random.randint(*self.fall)
        bench.set_bit("cap_done", self.partition, self.done)


class Sequencer:
    """LBIST side of a capture channel: holds the request until the acknowledge."""

    def __init__(self, partition, captures, gap=(0, 20)):
        self.partition = partition
        self.remaining = captures
        self.gap = gap
        self.wait = random.randint(*gap)
        self.requesting = False
        self.acks = 0
        self.requested = []

    def step(self, bench, out):
        ack = (out["capture_ack"] >> self.partition) & 1
        if ack:
            assert self.requesting, f"acknowledge without a request on {self.partition}"
            self.requesting = False
            self.acks += 1
            self.wait = random.randint(*self.gap)
        elif not self.requesting and self.remaining:
            if self.wait == 0:
                self.requesting = True
                self.remaining -= 1
                # every mask but 0, either launch mode
                procedure = (random.randint(1, (1 << MASK_W) - 1), random.getrandbits(1))
                self.requested.append(procedure)
                bench.set_field("capture_mask", self.partition, MASK_W, procedure[0])
                bench.set_bit("capture_los", self.partition, procedure[1])
            else:
                self.wait -= 1
        bench.set_bit("capture_req", self.partition, self.requesting)


class Script:
    """Input changes at fixed cycles after the reset."""

    def __init__(self, events):
        self.events = sorted(events, key=lambda event: event[0])

    def step(self, bench, out):
        while self.events and self.events[0][0] <= bench.cycle:
            _, key, value = self.events.pop(0)
            bench.inputs[key] = value


class TraceNeed:
    """Oscillator trace: drops its PLL need the cycle after a lock timeout, as a skipped trace does."""

    def __init__(self):
        self.stops = 0

    def step(self, bench, out):
        if out["lock_timeout"] and bench.inputs["osc_need"]:
            bench.inputs["osc_need"] = 0
            self.stops += 1


async def start(dut, **config):
    random.seed(cocotb.RANDOM_SEED)
    bench = Bench(dut, **config)
    await bench.reset()
    return bench


@cocotb.test()
async def lock_qualify_switch_release(dut):
    """An at-speed test requests the PLL, qualifies lock, switches and restores the clock."""
    bench = await start(dut)
    pll = Pll(delay=150)
    bench.agents = [pll, ClockSelect(delay=12), Script([(20, "at_speed", 1 << 3),
                                                         (1600, "at_speed", (1 << 3) | (1 << 9)),
                                                         (1900, "at_speed", 1 << 9),
                                                         (2300, "at_speed", 0)])]
    await bench.run(2600)
    bench.check()
    assert bench.count("pll_ready") == 1 and bench.count("clock_ready") == 1
    rise = edges(bench.out_trace, "pll_ready")[0][0]
    request = edges(bench.out_trace, "pll_req")[0][0]
    assert rise - request >= 150 + LOCK_STABLE_CYCLES
    assert bench.out_trace[-1]["pll_req"] == 0 and bench.out_trace[-1]["clk_sel_req"] == 0


@cocotb.test()
async def lock_chatter_restarts_count(dut):
    """Every drop of lock before 1,024 stable cycles restarts the count."""
    bench = await start(dut, lock_timeout=8)
    pattern = [(1, 1000), (0, 1), (1, 1023), (0, 3), (1, 500), (0, 1), (1, 20), (0, 2)]
    bench.agents = [Pll(delay=40, pattern=pattern), ClockSelect(), Script([(10, "at_speed", 1)])]
    await bench.run(4800)
    bench.check()
    request = edges(bench.out_trace, "pll_req")[0][0]
    rise = edges(bench.out_trace, "pll_ready")[0][0]
    settled = 40 + sum(length for _, length in pattern)
    assert rise - request >= settled + LOCK_STABLE_CYCLES
    assert bench.count("lock_lost") == 0 and bench.count("lock_timeout") == 0


@cocotb.test()
async def lock_timeout_blocks_until_requesters_drop(dut):
    """A lock that never qualifies times out, and the request stays down until every requester drops."""
    bench = await start(dut, lock_timeout=2)
    pll = Pll(delay=10, pattern=[(1, 900), (0, 1)] * 4)
    bench.agents = [pll, ClockSelect(),
                    Script([(5, "at_speed", 1 << 7), (1500, "osc_need", 1), (3000, "at_speed", 0),
                            (3200, "osc_need", 0), (3300, "osc_need", 1)])]
    await bench.run(3250)
    pll.pattern = []
    await bench.run(2150)
    bench.check()
    assert bench.count("lock_timeout") == 1
    timeout = edges(bench.out_trace, "lock_timeout")[0][0]
    assert all(out["pll_req"] == 0 for out in bench.out_trace[timeout:3200])
    assert bench.count("pll_req") == 2 and bench.count("pll_ready") == 1
    assert bench.count("clk_sel_req") == 0


@cocotb.test()
async def lock_lost_after_switch(dut):
    """Lock lost the cycle after the select acknowledge aborts and restores the clock."""
    bench = await start(dut)
    pll = Pll(delay=30)
    bench.agents = [pll, ClockSelect(delay=9, pll=pll, lose_lock_after=1),
                    Script([(5, "at_speed", 1 << 2), (2000, "at_speed", 0), (2100, "at_speed", 1 << 2)])]
    await bench.run(3500)
    bench.check()
    assert bench.count("lock_lost") == 2
    first = edges(bench.out_trace, "lock_lost")[0][0]
    assert all(out["pll_req"] == 0 for out in bench.out_trace[first + 20:2000])
    assert bench.count("clock_ready") == 2


@cocotb.test()
async def lock_lost_while_at_speed(dut):
    """Lock lost in the middle of an at-speed test, with the oscillator also using the PLL."""
    bench = await start(dut)
    pll = Pll(delay=60, pattern=[(1, 1500), (0, 4)])
    bench.agents = [pll, ClockSelect(delay=20),
                    Script([(5, "at_speed", 1), (5, "osc_need", 1), (2000, "at_speed", 0),
                            (2100, "osc_need", 0), (2200, "osc_need", 1)])]
    await bench.run(2150)
    pll.pattern = []
    await bench.run(1850)
    bench.check()
    assert bench.count("lock_lost") == 1 and bench.count("clock_ready") == 1
    assert bench.count("pll_ready") == 2


@cocotb.test()
async def clock_select_timeout(dut):
    """An acknowledge that never comes times out, the select stays down until the testers leave."""
    bench = await start(dut, clksel_timeout=200)
    select = ClockSelect(never=True)
    bench.agents = [Pll(delay=20), select,
                    Script([(5, "at_speed", 1 << 12), (1800, "at_speed", (1 << 12) | (1 << 1)),
                            (1900, "osc_need", 1), (2000, "at_speed", 0), (2050, "at_speed", 1)])]
    await bench.run(2030)
    select.never = False
    await bench.run(900)
    bench.check()
    assert bench.count("clksel_timeout") == 1 and bench.count("clock_ready") == 1
    assert bench.count("pll_req") == 1 and bench.count("lock_lost") == 0


@cocotb.test()
async def release_acknowledge_timeout(dut):
    """An acknowledge that never falls times out on the release and holds off the next select."""
    bench = await start(dut, clksel_timeout=100)
    select = ClockSelect(delay=5)
    bench.agents = [Pll(delay=20), select,
                    Script([(5, "at_speed", 1), (1300, "at_speed", 0), (1500, "at_speed", 1),
                            (1900, "at_speed", 0)])]
    await bench.run(1250)
    select.stuck_high = True
    await bench.run(500)
    select.stuck_high = False
    await bench.run(800)
    bench.check()
    assert bench.count("clksel_timeout") == 1
    assert bench.count("clock_ready") == 1


@cocotb.test()
async def release_timeout_then_acknowledge_high(dut):
    """With the PLL kept by the oscillator, an at-speed test that finds the acknowledge still high
    after a release timeout times out as well instead of waiting for it."""
    bench = await start(dut, clksel_timeout=100)
    select = ClockSelect(delay=5)
    bench.agents = [Pll(delay=20), select,
                    Script([(5, "osc_need", 1), (5, "at_speed", 1 << 3), (1300, "at_speed", 0),
                            (1500, "at_speed", 1 << 3), (1800, "at_speed", 0), (2000, "at_speed", 1 << 3),
                            (2300, "at_speed", 0), (2400, "osc_need", 0)])]
    await bench.run(1250)
    select.stuck_high = True
    await bench.run(650)
    select.stuck_high = False
    await bench.run(700)
    bench.check()
    assert bench.count("clksel_timeout") == 2 and bench.count("pll_req") == 1
    release, second = [cycle for cycle, value in edges(bench.out_trace, "clksel_timeout") if value]
    assert 1300 + 100 <= release <= 1300 + 100 + 8
    assert 1500 + 100 <= second <= 1500 + 100 + 8
    assert bench.count("clk_sel_req") == 2 and bench.count("clock_ready") == 2
    assert 2000 < edges(bench.out_trace, "clk_sel_req")[2][0] <= 2000 + 8
    assert bench.out_trace[-1]["pll_req"] == 0


@cocotb.test()
async def select_acknowledge_high_before_request(dut):
    """An acknowledge that is high before an at-speed test needs the switch times out by the select
    timeout. A test that arrives while the timed-out one still runs waits for it, then selects."""
    bench = await start(dut, clksel_timeout=80)
    select = ClockSelect(delay=6)
    select.stuck_high = True
    bench.agents = [Pll(delay=20), select,
                    Script([(5, "at_speed", 1 << 5), (1400, "at_speed", (1 << 5) | (1 << 8)),
                            (1500, "at_speed", 1 << 8), (1700, "at_speed", 0)])]
    await bench.run(1450)
    select.stuck_high = False
    await bench.run(1000)
    bench.check()
    assert bench.count("clksel_timeout") == 1 and bench.count("lock_lost") == 0
    ready = edges(bench.out_trace, "pll_ready")[0][0]
    timeout = edges(bench.out_trace, "clksel_timeout")[0][0]
    assert 80 <= timeout - ready <= 80 + 8
    assert bench.count("clk_sel_req") == 1 and bench.count("clock_ready") == 1
    assert 1500 < edges(bench.out_trace, "clk_sel_req")[0][0] <= 1500 + 8
    assert bench.out_trace[-1]["pll_req"] == 0


@cocotb.test()
async def select_acknowledge_falls_within_timeout(dut):
    """An acknowledge still high at qualification that falls within the select timeout delays the
    select without a fault."""
    bench = await start(dut, clksel_timeout=120)
    select = ClockSelect(delay=4)
    select.stuck_high = True
    bench.agents = [Pll(delay=20), select, Script([(5, "at_speed", 1 << 2), (1600, "at_speed", 0)])]
    await bench.run(1100)
    assert bench.out_trace[-1]["pll_ready"] == 1 and bench.out_trace[-1]["clk_sel_req"] == 0
    select.stuck_high = False
    await bench.run(800)
    bench.check()
    assert bench.count("clksel_timeout") == 0
    assert bench.count("clk_sel_req") == 1 and bench.count("clock_ready") == 1
    assert 1100 < edges(bench.out_trace, "clk_sel_req")[0][0] <= 1100 + 8


@cocotb.test()
async def oscillator_requester(dut):
    """The oscillator unit gets the PLL without a clock switch, and shares it with an LBIST."""
    bench = await start(dut)
    bench.agents = [Pll(delay=80), ClockSelect(delay=7),
                    Script([(10, "osc_need", 1), (1400, "at_speed", 1 << 15), (1700, "at_speed", 0),
                            (1900, "osc_need", 0), (2000, "at_speed", 1 << 4), (3300, "osc_need", 1),
                            (3400, "at_speed", 0), (3600, "osc_need", 0)])]
    await bench.run(3800)
    bench.check()
    ready = edges(bench.out_trace, "pll_ready")[0][0]
    assert all(out["clk_sel_req"] == 0 for out in bench.out_trace[:1400])
    assert bench.out_trace[ready + 5]["pll_ready"] == 1
    assert bench.count("pll_req") == 2 and bench.count("clock_ready") == 2
    assert bench.out_trace[-1]["pll_req"] == 0


@cocotb.test()
async def capture_handshakes(dut):
    """Four-phase captures on every channel, with late done levels and back-to-back requests."""
    bench = await start(dut)
    controllers = [ClockController(p, rise=(1, 12), fall=(1, 40)) for p in range(NUM_PARTITIONS)]
    sequencers = [Sequencer(p, captures=12, gap=(0, 15)) for p in range(NUM_PARTITIONS)]
    bench.agents = controllers + sequencers
    await bench.run(2500)
    bench.check()
    for controller, sequencer in zip(controllers, sequencers):
        assert sequencer.remaining == 0 and not sequencer.requesting
        assert sequencer.acks == 12 == len(controller.captures)
        assert controller.captures == sequencer.requested
    assert bench.count("capture_stuck", 0) == 0


@cocotb.test()
async def launch_on_shift_samples(dut):
    """Launch-on-shift requests on every channel, mixed with launch-on-capture ones and with done
    levels left high by a reset: one launch sample for each, in the cycle before the request."""
    bench = await start(dut)
    controllers = [ClockController(p, rise=(1, 6), fall=(1, 6)) for p in range(NUM_PARTITIONS)]
    sequencers = [Sequencer(p, captures=20, gap=(0, 3)) for p in range(NUM_PARTITIONS)]
    bench.agents = controllers + sequencers
    await bench.run(120)
    await bench.reset(2)
    before = []
    for sequencer in sequencers:
        sequencer.requesting = False
        before.append(len(sequencer.requested))
    await bench.run(900)
    bench.check()
    for p, sequencer in enumerate(sequencers):
        assert sequencer.remaining == 0 and not sequencer.requesting
        launches = sum(los for _, los in sequencer.requested[before[p]:])
        samples = sum((out["launch_sample"] >> p) & 1 for out, inputs in
                      zip(bench.out_trace[-900:], bench.in_trace[-900:]) if inputs["rst_n"])
        assert samples == launches > 0, f"channel {p}: {samples} launch samples, {launches} requests"


@cocotb.test()
async def capture_stuck_channels(dut):
    """A channel that never sees done, and one whose done never falls, are stuck for good."""
    bench = await start(dut)
    controllers = [ClockController(p) for p in range(NUM_PARTITIONS)]
    controllers[5].never = True
    controllers[11].stuck_high = True
    sequencers = [Sequencer(p, captures=3, gap=(0, 5)) for p in range(NUM_PARTITIONS)]
    bench.agents = controllers + sequencers
    await bench.run(4600)
    controllers[5].never = False
    controllers[11].stuck_high = False
    await bench.run(600)
    bench.check()
    for p in (5, 11):
        assert bench.count("capture_stuck", p) == 1 and bench.out_trace[-1]["cap_req"] >> p & 1 == 0
        assert sequencers[p].requesting and sequencers[p].acks == 0
    assert bench.count("fault_events", FAULT_CAPTURE_TIMEOUT) >= 1
    for p in set(range(NUM_PARTITIONS)) - {5, 11}:
        assert sequencers[p].acks == 3 and bench.count("capture_stuck", p) == 0


@cocotb.test()
async def reset_in_mid_operation(dut):
    """A cold reset at speed and in mid capture drops every request at once."""
    bench = await start(dut)
    controllers = [ClockController(p, rise=(30, 40)) for p in range(NUM_PARTITIONS)]
    sequencers = [Sequencer(p, captures=100, gap=(0, 3)) for p in range(NUM_PARTITIONS)]
    bench.agents = [Pll(delay=10), ClockSelect(), Script([(3, "at_speed", 0xFFFF)])] + controllers + sequencers
    await bench.run(1300)
    assert bench.out_trace[-1]["clock_ready"] == 1
    await bench.reset(3)
    await bench.run(30)
    bench.check()


@cocotb.test()
async def stale_done_after_reset(dut):
    """A done level left high across a reset is waited out before the next request."""
    bench = await start(dut)
    controllers = [ClockController(p, rise=(2, 4), fall=(150, 150)) for p in range(NUM_PARTITIONS)]
    sequencers = [Sequencer(p, captures=3, gap=(0, 0)) for p in range(NUM_PARTITIONS)]
    bench.agents = controllers + sequencers
    await bench.run(30)
    assert bench.out_trace[-1]["cap_req"] == 0 and bench.in_trace[-1]["cap_done"] == 0xFFFF
    await bench.reset(3)
    await bench.run(900)
    bench.check()
    # the capture cut by the reset is repeated, so the controller sees one more
    for controller, sequencer in zip(controllers, sequencers):
        assert sequencer.acks == 3 and len(controller.captures) == 4


@cocotb.test()
async def osc_need_during_lock_loss_restore(dut):
    """A trace that needs the PLL while an aborted at-speed LBIST still holds it gets a fresh request."""
    bench = await start(dut)
    pll = Pll(delay=30, pattern=[(1, 1300), (0, 4)])
    bench.agents = [pll, ClockSelect(delay=10),
                    Script([(5, "at_speed", 1 << 6), (1500, "osc_need", 1), (1800, "at_speed", 0),
                            (3300, "osc_need", 0)])]
    await bench.run(1600)
    pll.pattern = []
    await bench.run(1900)
    bench.check()
    assert bench.count("lock_lost") == 1 and bench.count("clock_ready") == 1
    lost = edges(bench.out_trace, "lock_lost")[0][0]
    assert lost + 20 < 1500
    assert all(out["pll_req"] == 0 for out in bench.out_trace[lost + 20:1800])
    assert bench.count("pll_req") == 2 and bench.count("pll_ready") == 2
    request = edges(bench.out_trace, "pll_req")[2][0]
    ready = edges(bench.out_trace, "pll_ready")[2][0]
    assert 1800 < request <= 1800 + 3
    assert ready - request >= LOCK_STABLE_CYCLES
    assert all(out["clk_sel_req"] == 0 for out in bench.out_trace[request:])
    assert bench.out_trace[-1]["pll_req"] == 0


@cocotb.test()
async def osc_need_during_lock_timeout_hold(dut):
    """After a lock timeout the request comes back for a trace that arrived later, and a second
    timeout ends that trace and drops the request."""
    bench = await start(dut, lock_timeout=2)
    trace = TraceNeed()
    bench.agents = [Pll(never=True), ClockSelect(),
                    Script([(5, "at_speed", 1 << 9), (1000, "osc_need", 1), (2400, "osc_need", 1),
                            (2700, "at_speed", 0)]), trace]
    await bench.run(5400)
    bench.check()
    assert bench.count("lock_timeout") == 2 and trace.stops == 2
    assert bench.count("pll_req") == 2 and bench.count("pll_ready") == 0
    first = edges(bench.out_trace, "lock_timeout")[0][0]
    assert 1000 < first < 2400
    assert all(out["pll_req"] == 0 for out in bench.out_trace[first:2700])
    request = edges(bench.out_trace, "pll_req")[2][0]
    assert 2700 < request <= 2700 + 3
    second = edges(bench.out_trace, "lock_timeout")[2][0]
    assert 2 * TIMEOUT_UNIT <= second - request <= 2 * TIMEOUT_UNIT + 8
    assert all(out["pll_req"] == 0 for out in bench.out_trace[second:])
